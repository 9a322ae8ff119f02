#!/usr/bin/env python3
"""Writes the reconstruction scenarios of dv/tb/top.tests into dv/tests/cases.

Usage: recon_cases.py [--table]

The pace pair is placed from the sustained decode rate that the specification gives (SPARSE and
RICE codes per cycle per link, and the cycles per segment that do not overlap the next one).
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ksc_format as kf  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
NOTE = "Written by dv/tb/recon_cases.py."

# Sustained reconstruction pace of the specification (Receive path delay)
DECODE_RATE = 4.0
SEGMENT_CYCLES = 1.0

# A lane carries one logical byte per cycle, less the 4 marker words of every 256
LANE_BYTES_PER_CYCLE = 252 / 256
SEGMENT_OVERHEAD = kf.HEADER_BYTES + kf.CRC_BYTES

# Decode time against lane time that places the pair, and the densities tried
BELOW_LOAD = 0.97
ABOVE_LOAD = 1.02
DENSITIES = [round(0.10 + 0.01 * step, 2) for step in range(19)]
PACE_PATCHES = 16

# Forced RAW into one port: six 87-byte segments per link keep the round within its lanes
RAW_PATCHES = 6
RAW_CAP = 7


def case(name, seed, rounds, description, patches, **keys):
    scenario = {"name": name, "description": f"{description}. {NOTE}", "seed": seed, "rounds": rounds}
    scenario.update(keys)
    # Every case holds the receiver to the receive path bound, except where a port's queue backs
    # up (the model does not see the VOQ) or the load is above the decode pace
    checks = scenario.setdefault("checks", {})
    checks.setdefault("rx_delay_bound", "report" if checks.get("voq_full_ports") else True)
    scenario["patches"] = patches
    return scenario


def short_segments():
    """Sixteen patches of one link, nearly all d = 3 with 0 or 1 defects, so segments of 9 or 10
    bytes follow each other on the lanes; whole rounds of erasures, DROP notices behind a burst,
    and a patch that the receiver's map leaves disabled between data patches."""
    patches = []
    for patch in range(16):
        entry = {"link": 0, "patch": patch, "distance": 3, "density": 0.06, "port": patch % 2, "slot": patch}
        if patch == 4:
            entry["rx_enable"] = False
        if patch == 7:
            entry.update(distance=25, mode="raw")
        if patch == 11:
            entry.update(distance=25, density=0.004)
        patches.append(entry)
    events = [{"type": "readout", "round": 30, "link": 0, "patch": "all"},
              {"type": "readout", "round": 31, "link": 0, "patch": "all"},
              {"type": "missing", "round": 90, "link": 0, "patch": "all"},
              {"type": "incomplete", "round": 150, "link": 0, "patch": "all"},
              {"type": "readout", "round": 210, "link": 0, "patch": "all"},
              {"type": "missing", "round": 211, "link": 0, "patch": 5},
              {"type": "readout", "round": 212, "link": 0, "patch": 6}]
    return case("recon_short_segments", 301, 300,
                "Back-to-back short segments on one link: d = 3 patches with 0 or 1 defects, rounds "
                "in which every patch is an erasure, DROP notices when a burst on a d = 25 patch pushes "
                "the round's tail past the send deadline, and a map entry disabled between data patches",
                patches, lanes=2, ports=2, density=0.06, send_deadline=150,
                bursts={"probability": 0.02, "rounds": [2, 6], "density": 0.5}, events=events)


def mixed_codings():
    """Two links whose consecutive segments alternate coding, distance and output mode."""
    modes = ["raw", "sparse", "rice", "auto"]
    patches = []
    for link in range(2):
        for patch in range(12):
            bitmap = patch % 2 == 1
            patches.append({"link": link, "patch": patch, "distance": 3 + 2 * ((5 * patch + 7 * link) % 12),
                            "mode": modes[(patch + link) % 4], "port": 1 if bitmap else 0,
                            "slot": 8 * link + patch // 2, "bitmap": bitmap})
    return case("recon_mixed_codings", 302, 300,
                "Forced RAW, SPARSE and RICE and the automatic choice on consecutive segments of two "
                "links, with every link feeding a record port and a bitmap port",
                patches, links=2, lanes=2, ports=2, density=0.04,
                bursts={"probability": 0.01, "rounds": [3, 10], "density": 0.15})


def voq_cap():
    """A VOQ cap of 8 cells: every bitmap round at d = 25 (11 cells) and every dense record round
    fails admission, and the small rounds of the other port that follow at once must be exact."""
    patches = []
    for patch in range(12):
        if patch % 2 == 0:
            kind = patch // 2 % 3
            entry = {"link": 0, "patch": patch, "distance": 25, "port": 0, "slot": patch // 2}
            if kind == 0:
                entry["bitmap"] = True
            elif kind == 1:
                entry.update(mode="raw", density=0.04)
            else:
                entry.update(distance=13, density=0.05)
        else:
            entry = {"link": 0, "patch": patch, "distance": 3 + 2 * (patch // 2 % 4), "port": 1,
                     "slot": patch // 2, "bitmap": patch % 4 == 3}
        patches.append(entry)
    return case("recon_voq_cap", 303, 300,
                "VOQ cap of 8 cells on one link: port 0's d = 25 bitmap rounds and its dense RAW "
                "rounds fail admission, and port 1's rounds that follow them must be exact",
                patches, lanes=2, ports=2, density=0.02, voq_cap=8,
                bursts={"probability": 0.02, "rounds": [3, 10], "density": 0.12},
                checks={"voq_full_ports": [0]})


def voq_store():
    """Port 0 takes 8 bitmap rounds at d = 25 from each of two links (176 cells a round). L = 3P keeps
    about three rounds in its release store, and a decoder stall over one release time holds a fourth,
    more than the 512 cells of the store, so the crossbar holds port 0's cells back, its VOQs fill to
    their cap of 16 and admission fails. Port 1's patches, which alternate with port 0's on both links,
    must be exact."""
    patches = []
    for link in range(2):
        for patch in range(16):
            if patch % 2:
                patches.append({"link": link, "patch": patch, "distance": 15, "port": 1,
                                "slot": 8 * link + patch // 2})
            else:
                patches.append({"link": link, "patch": patch, "distance": 25, "port": 0,
                                "slot": 8 * link + patch // 2, "bitmap": True})
    # Each stall holds round r from just before T(r) until just before T(r + 1)
    events = [{"type": "stall", "round": 100, "port": 0, "offset": 1070, "length": 340},
              {"type": "stall", "round": 200, "port": 0, "offset": 1070, "length": 340}]
    return case("recon_voq_store", 304, 300,
                "Port 0's release store and VOQs filled by 8 bitmap rounds at d = 25 from each of two "
                "links and two short decoder stalls, while port 1's rounds on the same links must be exact",
                patches, links=2, lanes=2, ports=2, density=0.02, latency=1080, voq_cap=16,
                checks={"voq_full_ports": [0]}, events=events)


def long_stall():
    """A decoder stall of 1,200 cycles on port 0 starts before T(r) and ends after T(r + 3), while
    14 bitmap rounds at d = 25 a round wait in port 0's release store. Release words and data of the
    rounds around it are checked by the stall rules, and port 1 keeps its exact cycles."""
    patches = []
    port1 = {3: 0, 10: 1}
    slot = 0
    for patch in range(16):
        if patch in port1:
            patches.append({"link": 0, "patch": patch, "distance": 15, "port": 1, "slot": port1[patch]})
        else:
            patches.append({"link": 0, "patch": patch, "distance": 25, "port": 0, "slot": slot,
                            "bitmap": True})
            slot += 1
    events = [{"type": "stall", "round": 100, "port": 0, "offset": 200, "length": 1200}]
    return case("stall_long_bitmap", 308, 300,
                "Decoder stall on port 0 across four release times with 14 bitmap rounds at d = 25 "
                "held for it, while port 1's rounds on the same link keep their exact cycles",
                patches, lanes=2, ports=2, density=0.02, latency=1080, voq_cap=64,
                checks={"voq_full_ports": [0]}, events=events)


def distance_change():
    """Distances swap between d = 3 and d = 25 (and 5 and 23) on neighbouring patches every 40
    rounds, so consecutive segments of the link change size and record count from one round to
    the next, in record and bitmap mode."""
    first = [3, 25, 5, 23, 25, 3, 9, 21]
    patches = [{"link": 0, "patch": patch, "distance": d, "port": patch % 2, "slot": patch,
                "bitmap": patch in (4, 5)} for patch, d in enumerate(first)]
    events = []
    for index, start in enumerate(range(20, 300, 40)):
        swap = index % 2 == 0
        changes = [{"link": 0, "patch": patch, "distance": first[patch ^ 1] if swap else first[patch]}
                   for patch in range(8)]
        events.append({"type": "config", "round": start, "patches": changes})
    return case("recon_distance_change", 305, 320,
                "Distance changes between consecutive segments of one link: neighbouring patches "
                "swap d = 3 and 25, 5 and 23, 9 and 21 every 40 rounds, in record and bitmap mode",
                patches, lanes=2, ports=2, density=0.04, events=events)


def forced_raw():
    """Forced RAW at d = 25 and 4% from two links into port 0, with VOQ_CAP at 7 cells. The exact
    reservation of ceil(count / 4) cells fills the queue to its cap for 25 to 28 defects and refuses
    29 or more, so a reservation one cell high refuses about a third of the rounds that should pass,
    and the worst case of 157 cells refuses every round."""
    patches = [{"link": link, "patch": patch, "distance": 25, "mode": "raw", "port": 0,
                "slot": 2 * patch + link} for link in range(2) for patch in range(RAW_PATCHES)]
    return case("forced_raw_4pct", 309, 500,
                f"Forced RAW at d = 25 and 4% on two links, {2 * RAW_PATCHES} patches on port 0 and a VOQ "
                f"cap of {RAW_CAP} cells, so that the exact RAW reservation decides every admission "
                f"(design review row 5)",
                patches, links=2, lanes=2, ports=1, density=0.04, voq_cap=RAW_CAP,
                checks={"raw_reservation": {"at_cap": 500, "over_cap": 500}})


# Reconstruction pace around the specification's rate
def rice2_rate(density, lanes, rounds=400, seed=7):
    """Arriving codes per cycle on full lanes, decode time against lane time per segment, and the
    share of RICE2 payloads, for forced RICE at d = 25."""
    rng = np.random.default_rng(seed)
    code = kf.distance_code(25)
    n = kf.stabilizers(code)
    codes = lane = decode = 0.0
    rice2 = 0
    for _ in range(rounds):
        defects = [int(i) for i in np.flatnonzero(rng.random(n) < density)]
        coding = kf.choose_coding(code, defects, kf.MODE_RICE)
        rice2 += coding == 2
        length = kf.coding_sizes(code, defects)[coding] + SEGMENT_OVERHEAD
        codes += len(defects)
        lane += length / (lanes * LANE_BYTES_PER_CYCLE)
        decode += len(defects) / DECODE_RATE + SEGMENT_CYCLES
    return codes / lane, decode / lane, rice2 / rounds, lane / rounds


def pace_densities(lanes):
    """Highest density whose payloads are all RICE2 below the decode pace, and lowest above it."""
    table = [(d,) + rice2_rate(d, lanes)[:3] for d in DENSITIES]
    below = [d for d, _rate, load, share in table if load <= BELOW_LOAD and share == 1.0]
    above = [d for d, _rate, load, share in table if load >= ABOVE_LOAD and share >= 0.95]
    if not below or not above:
        return None
    return max(below), min(above)


def pace_place():
    """Two lanes where RICE2 reaches both sides of the decode pace, otherwise one."""
    for lanes in (2, 1):
        densities = pace_densities(lanes)
        if densities is not None:
            return lanes, densities
    raise SystemExit(f"no density places the pace pair at {DECODE_RATE} codes and {SEGMENT_CYCLES} "
                     f"cycles per segment")


def pace_cases():
    lanes, (below, above) = pace_place()
    cases = []
    for name, seed, density, side in (("recon_rice2_below", 306, below, "below"),
                                      ("recon_rice2_above", 307, above, "above")):
        rate, load, _share, lane = rice2_rate(density, lanes)
        # The lanes stay busy for most of the period, so a backlog has little time to drain
        period = int(-(-PACE_PATCHES * lane * 1.1 // 10) * 10)
        text = (f"Sixteen forced RICE patches at d = 25 on one link with {lanes} lane(s) at density "
                f"{density}: {rate:.2f} codes per cycle arrive and decoding takes {load:.2f} of the lane "
                f"time, just {side} the specification's {DECODE_RATE:g} codes per cycle and "
                f"{SEGMENT_CYCLES:g} cycles per segment")
        # Below the pace every round is exact and within the bound; above it only the data rules hold
        checks = {"rx_delay_bound": True if side == "below" else "report"}
        if side == "below":
            checks.update(strict_timing=True, all_delivered=True, coding="RICE2")
        patches = [{"link": 0, "patch": patch, "distance": 25, "mode": "rice", "port": patch % 2,
                    "slot": patch // 2} for patch in range(PACE_PATCHES)]
        cases.append(case(name, seed, 200, text, patches, lanes=lanes, ports=2, density=density,
                          period=period, latency=min(3 * period, period + 600), checks=checks))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", action="store_true", help="print the RICE2 pace by density and stop")
    arguments = parser.parse_args()
    if arguments.table:
        for lanes in (1, 2):
            for density in DENSITIES:
                rate, load, share, _lane = rice2_rate(density, lanes)
                print(f"{lanes} lane(s), density {density:.2f}: {rate:.2f} codes per cycle, decode/lane "
                      f"{load:.3f}, RICE2 {share:.0%}")
        return 0
    scenarios = [short_segments(), mixed_codings(), voq_cap(), voq_store(), long_stall(), distance_change(),
                 forced_raw()]
    scenarios += pace_cases()
    for scenario in scenarios:
        path = CASES / f"{scenario['name']}.json"
        path.write_text(json.dumps(scenario, indent=1) + "\n")
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
