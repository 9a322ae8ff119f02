"""Pair coding: the PAIR payload, the transmitter's choice, and the checker's key and reference rules."""

import tempfile

import numpy as np

import ksc_check
import ksc_format as kf
import ksc_scenario
import ksc_tx
import loopback

D5 = kf.distance_code(5)
PREVIOUS = [2, 7, 11, 20]


def test_worked_example_all_repeats():
    payload = kf.encode_pair(D5, PREVIOUS, [2, 7, 11, 20])
    assert bytes(payload).hex() == "78"
    assert kf.pair_inner(D5, []) == kf.INNER_NONE
    assert bytes(kf.encode_payload(D5, 2, PREVIOUS)).hex() == "0c8f"
    assert min(kf.coding_sizes(D5, PREVIOUS)) == 2
    assert kf.decode_pair(D5, PREVIOUS, payload) == PREVIOUS


def test_worked_example_two_new():
    current = [7, 11, 15, 16]
    payload = kf.encode_pair(D5, PREVIOUS, current)
    assert bytes(payload).hex() == "b21b"
    # RICE2 and RICE3 both take 9 bits, and the tie goes to RICE2
    assert kf.inner_bits(D5, 2, [15, 16]) == kf.inner_bits(D5, 3, [15, 16]) == 9
    assert kf.pair_inner(D5, [15, 16]) == 2
    assert bytes(kf.encode_payload(D5, 2, current)).hex() == "6de3"
    assert kf.decode_pair(D5, PREVIOUS, payload) == current


def round_pair(rng, code, m, repeats, new):
    n = kf.stabilizers(code)
    previous = sorted(int(i) for i in rng.choice(n, size=m, replace=False))
    kept = sorted(int(i) for i in rng.choice(previous, size=min(repeats, m), replace=False)) if m else []
    others = sorted(set(range(n)) - set(previous))
    added = sorted(int(i) for i in rng.choice(others, size=min(new, len(others)), replace=False))
    return previous, sorted(kept + added)


def test_random_round_pairs():
    rng = np.random.default_rng(7)
    for code in range(1, 13):
        n = kf.stabilizers(code)
        for _ in range(150):
            m = int(rng.integers(0, min(n, 40) + 1))
            previous, current = round_pair(rng, code, m, int(rng.integers(0, m + 1)),
                                           int(rng.integers(0, min(n - m, 12) + 1)))
            payload = kf.encode_pair(code, previous, current)
            assert len(payload) == kf.pair_size(code, previous, current)
            assert kf.decode_pair(code, previous, payload) == current, (code, previous, current)
            mask, new = kf.pair_split(previous, current)
            inner = kf.pair_inner(code, new)
            bits = kf.stream_bits(payload)
            assert bits[0] | (bits[1] << 1) | (bits[2] << 2) == inner
            assert bits[3:3 + m] == mask
            if not new:
                assert inner == kf.INNER_NONE
            else:
                best = min(kf.inner_bits(code, c, new) for c in range(1, 7))
                assert kf.inner_bits(code, inner, new) == best
            # Padding: zeros after SPARSE and NONE, ones after RICE
            used = kf.pair_bits(code, previous, current)
            pad = bits[used:]
            assert all(b == (1 if inner >= 2 else 0) for b in pad), (code, inner, pad)


def test_none_padding_reads_no_index():
    # d = 9, D(r - 1) of 6 events, 3 repeats and no new event: 9 bits in 2 bytes
    code = kf.distance_code(9)
    previous = [0, 10, 30, 50, 61, 70]
    current = [10, 30, 50]
    payload = kf.encode_pair(code, previous, current)
    assert len(payload) == 2 and kf.pair_inner(code, []) == kf.INNER_NONE
    assert kf.decode_pair(code, previous, payload) == current


def test_inner_code_seven_reads_as_none():
    payload = list(kf.encode_pair(D5, PREVIOUS, [2, 11]))
    payload[0] |= 7
    assert kf.decode_pair(D5, PREVIOUS, payload) == [2, 11]


def test_mask_that_does_not_fit():
    previous = list(range(0, 24, 2))
    assert kf.decode_pair(D5, previous, [0x00]) is None
    assert kf.decode_pair(D5, previous[:5], [0x00]) == []


def test_index_at_or_above_n_ends_the_inner_list():
    code = kf.distance_code(3)
    # SPARSE inner: fields 5, then 7 (kept), then an index 8 or more can't occur at 3 bits; RICE2
    # with a gap past n ends the list
    value = 2 | (0 << 3) | (0b1111110 << 3)
    payload = list(value.to_bytes(2, "little"))
    assert all(i < kf.stabilizers(code) for i in kf.decode_pair(code, [], payload))


def test_header_lengths():
    code = kf.distance_code(3)
    good = kf.Header(kf.KIND_DATA, kf.CODING_PAIR, 0, 0, 1, code, 3, 9, 1)
    assert kf.unpack_header(good.pack())[2]
    for length in (0, 2):
        bad = kf.Header(kf.KIND_DATA, kf.CODING_PAIR, 0, 0, 1, code, 3, 9, length)
        assert not kf.unpack_header(bad.pack())[2]


def test_reservation():
    code = kf.distance_code(25)
    # Design review row 20: 6 reference events, 3 repeats and 3 new events in 5 bytes
    previous = [3, 100, 200, 300, 400, 500]
    current = [100, 300, 500, 40, 150, 610]
    payload = kf.encode_pair(code, previous, sorted(current))
    inner = kf.pair_inner(code, [40, 150, 610])
    cells = kf.pair_reservation(code, len(previous), inner, len(payload))
    assert cells >= 2, (len(payload), inner, cells)
    assert kf.pair_reservation(code, 6, kf.INNER_NONE, 1) == 2
    assert kf.pair_reservation(code, 0, kf.INNER_NONE, 1) == 1
    assert kf.pair_reservation(kf.distance_code(3), 8, 2, 1) == 2


def setup(pair, mode=0):
    value = 1 | (2 << 1) | (mode << 5) | (pair << 8)
    return [(0, 0x10, value), (0, 0x04, 0), (0, 0x00, 1)]


def word(bits):
    value = 0
    for i in bits:
        value |= 1 << i
    return value


def rounds_of(sets):
    """Beats of patch 0 at d = 5 whose detection events are the given sets, one per round."""
    results = 0
    beats = []
    for k, events in enumerate(sets):
        results ^= word(events)
        beats.append((100 + 10 * k, 0, k, 0, 1, results))
    return beats


def built(sets, pair, mode=0, flag_round=None):
    beats = rounds_of(sets)
    if flag_round is not None:
        c, patch, tag, _e, last, data = beats[flag_round]
        beats[flag_round] = (c, patch, tag, 1, last, data)
    epochs = ksc_tx.run_link(0, beats, [50 + 10 * k for k in range(len(sets))], [], setup(pair, mode))
    return epochs[0].segments


def test_auto_pairs_only_when_strictly_shorter():
    segments = built([PREVIOUS, PREVIOUS, [7, 11, 15, 16]], kf.PAIR_AUTO)
    assert segments[0].reset == 1 and segments[0].pair_payload is None
    assert bytes(segments[1].pair_payload).hex() == "78"
    assert segments[2].pair_payload is None and segments[2].base is segments[1]


def test_always_pairs_when_not_longer_than_raw():
    segments = built([PREVIOUS, PREVIOUS, [7, 11, 15, 16]], kf.PAIR_ALWAYS)
    assert bytes(segments[2].pair_payload).hex() == "b21b"


def test_auto_against_forced_raw():
    segments = built([PREVIOUS, [7, 11, 15, 16]], kf.PAIR_AUTO, mode=1)
    assert segments[1].coding == kf.CODING_RAW and bytes(segments[1].pair_payload).hex() == "b21b"


def test_no_pair_after_erasure_or_with_mode_off():
    segments = built([PREVIOUS, PREVIOUS, PREVIOUS, PREVIOUS], kf.PAIR_AUTO, flag_round=1)
    assert segments[1].kind == kf.KIND_ERASURE
    assert segments[2].kind == kf.KIND_ERASURE
    assert segments[3].pair_payload is None and segments[3].base is None
    off = built([PREVIOUS, PREVIOUS], kf.PAIR_OFF)
    assert off[1].pair_payload is None and off[1].base is off[0]


LOOP = {
    "name": "pair_selftest", "seed": 11, "rounds": 60, "lanes": 2, "ports": 2, "density": 0.02,
    "measurement_share": 0.8, "pair": "auto", "key_interval": 3, "nak_wait": 200,
    "patches": [
        {"link": 0, "patch": 0, "distance": 25, "port": 0, "slot": 0},
        {"link": 0, "patch": 1, "distance": 13, "port": 0, "slot": 1},
        {"link": 0, "patch": 2, "distance": 25, "port": 1, "slot": 0, "bitmap": True},
        {"link": 0, "patch": 3, "distance": 5, "port": 1, "slot": 1, "pair": "always"},
    ],
}


def loop_run(**pairing):
    folder = tempfile.mkdtemp(prefix="ksc_pair_selftest_")
    sc = ksc_scenario.normalize(dict(LOOP))
    ksc_scenario.generate(sc, folder)
    policy = {"nak_wait": LOOP["nak_wait"], "key_interval": LOOP["key_interval"]}
    policy.update(pairing)
    loopback.run(sc, folder, pairing=policy)
    checker = ksc_check.Checker(ksc_scenario.normalize(dict(LOOP)), folder)
    checker.run()
    return checker


def test_measurement_noise_keeps_the_density():
    sc = ksc_scenario.normalize(dict(LOOP, measurement_share=0.5, data_share=0.25))
    rng = np.random.default_rng(3)
    carried = {}
    code = kf.distance_code(25)
    total = sum(int(ksc_scenario.pair_noise(rng, sc, code, 0.02, carried, 0).sum()) for _ in range(3000))
    assert abs(total / (3000 * kf.stabilizers(code)) - 0.02) < 0.001


def test_ideal_pair_run_passes():
    checker = loop_run()
    assert not checker.errors, checker.errors[:5]
    assert checker.stats["pair_sent"] > 20 and checker.stats["pair_reference_yes"] > 20
    assert checker.stats["pair_none"] > 0


def test_pair_past_key_interval_fails():
    checker = loop_run(ignore_interval=True)
    assert any("KEY_INTERVAL" in e for e in checker.errors), checker.errors[:5]


def test_missed_pairing_fails():
    checker = loop_run(nak_wait=100000)
    assert any("every rule let it pair" in e for e in checker.errors), checker.errors[:5]


def test_reference_rules():
    checker = loop_run()
    refs = checker.references
    paired = [seg for seg in checker.expected.values() if seg.sent_pair]
    seg = paired[len(paired) // 2]
    base_arrival = refs.first_clean(seg.base)
    arrival = refs.first_clean(seg)
    assert refs.holds(seg) == "yes"

    # A ROUND write between the reference and the PAIR segment clears every slot
    refs.memo.clear()
    refs.clears = [(base_arrival + 60, base_arrival + 61)] if arrival - base_arrival > 200 else [(arrival - 30, arrival - 29)]
    state = refs.holds(seg)
    assert state in ("no", "maybe")

    # One close to the reference write leaves it open
    refs.memo.clear()
    refs.clears = [(base_arrival + 2, base_arrival + 3)]
    assert refs.holds(seg) == "maybe"

    # A reference that never arrived clean, and one that came after the PAIR segment
    refs.memo.clear()
    refs.clears = []
    for copy in seg.base.copies:
        copy.clean = False
    assert refs.holds(seg) == "no"
    refs.memo.clear()
    for copy in seg.base.copies:
        copy.clean = True
        copy.rx_end = arrival + 5
    assert refs.holds(seg) == "no"
