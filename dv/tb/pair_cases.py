#!/usr/bin/env python3
"""Writes the pair-coding scenarios of dv/tb/pair.tests into dv/tests/cases.

Usage: pair_cases.py
"""

import copy
import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ksc_format as kf  # noqa: E402
import ksc_scenario as ks  # noqa: E402
NOTE = "Written by dv/tb/pair_cases.py."

# Half the events from measurement errors, as in the figures target
SHARE = 0.5
# NAK_WAIT = 2D + 128 for the channel delay of the scenario (replay protocol, key rounds)
DEFAULT_DELAY = 40


# NAK loop beyond the two channel trips (replay protocol, recovery budget)
NAK_LOOP = 24


def nak_wait(delay=DEFAULT_DELAY):
    return 2 * delay + 128


def retry_horizon(latency, delay):
    """Latest segment end whose NAK retry still starts before SEND_DEADLINE, with the model's default
    SEND_DEADLINE for this latency and delay."""
    send_deadline = latency - delay - ks.RX_PIPELINE_ALLOWANCE - kf.CUTOFF
    return send_deadline - 2 * delay - NAK_LOOP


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
# Bitmap patches that fill port 0's release store, two dense record patches behind them in the
# coder, and link 1 on port 1. The bitmap patches do not pair, because reconstruction can't yet
# decode sixteen PAIR patches of one link at the lane rate.
CAPPED = (patch_list([25] * 14, ports=1, bitmap=range(14), pair="off")
          + [{"link": 0, "patch": patch, "distance": 25, "port": 0, "slot": patch, "density": 0.05}
             for patch in (14, 15)]
          + [{"link": 1, "patch": patch, "distance": 9, "port": 1, "slot": patch, "density": 0.05}
             for patch in (0, 1)])


def load_cases():
    return [
        case("pair_auto_010_2l", 301, 200, "Pair coding AUTO at 1% with half the events from measurement "
             "errors, two lanes, record ports, every distance", patch_list(MIXED), density=0.01, lanes=2,
             ports=2, checks={"pair_min": 200}),
        case("pair_auto_020_1l", 302, 200, "Pair coding AUTO at 2%, one lane, record and bitmap ports",
             patch_list([13, 15, 17, 19, 21, 23, 25, 25, 25, 25, 25, 25], bitmap=(1, 4, 7, 10)),
             density=0.02, lanes=1, ports=2, checks={"pair_min": 200, "pair_bitmap_min": 50}),
        case("pair_auto_040_2l", 303, 100, "Pair coding AUTO at 4%, two lanes, 16 patches at d = 25 on "
             "record and bitmap ports", patch_list([25] * 16, ports=4, bitmap=(2, 5, 8, 11, 14)),
             density=0.04, lanes=2, ports=4, checks={"pair_min": 200, "pair_bitmap_min": 20}),
        case("pair_d25_back_to_back", 304, 100, "Sixteen paired patches at d = 25 back to back through the "
             "coder, every event from measurement errors", patch_list([25] * 16, ports=2), density=0.03,
             lanes=2, ports=2, measurement_share=1.0,
             checks={"pair_min": 800, "pair_adjacent_min": 400, "strict_timing": True}),
        case("pair_1lane_limit", 305, 150, "Pair coding AUTO on one lane at its 2% density limit, 16 patches "
             "at d = 25", patch_list([25] * 16, ports=2), density=0.02, lanes=1, ports=2, latency=1080,
             checks={"pair_min": 400, "strict_timing": True, "all_delivered": True}),
        case("pair_none_small_d", 306, 200, "PAIR rounds with no new events at d = 3 to 11 (inner coding "
             "NONE) under pair mode ALWAYS, every event from measurement errors",
             patch_list([3, 5, 7, 9, 11, 3, 5, 7, 9, 11], bitmap=(5, 6, 7, 8, 9)), density=0.05, lanes=2,
             ports=2, pair="always", measurement_share=1.0,
             checks={"pair_none_min": 100, "pair_none_distances": [3, 5, 7, 9, 11]}),
        case("pair_voq_cap_stall", 307, 200, "PAIR rounds with many repeats on a port whose VOQ sits at its "
             "cap of 48 cells behind a stalled decoder, while the other port keeps its cycles. Fourteen bitmap "
             "patches at d = 25 with pair coding off put 154 cells a round on port 0, so its 512-cell release "
             "store fills while the decoder stalls (three times, each for just under four periods) and the VOQ "
             "behind it reaches the cap. Two record patches at d = 25 and 5%, coded after the bitmap patches, "
             "send PAIR rounds whose events outnumber what a SPARSE payload of their length holds", CAPPED,
             density=0.01, links=2, lanes=2, ports=2, pair="always", measurement_share=1.0, voq_cap=48,
             key_interval=15,
             events=[{"type": "stall", "round": round_index, "port": 0, "offset": 100, "length": 1400}
                     for round_index in (80, 120, 160)],
             checks={"voq_full_ports": [0], "pair_min": 300,
                     "voq_cap_pair": {"port": 0, "refused": 1, "delivered": 20}}),
    ]


def reference_cases():
    long_channel = {"fwd_delay": 200, "ret_delay": 200}
    four = patch_list([25, 25, 25, 25], ports=2)
    return [
        case("pair_retx_older_slot", 311, 60, "A corrupted PAIR round r whose retransmission lands after the "
             "originals of rounds r + 1 and r + 2 at L = 3P, decoded from the older reference slot. The return "
             "delay is aimed so that the NAK reaches the transmitter just after round r + 2's original starts, "
             "KEY_INTERVAL 1 makes round r + 1 a key round and NAK_WAIT is set below the round trip so that "
             "the rounds pair", four, density=0.02, lanes=2, ports=2,
             pair="always", measurement_share=1.0, key_interval=1, nak_wait=200, latency=1080,
             write_cycles=2400,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 0, "byte": 8, "mask": 4,
                      "find_pair": 0}],
             aim_nak={"link": 0, "patch": 0, "round": 22, "gap": 2, "lead": -8},
             checks={"replay_after_next": [0, 0, 2], "reference_releases": [0, 0]}),
        case("pair_nak_after_next", 312, 60, "A NAK that reaches the transmitter after round r + 1 was coded "
             "as PAIR: round r + 1 is released as REFERENCE and round r + 2 is a key round", four,
             density=0.02, lanes=2, ports=2, pair="always", measurement_share=1.0, nak_wait=200,
             latency=1080, channel=long_channel,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 2, "byte": 7, "mask": 2,
                      "find_pair": 1}],
             checks={"reference_releases": [1, 1],
                     "loss_chain": {"link": 0, "patch": 2, "hit": ["DATA"], "references": [1, 1],
                                    "messages": [[0, "nak", "arrived"]], "nak_after_next": True}}),
        case("pair_retx_then_pair", 313, 60, "A retransmission of round r - 1 immediately followed on the "
             "lanes by the PAIR original of round r of the same patch, the return delay aimed so that the "
             "NAK arrives after round r's coding decision. The probe runs have a return delay of 400 cycles, "
             "so that no retransmission moves the lanes ahead of round r's original before the aim is taken. "
             "A retransmission waits for the segment on the lane and at most one more that was taken before "
             "its NAK, so a lead of 16 cycles puts it between the originals of patches 14 and 15",
             patch_list([25] * 16, ports=2), density=0.015, lanes=1, ports=2, measurement_share=1.0,
             nak_wait=100, write_cycles=1200, channel={"ret_delay": 400},
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 15, "byte": 6, "mask": 8,
                      "find_pair": 1}],
             aim_nak={"link": 0, "patch": 15, "round": 21, "lead": 16},
             checks={"back_to_back": [0, 15, 21], "reference_releases": [0, 0]}),
        case("pair_retx_then_pair_2l", 313, 60, "As pair_retx_then_pair on two lanes, where a retransmission "
             "starts about ten cycles after its NAK arrives, so a lead of 12 cycles puts it between the "
             "originals of patches 14 and 15", patch_list([25] * 16, ports=2), density=0.015, lanes=2, ports=2,
             measurement_share=1.0, nak_wait=100, write_cycles=1200, channel={"ret_delay": 400},
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 15, "byte": 6, "mask": 8,
                      "find_pair": 1}],
             aim_nak={"link": 0, "patch": 15, "round": 21, "lead": 12},
             checks={"back_to_back": [0, 15, 21], "reference_releases": [0, 0]}),
        case("pair_nak_lost", 314, 60, "A NAK lost on the return lane: the hit round is CORRUPTED, the next "
             "round is released as REFERENCE, its NAK_REPORT makes the round after a key round", four,
             density=0.02, lanes=2, ports=2, pair="always", measurement_share=1.0,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 1, "byte": 9, "mask": 16,
                      "find_pair": 1},
                     {"type": "message_flip", "round": 20, "link": 0, "patch": 1, "message": "nak"}],
             checks={"reference_releases": [1, 1], "messages": {"nak_report": [1, 2]},
                     "loss_chain": {"link": 0, "patch": 1, "hit": ["CORRUPTED"], "references": [1, 1],
                                    "messages": [[0, "nak", "lost"], [1, "nak_report", "arrived"]]}}),
        case("pair_report_lost", 315, 60, "A lost NAK and a lost NAK_REPORT: REFERENCE erasures follow until "
             "a report arrives, within KEY_INTERVAL rounds", four, density=0.02, lanes=2, ports=2,
             pair="always", measurement_share=1.0, key_interval=4,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 1, "byte": 9, "mask": 16,
                      "find_pair": [1, 2]},
                     {"type": "message_flip", "round": 20, "link": 0, "patch": 1, "message": "nak"},
                     {"type": "message_flip", "round": 20, "after": 1, "link": 0, "patch": 1,
                      "message": "nak_report"}],
             checks={"reference_releases": [2, 4],
                     "loss_chain": {"link": 0, "patch": 1, "hit": ["CORRUPTED"], "references": [2, 2],
                                    "messages": [[0, "nak", "lost"], [1, "nak_report", "lost"],
                                                 [2, "nak_report", "arrived"]]}}),
        case("pair_report_lost_interval", 320, 60, "A lost NAK and a lost NAK_REPORT with KEY_INTERVAL 2, the hit "
             "round the first of a PAIR run: no message reaches the transmitter, so the KEY_INTERVAL key round "
             "two rounds after the hit ends the REFERENCE erasures", four, density=0.02, lanes=2, ports=2,
             pair="always", measurement_share=1.0, key_interval=2,
             events=[{"type": "segment_flip", "round": 20, "link": 0, "patch": 1, "byte": 9, "mask": 16,
                      "find_pair": [0, 1]},
                     {"type": "message_flip", "round": 20, "link": 0, "patch": 1, "message": "nak"},
                     {"type": "message_flip", "round": 20, "after": 1, "link": 0, "patch": 1,
                      "message": "nak_report"}],
             checks={"reference_releases": [1, 1],
                     "loss_chain": {"link": 0, "patch": 1, "hit": ["CORRUPTED"], "references": [1, 1],
                                    "messages": [[0, "nak", "lost"], [1, "nak_report", "lost"]]}}),
        case("pair_crc_late", 316, 60, "A CRC failure too late to retry (the retry budget covers no retry): "
             "a NAK_REPORT and no NAK, and the next round a key round", four, density=0.02, lanes=2, ports=2,
             measurement_share=1.0, retry_budget=60000,
             events=[{"type": "segment_flip", "round": 30, "link": 0, "patch": 2, "byte": 10, "mask": 1}],
             checks={"messages": {"nak": [0, 0], "nak_report": [1, 1]}, "reference_releases": [0, 0],
                     "loss_chain": {"link": 0, "patch": 2, "hit": ["CORRUPTED"], "references": [0, 0],
                                    "messages": [[0, "nak", "none"], [0, "nak_report", "arrived"]]}}),
        case("pair_drop", 317, 200, "DROP notices behind dense bursts on one lane with pair coding on. "
             "SEND_DEADLINE is set above the period, so round r of a patch is coded while round r - 1 still "
             "waits in the store and is dropped after: round r must be a key round and, when it arrives, "
             "is delivered", patch_list([25] * 16, ports=2), density=0.02, lanes=1, ports=2, send_deadline=600,
             bursts={"probability": 0.05, "rounds": [2, 6], "density": 0.06},
             checks={"drops_min": 1, "pair_min": 50, "drop_after_decision": 5}),
        case("pair_long_delay", 318, 300, "Use case 4 at 1% with a channel delay of 200 cycles, L = RTT + "
             "384, NAK_WAIT = 2D + 128 and RETRY_HORIZON = SEND_DEADLINE - 2D - 24 with pair coding on, where "
             "pairing stops because the NAK round trip is longer than the round; recovery must still reach 99%", None, density=0.01, links=2,
             ports=8, lanes=2, latency=784, retry_budget=300, retry_horizon=retry_horizon(784, 200),
             nak_wait=nak_wait(200),
             layout={"ports": "spread", "distances": 25},
             channel={"fwd_delay": 200, "ret_delay": 200, "word_error_rate": 0.0001},
             checks={"recovery_target": 0.99}),
        case("pair_long_delay_h32", 319, 300, "As pair_long_delay on another seed, with RETRY_HORIZON written "
             "out as 32 cycles: at D = 200 and the default SEND_DEADLINE of L - D - 128 a NAK retry starts in "
             "time only for segments that end by about 32 cycles after the strobe, so every later one needs its "
             "proactive copy", None, density=0.01,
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
    uc4 = json.loads((CASES / "uc4_short_1pct.json").read_text())
    uc4_keys = {k: v for k, v in uc4.items() if k not in ("name", "seed", "rounds", "description")}
    return [
        case("pair_round_write", 321, 120, "A ROUND write that moves the round counter by 16 while paired "
             "rounds run: every reference slot is cleared, so the next PAIR round of each patch is REFERENCE",
             six, density=0.02, lanes=2, ports=2, measurement_share=1.0, pair="always",
             events=[{"type": "round_write", "round": 60, "shift": 16}],
             checks={"reference_releases": [6, 6]}),
        case("pair_rx_disable", 322, 200, "A patch disabled at the receiver alone and enabled again: its "
             "segments still write the reference, so its first round after the enable, which is PAIR, is "
             "delivered. The enable is placed so that this round is not a KEY_INTERVAL key round",
             six, density=0.02, lanes=2,
             ports=2, measurement_share=1.0, pair="always",
             events=[{"type": "config", "round": 40, "patches": [{"link": 0, "patch": 3, "rx_enable": False}]},
                     {"type": "config", "round": 92, "patches": [{"link": 0, "patch": 3, "rx_enable": True}]}],
             checks={"reference_releases": [0, 0], "rx_enable_pair": [0, 3]}),
        case("pair_config_change", 323, 500, "Distance change, history reset, remap, and a patch disabled and "
             "enabled again at round boundaries with pair mode ALWAYS and every event from measurement errors, "
             "so that the untouched patches pair across each switch round. No round may be released LATE or "
             "DROPPED, because use case 5 lets no patch receive a round late", config["patches"],
             density=config["density"], lanes=config["lanes"], ports=config["ports"], events=config_events,
             pair="always", measurement_share=1.0,
             checks={"strict_timing": True,
                     "pair_windows": [[event["round"], event["round"] + 20, 40] for event in config_events]}),
        case("pair_tx_reset", 324, 400, "Transmitter reset alone in mid-traffic with pair coding on",
             tx_reset["patches"], density=tx_reset["density"], lanes=tx_reset["lanes"],
             events=tx_reset["events"], checks={"pair_windows": [[290, 299, 10], [326, 345, 10]]}),
        case("pair_rx_reset", 325, 400, "Receiver reset alone in mid-traffic with pair coding on",
             rx_reset["patches"], density=rx_reset["density"], lanes=rx_reset["lanes"],
             events=rx_reset["events"], checks={"pair_windows": [[285, 296, 10], [307, 330, 10]]}),
        case("pair_wrap_d3", 326, 400, "Round counter and tags wrap from 0xFFFF to 0 with pair coding on, "
             "d = 3 under pair mode ALWAYS, whose round 0 is paired against round 0xFFFF", wrap_patches,
             density=0.04, lanes=wrap["lanes"], first_round=wrap["first_round"],
             checks={"pair_min": 300, "pair_windows": [[236, 236, 1, 0], [0, 399, 300, 0]]}),
        case("pair_failover_040", 327, failover["rounds"], "Lane 1 lost and returned at 4% on two lanes with "
             "pair coding on", failover["patches"], density=failover["density"], lanes=2,
             ports=failover["ports"], latency=failover["latency"], events=failover["events"],
             checks={"pair_min": 100, "messages": {"lane": [1, 1000]}, "pair_windows": [[2, 7, 10], [20, 39, 10]]}),
        case("pair_uc1", 328, 2000, "Use case 1 with pair coding AUTO and half the events from measurement "
             "errors", None, nak_wait=nak_wait(60), **uc1_keys),
        case("pair_uc4_1pct", 330, 1000, "Use case 4 at 1% with pair coding AUTO and half the events from "
             "measurement errors: the channel, L = RTT + 384 and word errors of uc4_short_1pct, and recovery "
             "must still reach 99%", None, nak_wait=nak_wait(100),
             **dict(uc4_keys, checks=dict(uc4["checks"], pair_min=5000))),
    ]


# Loss cases that run ALWAYS so that their rounds surely pair, run again under AUTO
AUTO_TWINS = ("pair_retx_older_slot", "pair_nak_after_next", "pair_nak_lost", "pair_report_lost")


def auto_twins(scenarios):
    twins = []
    for scenario in scenarios:
        if scenario["name"] not in AUTO_TWINS:
            continue
        twin = copy.deepcopy(scenario)
        twin["name"] += "_auto"
        twin["pair"] = "auto"
        twin["description"] = (f"As {scenario['name']} with pair mode AUTO, where the coder sends each PAIR round "
                               f"only when it is the shortest coding. {NOTE}")
        twins.append(twin)
    return twins


def main():
    scenarios = load_cases() + reference_cases() + mode_cases()
    scenarios += auto_twins(scenarios)
    for scenario in scenarios:
        path = CASES / f"{scenario['name']}.json"
        path.write_text(json.dumps(scenario, indent=1) + "\n")
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
