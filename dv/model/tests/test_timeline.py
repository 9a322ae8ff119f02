"""The receive timebase replay: commits held, decided and switched by strobe count."""

import ksc_check
import ksc_scenario as ks

PERIOD = 400
MAP = 0x100
# Map entry: enabled, port 0, slot 0
ENTRY = 0x1


def timeline(writes, strobes, num_links=2):
    checker = ksc_check.Checker({"events": []}, None)
    checker.cfg = {("num_links", 0): num_links}
    checker.strobes = strobes
    checker.rx_resets = []
    checker.apb = [(cycle, "W", addr, data, 0, 0) for cycle, addr, data in writes]
    checker.run_rx_timeline()
    return checker


def latency_of(checker, index):
    version = checker.rounds[index][2]
    return None if version is None else version[2]


def setup(R, latency=600):
    return [(10, ks.REG_PERIOD, PERIOD), (11, ks.REG_LATENCY, latency), (12, MAP, ENTRY),
            (13, ks.REG_COMMIT, R)]


def test_switch_far_back_by_number():
    # First switch at round 1, then round 32,776 follows round 7, and a commit for 32,781 comes in
    # round 32,779, which is strobe 11
    strobes = [1000 + PERIOD * k for k in range(18)]
    writes = setup(1) + [(strobes[7] + 50, ks.REG_ROUND, 32776),
                         (strobes[11] + 20, ks.REG_LATENCY, 700),
                         (strobes[11] + 21, ks.REG_COMMIT, 32781)]
    checker = timeline(writes, strobes)
    assert [r for r, _c, _v in checker.rounds][7:10] == [7, 32776, 32777]
    assert latency_of(checker, 0) is None
    assert [latency_of(checker, k) for k in (1, 12)] == [600, 600]
    assert [latency_of(checker, k) for k in (13, 17)] == [700, 700]
    assert checker.commit_notes[-1] == (strobes[11] + 21 + 33, 32781, "applied")


def test_round_write_keeps_the_switch_strobe():
    # Committed for round 20 in round 10, then ROUND moves the numbers by 100: strobe 20 still switches
    strobes = [1000 + PERIOD * k for k in range(30)]
    writes = setup(0) + [(strobes[10] + 20, ks.REG_LATENCY, 700), (strobes[10] + 21, ks.REG_COMMIT, 20),
                         (strobes[12] + 50, ks.REG_ROUND, 113)]
    checker = timeline(writes, strobes)
    assert checker.rounds[13][0] == 113
    assert [latency_of(checker, k) for k in (19, 20)] == [600, 700]


def test_held_until_the_fourth_strobe():
    # Written two strobes after the switch strobe, so it waits for strobe 4 and is applied there
    strobes = [1000 + PERIOD * k for k in range(12)]
    writes = setup(0) + [(strobes[2] + 20, ks.REG_LATENCY, 700), (strobes[2] + 21, ks.REG_COMMIT, 6)]
    checker = timeline(writes, strobes)
    assert checker.commit_notes[-1] == (strobes[4], 6, "applied")
    assert [latency_of(checker, k) for k in (5, 6)] == [600, 700]


def test_next_round_decided_ahead_of_the_strobe():
    # At two links a strobe 33 cycles after the access phase is accepted and one 32 after is refused
    strobes = [1000 + PERIOD * k for k in range(12)]
    for gap, outcome in ((33, "applied"), (32, "refused")):
        writes = setup(0) + [(strobes[6] - gap, ks.REG_COMMIT, 6)]
        checker = timeline(writes, strobes)
        assert checker.commit_notes[-1][2] == outcome, gap
