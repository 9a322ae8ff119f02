#!/usr/bin/env python3
"""Writes the pair-coding scenarios of dv/tb/pair.tests into dv/tests/cases.

Usage: pair_cases.py
"""

import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
NOTE = "Written by dv/tb/pair_cases.py."

# Half the events from measurement errors, as in the figures target
SHARE = 0.5
# NAK_WAIT = 2D + 128 for the channel delay of the scenario (replay protocol, key rounds)
DEFAULT_DELAY = 40


def nak_wait(delay=DEFAULT_DELAY):
    return 2 * delay + 128


def case(name, seed, rounds, description, patches=None, **keys):
    scenario = {"name": name, "description": f"{description}. {NOTE}", "seed": seed, "rounds": rounds,
                "pair": "auto", "measurement_share": SHARE, "key_interval": 8, "nak_wait": nak_wait()}
    scenario.update(keys)
    if patches is not None:
        scenario["patches"] = patches
    return scenario


def patch_list(distances, ports=2, bitmap=(), link=0, **extra):
    entries = []
    for patch, distance in enumerate(distances):
        entry = {"link": link, "patch": patch, "distance": distance, "port": patch % ports, "slot": patch}
        if patch in bitmap:
            entry["bitmap"] = True
        entry.update(extra)
        entries.append(entry)
    return entries


MIXED = [3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 23, 25, 25, 25, 25, 25]


def load_cases():
    return [
        case("pair_auto_010_2l", 301, 200, "Pair coding AUTO at 1% with half the events from measurement "
             "errors, two lanes, record ports, every distance", patch_list(MIXED), density=0.01, lanes=2,
             ports=2, checks={"pair_min": 200}),
        case("pair_auto_020_1l", 302, 200, "Pair coding AUTO at 2%, one lane, record and bitmap ports",
             patch_list([13, 15, 17, 19, 21, 23, 25, 25, 25, 25, 25, 25], bitmap=(1, 4, 7, 10)),
             density=0.02, lanes=1, ports=2, checks={"pair_min": 200}),
        case("pair_auto_040_2l", 303, 100, "Pair coding AUTO at 4%, two lanes, 16 patches at d = 25 on "
             "record and bitmap ports", patch_list([25] * 16, ports=4, bitmap=(2, 5, 8, 11, 14)),
             density=0.04, lanes=2, ports=4, checks={"pair_min": 200}),
        case("pair_d25_back_to_back", 304, 100, "Sixteen paired patches at d = 25 back to back through the "
             "coder, every event from measurement errors", patch_list([25] * 16, ports=2), density=0.03,
             lanes=2, ports=2, measurement_share=1.0, checks={"pair_min": 800, "strict_timing": True}),
        case("pair_1lane_limit", 305, 150, "Pair coding AUTO on one lane at its 2% density limit, 16 patches "
             "at d = 25", patch_list([25] * 16, ports=2), density=0.02, lanes=1, ports=2, latency=1080,
             checks={"pair_min": 400, "strict_timing": True, "all_delivered": True}),
        case("pair_none_small_d", 306, 200, "PAIR rounds with no new events at d = 3 to 11 (inner coding "
             "NONE) under pair mode ALWAYS, every event from measurement errors",
             patch_list([3, 5, 7, 9, 11, 3, 5, 7, 9, 11], bitmap=(5, 6, 7, 8, 9)), density=0.05, lanes=2,
             ports=2, pair="always", measurement_share=1.0, checks={"pair_none_min": 100}),
        case("pair_voq_cap_stall", 307, 200, "PAIR rounds with many repeats on a port whose VOQ sits at a "
             "cap of 12 cells behind a stalled decoder, while the other port, whose d = 9 rounds stay under the cap, "
             "keeps its cycles",
             patch_list([25, 9, 25, 9, 25, 9], ports=2), density=0.05, lanes=2, ports=2, pair="always",
             measurement_share=1.0, voq_cap=12,
             events=[{"type": "stall", "round": 80, "port": 0, "offset": 100, "length": 1100}],
             checks={"voq_full_ports": [0], "pair_min": 300}),
    ]


def reference_cases():
    long_channel = {"fwd_delay": 200, "ret_delay": 200}
    four = patch_list([25, 25, 25, 25], ports=2)
    return [
        case("pair_retx_older_slot", 311, 60, "A corrupted PAIR round whose retransmission lands after the "
             "originals of rounds r and r + 1 at L = 3P and D = 200, decoded from the older reference slot; "
             "NAK_WAIT is set below 2D + 128 so that the rounds pair", four, density=0.02, lanes=2, ports=2,
             pair="always", measurement_share=1.0, key_interval=1, nak_wait=200, latency=1080,
             channel=long_channel,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 3, "byte": 8, "mask": 4,
                      "find_pair": 0}],
             checks={"replay_after_next": [0, 3], "reference_releases": [0, 0]}),
        case("pair_nak_after_next", 312, 60, "A NAK that reaches the transmitter after round r + 1 was coded "
             "as PAIR: round r + 1 is released as REFERENCE and round r + 2 is a key round", four,
             density=0.02, lanes=2, ports=2, pair="always", measurement_share=1.0, nak_wait=200,
             latency=1080, channel=long_channel,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 2, "byte": 7, "mask": 2,
                      "find_pair": 1}],
             checks={"reference_releases": [1, 1]}),
        case("pair_retx_then_pair", 313, 60, "A retransmission of round r - 1 immediately followed on the "
             "lanes by the PAIR original of round r of the same patch, the return delay aimed so that the "
             "NAK arrives after round r's coding decision", patch_list([25] * 16, ports=2), density=0.015,
             lanes=1, ports=2, measurement_share=1.0, nak_wait=100, write_cycles=1200,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 15, "byte": 6, "mask": 8,
                      "find_pair": 1}],
             # The NAK must reach the transmitter before the segments ahead of round r's original
             # are committed to the lane, and a status segment may move between the probe run and
             # the final one: 80 cycles cover both, where 30 and 50 left the retransmission behind
             aim_nak={"link": 0, "patch": 15, "round": 21, "lead": 80},
             checks={"back_to_back": [0, 15, 21], "reference_releases": [0, 0]}),
        case("pair_nak_lost", 314, 60, "A NAK lost on the return lane: the hit round is CORRUPTED, the next "
             "round is released as REFERENCE, its NAK_REPORT makes the round after a key round", four,
             density=0.02, lanes=2, ports=2, pair="always", measurement_share=1.0,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 1, "byte": 9, "mask": 16,
                      "find_pair": 1},
                     {"type": "message_flip", "round": 20, "link": 0, "patch": 1, "message": "nak"}],
             checks={"reference_releases": [1, 1], "messages": {"nak_report": [1, 2]}}),
        case("pair_report_lost", 315, 60, "A lost NAK and a lost NAK_REPORT: REFERENCE erasures follow until "
             "a report arrives, within KEY_INTERVAL rounds", four, density=0.02, lanes=2, ports=2,
             pair="always", measurement_share=1.0, key_interval=4,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 1, "byte": 9, "mask": 16,
                      "find_pair": [1, 2]},
                     {"type": "message_flip", "round": 20, "link": 0, "patch": 1, "message": "nak"},
                     {"type": "message_flip", "round": 20, "after": 1, "link": 0, "patch": 1,
                      "message": "nak_report"}],
             checks={"reference_releases": [2, 4]}),
        case("pair_crc_late", 316, 60, "A CRC failure too late to retry (the retry budget covers no retry): "
             "a NAK_REPORT and no NAK, and the next round a key round", four, density=0.02, lanes=2, ports=2,
             measurement_share=1.0, retry_budget=60000,
             events=[{"type": "segment_flip", "round": 30, "link": 0, "patch": 2, "byte": 10, "mask": 1}],
             checks={"messages": {"nak": [0, 0], "nak_report": [1, 1]}, "reference_releases": [0, 0]}),
        case("pair_drop", 317, 200, "DROP notices behind dense bursts on one lane with a short send "
             "deadline and pair coding on: no PAIR round follows a DROP of its patch before a key round",
             patch_list([25] * 16, ports=2), density=0.02, lanes=1, ports=2, send_deadline=280,
             bursts={"probability": 0.02, "rounds": [2, 6], "density": 0.06}, checks={"drops_min": 1}),
        case("pair_long_delay", 318, 300, "Use case 4 at 1% with a channel delay of 200 cycles, L = RTT + "
             "384 and NAK_WAIT = 2D + 128 with pair coding on, where pairing stops because the NAK round "
             "trip is longer than the round; recovery must still reach 99%", None, density=0.01, links=2,
             ports=8, lanes=2, latency=784, retry_budget=300, retry_horizon=90, nak_wait=nak_wait(200),
             layout={"ports": "spread", "distances": 25},
             channel={"fwd_delay": 200, "ret_delay": 200, "word_error_rate": 0.0001},
             checks={"recovery_target": 0.99}),
        case("pair_long_delay_h32", 319, 300, "As pair_long_delay, with RETRY_HORIZON at 32 cycles: at D = 200 and "
             "the default SEND_DEADLINE of L - D - 128 a NAK retry starts in time only for segments that end by "
             "about 33 cycles after the strobe, so every later one needs its proactive copy", None, density=0.01,
             links=2, ports=8, lanes=2, latency=784, retry_budget=300, retry_horizon=32, nak_wait=nak_wait(200),
             layout={"ports": "spread", "distances": 25},
             channel={"fwd_delay": 200, "ret_delay": 200, "word_error_rate": 0.0001},
             checks={"recovery_target": 0.99}),
    ]


def mode_cases():
    six = patch_list([9, 13, 17, 21, 25, 25], ports=2)
    config = json.loads((CASES / "config_change.json").read_text())
    # The release case's changes, closer together, then a disable and an enable
    config_events = [dict(event, round=100 * (index + 1)) for index, event in enumerate(config["events"])] + [
        {"type": "config", "round": 350, "patches": [{"link": 0, "patch": 4, "enable": False}]},
        {"type": "config", "round": 420, "patches": [{"link": 0, "patch": 4, "enable": True}]},
    ]
    tx_reset = json.loads((CASES / "raw_1lane_tx_reset.json").read_text())
    rx_reset = json.loads((CASES / "raw_1lane_rx_reset.json").read_text())
    wrap = json.loads((CASES / "raw_1lane_wrap.json").read_text())
    wrap_patches = [dict(p, mode="auto") for p in wrap["patches"]]
    wrap_patches[0]["pair"] = "always"
    failover = json.loads((CASES / "failover_2lane_040.json").read_text())
    uc1 = json.loads((CASES / "uc1_short.json").read_text())
    uc1_keys = {k: v for k, v in uc1.items() if k not in ("name", "seed", "rounds", "description")}
    return [
        case("pair_round_write", 321, 120, "A ROUND write that moves the round counter by 16 while paired "
             "rounds run: every reference slot is cleared, so the next PAIR round of each patch is REFERENCE",
             six, density=0.02, lanes=2, ports=2, measurement_share=1.0, pair="always",
             events=[{"type": "round_write", "round": 60, "shift": 16}],
             checks={"reference_releases": [1, 12]}),
        case("pair_rx_disable", 322, 200, "A patch disabled at the receiver alone and enabled again: its "
             "segments still write the reference, so its first PAIR round after the enable is delivered",
             six, density=0.02, lanes=2,
             ports=2, measurement_share=1.0, pair="always",
             events=[{"type": "config", "round": 40, "patches": [{"link": 0, "patch": 3, "rx_enable": False}]},
                     {"type": "config", "round": 90, "patches": [{"link": 0, "patch": 3, "rx_enable": True}]}],
             checks={"reference_releases": [0, 0]}),
        case("pair_config_change", 323, 500, "Distance change, history reset, remap, and a patch disabled and "
             "enabled again at round boundaries with pair coding on", config["patches"],
             density=config["density"], lanes=config["lanes"], ports=config["ports"], events=config_events),
        case("pair_tx_reset", 324, 400, "Transmitter reset alone in mid-traffic with pair coding on",
             tx_reset["patches"], density=tx_reset["density"], lanes=tx_reset["lanes"],
             events=tx_reset["events"]),
        case("pair_rx_reset", 325, 400, "Receiver reset alone in mid-traffic with pair coding on",
             rx_reset["patches"], density=rx_reset["density"], lanes=rx_reset["lanes"],
             events=rx_reset["events"]),
        case("pair_wrap_d3", 326, 400, "Round counter and tags wrap from 0xFFFF to 0 with pair coding on, "
             "d = 3 under pair mode ALWAYS", wrap_patches, density=0.04, lanes=wrap["lanes"],
             first_round=wrap["first_round"], checks={"pair_min": 300}),
        case("pair_failover_040", 327, failover["rounds"], "Lane 1 lost and returned at 4% on two lanes with "
             "pair coding on", failover["patches"], density=failover["density"], lanes=2,
             ports=failover["ports"], latency=failover["latency"], events=failover["events"]),
        case("pair_uc1", 328, 2000, "Use case 1 with pair coding AUTO and half the events from measurement "
             "errors", None, nak_wait=nak_wait(60), **uc1_keys),
    ]


def main():
    scenarios = load_cases() + reference_cases() + mode_cases()
    for scenario in scenarios:
        path = CASES / f"{scenario['name']}.json"
        path.write_text(json.dumps(scenario, indent=1) + "\n")
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
