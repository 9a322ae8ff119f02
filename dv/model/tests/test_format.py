"""Worked examples of the interface specification and coding round trips."""

import zlib

import numpy as np

import ksc_format as kf


def hexbytes(text):
    return [int(x, 16) for x in text.split()]


def test_d3_example():
    defects = [2, 5]
    assert kf.encode_raw(1, defects) == [0x24]
    assert kf.encode_sparse(1, defects) == [0x2A]
    assert kf.encode_rice(2, defects) == [0xE4]
    assert kf.encode_rice(3, defects) == [0x44]
    assert kf.choose_coding(1, defects, kf.MODE_AUTO) == kf.CODING_RAW


def test_d25_example():
    defects = [0, 311, 312, 623]
    raw = kf.encode_raw(12, defects)
    assert len(raw) == 78 and raw[:2] == [0x01, 0x00]
    bits = kf.stream_bits(raw)
    assert [i for i, b in enumerate(bits) if b] == defects
    assert kf.encode_sparse(12, defects) == hexbytes("00 DC 84 D3 9B")
    assert kf.encode_rice(4, defects) == hexbytes("E0 FF FF 0C FC FF 9F FD")
    assert kf.encode_rice(5, defects) == hexbytes("C0 7F 16 F8 CF FE")
    assert kf.encode_rice(6, defects) == hexbytes("80 67 03 9E FD")
    assert kf.coding_sizes(12, defects)[4:7] == [8, 6, 5]
    assert kf.choose_coding(12, defects, kf.MODE_AUTO) == kf.CODING_SPARSE


def test_example_segment():
    header = kf.Header(kf.KIND_DATA, kf.CODING_RAW, 0, 0, 3, 1, 10, 5, 1)
    segment = kf.segment_bytes(header, kf.encode_raw(1, [2, 5]))
    assert segment == hexbytes("00 63 41 40 C5 24 7C D9 EC B6")
    parsed, check_ok, valid = kf.unpack_header(segment[:5])
    assert check_ok and valid and parsed.key() == header.key()


def test_marker_and_nak():
    assert kf.marker(0, 3, 0, 0) == hexbytes("F6 60 00 E4")
    assert kf.unpack_marker(hexbytes("F6 60 00 E4")) == {"restart": 0, "mask": 3, "lane": 0, "pointer": 0}
    assert kf.unpack_marker(hexbytes("F6 60 00 E5")) is None
    assert kf.message(kf.MSG_NAK, 5) == hexbytes("01 05 0E")


def test_pointer_example_field():
    data = kf.marker(1, 1, 1, 20)
    fields = kf.unpack_marker(data)
    assert fields == {"restart": 1, "mask": 1, "lane": 1, "pointer": 20}
    assert kf.unpack_marker(kf.marker(0, 3, 1, kf.POINTER_NONE))["pointer"] == 0x3FF


def test_sizes_table():
    table = {3: (8, 1, 1, 3), 5: (24, 1, 3, 5), 7: (48, 1, 6, 6), 9: (80, 2, 10, 7),
             11: (120, 2, 15, 7), 13: (168, 3, 21, 8), 15: (224, 4, 28, 8), 17: (288, 5, 36, 9),
             19: (360, 6, 45, 9), 21: (440, 7, 55, 9), 23: (528, 9, 66, 10), 25: (624, 10, 78, 10)}
    for d, (n, beats, raw, width) in table.items():
        c = kf.distance_code(d)
        assert (kf.stabilizers(c), kf.beats(c), kf.raw_bytes(c), kf.index_width(c)) == (n, beats, raw, width)


def test_coordinates_example():
    assert kf.coordinates(2, 16) == (1, 1, 1)
    assert kf.coordinates(2, 0) == (0, 0, 0)
    assert kf.coordinates(12, 623) == (1, 23, 12)


def test_round_trips():
    rng = np.random.default_rng(7)
    for code in range(1, 13):
        n = kf.stabilizers(code)
        for trial in range(60):
            density = [0.0, 0.01, 0.04, 0.2, 0.5, 1.0][trial % 6]
            defects = [int(i) for i in np.flatnonzero(rng.random(n) < density)]
            sizes = kf.coding_sizes(code, defects)
            for coding in range(7):
                payload = kf.encode_payload(code, coding, defects)
                assert len(payload) == sizes[coding], (code, coding, defects)
                assert kf.decode_payload(code, coding, payload) == defects, (code, coding, defects)
            for mode in range(4):
                chosen = kf.choose_coding(code, defects, mode)
                assert sizes[chosen] <= kf.raw_bytes(code) <= kf.MAX_PAYLOAD
                if mode == kf.MODE_AUTO:
                    assert sizes[chosen] == min(sizes)
                    assert chosen == min(c for c in range(7) if sizes[c] == min(sizes))
                if mode == kf.MODE_RAW:
                    assert chosen == kf.CODING_RAW


def test_empty_round_is_sparse():
    for code in range(1, 13):
        assert kf.choose_coding(code, [], kf.MODE_AUTO) == kf.CODING_SPARSE
        assert kf.encode_payload(code, kf.CODING_SPARSE, []) == []


def test_sparse_padding_d3():
    # One defect at d = 3 leaves 5 padding bits, a whole zero field: it must not add index 0
    for index in range(8):
        payload = kf.encode_sparse(1, [index])
        assert len(payload) == 1
        assert kf.decode_sparse(1, payload) == [index]
    # Two defects leave 2 bits, three leave 7 (two whole zero fields)
    for defects in ([0, 7], [1, 2, 3], [0, 1, 2], [5, 6, 7]):
        assert kf.decode_sparse(1, kf.encode_sparse(1, defects)) == defects


def test_forced_longer_than_raw_sends_raw():
    every = list(range(8))
    assert kf.choose_coding(1, every, kf.MODE_SPARSE) == kf.CODING_RAW
    assert kf.choose_coding(1, every, kf.MODE_RICE) == kf.CODING_RAW
    assert kf.choose_coding(1, [3], kf.MODE_SPARSE) == kf.CODING_SPARSE


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def test_crc32_against_zlib():
    rng = np.random.default_rng(3)
    assert kf.crc32(b"123456789") == 0xCBF43926 == crc32_bitwise(b"123456789")
    for length in range(0, 90):
        data = bytes(rng.integers(0, 256, size=length, dtype=np.uint8))
        assert kf.crc32(data) == zlib.crc32(data) == crc32_bitwise(data)


def test_header_validity():
    good = kf.Header(kf.KIND_ERASURE, kf.CAUSE_HISTORY, 0, 0, 4, 12, 3, 100, 0)
    assert kf.unpack_header(good.pack())[2]
    for bad in (kf.Header(kf.KIND_ERASURE, 3, 0, 0, 4, 12, 3, 1, 0),
                kf.Header(kf.KIND_DROP, 0, 0, 0, 4, 13, 3, 1, 0),
                kf.Header(kf.KIND_DATA, kf.CODING_RAW, 0, 0, 4, 1, 3, 1, 2),
                kf.Header(kf.KIND_DATA, 7, 0, 0, 4, 1, 3, 1, 2),
                kf.Header(kf.KIND_DATA, 7, 0, 0, 4, 1, 3, 1, 0),
                kf.Header(kf.KIND_CONTROL, kf.CONTROL_STATUS, 0, 0, 0, 0, 0, 9, 4)):
        assert not kf.unpack_header(bad.pack())[2]
    data = good.pack()
    data[4] ^= 1
    assert not kf.unpack_header(data)[1]
    # The idle byte starts a CONTROL header of coding 7, which is never valid
    for tail in range(256):
        assert not kf.unpack_header([0xFF, tail, 0, 0, 0])[2]
