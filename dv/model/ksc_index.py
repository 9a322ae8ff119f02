"""Sorted lookups that replace scans of whole event lists inside the checker's per-round loops."""

import bisect
from itertools import accumulate


class Intervals:
    """Closed intervals (first, last), asked whether any of them meets a closed span."""

    def __init__(self, intervals):
        items = sorted((first, last) for first, last in intervals)
        self.firsts = [first for first, _last in items]
        self.reach = list(accumulate((last for _first, last in items), max))

    def __len__(self):
        return len(self.firsts)

    def hit(self, start, end):
        index = bisect.bisect_right(self.firsts, end)
        return index > 0 and self.reach[index - 1] >= start


class Cycles:
    """A set of cycles, asked whether any of them lies in a closed span."""

    def __init__(self, cycles):
        self.cycles = sorted(cycles)

    def hit(self, start, end):
        index = bisect.bisect_left(self.cycles, start)
        return index < len(self.cycles) and self.cycles[index] <= end


class Reach:
    """Pairs (key, value), asked for the largest value among the pairs whose key is at most a bound."""

    def __init__(self, pairs):
        items = sorted(pairs, key=lambda pair: pair[0])
        self.keys = [key for key, _value in items]
        self.reach = list(accumulate((value for _key, value in items), max))

    def largest(self, bound):
        index = bisect.bisect_right(self.keys, bound)
        return self.reach[index - 1] if index else None
