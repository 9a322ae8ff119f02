"""Sorted lookups against plain scans of the same lists."""

import numpy as np

import ksc_format as kf
from ksc_index import Cycles, Intervals, Reach


def test_intervals_against_scan():
    rng = np.random.default_rng(3)
    for _ in range(300):
        spans = [tuple(sorted(int(x) for x in rng.integers(0, 200, 2))) for _ in range(rng.integers(0, 8))]
        index = Intervals(spans)
        for _ in range(20):
            start, end = sorted(int(x) for x in rng.integers(-10, 210, 2))
            assert index.hit(start, end) == any(a <= end and start <= b for a, b in spans)


def test_cycles_against_scan():
    rng = np.random.default_rng(4)
    for _ in range(300):
        cycles = [int(x) for x in rng.integers(0, 100, rng.integers(0, 10))]
        index = Cycles(cycles)
        for _ in range(20):
            start, end = sorted(int(x) for x in rng.integers(-5, 105, 2))
            assert index.hit(start, end) == any(start <= c <= end for c in cycles)


def test_reach_against_scan():
    rng = np.random.default_rng(5)
    for _ in range(300):
        pairs = [(int(k), int(v)) for k, v in rng.integers(0, 50, (rng.integers(0, 10), 2))]
        index = Reach(pairs)
        for bound in range(-2, 52):
            values = [v for k, v in pairs if k <= bound]
            assert index.largest(bound) == (max(values) if values else None)


def test_crc_tables_against_bits():
    rng = np.random.default_rng(6)
    for value in [int(x) for x in rng.integers(0, 1 << 33, 2000, dtype=np.int64)] + [0, (1 << 33) - 1]:
        assert kf.crc7_fields(value) == kf.crc7_bitwise(value)
    for _ in range(2000):
        data = [int(x) for x in rng.integers(0, 256, rng.integers(0, 10))]
        assert kf.crc8(data) == kf.crc8_bitwise(data)
