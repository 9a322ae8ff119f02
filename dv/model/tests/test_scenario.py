"""Round tags and ROUND writes of the scenario generator."""

import tempfile

import ksc_scenario

BASE = {"name": "scenario_selftest", "seed": 3, "rounds": 12, "period": 400, "latency": 600,
        "patches": [{"link": 0, "patch": 0, "distance": 5}]}


def scenario(**keys):
    raw = dict(BASE)
    raw.update(keys)
    return ksc_scenario.normalize(raw)


def round_writes(sc):
    ops = ksc_scenario.generate(sc, tempfile.mkdtemp(prefix="ksc_selftest_"))["apb"]
    return [(at, data) for at, op, addr, data, _mask, _err in ops
            if op == "W" and addr == ksc_scenario.REG_ROUND]


def test_tags_follow_a_readout_write():
    sc = scenario(events=[{"type": "round_write", "round": 4, "shift": 3, "readout": True}])
    assert [ksc_scenario.tag_of(sc, k) for k in range(8)] == [0, 1, 2, 3, 4, 8, 9, 10]
    assert round_writes(sc) == [(0, 0), (5, 8)]


def test_tags_go_on_without_readout():
    sc = scenario(first_round=12, commit_round=0, events=[{"type": "round_write", "round": 4, "shift": -16}])
    assert [ksc_scenario.tag_of(sc, k) for k in range(7)] == [12, 13, 14, 15, 16, 17, 18]
    assert round_writes(sc) == [(0, 12), (5, 1)]


def test_write_back_with_readout_wraps():
    sc = scenario(events=[{"type": "round_write", "round": 4, "shift": -8, "readout": True}])
    assert [ksc_scenario.tag_of(sc, k) for k in range(4, 7)] == [4, 0xFFFD, 0xFFFE]


def test_shift_off_sixteen_needs_the_readout():
    try:
        scenario(events=[{"type": "round_write", "round": 4, "shift": 3}])
    except ksc_scenario.ScenarioError:
        return
    raise AssertionError("a shift of 3 without the readout was taken")
