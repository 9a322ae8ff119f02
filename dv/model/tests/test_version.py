"""Transmit version pick by the round begun, with the specification's example."""

import ksc_format as kf
import ksc_tx

PERIOD = 360
FIRST = 1000
PAUSE = 32768


def patch_cfg(code, enable=1):
    return enable | (code << 1)


def strobe(k):
    return FIRST + PERIOD * k


def beat(cycle, patch, tag):
    return (cycle, patch, tag, 0, 1, 0)


def setup(codes, switch=0):
    writes = [(1, 0x10 + patch, patch_cfg(code)) for patch, code in codes.items()]
    return writes + [(2, 0x04, switch), (3, 0x00, 1)]


def run(beats, strobes, writes, resets=()):
    epochs = ksc_tx.run_link(0, sorted(beats), strobes, list(resets), writes)
    return [seg for epoch in epochs for seg in epoch.segments]


def outcome(segments):
    return [(seg.patch, seg.tag, seg.kind, seg.coding if seg.kind == kf.KIND_ERASURE else None)
            for seg in segments]


def pause_case(patches, jump):
    # Rounds 0 to 3, then PAUSE strobes without a beat, then 20 rounds from 32,772. With jump
    # set, the tags go on from 32,772 at the fifth strobe and the pause is left out.
    strobes = [strobe(k) for k in range(4 + (0 if jump else PAUSE) + 20)]
    beats = []
    for k in range(4):
        beats += [beat(strobe(k) + 1 + patch, patch, k) for patch in patches]
    after = 4 if jump else 4 + PAUSE
    for index in range(20):
        beats += [beat(strobe(after + index) + 1 + patch, patch, 32772 + index) for patch in patches]
    return run(beats, strobes, setup({patch: 1 for patch in patches}))


def test_example_pause_without_beats():
    got = outcome(pause_case([0], jump=False))
    expected = [(0, k, kf.KIND_DATA, None) for k in range(4)]
    expected.append((0, 32772, kf.KIND_ERASURE, kf.CAUSE_HISTORY))
    expected += [(0, 32772 + index, kf.KIND_DATA, None) for index in range(1, 20)]
    assert got == expected, got[:8]


def test_tag_jump_at_fifth_strobe():
    for patches in ([0], [0, 1]):
        segments = pause_case(patches, jump=True)
        assert len(segments) == 24 * len(patches), len(segments)
        for patch in patches:
            got = outcome(s for s in segments if s.patch == patch)
            assert got[4] == (patch, 32772, kf.KIND_ERASURE, kf.CAUSE_HISTORY), got[4]
            assert all(kind == kf.KIND_DATA for _p, _t, kind, _c in got[5:]), got


def jump_after_round_3(offset):
    # Round 3 has a beat, the next strobe comes, and a beat with tag 40,000 is taken offset
    # cycles after that strobe. Tag 40,000 lies 2^15 or more after R = 0.
    strobes = [strobe(k) for k in range(6)]
    beats = [beat(strobe(k) + 1, 0, k) for k in range(4)]
    beats.append(beat(strobe(4) + offset, 0, 40000))
    beats.append(beat(strobe(5) + 1, 0, 40001))
    return outcome(run(beats, strobes, setup({0: 1})))


def test_strobe_in_the_cycle_of_the_beat():
    got = jump_after_round_3(0)
    assert got[4:] == [(0, 40000, kf.KIND_ERASURE, kf.CAUSE_HISTORY), (0, 40001, kf.KIND_DATA, None)], got


def test_beat_before_the_strobe_takes_the_old_version():
    # Here the beat of tag 40,000 comes a cycle ahead of the fifth strobe, which then begins
    # round 40,001, so nothing settles and both beats are discarded as for a disabled patch
    strobes = [strobe(k) for k in range(6)]
    beats = [beat(strobe(k) + 1, 0, k) for k in range(4)]
    beats += [beat(strobe(4) - 1, 0, 40000), beat(strobe(5) + 1, 0, 40001)]
    got = outcome(run(beats, strobes, setup({0: 1})))
    assert got == [(0, k, kf.KIND_DATA, None) for k in range(4)], got


def test_strobes_after_reset_begin_no_round():
    # The reset clears the round known to have begun, so the strobes after it settle nothing
    # until a beat gives a tag
    reset_end = strobe(4) + 50
    writes = setup({0: 1}) + [(reset_end + 10 + cycle, addr, data) for cycle, addr, data in setup({0: 1})]
    strobes = [strobe(k) for k in range(12)]
    beats = [beat(strobe(k) + 1, 0, k) for k in range(4)]
    beats += [beat(strobe(10) + 1, 0, 40000), beat(strobe(11) + 1, 0, 0)]
    got = outcome(run(beats, strobes, writes, resets=[(strobe(4) - 20, reset_end)]))
    assert got == [(0, k, kf.KIND_DATA, None) for k in range(4)] + [(0, 0, kf.KIND_DATA, None)], got


def test_discarded_beats_begin_rounds():
    # With no earlier beat the strobes begin no round, so only the discarded beat of tag 10 (a
    # disabled patch, or CTRL still clear) can settle the pick for the beat of tag 40,000
    strobes = [strobe(k) for k in range(3)]
    for ctrl_clear in (False, True):
        if ctrl_clear:
            writes = setup({0: 1})[:-1] + [(strobe(1) - 10, 0x00, 1)]
        else:
            writes = setup({0: 1})
        beats = [beat(strobe(0) + 1, 0 if ctrl_clear else 1, 10), beat(strobe(1) + 1, 0, 40000)]
        got = outcome(run(beats, strobes, writes))
        assert got == [(0, 40000, kf.KIND_DATA, None)], got
        got = outcome(run(beats[1:], strobes, writes))
        assert got == [], got


def test_commit_clears_the_settled_pick():
    # COMMIT A for round 0 at distance code 1 settles at round 4. COMMIT B for round 100 at code 2
    # clears that, so tag 33,000, which lies before 100 by the signed distance, takes A's version
    # again, until the beat of round 104 settles B.
    writes = setup({0: 1}) + [(strobe(5) + 100, 0x10, patch_cfg(2)), (strobe(5) + 110, 0x04, 100)]
    strobes = [strobe(k) for k in range(12)]
    beats = [beat(strobe(k) + 1, 0, k) for k in range(6)]
    beats += [beat(strobe(6) + 1, 0, 33000), beat(strobe(7) + 1, 0, 33001)]
    beats += [beat(strobe(8) + 1, 0, 104), beat(strobe(9) + 1, 0, 33002)]
    got = [(seg.tag, seg.code) for seg in run(beats, strobes, writes)]
    assert got[6:] == [(33000, 1), (33001, 1), (104, 2), (33002, 2)], got


def test_strobe_settles_the_pick_between_beats():
    # After R = 0 and round 2's beat, two strobes begin rounds 3 and 4, so a beat with tag 50,000
    # after them takes the new version although no beat of round 3 or 4 came
    strobes = [strobe(k) for k in range(6)]
    beats = [beat(strobe(k) + 1, 0, k) for k in range(3)] + [beat(strobe(4) + 5, 0, 50000)]
    got = outcome(run(beats, strobes, setup({0: 1})))
    assert got[3:] == [(0, 50000, kf.KIND_ERASURE, kf.CAUSE_HISTORY)], got
    beats[-1] = beat(strobe(3) + 5, 0, 50000)
    got = outcome(run(beats, strobes, setup({0: 1})))
    assert got == [(0, k, kf.KIND_DATA, None) for k in range(3)], got
