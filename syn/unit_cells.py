#!/usr/bin/env python3
"""Cells, registers and macros of each unit of a flat gate-level netlist.

A register or macro belongs to the unit named by the first two u_* levels of
its instance name. A gate has no such name after flattening, so it is given to
the unit of the nearest register or macro that it feeds, by a breadth-first
walk back from all of them at once; gates that feed only ports count as "top".
Usage: unit_cells.py NETLIST
"""

import collections
import re
import sys

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN"}
INSTANCE = re.compile(r"^\s+(\w+)\s+\\?(\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")


def unit_of(name):
    levels = [part for part in name.split(".")[:-1] if part.startswith("u_")][:2]
    return ".".join(levels) if levels else "top"


def kind_of(cell):
    if cell.startswith(("DFF", "DHL", "DLL")):
        return "register"
    if cell.startswith("fakeregfile_"):
        return "macro"
    return "gate"


def main():
    cells = []
    driver = {}
    current = None
    with open(sys.argv[1]) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                current = [match.group(1), match.group(2), []]
                cells.append(current)
                continue
            match = PIN.match(line)
            if match and current is not None:
                pin, net = match.group(1), match.group(2).strip()
                if kind_of(current[0]) == "gate" and pin in OUTPUT_PINS:
                    driver[net] = len(cells) - 1
                else:
                    current[2].append(net)
            elif line.startswith("  );"):
                current = None

    unit = [None] * len(cells)
    queue = collections.deque()
    for index, (cell, name, _) in enumerate(cells):
        if kind_of(cell) != "gate":
            unit[index] = unit_of(name)
            queue.append(index)
    while queue:
        index = queue.popleft()
        for net in cells[index][2]:
            source = driver.get(net)
            if source is not None and unit[source] is None:
                unit[source] = unit[index]
                queue.append(source)

    counts = collections.defaultdict(collections.Counter)
    for index, (cell, _, _) in enumerate(cells):
        counts[unit[index] or "top"][kind_of(cell)] += 1
        counts[unit[index] or "top"]["cell"] += 1
    print(f"{'unit':<24} {'cells':>9} {'registers':>9} {'macros':>6}")
    for name in sorted(counts):
        count = counts[name]
        print(f"{name:<24} {count['cell']:>9} {count['register']:>9} {count['macro']:>6}")
    total = sum((count for count in counts.values()), collections.Counter())
    print(f"{'total':<24} {total['cell']:>9} {total['register']:>9} {total['macro']:>6}")


if __name__ == "__main__":
    main()
