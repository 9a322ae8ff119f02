#!/usr/bin/env python3
"""Cells, registers and macros of each unit of a flat gate-level netlist.

A register or macro belongs to the unit named by the first two u_* levels of
its instance name. A gate has no such name after flattening, so it is given to
the unit of the nearest register or macro that it feeds, by a breadth-first
walk back from all of them at once; gates that feed only ports count as "top".
With the synthesis cell report (cells.txt, count and area of each cell type)
it also sums each unit's area.
Usage: unit_cells.py NETLIST [CELL_REPORT]
"""

import collections
import re
import sys

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN"}
REPORT_ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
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


def cell_areas(path):
    areas = {}
    with open(path) as report:
        for line in report:
            match = REPORT_ROW.match(line)
            if match and match.group(3) != "cells":
                areas[match.group(3)] = float(match.group(2)) / int(match.group(1))
    if not areas:
        sys.exit(f"{path}: no cell rows")
    return areas


def main():
    areas = cell_areas(sys.argv[2]) if len(sys.argv) > 2 else None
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
    area = collections.Counter()
    for index, (cell, _, _) in enumerate(cells):
        counts[unit[index] or "top"][kind_of(cell)] += 1
        counts[unit[index] or "top"]["cell"] += 1
        if areas is not None:
            if cell not in areas:
                sys.exit(f"cell type {cell} is not in the cell report")
            area[unit[index] or "top"] += areas[cell]

    def row(name, count, unit_area):
        text = f"{name:<24} {count['cell']:>9} {count['register']:>9} {count['macro']:>6}"
        return text + (f" {unit_area:>12.1f}" if areas is not None else "")

    print(f"{'unit':<24} {'cells':>9} {'registers':>9} {'macros':>6}" + (f" {'area (um2)':>12}" if areas else ""))
    for name in sorted(counts):
        print(row(name, counts[name], area[name]))
    total = sum((count for count in counts.values()), collections.Counter())
    print(row("total", total, sum(area.values())))


if __name__ == "__main__":
    main()
