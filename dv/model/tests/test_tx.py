"""Transmit outcome rules on short directed beat sequences."""

import ksc_format as kf
import ksc_tx

STROBE = 1000


def patch_cfg(code, mode=0, enable=1, history_reset=0):
    return enable | (code << 1) | (mode << 5) | (history_reset << 7)


def setup_writes(patches, switch=0):
    writes = [(1, 0x10 + p, patch_cfg(code)) for p, code in patches.items()]
    return writes + [(2, 0x04, switch), (3, 0x00, 1)]


def word(bits):
    value = 0
    for b in bits:
        value |= 1 << b
    return value


def run(beats, patches, strobes=None, writes=None):
    strobes = strobes or [STROBE + 100 * k for k in range(40)]
    writes = writes if writes is not None else setup_writes(patches)
    epochs = ksc_tx.run_link(0, beats, strobes, [], writes)
    return epochs[0].segments


def beat(k, patch, tag, data, last=1, erasure=0, index=0):
    return (STROBE + 100 * k + 1 + index, patch, tag, erasure, last, data)


def summary(segments):
    return [(s.patch, s.tag, s.kind, s.coding, s.reset, s.seq, tuple(s.defects)) for s in segments]


def test_data_history_and_reset_flag():
    beats = [beat(0, 0, 0, word([1, 2])), beat(1, 0, 1, word([1, 2, 7])), beat(2, 0, 2, word([7]))]
    got = summary(run(beats, {0: 1}))
    assert got == [(0, 0, 0, 0, 1, 0, (1, 2)), (0, 1, 0, 0, 0, 1, (7,)), (0, 2, 0, 0, 0, 2, (1, 2))], got


def test_missing_round_gives_history():
    beats = [beat(0, 0, 0, 0), beat(2, 0, 2, word([3])), beat(3, 0, 3, word([3]))]
    got = [(s.kind, s.coding) for s in run(beats, {0: 1})]
    assert got == [(0, 1), (1, kf.CAUSE_HISTORY), (0, 1)], got


def test_readout_then_history():
    beats = [beat(0, 0, 0, 0), beat(1, 0, 1, word([4]), erasure=1), beat(2, 0, 2, word([4])),
             beat(3, 0, 3, word([4, 5]))]
    got = [(s.kind, s.coding, tuple(s.defects)) for s in run(beats, {0: 1})]
    assert got == [(0, 1, ()), (1, kf.CAUSE_READOUT, ()), (1, kf.CAUSE_HISTORY, ()), (0, 0, (5,))], got


def test_incomplete_shapes():
    # d = 9 has two beats
    ok = [beat(0, 0, 0, 0, last=0), beat(0, 0, 0, 0, last=1, index=1)]
    early = [beat(1, 0, 1, 0, last=1)]
    no_last = [beat(2, 0, 2, 0, last=0), beat(2, 0, 2, 0, last=0, index=1), beat(2, 0, 2, 0, last=1, index=2)]
    after = [beat(3, 0, 3, 0, last=0), beat(3, 0, 3, 0, last=1, index=1)]
    got = [(s.tag, s.kind, s.coding) for s in run(ok + early + no_last + after, {0: 4})]
    assert got == [(0, 0, 1), (1, 1, kf.CAUSE_INCOMPLETE), (2, 1, kf.CAUSE_INCOMPLETE),
                   (3, 1, kf.CAUSE_HISTORY)], got


def test_interleave_and_strobe_close():
    beats = [beat(0, 0, 0, 0, last=0), beat(0, 1, 0, 0, last=0, index=1), beat(0, 1, 0, 0, last=1, index=2),
             beat(0, 2, 0, 0, last=0, index=3)]
    got = [(s.patch, s.kind, s.coding) for s in run(beats, {0: 4, 1: 4, 2: 4})]
    assert got == [(0, 1, kf.CAUSE_INCOMPLETE), (1, 0, 1), (2, 1, kf.CAUSE_INCOMPLETE)], got
    assert run(beats, {0: 4, 1: 4, 2: 4})[2].build_cycle == STROBE + 100


def test_disabled_and_ctrl_discard():
    writes = [(1, 0x10, patch_cfg(1)), (1, 0x11, patch_cfg(1, enable=0)), (2, 0x04, 0)]
    beats = [beat(0, 0, 0, 0), beat(0, 1, 0, 0, index=1)]
    assert run(beats, {}, writes=writes) == []
    got = run(beats, {}, writes=writes + [(3, 0x00, 1)])
    assert [(s.patch, s.seq) for s in got] == [(0, 0)]


def test_tag_wrap_keeps_history():
    beats = [beat(0, 0, 0xFFFF, 0), beat(1, 0, 0, word([0]))]
    got = [(s.kind, tuple(s.defects)) for s in run(beats, {0: 1}, writes=setup_writes({0: 1}, 0xFFF0))]
    assert got == [(0, ()), (0, (0,))], got


def test_distance_change_resets_history():
    writes = setup_writes({0: 1}) + [(STROBE + 150, 0x10, patch_cfg(2)), (STROBE + 160, 0x04, 2)]
    beats = [beat(0, 0, 0, 0), beat(1, 0, 1, word([1])), beat(2, 0, 2, word([1, 20])), beat(3, 0, 3, word([1, 20]))]
    got = [(s.code, s.kind, s.reset, tuple(s.defects)) for s in run(beats, {0: 1}, writes=writes)]
    assert got == [(1, 0, 1, ()), (1, 0, 0, (1,)), (2, 0, 1, (1, 20)), (2, 0, 0, ())], got


def test_sequence_wraps_and_ignores_bits_above_n():
    strobes = [STROBE + 100 * k for k in range(200)]
    beats = [beat(k, 0, k, word([63, 10] + ([2] if k % 2 else []))) for k in range(130)]
    segs = run(beats, {0: 1}, strobes=strobes)
    assert [s.seq for s in segs] == [k % 128 for k in range(130)]
    assert all(s.defects == ([] if k == 0 else [2]) for k, s in enumerate(segs))
