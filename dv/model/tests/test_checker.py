"""The checker passes an ideal run and catches planted faults in its dumps."""

import os
import tempfile

import ksc_check
import ksc_format as kf
import ksc_scenario
import loopback

SCENARIO = {
    "name": "checker_selftest", "seed": 5, "rounds": 80, "lanes": 2, "ports": 2, "density": 0.05,
    "missing": 0.03, "incomplete": 0.03, "readout": 0.03,
    "patches": [
        {"link": 0, "patch": 0, "distance": 3, "port": 0, "slot": 0},
        {"link": 0, "patch": 1, "distance": 9, "port": 0, "slot": 3},
        {"link": 0, "patch": 2, "distance": 25, "port": 1, "slot": 0, "mode": "rice"},
        {"link": 0, "patch": 5, "distance": 13, "port": 1, "slot": 1, "bitmap": True},
    ],
    "events": [{"type": "flip", "round": 30, "offset": 40, "link": 0, "dir": "fwd", "lane": 0, "mask": 4},
               {"type": "flip", "round": 31, "offset": 44, "link": 0, "dir": "fwd", "lane": 1, "mask": 1}],
}


def prepare():
    folder = tempfile.mkdtemp(prefix="ksc_selftest_")
    sc = ksc_scenario.normalize(dict(SCENARIO))
    ksc_scenario.generate(sc, folder)
    loopback.run(sc, folder)
    return sc, folder


def check(sc, folder, keep_positions=False):
    checker = ksc_check.Checker(ksc_scenario.normalize(dict(SCENARIO)), folder)
    checker.keep_positions = keep_positions
    checker.run()
    return checker


def edit(folder, name, change):
    path = os.path.join(folder, name)
    with open(path) as f:
        lines = f.read().splitlines()
    lines = change(lines)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def first_index(lines, predicate):
    return next(i for i, line in enumerate(lines) if predicate(line.split()))


def test_ideal_run_passes():
    sc, folder = prepare()
    checker = check(sc, folder)
    assert not checker.errors, checker.errors[:5]
    assert checker.stats["data_delivered"] > 100
    assert checker.cause_counts["HISTORY"] > 0 and checker.cause_counts["INCOMPLETE"] > 0


def test_wrong_defect_beat_fails():
    sc, folder = prepare()

    def change(lines):
        i = first_index(lines, lambda f: f[2] == str(kf.BEAT_DEFECT))
        f = lines[i].split()
        f[5] = f"{int(f[5], 16) ^ 1:016x}"
        lines[i] = " ".join(f)
        return lines
    edit(folder, "dump_port_0.txt", change)
    assert any("beat" in e for e in check(sc, folder).errors)


def test_release_one_cycle_late_fails():
    sc, folder = prepare()

    def change(lines):
        i = first_index(lines, lambda f: f[2] == "0")
        f = lines[i].split()
        f[0] = str(int(f[0]) + 1)
        f[1] = str(int(f[1]) + 1)
        lines[i] = " ".join(f)
        return lines
    edit(folder, "dump_port_1.txt", change)
    assert any("deviation 1" in e for e in check(sc, folder).errors)


def test_data_released_as_missing_fails():
    sc, folder = prepare()

    def change(lines):
        i = first_index(lines, lambda f: f[2] == "0" and int(f[5], 16) & 0xF == kf.REC_DATA)
        f = lines[i].split()
        value = (int(f[5], 16) & ~0xF) | kf.REC_MISSING
        f[5] = f"{value:016x}"
        lines[i] = " ".join(f)
        return lines
    edit(folder, "dump_port_0.txt", change)
    assert any("MISSING" in e for e in check(sc, folder).errors)


def test_duplicate_group_fails():
    sc, folder = prepare()

    def change(lines):
        i = first_index(lines, lambda f: f[2] == str(kf.BEAT_PATCH) and f[4] == "1")
        return lines[:i + 1] + [lines[i]] + lines[i + 1:]
    edit(folder, "dump_port_0.txt", change)
    assert check(sc, folder).errors


def test_sent_payload_fault_fails():
    sc, folder = prepare()
    checker = check(sc, folder, keep_positions=True)
    seg = next(s for s in checker.expected.values() if s.kind == kf.KIND_DATA and s.copies)
    cycle, lane = int(seg.copies[0].positions[0][6]), int(seg.copies[0].positions[1][6])
    delay = checker.fwd_delay[0]
    for name, at in (("dump_lane_tx_0.txt", cycle), ("dump_lane_rx_0.txt", cycle + delay)):
        def change(lines, at=at):
            i = first_index(lines, lambda f: int(f[0]) == at)
            f = lines[i].split()
            f[1] = f"{int(f[1], 16) ^ (0x10 << (8 * lane)):04x}"
            lines[i] = " ".join(f)
            return lines
        edit(folder, name, change)
    errors = check(sc, folder).errors
    assert any("CRC-32 of a sent segment" in e or "the model expects" in e for e in errors), errors[:3]


def test_channel_mismatch_fails():
    sc, folder = prepare()

    def change(lines):
        f = lines[100].split()
        f[1] = f"{int(f[1], 16) ^ 0x0100:04x}"
        lines[100] = " ".join(f)
        return lines
    edit(folder, "dump_lane_rx_0.txt", change)
    assert any("the channel should give" in e for e in check(sc, folder).errors)


def test_channel_errors_end_as_erasures():
    folder = tempfile.mkdtemp(prefix="ksc_selftest_")
    raw = dict(SCENARIO, channel={"word_error_rate": 0.003})
    sc = ksc_scenario.normalize(raw)
    ksc_scenario.generate(sc, folder)
    loopback.run(sc, folder)
    checker = ksc_check.Checker(ksc_scenario.normalize(raw), folder)
    checker.run()
    assert not checker.errors, checker.errors[:5]
    assert checker.hit_copies > 0 and checker.cause_counts["CORRUPTED"] > 0
    assert checker.corrupted_delivered == 0


def test_data_over_the_voq_cap_fails():
    # Patch 5's bitmap round needs 4 cells, so with a cap of 3 its reservation can never succeed
    scenario = dict(SCENARIO, voq_cap=3)
    folder = tempfile.mkdtemp(prefix="ksc_selftest_")
    sc = ksc_scenario.normalize(dict(scenario))
    ksc_scenario.generate(sc, folder)
    loopback.run(sc, folder)
    checker = ksc_check.Checker(ksc_scenario.normalize(dict(scenario)), folder)
    checker.run()
    assert checker.stats["over_cap"] > 0
    assert any("VOQ cap of 3" in e for e in checker.errors), checker.errors[:3]
