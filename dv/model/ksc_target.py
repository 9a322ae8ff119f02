"""Targeted channel events: placed on one byte of one segment, found in a probe run of the case."""

import copy
import json

import ksc_check
import ksc_format as kf
import ksc_scenario as ks

CRC7_MASK = 0x89
COPY_KINDS = ("original", "copy")
TARGETED = ("segment_flip", "segment_lane_loss")
MESSAGES = {"nak": kf.MSG_NAK, "nak_report": kf.MSG_NAK_REPORT}
# Return-lane byte flipped by a message_flip: the sequence byte, so that the check fails
MESSAGE_BYTE = 1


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


def find_pair_round(checker, scenario, event):
    """The first round at or after the event's round whose round + find_pair original went out as
    PAIR in the probe run."""
    offsets = event["find_pair"] if isinstance(event["find_pair"], list) else [event["find_pair"]]
    for index in range(event["round"], scenario["rounds"] - max(offsets)):
        segs = [checker.expected.get((event["link"], event["patch"], ks.tag_of(scenario, index + offset)))
                for offset in offsets]
        if all(seg is not None and seg.sent_pair for seg in segs):
            return index
    raise ks.ScenarioError(f"target: no round of link {event['link']} patch {event['patch']} from round "
                           f"{event['round']} on with PAIR at offsets {offsets} in the probe run")


def resolve_messages(checker, scenario, derived, notes):
    """Places message_flip events whose message the probe run sent; returns how many it placed."""
    placed = 0
    events = []
    for event in derived["events"]:
        if event.get("type") != "message_flip":
            events.append(event)
            continue
        link = event["link"]
        index = event["round"] + event.get("after", 0)
        seg = checker.expected.get((link, event["patch"], ks.tag_of(scenario, index)))
        kind = MESSAGES[event.get("message", "nak")]
        start = min((c.start for c in seg.copies if c.header is not None), default=None) if seg else None
        found = None
        if start is not None:
            found = next((cycle for cycle, msg in checker.messages.get(link, [])
                          if msg[0] == kind and msg[1] == seg.seq and cycle > start), None)
        if found is None:
            events.append(event)
            continue
        cycle = found + event.get("byte", MESSAGE_BYTE)
        round_index = (cycle - checker.first_strobe) // checker.period
        offset = cycle - checker.first_strobe - round_index * checker.period
        notes.append(f"message_flip: {event.get('message', 'nak')} of sequence {seg.seq} (link {link} patch "
                     f"{event['patch']} round {index}) hit at cycle {cycle} on the return lane")
        events.append({"type": "flip", "round": round_index, "offset": offset, "link": link, "dir": "ret",
                       "lane": 0, "mask": 1})
        placed += 1
    derived["events"] = events
    return placed


def resolve_aim_nak(checker, scenario, derived, notes):
    """Sets the return delay of one link so that the NAK of round r - gap (r - 1 unless given) of a
    patch reaches the transmitter lead cycles before the original of round r starts on the lanes.
    A negative lead puts the NAK after that start."""
    aim = derived.pop("aim_nak")
    if scenario["write_cycles"] is None:
        raise ks.ScenarioError("aim_nak needs write_cycles, so that the set-up does not move with the delay")
    link, patch, index = aim["link"], aim["patch"], aim["round"]
    gap = aim.get("gap", 1)
    before = checker.expected.get((link, patch, ks.tag_of(scenario, index - gap)))
    seg = checker.expected.get((link, patch, ks.tag_of(scenario, index)))
    if before is None or seg is None:
        raise ks.ScenarioError("aim_nak: a round of the patch was never built")
    nak = next((cycle for cycle, msg in checker.messages.get(link, []) if msg[0] == kf.MSG_NAK
                and msg[1] == before.seq and cycle > before.copies[0].start), None)
    original = next((c for c in seg.copies if c.header is not None and not c.header.replay), None)
    if nak is None or original is None:
        raise ks.ScenarioError(f"aim_nak: the probe run sent no NAK of round r - {gap} or no original of round r")
    arrival = nak + 2 + checker.ret_delay[link]
    delay = checker.ret_delay[link] + original.start - aim.get("lead", 4) - arrival
    if not 1 <= delay <= 4000:
        raise ks.ScenarioError(f"aim_nak: return delay {delay} is out of range")
    channels = [c for c in derived.get("channels", []) if c.get("link") != link]
    own = next((c for c in derived.get("channels", []) if c.get("link") == link), {"link": link})
    own = dict(own, ret_delay=delay)
    derived["channels"] = channels + [own]
    lead = aim.get("lead", 4)
    side = f"{lead} cycles before" if lead >= 0 else f"{-lead} cycles after"
    notes.append(f"aim_nak: link {link} return delay {delay}, so the NAK of sequence {before.seq} arrives "
                 f"{side} round {index}'s original starts at {original.start}")


def resolve(case_path, outdir):
    """Turns one stage of targets into plain events; returns the derived scenario and whether it is final."""
    with open(case_path) as handle:
        raw = json.load(handle)
    derived = copy.deepcopy(raw)
    flips, aim = targets_of(raw)
    messages = [e for e in raw.get("events") or [] if e.get("type") == "message_flip"]
    later = bool(messages) or aim is not None or raw.get("aim_nak") is not None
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
            if "find_pair" in event:
                found = find_pair_round(checker, scenario, event)
                shift = found - event["round"]
                notes.append(f"{event['type']}: round {event['round']} moved to {found}, the first whose round "
                             f"+ {event['find_pair']} went out as PAIR")
                for other in derived["events"]:
                    if other.get("type") == "message_flip" and (other["link"], other["patch"]) == \
                            (event["link"], event["patch"]):
                        other["round"] += shift
                if derived.get("aim_nak") and (derived["aim_nak"]["link"], derived["aim_nak"]["patch"]) == \
                        (event["link"], event["patch"]):
                    derived["aim_nak"]["round"] += shift
                checks = derived.get("checks", {})
                if checks.get("back_to_back") and tuple(checks["back_to_back"][:2]) == (event["link"], event["patch"]):
                    checks["back_to_back"][2] += shift
                event = dict(event, round=found)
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
        return derived, not later, notes

    if messages:
        if not resolve_messages(checker, scenario, derived, notes):
            raise ks.ScenarioError("message_flip: none of the messages was sent in the probe run")
        remaining = any(e.get("type") == "message_flip" for e in derived["events"])
        return derived, not remaining and aim is None and derived.get("aim_nak") is None, notes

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
        return derived, derived.get("aim_nak") is None, notes
    if derived.get("aim_nak"):
        resolve_aim_nak(checker, scenario, derived, notes)
    return derived, True, notes
