"""Pair coding in the checker: PAIR segments on the lanes, the transmitter's key rules and the
receiver's reference store."""

import bisect
from collections import defaultdict

import ksc_format as kf
import ksc_scenario as ks
from ksc_index import Cycles, Intervals, Reach

# Cycles from a return-lane message's last byte at the transmitter's pins, or from a DROP notice's
# first byte, until the key-needed flag is surely set. The model does not see the transmitter's
# pipeline, so a cause inside this span may or may not act on a decision.
PROCESS_SLACK = 16
# A NAK entry keeps its patch until 64 newer numbers have been assigned
ENTRY_LIVE = 64
# Receive side: cycles of doubt around the strobe that takes a written ROUND, which invalidates every
# reference slot, and around the reference write and read inside reconstruction
INVALIDATE_SLACK = 8
# More NAKs than this arriving within NAK_QUEUE_SPAN cycles may have found the queue full
NAK_QUEUE_BURST = 6
NAK_QUEUE_SPAN = 256
WRITE_SPAN = 20000
YES, NO, MAYBE = "yes", "no", "maybe"


# Lanes
def match_pair(checker, link, seg, copy):
    """A PAIR original: only where the ingest-level rules let the round pair, equal to the model's
    PAIR payload, and decoded with the model's D(r - 1) to the model's events."""
    h = copy.header
    seg.sent_pair = True
    checker.stats["pair_sent"] += 1
    if seg.pair_payload is None:
        if seg.pair_mode == kf.PAIR_OFF:
            why = "pair mode OFF"
        elif seg.reset:
            why = "reset bit"
        elif seg.base is None:
            why = "round r - 1 was not built as DATA with tag r - 1 at the same distance"
        else:
            why = (f"PAIR {kf.pair_size(seg.code, seg.base.defects, seg.defects)} bytes against "
                   f"{len(seg.payload)} independent and {kf.raw_bytes(seg.code)} RAW, pair mode {seg.pair_mode}")
        checker.error(f"link {link}: PAIR segment at cycle {copy.start} for patch {seg.patch} tag {seg.tag}, "
                      f"where the round may not pair ({why})")
        return
    want = seg.pair_header()
    if h.key() != want.key():
        checker.error(f"link {link}: PAIR segment at cycle {copy.start} is {h}, the model expects {want}")
    decoded = kf.decode_pair(seg.code, seg.base.defects, copy.payload)
    if decoded is None or decoded != list(seg.defects):
        checker.error(f"link {link}: PAIR segment at cycle {copy.start} (patch {seg.patch} tag {seg.tag}) "
                      f"decodes against the model's D(r - 1) to {decoded}, the model's events are "
                      f"{list(seg.defects)}")
    elif copy.payload != seg.pair_payload:
        checker.error(f"link {link}: PAIR payload at cycle {copy.start} is {bytes(copy.payload).hex()}, the "
                      f"model codes {bytes(seg.pair_payload).hex()} (same events, another inner coding or padding)")
    if copy.payload and kf.stream_bits(copy.payload[:1])[:3] == [0, 0, 0]:
        checker.stats["pair_none"] += 1
        checker.stats[f"pair_none_d{kf.code_distance(seg.code)}"] += 1


# Return lane as the transmitter sees it
def message_arrivals(checker, link, messages):
    """(arrival cycle at the transmitter, type, sequence or mask, intact) of every return-lane
    message of the link. A message is intact when no flip or loss touched its bytes."""
    out = []
    flips = Cycles(c for c, _m in checker.flips.get((link, 1, 0), []))
    # A loss ending at b leaves byte b untouched, so the span is closed at b - 1
    losses = Intervals((a, b - 1) for a, b, _m in checker.losses.get((link, 1, 0), []))
    for cycle, msg in messages:
        size = len(msg)
        end = cycle + size - 1
        intact = not flips.hit(cycle, end) and not losses.hit(cycle, end)
        arrival = end + checker.ret_delay[link]
        out.append((arrival, msg[0], msg[1], intact))
    return out


class Registers:
    """Lowest and highest value of a transmit register that may be in force between two cycles.
    The model knows only when a write's acknowledgement poll ended, so a write may have taken
    effect up to WRITE_SPAN cycles before."""

    def __init__(self, writes):
        self.writes = sorted(writes)
        self.by_register = {}

    def span(self, addr, default, epoch_start, start, end):
        key = (addr, epoch_start)
        if key not in self.by_register:
            chosen = [(cycle, data) for cycle, waddr, data in self.writes if waddr == addr and cycle >= epoch_start]
            self.by_register[key] = ([cycle for cycle, _d in chosen], [data for _c, data in chosen])
        cycles, datas = self.by_register[key]
        applied = bisect.bisect_right(cycles, start)
        value = datas[applied - 1] if applied else default
        later = bisect.bisect_right(cycles, end + WRITE_SPAN, lo=applied)
        values = datas[applied:later] + [value]
        return min(values), max(values)


class KeyRules:
    """The transmitter's key-needed flag and pair-ready state of every patch of one link, from
    what the lanes and the return lane show."""

    def __init__(self, checker, link):
        self.checker = checker
        self.link = link
        sc = checker.sc
        self.relock = (sc["lane_cfg"]["good"] + 3) * kf.BLOCK_WORDS + 64
        self.unlock = (sc["lane_cfg"]["bad"] + 1) * kf.BLOCK_WORDS

    def causes(self, epoch, segments, arrivals):
        """Causes of the key-needed flag inside one transmitter epoch: (early, late, patch or None
        for every patch, certain, what). early is the first cycle it can act, late the cycle by
        which it surely has."""
        checker = self.checker
        link = self.link
        out = [(epoch.start, epoch.start, None, True, "reset")]
        end = epoch.end if epoch.end is not None else checker.size
        # Segments are built in cycle order, so each number's owners and the newer numbers are found by bisection
        built = [seg for seg in segments if seg.build_cycle is not None]
        built_cycles = [seg.build_cycle for seg in built]
        by_seq = defaultdict(list)
        for position, seg in enumerate(built):
            by_seq[seg.seq].append((seg.build_cycle, position, seg))
        owner_cycles = {seq: [item[0] for item in items] for seq, items in by_seq.items()}
        for seg in segments:
            if seg.dropped:
                drop = next((c for c in seg.copies if c.header is not None and c.header.kind == kf.KIND_DROP), None)
                if drop is not None:
                    out.append((drop.start - PROCESS_SLACK, drop.start + PROCESS_SLACK, seg.patch, True, "DROP"))
        naks = []
        for arrival, kind, value, intact in arrivals:
            if not epoch.start <= arrival < end or not intact:
                continue
            if kind in (kf.MSG_NAK, kf.MSG_NAK_REPORT):
                naks.append(arrival)
                owners = bisect.bisect_right(owner_cycles.get(value, []), arrival)
                if not owners:
                    continue
                _cycle, position, seg = by_seq[value][owners - 1]
                # A NAK of a number that has left the 64-number window sets nothing
                newer = bisect.bisect_right(built_cycles, arrival) - position - 1
                if newer >= ENTRY_LIVE:
                    continue
                name = "NAK" if kind == kf.MSG_NAK else "NAK_REPORT"
                certain = newer < ENTRY_LIVE - 1
                out.append((arrival, arrival + PROCESS_SLACK, seg.patch, certain, name))
            elif kind == kf.MSG_LANE:
                out.append((arrival, arrival + PROCESS_SLACK, None, True, "LANE"))
        naks.sort()
        for index, arrival in enumerate(naks):
            last = bisect.bisect_right(naks, arrival + NAK_QUEUE_SPAN)
            if last - index > NAK_QUEUE_BURST:
                out.append((arrival, naks[last - 1] + PROCESS_SLACK, None, False, "NAK queue"))
        # Return lane not locked
        delay = checker.ret_delay[link]
        spans = [(a + delay, b + delay, b - a) for a, b, _m in checker.losses.get((link, 1, 0), [])]
        spans += [(a + delay, b + delay, 0) for a, b in checker.rx_resets]
        for start, stop, length in spans:
            out.append((start, stop + self.relock, None, False, "return lane"))
            if length > self.unlock + kf.BLOCK_WORDS:
                out.append((start + self.unlock + kf.BLOCK_WORDS, stop, None, True, "return lane lost"))
        out.append((epoch.start, epoch.start + self.relock, None, False, "return lane after reset"))
        return out

    def check(self, writes):
        checker = self.checker
        link = self.link
        arrivals = message_arrivals(checker, link, checker.messages.get(link, []))
        strict = checker.sc["checks"]["pair_when_certain"]
        registers = Registers(writes)
        for epoch in checker.epochs[link]:
            segments = epoch.segments
            causes = self.causes(epoch, segments, arrivals)
            certain = defaultdict(list)
            acting = defaultdict(list)
            for early, late, patch, sure, _what in causes:
                if sure:
                    certain[patch].append((late, early))
                acting[patch].append((early, late))
            certain = {patch: Reach(pairs) for patch, pairs in certain.items()}
            acting = {patch: Reach(pairs) for patch, pairs in acting.items()}
            history = defaultdict(PatchHistory)
            for seg in segments:
                original = next((c for c in seg.copies if c.header is not None and not c.truncated
                                 and not c.header.replay), None)
                if original is None:
                    continue
                patch = seg.patch
                low, high = seg.last_cycle, original.start
                sent_pair = bool(seg.sent_pair)
                past = history[patch]
                if seg.kind != kf.KIND_DATA or seg.dropped:
                    past.add(seg, low, high, sent_pair)
                    continue
                key_low, key_high = registers.span(ks.TX_KEY_INTERVAL, ks.KEY_INTERVAL_RESET, epoch.start, low, high)
                wait_low, wait_high = registers.span(ks.TX_NAK_WAIT, ks.NAK_WAIT_RESET, epoch.start, low, high)
                run_sure = past.run
                run_possible = past.run + past.dropped_before
                base_end = None
                if seg.base is not None and not seg.base.dropped:
                    base_original = next((c for c in seg.base.copies if c.header is not None
                                          and not c.truncated and not c.header.replay), None)
                    base_end = base_original.end if base_original is not None else None
                if sent_pair:
                    checker.stats["pair_checked"] += 1
                    # A segment that fails is searched again in list order, for the cause that its error names
                    early = largest(certain, patch, low)
                    if early is not None and (past.key_high is None or early > past.key_high):
                        for early, late, cause_patch, sure, what in causes:
                            if cause_patch not in (None, patch) or not sure or late > low:
                                continue
                            if past.key_high is None or past.key_high < early:
                                checker.error(f"link {link} patch {patch} tag {seg.tag}: PAIR although a {what} "
                                              f"set the key-needed flag by cycle {late} (decision at {low} to "
                                              f"{high}) and no key round of the patch was coded after it")
                                break
                    if run_sure >= key_high:
                        checker.error(f"link {link} patch {patch} tag {seg.tag}: PAIR after {run_sure} PAIR "
                                      f"rounds in a row, KEY_INTERVAL {key_high}")
                    if base_end is None:
                        checker.error(f"link {link} patch {patch} tag {seg.tag}: PAIR although round r - 1's "
                                      f"original never went out, so the patch can't be pair-ready")
                    elif base_end + wait_low - PROCESS_SLACK > high:
                        checker.error(f"link {link} patch {patch} tag {seg.tag}: PAIR although round r - 1's "
                                      f"original ended at {base_end} and NAK_WAIT is {wait_low}, so the patch "
                                      f"was not pair-ready when its segment started at {high}")
                elif seg.pair_payload is not None:
                    late = largest(acting, patch, high)
                    blocked = late is not None and (past.key_low is None or late >= past.key_low)
                    blocked = blocked or seg.base is None
                    ready = base_end is not None and base_end + wait_high + PROCESS_SLACK <= low
                    if not blocked and ready and run_possible < key_low:
                        checker.stats["pair_missed"] += 1
                        if strict:
                            checker.error(f"link {link} patch {patch} tag {seg.tag}: coded as a key round "
                                          f"although every rule let it pair (decision at {low} to {high}, "
                                          f"round r - 1 ended at {base_end}, NAK_WAIT {wait_high}, "
                                          f"{run_possible} PAIR rounds before it)")
                    else:
                        checker.stats["pair_allowed_key"] += 1
                past.add(seg, low, high, sent_pair)


class PatchHistory:
    """What the key rules need of the rounds of one patch sent so far: the PAIR run at the end,
    whether a dropped DATA round comes just before it, and the latest bounds of any key round."""

    def __init__(self):
        self.run = 0
        self.dropped_before = 0
        self.key_low = None
        self.key_high = None

    def add(self, seg, low, high, paired):
        data = seg.kind == kf.KIND_DATA and not seg.dropped
        if data and paired:
            self.run += 1
            return
        self.run = 0
        self.dropped_before = 1 if seg.dropped and seg.kind == kf.KIND_DATA else 0
        if data:
            self.key_low = low if self.key_low is None else max(self.key_low, low)
            self.key_high = high if self.key_high is None else max(self.key_high, high)


def largest(index, patch, bound):
    """Largest value among the causes of the patch and of every patch whose key is at most bound."""
    values = [reach.largest(bound) for reach in (index.get(None), index.get(patch)) if reach is not None]
    values = [value for value in values if value is not None]
    return max(values) if values else None


# Reference store
class References:
    """Whether the receiver holds D(r - 1) when a PAIR segment reaches reconstruction, as yes, no
    or maybe within the receive-timing bounds."""

    def __init__(self, checker):
        self.checker = checker
        self.memo = {}
        writes = [cycle for cycle, op, addr, _w, _r, err in checker.apb if op == "W" and not err
                  and addr == ks.REG_ROUND]
        strobes = checker.strobes
        self.clears = []
        for cycle in writes:
            following = next((s for s in strobes if s > cycle), cycle)
            self.clears.append((following, following))
        for start, end in checker.rx_resets:
            self.clears.append((start, end + 2))
        # A link that lost segments to a full segment buffer may have lost a reference among them
        self.buffer_loss = set()
        for _cycle, op, addr, _w, rdata, err in checker.apb:
            if op == "C" and not err and 0x800 <= addr < 0xC00 and (addr - 0x800) % 64 == 48 and rdata:
                self.buffer_loss.add((addr - 0x800) // 64)

    def first_clean(self, seg):
        times = [c.rx_end for c in seg.copies if c.clean]
        return min(times) if times else None

    def age_state(self, seg):
        name = self.checker.aged_classes.get((seg.link, seg.patch, seg.tag))
        if name in ("age 3", "age 3 or 4", "age 4 or more"):
            return NO
        if name == "age 2 or 3":
            return MAYBE
        return YES

    def writes(self, seg):
        """Does the segment's first clean copy write its events into the reference store?"""
        if seg.kind != kf.KIND_DATA or seg.dropped or self.first_clean(seg) is None:
            return NO
        state = self.age_state(seg)
        if seg.sent_pair:
            state = combine(state, self.holds(seg))
        arrival = self.first_clean(seg)
        if not self.checker.ctrl_at(arrival):
            state = combine(state, MAYBE)
        return state

    def holds(self, seg):
        """Does the receiver hold round r - 1 when the PAIR segment seg reaches reconstruction?"""
        key = id(seg)
        if key in self.memo:
            return self.memo[key]
        self.memo[key] = MAYBE
        state = self._holds(seg)
        self.memo[key] = state
        return state

    def _holds(self, seg):
        checker = self.checker
        base = seg.base
        arrival = self.first_clean(seg)
        if base is None or arrival is None:
            return NO
        written = self.first_clean(base)
        if written is None or base.dropped or written > arrival:
            return NO
        state = self.writes(base)
        if state == NO:
            return NO
        window = checker.window(seg.link, base, False)
        read_early = arrival + kf.RX_HEAD_CYCLES
        read_late = arrival + checker.window(seg.link, seg, False)
        write_late = written + window
        for first, last in self.clears:
            if written + window < first - INVALIDATE_SLACK and last + INVALIDATE_SLACK < read_early:
                return NO
            if first <= read_late + INVALIDATE_SLACK and last + INVALIDATE_SLACK >= written:
                state = combine(state, MAYBE)
        if checker.disturbed(seg.link, base.copies[0].start if base.copies else written, write_late):
            state = combine(state, MAYBE)
        if seg.link in self.buffer_loss:
            state = combine(state, MAYBE)
        return state


def combine(a, b):
    if NO in (a, b):
        return NO
    if MAYBE in (a, b):
        return MAYBE
    return YES


def adjust_records(checker, seg, allowed, reason):
    """A PAIR round whose reference is missing is released as REFERENCE in place of DATA."""
    if seg is None or not seg.sent_pair:
        return allowed, reason
    state = checker.references.holds(seg)
    checker.stats[f"pair_reference_{state}"] += 1
    if state == YES:
        return allowed, reason
    if kf.REC_DATA in allowed:
        if state == NO:
            allowed = (allowed - {kf.REC_DATA}) | {kf.REC_REFERENCE}
            reason += ", PAIR without its reference"
        else:
            allowed = allowed | {kf.REC_REFERENCE}
            reason += ", PAIR whose reference may be missing"
    return allowed, reason


def reservation(seg, bitmap):
    """Cells a DATA segment reserves: a PAIR segment in record mode by its own rule."""
    if bitmap or not seg.sent_pair or seg.pair_payload is None:
        return None
    inner = kf.stream_bits(seg.pair_payload[:1])
    inner = inner[0] | (inner[1] << 1) | (inner[2] << 2)
    return kf.pair_reservation(seg.code, len(seg.base.defects), inner, len(seg.pair_payload))


# Reports, counters and figures
def check_reports(checker):
    """Every PAIR segment surely released as REFERENCE asks for a NAK_REPORT of its number."""
    for link in range(checker.links):
        reports = [(cycle, msg[1]) for cycle, msg in checker.messages.get(link, []) if msg[0] == kf.MSG_NAK_REPORT]
        for seg in checker.pair_originals(link):
            if checker.references.holds(seg) != NO:
                continue
            arrival = checker.references.first_clean(seg)
            if arrival is None or checker.disturbed(link, arrival, arrival + 4 * checker.period):
                continue
            if not any(arrival < cycle <= arrival + 4 * checker.period and seq == seg.seq for cycle, seq in reports):
                checker.error(f"link {link}: no NAK_REPORT of sequence {seg.seq} after its PAIR segment (patch "
                              f"{seg.patch} tag {seg.tag}) reached the receiver without its reference at {arrival}")


def check_counters(checker, values):
    """PAIR and REFERENCE link counters against the model's range, on links without a receiver
    reset or a segment-buffer loss."""
    if not ks.uses_pair(checker.sc):
        return
    for link in range(checker.links):
        pair = values.get(ks.reg_link_counter(link, 14))
        reference = values.get(ks.reg_link_counter(link, 15))
        if pair is None or reference is None:
            checker.error(f"link {link}: PAIR or REFERENCE counter was not read")
            continue
        checker.stats["pair_counted"] += pair
        checker.stats["reference_counted"] += reference
        if values.get(ks.reg_link_counter(link, 12)):
            continue
        low = {"pair": 0, "reference": 0}
        high = {"pair": 0, "reference": 0}
        for seg in checker.pair_originals(link):
            if checker.references.first_clean(seg) is None:
                continue
            age = checker.references.age_state(seg)
            if age == NO:
                continue
            state = checker.references.holds(seg)
            disturbed = checker.disturbed(link, seg.copies[0].start, checker.references.first_clean(seg))
            sure = age == YES and not disturbed
            name = "pair" if state == YES else "reference" if state == NO else None
            if name is None:
                high["pair"] += 1
                high["reference"] += 1
                continue
            high[name] += 1
            if sure:
                low[name] += 1
        for name, value in (("pair", pair), ("reference", reference)):
            if not low[name] <= value <= high[name]:
                checker.error(f"link {link}: {name.upper()} counter {value}, the model expects "
                              + (f"{low[name]}" if low[name] == high[name] else f"{low[name]} to {high[name]}"))


def summary_lines(checker):
    s = checker.stats
    data = s["data_originals"]
    lines = []
    if not data:
        return lines
    share = s["pair_sent"] / data
    lines.append(f"pair coding           {s['pair_sent']} of {data} DATA originals PAIR ({100 * share:.1f}%), "
                 f"{s['pair_none']} with NONE; mean payload {s['data_payload'] / data:.2f} bytes per DATA "
                 f"original on the lanes")
    if ks.uses_pair(checker.sc):
        lines.append(f"  rounds that could pair sent as key rounds: {s['pair_allowed_key']} allowed by a "
                     f"possible cause, {s['pair_missed']} with every rule met; references at reconstruction "
                     f"yes {s['pair_reference_yes']}, no {s['pair_reference_no']}, "
                     f"maybe {s['pair_reference_maybe']}; counted PAIR {s['pair_counted']}, "
                     f"REFERENCE {s['reference_counted']}")
    return lines


def case_checks(checker):
    checks = checker.sc["checks"]
    s = checker.stats
    lines = []
    if checks["pair_min"] is not None and s["pair_sent"] < checks["pair_min"]:
        checker.error(f"{s['pair_sent']} PAIR originals sent, the case needs at least {checks['pair_min']}")
    if checks["pair_none_min"] is not None and s["pair_none"] < checks["pair_none_min"]:
        checker.error(f"{s['pair_none']} PAIR originals with inner coding NONE, the case needs at least "
                      f"{checks['pair_none_min']}")
    if checks["pair_none_distances"] is not None:
        counts = {d: s[f"pair_none_d{d}"] for d in checks["pair_none_distances"]}
        lines.append("NONE by distance      " + ", ".join(f"d = {d}: {n}" for d, n in counts.items()))
        for distance, count in counts.items():
            if not count:
                checker.error(f"no PAIR original with inner coding NONE at d = {distance}")
    if checks["drops_min"] is not None and s["drops_sent"] < checks["drops_min"]:
        checker.error(f"{s['drops_sent']} DROP notices sent, the case needs at least {checks['drops_min']}")
    if checks["reference_releases"] is not None:
        low, high = checks["reference_releases"]
        count = checker.cause_counts.get("REFERENCE", 0)
        lines.append(f"REFERENCE releases    {count} (the case wants {low} to {high})")
        if not low <= count <= high:
            checker.error(f"{count} REFERENCE releases, the case wants {low} to {high}")
    if checks["messages"] is not None:
        names = {"nak": kf.MSG_NAK, "nak_report": kf.MSG_NAK_REPORT, "lane": kf.MSG_LANE}
        for name, (low, high) in checks["messages"].items():
            count = s[f"return_{names[name]:02x}"]
            if not low <= count <= high:
                checker.error(f"{count} {name.upper()} messages on the return lanes, the case wants {low} to {high}")
    if checks["replay_after_next"] is not None:
        link, patch, *rest = checks["replay_after_next"]
        need = rest[0] if rest else 1
        found = []
        for (seg_link, seg_patch, tag), seg in checker.expected.items():
            if (seg_link, seg_patch) != (link, patch) or not seg.sent_pair:
                continue
            ends = []
            for step in (1, 2):
                following = checker.expected.get((link, patch, (tag + step) & 0xFFFF))
                first = next((c for c in (following.copies if following else []) if c.clean), None)
                ends.append(first.rx_end if first is not None else None)
            for replay in (c for c in seg.copies if c.clean and c.header.replay):
                passed = 0
                while passed < len(ends) and ends[passed] is not None and replay.rx_end > ends[passed]:
                    passed += 1
                if passed:
                    found.append((tag, replay.rx_end, ends, passed))
        met = False
        for tag, replay_end, ends, passed in found:
            record = checker.release_records.get((link, patch, tag), ("not released",))[0]
            lines.append(f"late retransmission   tag {tag} arrives by {replay_end}, after the originals of "
                         f"{passed} later rounds (tag {tag + 1} by {ends[0]}, tag {tag + 2} by {ends[1]}), "
                         f"released {record}")
            if passed >= need and record == "DATA":
                met = True
        if not met:
            checker.error(f"no retransmission of a PAIR round of link {link} patch {patch} arrived after the "
                          f"originals of the next {need} rounds and was released as DATA, so the case misses "
                          f"its corner")
    if checks["back_to_back"] is not None:
        link, patch, index = checks["back_to_back"]
        tag = ks.tag_of_round(checker, index)
        seg = checker.expected.get((link, patch, tag))
        before = checker.expected.get((link, patch, (tag - 1) & 0xFFFF))
        order = [c for c in checker.link_copies.get(link, []) if c.header is not None
                 and c.header.kind != kf.KIND_CONTROL]
        found = False
        for first, second in zip(order, order[1:]):
            if (first.header.replay and before is not None and first.header.seq == before.seq
                    and not second.header.replay and seg is not None and second.header.seq == seg.seq):
                found = True
                lines.append(f"back to back          retransmission of tag {before.tag} ends at {first.end}, "
                             f"the original of tag {tag} ({'PAIR' if seg.sent_pair else 'key round'}) "
                             f"starts at {second.start}")
        if not found:
            checker.error(f"the retransmission of link {link} patch {patch} round {index - 1} is not followed "
                          f"at once by the original of round {index}, so the case misses its corner")
        elif not seg.sent_pair:
            checker.error(f"round {index} of link {link} patch {patch} went out as a key round, so the case "
                          f"misses its corner")
    lines += corner_checks(checker)
    return lines


# Corners of the targeted cases
def original_of(seg):
    return next((c for c in seg.copies if c.header is not None and not c.truncated and not c.header.replay), None)


def record_of(checker, link, patch, tag):
    return checker.release_records.get((link, patch, tag & 0xFFFF), ("not released",))[0]


def index_of(checker, tag):
    return (tag - checker.sc["first_round"]) & 0xFFFF


def loss_chain(checker, chain):
    """The one hit round r of a patch, the REFERENCE erasures after it and the key round that ends
    them, with the return-lane messages of each round."""
    lines = []
    link, patch = chain["link"], chain["patch"]
    hits = [seg for (seg_link, seg_patch, _tag), seg in checker.expected.items()
            if (seg_link, seg_patch) == (link, patch) and seg.kind == kf.KIND_DATA
            and original_of(seg) is not None and not original_of(seg).clean]
    if len(hits) != 1:
        checker.error(f"link {link} patch {patch}: {len(hits)} DATA originals were hit on the lanes, the case "
                      f"places exactly one")
        return lines
    hit = hits[0]
    tag = hit.tag
    record = record_of(checker, link, patch, tag)
    if record not in chain["hit"]:
        checker.error(f"link {link} patch {patch}: the hit round (tag {tag}) was released {record}, the case "
                      f"wants {' or '.join(chain['hit'])}")

    # REFERENCE erasures, then the key round
    run = 0
    following = checker.expected.get((link, patch, (tag + 1) & 0xFFFF))
    while following is not None and record_of(checker, link, patch, following.tag) == "REFERENCE":
        run += 1
        following = checker.expected.get((link, patch, (following.tag + 1) & 0xFFFF))
    low, high = chain["references"]
    if following is None:
        checker.error(f"link {link} patch {patch}: no round after the {run} REFERENCE erasures that follow the "
                      f"hit round (tag {tag})")
        return lines
    key_record = record_of(checker, link, patch, following.tag)
    lines.append(f"loss chain            tag {tag} ({'PAIR' if hit.sent_pair else 'key round'}) hit and "
                 f"released {record}, then {run} REFERENCE, then tag {following.tag} "
                 f"{'PAIR' if following.sent_pair else 'key round'} released {key_record}")
    if not low <= run <= high:
        checker.error(f"link {link} patch {patch}: {run} REFERENCE erasures after the hit round (tag {tag}), the "
                      f"case wants {low} to {high}")
    if following.sent_pair:
        checker.error(f"link {link} patch {patch}: tag {following.tag}, after the REFERENCE erasures, went out "
                      f"as PAIR and not as a key round")
    elif following.pair_payload is None:
        checker.error(f"link {link} patch {patch}: tag {following.tag} could not have paired anyway, so the case "
                      f"does not show that the loss made it a key round")
    if key_record != "DATA":
        checker.error(f"link {link} patch {patch}: the key round (tag {following.tag}) was released {key_record}")

    # Return-lane messages of each round, as the transmitter receives them
    arrivals = message_arrivals(checker, link, checker.messages.get(link, []))
    names = {"nak": kf.MSG_NAK, "nak_report": kf.MSG_NAK_REPORT}
    horizon = 4 * checker.period
    for offset, name, state in chain.get("messages", []):
        seg = checker.expected.get((link, patch, (tag + offset) & 0xFFFF))
        start = original_of(seg).start if seg is not None and original_of(seg) is not None else None
        seen = [] if start is None else [(arrival, intact) for arrival, kind, value, intact in arrivals
                                         if kind == names[name] and value == seg.seq
                                         and start < arrival <= start + horizon]
        if not seen:
            got = "none"
        elif any(intact for _a, intact in seen):
            got = "arrived"
        else:
            got = "lost"
        lines.append(f"  tag {(tag + offset) & 0xFFFF} {name.upper()}: {got}"
                     + (f" (at the transmitter by {max(a for a, _i in seen)})" if seen else ""))
        if got != state:
            checker.error(f"link {link} patch {patch}: the {name.upper()} of tag {(tag + offset) & 0xFFFF} is "
                          f"{got}, the case wants {state}")

    # The NAK of round r reaches the transmitter after round r + 1's decision
    if chain.get("nak_after_next"):
        after = checker.expected.get((link, patch, (tag + 1) & 0xFFFF))
        arrived = [arrival for arrival, kind, value, intact in arrivals if kind == kf.MSG_NAK and intact
                   and value == hit.seq and original_of(hit).start < arrival <= original_of(hit).start + horizon]
        if after is None or original_of(after) is None or not arrived:
            checker.error(f"link {link} patch {patch}: no NAK of tag {tag} reached the transmitter, or tag "
                          f"{tag + 1} was not sent")
        else:
            lines.append(f"  NAK of tag {tag} at the transmitter by {min(arrived)}, tag {tag + 1}'s last beat "
                         f"at {after.last_cycle}, its original from {original_of(after).start}")
            if min(arrived) <= after.last_cycle:
                checker.error(f"link {link} patch {patch}: the NAK of tag {tag} reached the transmitter at "
                              f"{min(arrived)}, before tag {tag + 1}'s coding decision")
            if not after.sent_pair:
                checker.error(f"link {link} patch {patch}: tag {tag + 1} went out as a key round, so the NAK "
                              f"did not come after a PAIR decision")
    return lines


def voq_cap_pair(checker, spec):
    """PAIR rounds whose events outnumber what a SPARSE payload of their length can hold, on a port
    whose VOQ sits at its cap: some are refused, and those admitted are delivered intact."""
    port = spec["port"]
    patches = {(p["link"], p["patch"]) for p in checker.sc["patches"] if p["port"] == port and not p["bitmap"]}
    counts = defaultdict(int)
    for (link, patch, _tag), seg in checker.expected.items():
        if (link, patch) not in patches or not seg.sent_pair or seg.pair_payload is None:
            continue
        if len(seg.defects) <= 8 * len(seg.pair_payload) // kf.index_width(seg.code):
            continue
        cells = reservation(seg, False)
        if cells > checker.sc["voq_cap"]:
            counts["over the cap"] += 1
            continue
        record = record_of(checker, link, patch, seg.tag)
        counts[record] += 1
        # A refusal shows the VOQ at its cap only when the decoder was stalled, at most a period before
        arrival = min((c.rx_end for c in seg.copies if c.clean), default=None)
        if record in ("OVERFLOW", "MISSING") and arrival is not None \
                and checker.stall_hit(port, arrival - checker.period, arrival):
            counts["refused in a stall"] += 1
    refused = counts["refused in a stall"]
    lines = ["repeat-heavy PAIR     " + ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
             + f" on port {port}"]
    if refused < spec["refused"]:
        checker.error(f"{refused} PAIR rounds with more events than a SPARSE payload of their length holds were "
                      f"refused on port {port} behind a stall, the case needs at least {spec['refused']} to show "
                      f"its VOQ at the cap")
    if counts["DATA"] < spec["delivered"]:
        checker.error(f"{counts['DATA']} PAIR rounds with more events than a SPARSE payload of their length holds "
                      f"were delivered on port {port}, the case needs at least {spec['delivered']}")
    return lines


# Cycles from a round's last beat into the transmitter by which its coding decision is surely made
DECISION_SLACK = 64


def drop_after_decision(checker, minimum):
    """Rounds r that could pair and were coded while round r - 1 still waited, before its DROP: each
    must be a key round, and those that arrive intact must be delivered."""
    found = delivered = 0
    for seg in checker.expected.values():
        base = seg.base
        if seg.kind != kf.KIND_DATA or base is None or not base.dropped or seg.pair_payload is None:
            continue
        drop = next((c for c in base.copies if c.header is not None and c.header.kind == kf.KIND_DROP), None)
        if drop is None or drop.start <= seg.last_cycle + DECISION_SLACK:
            continue
        found += 1
        record = record_of(checker, seg.link, seg.patch, seg.tag)
        delivered += record == "DATA"
        if seg.sent_pair or record == "REFERENCE":
            checker.error(f"link {seg.link} patch {seg.patch} tag {seg.tag}: coded before the DROP of tag "
                          f"{base.tag} at {drop.start}, went out as {'PAIR' if seg.sent_pair else 'a key round'} "
                          f"and was released {record}")
    lines = [f"DROP after decision   {found} rounds coded while round r - 1 waited, before its DROP notice, "
             f"{delivered} of them delivered"]
    if delivered < minimum:
        checker.error(f"{delivered} rounds coded before the DROP notice of their round r - 1 were delivered, the "
                      f"case needs at least {minimum}")
    return lines


def pair_windows(checker, windows):
    """PAIR originals released as DATA inside windows of round indices."""
    lines = []
    for window in windows:
        first, last, minimum = window[:3]
        patch = window[3] if len(window) > 3 else None
        count = sum(1 for (link, seg_patch, tag), seg in checker.expected.items()
                    if seg.sent_pair and first <= index_of(checker, tag) <= last
                    and (patch is None or seg_patch == patch)
                    and record_of(checker, link, seg_patch, tag) == "DATA")
        what = "" if patch is None else f" of patch {patch}"
        lines.append(f"PAIR in rounds        {first} to {last}{what}: {count} delivered")
        if count < minimum:
            checker.error(f"{count} PAIR rounds{what} delivered in rounds {first} to {last}, the case needs at "
                          f"least {minimum}")
    return lines


def rx_enable_pair(checker, link, patch):
    """The first round released after the patch's map entry comes back is PAIR and delivered."""
    released = sorted(index_of(checker, tag) for (seg_link, seg_patch, tag) in checker.release_records
                      if (seg_link, seg_patch) == (link, patch))
    gaps = [(a, b) for a, b in zip(released, released[1:]) if b > a + 1]
    if len(gaps) != 1:
        checker.error(f"link {link} patch {patch}: {len(gaps)} gaps in its releases, the case disables it once")
        return []
    first = gaps[0][1]
    tag = ks.tag_of_round(checker, first)
    seg = checker.expected.get((link, patch, tag))
    record = record_of(checker, link, patch, tag)
    paired = seg is not None and seg.sent_pair
    lines = [f"receive enable        patch {patch} released again from round {first}, "
             f"{'PAIR' if paired else 'key round'}, {record}"]
    if not paired or record != "DATA":
        checker.error(f"link {link} patch {patch}: the first round after the enable (round {first}) went out as "
                      f"{'PAIR' if paired else 'a key round'} and was released {record}")
    return lines


def pair_bitmap(checker, minimum):
    bitmap = {(p["link"], p["patch"]) for p in checker.sc["patches"] if p["bitmap"]}
    count = sum(1 for (link, patch, tag), seg in checker.expected.items()
                if (link, patch) in bitmap and seg.sent_pair and record_of(checker, link, patch, tag) == "DATA")
    if count < minimum:
        checker.error(f"{count} PAIR rounds delivered on bitmap ports, the case needs at least {minimum}")
    return [f"PAIR on bitmap ports  {count} delivered"]


def pair_adjacent(checker, minimum):
    """Patches p and p + 1 of one link and round both sent as PAIR, so that they met in the coder."""
    count = sum(1 for (link, patch, tag), seg in checker.expected.items()
                if seg.sent_pair and patch < 15 and getattr(checker.expected.get((link, patch + 1, tag)),
                                                            "sent_pair", False))
    if count < minimum:
        checker.error(f"{count} PAIR rounds followed in the coder by a PAIR round of the next patch, the case "
                      f"needs at least {minimum}")
    return [f"PAIR back to back      {count} rounds followed by a PAIR round of the next patch"]


def corner_checks(checker):
    checks = checker.sc["checks"]
    lines = []
    if checks["loss_chain"] is not None:
        lines += loss_chain(checker, checks["loss_chain"])
    if checks["voq_cap_pair"] is not None:
        lines += voq_cap_pair(checker, checks["voq_cap_pair"])
    if checks["drop_after_decision"] is not None:
        lines += drop_after_decision(checker, checks["drop_after_decision"])
    if checks["pair_windows"] is not None:
        lines += pair_windows(checker, checks["pair_windows"])
    if checks["rx_enable_pair"] is not None:
        lines += rx_enable_pair(checker, *checks["rx_enable_pair"])
    if checks["pair_bitmap_min"] is not None:
        lines += pair_bitmap(checker, checks["pair_bitmap_min"])
    if checks["pair_adjacent_min"] is not None:
        lines += pair_adjacent(checker, checks["pair_adjacent_min"])
    return lines
