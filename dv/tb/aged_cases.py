#!/usr/bin/env python3
"""Writes the aged-segment scenario of dv/tb/top.tests into dv/tests/cases."""

import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
NOTE = "Written by dv/tb/aged_cases.py."

PERIOD = 360
LATENCY = 3 * PERIOD
PATCHES = 12
ROUNDS = 60

# Channel delays per link, forward and return. A NAK retransmission arrives about two forward
# delays and one return delay after its original, so link 0 brings it back at age 2 and link 1
# at age 3. Link 1's short return delay lets its NAKs reach the transmitter before SEND_DEADLINE.
DELAYS = {0: (275, 275), 1: (500, 50)}
SEND_DEADLINE = 965

# A zero retry budget lets the receiver NAK every hit original, also those whose retransmission
# can only come back after the cut-off, which are the ones this case is after
RETRY_BUDGET = 0

# The retransmissions of a targeted round reach into the next three rounds, so a round between
# targeted ones keeps the send times that the probe run found
TARGET_STEP = 4
FIRST_TARGET = 4


def aged_segments():
    patches = [{"link": link, "patch": patch, "distance": 3 + 2 * patch, "port": link}
               for link in DELAYS for patch in range(PATCHES)]

    # Two originals per link and targeted round, the patches taken in turn
    events = []
    for index, round_index in enumerate(range(FIRST_TARGET, ROUNDS - 3, TARGET_STEP)):
        for link in DELAYS:
            for patch in (index % PATCHES, (index + PATCHES // 2) % PATCHES):
                events.append({"type": "segment_flip", "round": round_index, "link": link,
                               "patch": patch, "byte": 6, "mask": 16})

    channels = [{"link": link, "fwd_delay": forward, "ret_delay": back}
                for link, (forward, back) in DELAYS.items()]
    description = ("Payload errors on two originals per link every fourth round at P = 360 and L = 3P, on "
                   "one lane. Their NAK retransmissions reach reconstruction two rounds old on link 0 (the "
                   "last patches of a round near or across the next round) and three rounds old on "
                   "link 1, where they must be dropped and counted in WINDOW. " + NOTE)
    return {"name": "aged_segments", "description": description, "seed": 251, "rounds": ROUNDS,
            "links": len(DELAYS), "ports": len(DELAYS), "lanes": 1, "density": 0.02,
            "period": PERIOD, "latency": LATENCY, "retry_budget": RETRY_BUDGET, "send_deadline": SEND_DEADLINE,
            "channels": channels,
            "patches": patches, "events": events, "checks": {"aged_segments": True}}


def main():
    scenario = aged_segments()
    path = CASES / f"{scenario['name']}.json"
    path.write_text(json.dumps(scenario, indent=1) + "\n")
    print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
