"""Targeted channel events: placed on one byte of one segment, found in a probe run of the case."""

import copy
import json

import ksc_check
import ksc_format as kf
import ksc_scenario as ks

CRC7_MASK = 0x89
COPY_KINDS = ("original", "copy")
TARGETED = ("segment_flip", "segment_lane_loss")


def targets_of(raw):
    events = raw.get("events") or []
    return [e for e in events if e.get("type") in TARGETED], raw.get("aim")


def probe_checker(scenario, outdir):
    checker = ksc_check.Checker(scenario, outdir)
    checker.keep_positions = True
    checker.load()
    checker.check_strobes()
    checker.run_tx()
    checker.check_lanes()
    return checker


def find_copy(checker, scenario, link, round_index, patch, which):
    tag = ks.tag_of(scenario, round_index)
    seg = checker.expected.get((link, patch, tag))
    if seg is None:
        raise ks.ScenarioError(f"target: link {link} patch {patch} round {round_index} was never built")
    copies = [c for c in seg.copies if c.header is not None and not c.truncated]
    if which == "original":
        chosen = [c for c in copies if not c.header.replay]
    else:
        chosen = [c for c in copies if c.header.replay]
    if not chosen:
        raise ks.ScenarioError(f"target: no {which} of link {link} patch {patch} round {round_index} "
                               f"was sent in the probe run")
    return seg, chosen[0]


def resolve(case_path, outdir):
    """Turns one stage of targets into plain events; returns the derived scenario and whether it is final."""
    with open(case_path) as handle:
        raw = json.load(handle)
    derived = copy.deepcopy(raw)
    flips, aim = targets_of(raw)
    scenario = ks.normalize(raw)
    checker = probe_checker(scenario, outdir)
    first_strobe = checker.first_strobe
    period = checker.period
    notes = []

    if flips:
        events = []
        for event in derived["events"]:
            if event.get("type") not in TARGETED:
                events.append(event)
                continue
            which = event.get("copy", "original")
            if which not in COPY_KINDS:
                raise ks.ScenarioError(f"segment_flip: copy {which!r}")
            seg, target = find_copy(checker, scenario, event["link"], event["round"], event["patch"], which)
            byte = event["byte"]
            cycles, lanes = target.positions
            if not 0 <= byte < len(cycles):
                raise ks.ScenarioError(f"segment_flip: byte {byte} outside a segment of {len(cycles)} bytes")
            cycle = int(cycles[byte])
            index = (cycle - first_strobe) // period
            offset = cycle - first_strobe - index * period
            if event["type"] == "segment_lane_loss":
                lane = event["lane"]
                notes.append(f"segment_lane_loss: link {event['link']} patch {event['patch']} round "
                             f"{event['round']} {which} sequence {seg.seq}, lane {lane} lost from cycle {cycle} "
                             f"(byte {byte} of {len(cycles)}) for {event['length']} cycles")
                events.append({"type": "lane_loss", "round": index, "offset": offset, "link": event["link"],
                               "dir": "fwd", "lane": lane, "length": event["length"],
                               "mode": event.get("mode", "invalid")})
                continue
            mask = CRC7_MASK if event.get("mask") == "crc7" else int(event.get("mask", 1))
            lane = int(lanes[byte])
            raw_bytes = list(target.raw)
            raw_bytes[byte] ^= mask
            header, check_ok, _valid = kf.unpack_header(raw_bytes[:5])
            notes.append(f"segment_flip: link {event['link']} patch {event['patch']} round {event['round']} "
                         f"{which} sequence {seg.seq}, byte {byte} mask {mask:02x} at cycle {cycle} lane {lane}; "
                         f"the header then reads sequence {header.seq} with its check "
                         f"{'passing' if check_ok else 'failing'}")
            events.append({"type": "flip", "round": index, "offset": offset,
                           "link": event["link"], "dir": "fwd", "lane": lane, "mask": mask})
        derived["events"] = events
        return derived, aim is None, notes

    if aim:
        seg, target = find_copy(checker, scenario, aim["link"], aim["round"], aim["patch"], "copy")
        if not target.clean:
            raise ks.ScenarioError("aim: the retransmission was not clean in the probe run")
        strobe = first_strobe + aim["round"] * period
        aim = dict(aim)
        if aim["margin"] == "window":
            aim["margin"] = checker.window(aim["link"], seg, False)
        # cut-off = strobe + L - C = arrival + margin
        latency = target.rx_end + aim["margin"] + kf.CUTOFF - strobe
        if not 64 <= latency <= 3 * scenario["period"]:
            raise ks.ScenarioError(f"aim: latency {latency} is outside 64 to 3P")
        derived["latency"] = latency
        derived.pop("aim")
        derived.setdefault("checks", {})["aimed"] = dict(aim, arrival=target.rx_end)
        notes.append(f"aim: retransmission of link {aim['link']} patch {aim['patch']} round {aim['round']} "
                     f"arrives by cycle {target.rx_end}; L = {latency} puts the cut-off {aim['margin']} "
                     f"cycles after it")
        return derived, True, notes
    return derived, True, notes
