"""Checks the dumps of one back-to-back run against the reference model."""

import bisect
import os
from collections import defaultdict
from itertools import chain, repeat

import numpy as np

import ksc_format as kf
import ksc_link
import ksc_pair
import ksc_scenario as ks
import ksc_tx
from ksc_index import Cycles, Intervals


class CheckError(Exception):
    pass


# Cycles added to the latest head time of a copy before its age is taken, because the model
# knows the receiver's stages only by their bounds
AGE_SLACK = 8
# Reconstruction drops a segment of round r once the current round is r + 3 or later
AGE_DROPPED = 3


# File reading
def read_columns(path, types, required=True):
    """Reads a whitespace-separated file into one list per column, hex where types has 'h'."""
    if not os.path.exists(path):
        if required:
            raise CheckError(f"missing file {path}")
        return None
    with open(path) as handle:
        text = handle.read()
    tokens = text.split()
    lines = sum(map(bool, map(str.strip, text.splitlines())))
    width = len(types)
    if len(tokens) != lines * width:
        for number, line in enumerate(text.splitlines(), start=1):
            if line.strip() and len(line.split()) != width:
                raise CheckError(f"{path}: line {number} has {len(line.split())} fields, expected {width}")
        raise CheckError(f"{path}: can't split into {width} fields per line")
    columns = [tokens[i::width] for i in range(width)]
    out = []
    try:
        for column, kind in zip(columns, types):
            if kind == "h":
                out.append(list(map(int, column, repeat(16))))
            elif kind == "s":
                out.append(list(column))
            else:
                out.append(list(map(int, column)))
    except ValueError as exc:
        raise CheckError(f"{path}: {exc}") from None
    return out


def read_rows(path, types, required=True):
    columns = read_columns(path, types, required)
    if columns is None:
        return None
    return list(zip(*columns))


def read_arrays(path, types):
    return [np.array(c, dtype=np.int64) for c in read_columns(path, types)]


def read_config(outdir):
    config = {}
    for name, index, value in read_rows(os.path.join(outdir, "config.txt"), "sdd"):
        config[(name, index)] = value
    return config


def dense(columns, size, idle, with_valid=False, valid_default=0):
    data = np.full(size, idle, dtype=np.int64)
    valid = np.full(size, valid_default, dtype=np.int64) if with_valid else None
    cycles = columns[0]
    inside = cycles < size
    data[cycles[inside]] = columns[1][inside]
    if with_valid:
        valid[cycles[inside]] = columns[2][inside]
    return data, valid


class DumpFiles:
    """One dump file per link or port, read again at every access, so that a long run never holds
    more than one of them in memory."""

    def __init__(self, reader, paths, types):
        missing = [path for path in paths if not os.path.exists(path)]
        if missing:
            raise CheckError(f"missing file {missing[0]}")
        self.reader = reader
        self.paths = paths
        self.types = types

    def __len__(self):
        return len(self.paths)

    def __getitem__(self, index):
        return self.reader(self.paths[index], self.types)


def intervals_hit(intervals, start, end):
    return any(a <= end and start <= b for a, b in intervals)


class Checker:
    def __init__(self, sc, outdir):
        self.sc = sc
        self.outdir = outdir
        self.errors = []
        self.notes = []
        self.stats = defaultdict(int)
        self.cause_counts = defaultdict(int)
        self.window_counts = defaultdict(int)
        self.window_sizes = []
        self.in_window = False
        self.queue_wait = {}
        self.max_queue_wait = 0
        self.aged_out = set()
        self.aged_classes = {}
        self.window_expected = {}
        self.release_records = {}
        self.late_keys = defaultdict(int)
        self.disturbed_windows = {}
        self.by_link = None
        # A copy's lane positions and bytes are dropped once it is marked, unless a caller needs them
        self.keep_positions = False

    def error(self, text):
        self.errors.append(text)

    def path(self, name):
        return os.path.join(self.outdir, name)

    # Inputs
    def load(self):
        sc = self.sc
        cfg = read_config(self.outdir)
        self.cfg = cfg
        self.links = cfg[("links", 0)]
        self.ports = cfg[("ports", 0)]
        self.first_strobe = cfg[("first_strobe", 0)]
        self.period = cfg[("strobe_period", 0)]
        self.strobe_count = cfg[("strobes", 0)]
        self.fwd_delay = [cfg[("fwd_delay", l)] for l in range(self.links)]
        self.fwd_skew = [cfg[("fwd_skew", l)] for l in range(self.links)]
        self.ret_delay = [cfg[("ret_delay", l)] for l in range(self.links)]
        self.apb_plan = read_rows(self.path("apb.txt"), "dshhhh")
        self.channel = read_rows(self.path("channel.txt"), "dddddh")
        self.beat_plan = DumpFiles(read_rows, [self.path(f"beats_{l}.txt") for l in range(self.links)], "dddddh")

        end = read_rows(self.path("dump_end.txt"), "sd")
        self.end_info = dict(end)
        for key in ("end_cycle", "tb_errors"):
            if key not in self.end_info:
                raise CheckError(f"dump_end.txt has no {key}")
        if self.end_info["tb_errors"] != 0:
            self.error(f"the testbench reported {self.end_info['tb_errors']} failed checks")
        self.size = self.end_info["end_cycle"] + 1

        self.strobes = [r[0] for r in read_rows(self.path("dump_strobe.txt"), "d")]
        # The large dumps are read link by link when they are checked
        links = range(self.links)
        self.ingest = DumpFiles(read_rows, [self.path(f"dump_ingest_{l}.txt") for l in links], "dddddh")
        self.lane_tx = DumpFiles(read_arrays, [self.path(f"dump_lane_tx_{l}.txt") for l in links], "dh")
        self.lane_rx = DumpFiles(read_arrays, [self.path(f"dump_lane_rx_{l}.txt") for l in links], "dhd")
        self.ret_tx = DumpFiles(read_arrays, [self.path(f"dump_ret_tx_{l}.txt") for l in links], "dh")
        self.ret_rx = DumpFiles(read_arrays, [self.path(f"dump_ret_rx_{l}.txt") for l in links], "dhd")
        self.port_dump = DumpFiles(read_rows, [self.path(f"dump_port_{o}.txt") for o in range(self.ports)],
                                   "dddddh")
        self.apb = read_rows(self.path("dump_apb.txt"), "dshhhh")

        # Events
        self.tx_resets = defaultdict(list)
        self.rx_resets = []
        self.stalls = defaultdict(list)
        self.losses = defaultdict(list)
        self.flips = defaultdict(list)
        open_events = {}
        for cycle, kind, link, direction, lane, arg in self.channel:
            if kind == 0:
                self.flips[(link, direction, lane)].append((cycle, arg))
            elif kind in (1, 3, 5, 7):
                open_events[(kind, link, direction, lane)] = (cycle, arg)
            else:
                start, arg0 = open_events.pop((kind - 1, link, direction, lane), (None, 0))
                if start is None:
                    raise CheckError(f"channel.txt: event {kind} at {cycle} has no start")
                if kind == 2:
                    self.losses[(link, direction, lane)].append((start, cycle, arg0))
                elif kind == 4:
                    self.tx_resets[link].append((start, cycle))
                elif kind == 6:
                    self.rx_resets.append((start, cycle))
                else:
                    self.stalls[link].append((start, cycle))
        if open_events:
            raise CheckError(f"channel.txt: events never closed: {sorted(open_events)}")

    # Strobes and ingest
    def check_strobes(self):
        expected = [self.first_strobe + k * self.period for k in range(self.strobe_count)]
        if self.strobes != expected:
            self.error(f"strobe cycles differ from the schedule (first difference at strobe "
                       f"{next((i for i, (a, b) in enumerate(zip(self.strobes, expected)) if a != b), len(self.strobes))})")

    def check_ingest(self):
        for link in range(self.links):
            plan = self.beat_plan[link]
            got = self.ingest[link]
            j = 0
            skipped = 0
            for row in got:
                key = row[1:]
                while j < len(plan) and tuple(plan[j][1:]) != key:
                    k = plan[j][0]
                    near = intervals_hit(self.tx_resets[link], self.strobes[k] - self.period,
                                         self.strobes[min(k + 1, len(self.strobes) - 1)] + self.period)
                    if not near:
                        self.error(f"link {link}: planned beat {plan[j]} of strobe {k} was not accepted")
                    skipped += 1
                    j += 1
                if j >= len(plan):
                    self.error(f"link {link}: accepted beat {row} is not in the plan")
                    break
                k = plan[j][0]
                if k < len(self.strobes) and row[0] < self.strobes[k]:
                    self.error(f"link {link}: beat {row} accepted before strobe {k}")
                j += 1
            skipped += len(plan) - j
            self.stats["beats_skipped"] += skipped

    # Transmit model
    def tx_writes(self):
        writes = defaultdict(list)
        pending = {}
        polled = {}
        data = {}
        for index, (cycle, op, addr, wdata, rdata, err) in enumerate(self.apb):
            if 0x400 <= addr < 0x480:
                link, offset = (addr - 0x400) // 16, addr % 16
                if op == "W" and offset == 0 and not err:
                    data[link] = wdata
                elif op == "W" and offset == 4 and not err:
                    pending[link] = (cycle, wdata & 0xFF, data.get(link, 0))
                # The write is taken as applied when the acknowledgement poll ends
                elif op == "P" and offset == 8 and link in pending:
                    _issued, taddr, tdata = pending.pop(link)
                    writes[link].append((cycle, taddr, tdata))
                    polled[link] = True
                # A write that the transmitter refused (FWD_STATUS bit 3) was not applied
                elif op == "R" and offset == 8 and polled.pop(link, False) and rdata & 0x8:
                    refused = writes[link].pop()
                    self.notes.append(f"link {link}: forwarded write to {refused[1]:02x} was refused")
        for link, (cycle, taddr, tdata) in pending.items():
            writes[link].append((cycle + 20000, taddr, tdata))
            self.notes.append(f"link {link}: forwarded write to {taddr:02x} was never polled")
        return writes

    def run_tx(self):
        writes = self.tx_writes()
        self.writes = writes
        self.epochs = {}
        self.expected = {}
        self.tx_stats = {}
        for link in range(self.links):
            stats = {}
            epochs = ksc_tx.run_link(link, self.ingest[link], self.strobes, self.tx_resets[link],
                                     writes[link], stats)
            self.epochs[link] = epochs
            self.tx_stats[link] = stats
            for epoch in epochs:
                for seg in epoch.segments:
                    self.expected[(link, seg.patch, seg.tag)] = seg
                    seg.copies = []
                    seg.dropped = False

    # Lanes
    def check_lanes(self):
        self.clean_copies = 0
        self.hit_copies = 0
        self.naks = {}
        self.nak_list = {}
        self.clean_naks = {}
        self.messages = {}
        self.link_copies = {}
        for link in range(self.links):
            tx_words, _ = dense(self.lane_tx[link], self.size, 0xFFFF)
            rx_words, rx_valid = dense(self.lane_rx[link], self.size, 0xFFFF, True, 3)
            self.check_channel(link, tx_words, rx_words, rx_valid)
            parser = ksc_link.LinkParser(link, tx_words, self.errors)
            bounds = [0] + [r for _a, r in self.tx_resets[link]]
            ends = [a for a, _r in self.tx_resets[link]] + [self.size]
            for index, (first, last) in enumerate(zip(bounds, ends)):
                parser.parse_epoch(first, last, index)
            self.stats["blocks"] += parser.blocks
            self.check_return(link)
            self.match_copies(link, parser.copies)
            self.mark_clean(link, parser.copies, rx_words, rx_valid)
            self.check_naks(link, parser.copies)
            self.link_copies[link] = parser.copies
            ksc_pair.KeyRules(self, link).check(self.writes[link])

    def check_naks(self, link, copies):
        """A NAK may name only a number whose latest original did not arrive clean before it."""
        originals = defaultdict(list)
        for copy in copies:
            h = copy.header
            if h is not None and not copy.truncated and h.kind != kf.KIND_CONTROL and not h.replay:
                originals[h.seq].append(copy)
        starts = {seq: [copy.start for copy in items] for seq, items in originals.items()}
        flips = Cycles(f for (l, d, _lane), items in self.flips.items() if l == link and d == 0 for f, _m in items)
        wrong = []
        for cycle, seq in self.nak_list.get(link, []):
            sent = bisect.bisect_left(starts.get(seq, []), cycle)
            if not sent:
                continue
            latest = originals[seq][sent - 1]
            if latest.clean and latest.rx_end < cycle and not self.disturbed(link, latest.start, cycle) \
                    and not flips.hit(latest.start, cycle):
                wrong.append((cycle, seq, latest.start, latest.rx_end))
        self.stats["naks_for_clean"] += len(wrong)
        self.clean_naks[link] = wrong

    def check_return(self, link):
        words, _ = dense(self.ret_tx[link], self.size, kf.IDLE)
        bounds = [0] + [b for _a, b in self.rx_resets]
        ends = [a for a, _b in self.rx_resets] + [self.size]
        naks = 0
        self.nak_list[link] = []
        self.messages[link] = []
        for first, last in zip(bounds, ends):
            for cycle, msg in ksc_link.parse_return(link, words, first, last, self.errors):
                self.stats[f"return_{msg[0]:02x}"] += 1
                self.messages[link].append((cycle, msg))
                if msg[0] == kf.MSG_NAK:
                    naks += 1
                    self.nak_list[link].append((cycle, msg[1]))
        self.naks[link] = naks

        # Return channel
        got, got_valid = dense(self.ret_rx[link], self.size, kf.IDLE, True, 1)
        want = words.copy()
        valid = np.ones(self.size, dtype=np.int64)
        for cycle, mask in self.flips[(link, 1, 0)]:
            if cycle < self.size:
                want[cycle] ^= mask
        for start, end, mode in self.losses[(link, 1, 0)]:
            want[start:end] = 0
            if mode == 0:
                valid[start:end] = 0
        delay = self.ret_delay[link]
        shifted = np.full(self.size, kf.IDLE, dtype=np.int64)
        shifted_valid = np.ones(self.size, dtype=np.int64)
        shifted[delay:] = want[:self.size - delay]
        shifted_valid[delay:] = valid[:self.size - delay]
        bad = np.flatnonzero((got != shifted) | (got_valid != shifted_valid))
        if bad.size:
            c = int(bad[0])
            self.error(f"link {link} return lane: received byte at cycle {c} is {got[c]:02x}/{got_valid[c]}, "
                       f"the channel should give {shifted[c]:02x}/{shifted_valid[c]} ({bad.size} cycles differ)")

    def check_channel(self, link, tx_words, rx_words, rx_valid):
        for lane in range(2):
            delay = self.fwd_delay[link] + (self.fwd_skew[link] if lane else 0)
            sent = (tx_words >> (8 * lane)) & 0xFF
            want = np.full(self.size, 0xFF, dtype=np.int64)
            want_valid = np.ones(self.size, dtype=np.int64)
            flipped = sent.copy()
            for cycle, mask in self.flips[(link, 0, lane)]:
                if cycle < self.size:
                    flipped[cycle] ^= mask
            loss_valid = np.ones(self.size, dtype=np.int64)
            for start, end, mode in self.losses[(link, 0, lane)]:
                flipped[start:end] = 0
                if mode == 0:
                    loss_valid[start:end] = 0
            want[delay:] = flipped[:self.size - delay]
            want_valid[delay:] = loss_valid[:self.size - delay]
            got = (rx_words >> (8 * lane)) & 0xFF
            got_valid = (rx_valid >> lane) & 1
            bad = np.flatnonzero((got != want) | (got_valid != want_valid))
            if bad.size:
                c = int(bad[0])
                self.error(f"link {link} lane {lane}: received word at cycle {c} is {got[c]:02x}/{got_valid[c]}, "
                           f"the channel should give {want[c]:02x}/{want_valid[c]} ({bad.size} cycles differ)")

    def match_copies(self, link, copies):
        by_epoch = defaultdict(list)
        for copy in copies:
            by_epoch[copy.epoch].append(copy)
        self.stats["control_segments"] += 0
        for index, epoch in enumerate(self.epochs[link]):
            expected = epoch.segments
            originals = {}
            position = 0
            cut_by_reset = epoch.end is not None
            for copy in by_epoch.get(index, []):
                h = copy.header
                if copy.truncated:
                    # The capture can end while a segment is still on the lanes
                    cut_by_end = epoch.end is None and copy.end >= self.size - 1 - kf.BLOCK_WORDS
                    if not cut_by_reset and not cut_by_end:
                        self.error(f"link {link}: segment cut short at cycle {copy.start} with no reset")
                    if h is not None and h.kind != kf.KIND_CONTROL and not h.replay and position < len(expected):
                        seg = expected[position]
                        seg.copies.append(copy)
                        position += 1
                    continue
                if h.kind == kf.KIND_CONTROL:
                    self.stats["control_segments"] += 1
                    if h.coding == kf.CONTROL_STATUS and copy.payload[1] != 0:
                        self.error(f"link {link}: STATUS byte 1 is not 0 at cycle {copy.start}")
                    if h.coding == kf.CONTROL_WRITE_ACK and copy.payload[3] != 0:
                        self.error(f"link {link}: WRITE_ACK byte 3 is not 0 at cycle {copy.start}")
                    continue
                if h.replay:
                    original = originals.get(h.seq)
                    if original is None:
                        self.error(f"link {link}: replay of sequence {h.seq} at cycle {copy.start} "
                                   f"has no original")
                        continue
                    seg, first = original
                    same = (h.key() == first.header.key() and copy.payload == first.payload)
                    if not same:
                        self.error(f"link {link}: replay at cycle {copy.start} differs from its original "
                                   f"({h} against {first.header})")
                    seg.copies.append(copy)
                    self.stats["replays_sent"] += 1
                    continue
                if position >= len(expected):
                    self.error(f"link {link}: unexpected segment at cycle {copy.start}: {h}")
                    continue
                seg = expected[position]
                position += 1
                if h.kind == kf.KIND_DROP:
                    ok = (h.seq, h.patch, h.distance, h.round) == (seg.seq, seg.patch, seg.code, seg.tag & 0xF)
                    if not ok:
                        self.error(f"link {link}: DROP at cycle {copy.start} ({h}) does not match {seg}")
                    seg.dropped = True
                    self.stats["drops_sent"] += 1
                elif seg.kind == kf.KIND_DATA and h.coding == kf.CODING_PAIR:
                    ksc_pair.match_pair(self, link, seg, copy)
                else:
                    if seg.kind == kf.KIND_DATA:
                        seg.sent_pair = False
                    want = seg.header()
                    got_key = h.key()
                    want_key = want.key()
                    # The reset flag of an ERASURE is not specified, so it is not compared
                    if seg.kind == kf.KIND_ERASURE:
                        got_key = got_key[:2] + got_key[3:]
                        want_key = want_key[:2] + want_key[3:]
                    if got_key != want_key or copy.payload != seg.payload:
                        self.error(f"link {link}: segment at cycle {copy.start} is {h} "
                                   f"payload {bytes(copy.payload).hex()}, the model expects {want} "
                                   f"payload {bytes(seg.payload).hex()} for patch {seg.patch} tag {seg.tag}")
                originals[h.seq] = (seg, copy)
                seg.copies.append(copy)
                seg.sent_end = copy.end
                if h.kind == kf.KIND_DATA:
                    self.stats["data_originals"] += 1
                    self.stats["data_payload"] += len(copy.payload)
            if position < len(expected):
                missing = expected[position:]
                if not cut_by_reset:
                    self.error(f"link {link}: {len(missing)} expected segments never sent, first {missing[0]}")
                else:
                    self.stats["lost_to_reset"] += len(missing)

    def mark_clean(self, link, copies, rx_words, rx_valid):
        """Compares every whole copy with what the receiver's pins showed, all copies of the link at once."""
        whole = []
        for copy in copies:
            if copy.header is None or copy.truncated:
                copy.clean = False
            else:
                whole.append(copy)
        if whole:
            cycles = np.concatenate([copy.positions[0] for copy in whole])
            lanes = np.concatenate([copy.positions[1] for copy in whole])
            sent = np.fromiter(chain.from_iterable(copy.raw for copy in whole), dtype=np.int64, count=len(cycles))
            starts = np.cumsum([0] + [len(copy.raw) for copy in whole[:-1]])
            arrive = cycles + self.fwd_delay[link] + lanes * self.fwd_skew[link]
            inside = np.logical_and.reduceat(arrive < self.size, starts)
            reached = np.minimum(arrive, self.size - 1)
            got = (rx_words[reached] >> (8 * lanes)) & 0xFF
            valid = (rx_valid[reached] >> lanes) & 1
            same = np.logical_and.reduceat((got == sent) & (valid == 1), starts)
            ends = np.maximum.reduceat(arrive, starts)
            for copy, ok, clean, end in zip(whole, inside.tolist(), same.tolist(), ends.tolist()):
                # A copy that runs past the capture keeps no arrival cycle
                if not ok:
                    copy.clean = False
                    continue
                copy.clean = clean
                copy.rx_end = end
                if copy.header.kind != kf.KIND_CONTROL and not copy.header.replay:
                    if clean:
                        self.clean_copies += 1
                    else:
                        self.hit_copies += 1
        # The positions are views of the whole lane stream, which they would keep in memory
        if not self.keep_positions:
            for copy in copies:
                copy.positions = None
                copy.raw = None

    def commit_decide_cycles(self):
        # A commit is decided at the earliest 16 x NUM_LINKS + 1 cycles after the access phase of
        # its write
        return 16 * self.cfg[("num_links", 0)] + 1

    # Receive timebase and versions
    def run_rx_timeline(self):
        # A commit is decided ahead of a strobe in the cycle of its decision
        decide = self.commit_decide_cycles()
        events = []
        for cycle in self.strobes:
            events.append((cycle, 1, "strobe", None))
        for start, end in self.rx_resets:
            events.append((start, -1, "reset", end))
        for cycle, op, addr, wdata, _rdata, err in self.apb:
            if op == "W" and not err:
                events.append((cycle, 2, "write", (addr, wdata)))
                if addr == ks.REG_COMMIT:
                    events.append((cycle + decide, 0, "decide", None))
        events.sort(key=lambda e: (e[0], e[1]))

        def fresh():
            return {"cur": 0xFFFF, "index": -1, "pending_round": None, "map": {}, "period": 360,
                    "latency": 1024, "old": None, "new": None, "switch": None, "commit": None,
                    "decide_at": None, "ctrl": 0}

        state = fresh()
        in_reset_until = -1
        self.rounds = []
        self.round_tags = []
        self.shifted = any(e["type"] == "round_write" for e in self.sc["events"])
        self.ctrl_changes = []
        self.commit_notes = []
        self.rx_reset_cycles = [a for a, _ in self.rx_resets]
        strobe_index = {}
        for index, cycle in enumerate(self.strobes):
            strobe_index.setdefault(cycle, index)

        # The switch is kept as a strobe index, R - current round strobes after the apply, so a
        # later ROUND write moves the numbers but not the strobe. The hold counts strobes too.
        def apply_commit(cycle):
            R = state["commit"]
            if state["switch"] is not None and state["index"] < state["switch"] + 4:
                return
            state["commit"] = None
            P, L = state["period"], state["latency"]
            slots = set()
            clash = False
            for (link, patch), value in state["map"].items():
                if value & 1:
                    key = ((value >> 6) & 7, (value >> 2) & 0xF)
                    clash = clash or key in slots
                    slots.add(key)
            distance = (R - state["cur"]) & 0xFFFF
            after = 1 <= distance < 0x8000
            if clash or L > 3 * P or L < 64 or not 360 <= P <= 4096 or not after:
                self.notes.append(f"commit of round {R} is refused by the rules")
                self.commit_notes.append((cycle, R, "refused"))
                return
            state["old"] = state["new"]
            state["new"] = (dict(state["map"]), P, L)
            state["switch"] = state["index"] + distance
            self.commit_notes.append((cycle, R, "applied"))

        for cycle, _order, what, arg in events:
            if what == "reset":
                state = fresh()
                in_reset_until = arg + 2
                self.ctrl_changes.append((cycle, 0))
                continue
            if cycle < in_reset_until:
                continue
            if what == "decide":
                if state["commit"] is not None and state["decide_at"] == cycle:
                    apply_commit(cycle)
                continue
            if what == "strobe":
                if state["pending_round"] is not None:
                    state["cur"] = state["pending_round"]
                    state["pending_round"] = None
                else:
                    state["cur"] = (state["cur"] + 1) & 0xFFFF
                state["index"] += 1
                if state["commit"] is not None and cycle >= state["decide_at"]:
                    apply_commit(cycle)
                r = state["cur"]
                self.round_tags.append(ks.tag_of(self.sc, strobe_index[cycle]) if self.shifted else r)
                version = None
                if state["new"] is not None and state["index"] >= state["switch"]:
                    version = state["new"]
                elif state["old"] is not None:
                    version = state["old"]
                self.rounds.append((r, cycle, version))
                continue
            addr, data = arg
            if addr == ks.REG_ROUND:
                state["pending_round"] = data & 0xFFFF
            elif addr == ks.REG_CTRL:
                state["ctrl"] = data & 1
                self.ctrl_changes.append((cycle, data & 1))
            elif addr == ks.REG_PERIOD:
                state["period"] = data & 0x1FFF
            elif addr == ks.REG_LATENCY:
                state["latency"] = data & 0x3FFF
            elif 0x100 <= addr < 0x300:
                index = (addr - 0x100) // 4
                state["map"][(index // 16, index % 16)] = data & 0x1FF
            elif addr == ks.REG_COMMIT:
                state["commit"] = data & 0xFFFF
                state["decide_at"] = cycle + decide

    def check_commit_polls(self):
        """A poll of COMMIT's pending bit right after a COMMIT write reads every 8 cycles. It may not
        end before the decision, 16 x NUM_LINKS + 1 cycles after the write's access phase at the
        earliest, and must end on one of the next two reads, unless a receiver reset falls between.
        The specification gives no latest cycle for the pending bit to clear, so we allow the second
        read for the few cycles that the register may take after the decision."""
        decide = self.commit_decide_cycles()
        self.commit_polls = []
        written = None
        for cycle, op, addr, wdata, rdata, err in self.apb:
            if addr != ks.REG_COMMIT:
                continue
            if op == "W" and not err:
                written = (cycle, wdata & 0xFFFF)
                continue
            if op != "P" or written is None:
                written = None
                continue
            start, R = written
            written = None
            if any(start <= a <= cycle for a in self.rx_reset_cycles):
                continue
            lag = cycle - start
            self.commit_polls.append((R, start, lag))
            if rdata & (1 << 16):
                self.error(f"COMMIT for round {R} written at cycle {start}: still pending {lag} cycles after "
                           f"the access phase")
            elif not decide <= lag < decide + 16:
                self.error(f"COMMIT for round {R} written at cycle {start}: its pending bit cleared on a read "
                           f"{lag} cycles after the access phase, expected on one of the two reads from "
                           f"{decide} cycles on")

    def versions_by_tag(self):
        """Map version of each round, keyed by the transmitter's round tag. After a ROUND write that
        moves the counter, the receiver's round numbers differ from the tags by the shift."""
        if not self.shifted:
            return {r: version for r, _ts, version in self.rounds}
        return {tag: version for tag, (_r, _ts, version) in zip(self.round_tags, self.rounds)}

    def segments_of(self, link):
        """The expected segments of one link, in the order of self.expected."""
        if self.by_link is None:
            self.by_link = defaultdict(list)
            for seg in self.expected.values():
                self.by_link[seg.link].append(seg)
        return self.by_link.get(link, [])

    def pair_originals(self, link):
        return [seg for seg in self.segments_of(link) if seg.sent_pair]

    def ctrl_at(self, cycle):
        value = 0
        for c, v in self.ctrl_changes:
            if c <= cycle:
                value = v
        return value

    # Release checking
    def disturbed(self, link, start, end):
        windows = self.disturbed_windows.get(link)
        if windows is None:
            windows = self.disturbed_windows[link] = Intervals(self.disturbance(link))
        return windows.hit(start, end)

    def disturbance(self, link):
        lc = self.sc["lane_cfg"]
        relock = (lc["good"] + 4) * kf.BLOCK_WORDS + 32
        d = self.fwd_delay[link]
        windows = []
        # A loss of one lane disturbs the link until failover has settled and again when the lane returns
        settle = (lc["bad"] + 3) * kf.BLOCK_WORDS + self.ret_delay[link] + d + lc["invalid"]
        for (l, direction, lane), items in self.losses.items():
            if l != link or direction != 0:
                continue
            other = self.losses.get((link, 0, 1 - lane), [])
            for a, b, _m in items:
                if any(x <= b and a <= y for x, y, _n in other) or b - a <= settle:
                    windows.append((a + d, b + d + relock + lc["invalid"]))
                else:
                    windows.append((a + d, a + d + settle))
                    windows.append((b + d, b + d + relock + lc["invalid"] + settle))
        windows += [(a + d - 2 * kf.BLOCK_WORDS, b + d + relock) for a, b in self.tx_resets[link]]
        windows += [(a, b + relock + 8 * self.period) for a, b in self.rx_resets]
        return windows

    def queue_waits(self):
        """Q of the receive path bound for every segment: the time that the earlier segments of its
        link still hold reconstruction when its head arrives. Each segment's first clean copy is
        taken as the one that reached reconstruction."""
        versions = self.versions_by_tag()
        self.queue_wait = {}
        for link in range(self.links):
            arrivals = []
            for seg in self.segments_of(link):
                clean = [c.rx_end for c in seg.copies if c.clean]
                if clean:
                    arrivals.append((min(clean), seg))
            arrivals.sort(key=lambda item: item[0])
            free = None
            for rx_end, seg in arrivals:
                ready = rx_end + kf.RX_HEAD_CYCLES
                version = versions.get(seg.tag)
                entry = version[0].get((link, seg.patch), 0) if version else 0
                bitmap = bool(entry & 2)
                cells = kf.beats(seg.code) + 1 if bitmap else max(1, -(-len(seg.defects) // 4))
                decoded = (seg.kind == kf.KIND_DATA and not seg.dropped and entry & 1
                           and cells <= self.sc["voq_cap"])
                # A bitmap segment also waits until the cells of the segments before it are out
                owed = free if free is not None else ready
                if decoded and bitmap and free is not None:
                    owed += kf.BITMAP_DRAIN_CYCLES
                start = max(ready, owed)
                self.queue_wait[id(seg)] = start - ready
                if not decoded:
                    hold = kf.STATUS_CYCLES
                elif bitmap:
                    hold = kf.decode_cycles(seg.coding, seg.code, seg.defects) + cells
                else:
                    hold = kf.hold_cycles(seg.coding, seg.code, seg.defects, len(seg.payload))
                free = start + hold

    def window(self, link, seg, bitmap):
        """Receive path bound from the pins to the final cell in the release store."""
        pipe = self.sc["checks"]["rx_pipeline"]
        if pipe != "bound":
            return pipe
        if seg.kind != kf.KIND_DATA:
            cells = 1
        elif bitmap:
            cells = kf.beats(seg.code) + 1
        else:
            cells = max(1, -(-len(seg.defects) // 4))
        wait = self.queue_wait.get(id(seg), 0)
        self.max_queue_wait = max(self.max_queue_wait, wait)
        return kf.RX_BOUND_BASE + kf.RX_BOUND_PER_CELL * cells + self.fwd_skew[link] + wait

    # Aged segments
    def round_at(self, cycle):
        index = bisect.bisect_right(self.round_starts, cycle) - 1
        return None if index < 0 else self.round_tags[index]

    def age_span(self, seg, copy, wait):
        """Ages of the copy's round from its last byte at the pins to the latest cycle its head can
        reach reconstruction."""
        ages = []
        for cycle in (copy.rx_end, copy.rx_end + kf.RX_HEAD_CYCLES + wait + AGE_SLACK):
            r = self.round_at(cycle)
            ages.append(None if r is None else (r - seg.tag) & 0xFFFF)
        return ages

    def classify_aged(self):
        """Sorts every copy that passed its checks by the age of its round when reconstruction
        takes its head, and gives each link the range that LCNT_WINDOW may count."""
        self.round_starts = [cycle for _r, cycle, _v in self.rounds]
        versions = self.versions_by_tag()
        for link in range(self.links):
            self.window_expected[link] = [0, 0]
        for (link, patch, tag), seg in self.expected.items():
            version = versions.get(tag)
            enabled = bool(version and version[0].get((link, patch), 0) & 1)
            plain = seg.kind in (kf.KIND_DATA, kf.KIND_ERASURE) and not seg.dropped and enabled
            copies = sorted((c for c in seg.copies if c.header is not None and c.rx_end is not None),
                            key=lambda c: c.rx_end)
            first = next((c for c in copies if c.clean), None)
            span = self.window_expected[link]
            for copy in copies:
                wait = self.queue_wait.get(id(seg), 0) if copy is first else 0
                low, high = self.age_span(seg, copy, wait)
                if low is None or high is None:
                    continue
                # The 4-bit round of a copy 12 or more rounds old could alias a later round
                if high >= 12:
                    span[1] += 1
                    continue
                if copy is first and plain:
                    if low >= AGE_DROPPED:
                        span[0] += 1
                        span[1] += 1
                        if self.sc["checks"]["aged_segments"]:
                            self.aged_out.add((link, patch, tag))
                    elif high >= AGE_DROPPED:
                        span[1] += 1
                    if low == high and low in (2, 3):
                        name = f"age {low}"
                    elif low >= 4:
                        name = "age 4 or more"
                    elif low >= AGE_DROPPED:
                        name = "age 3 or 4"
                    elif high >= AGE_DROPPED:
                        name = "age 2 or 3"
                    else:
                        continue
                    self.aged_classes[(link, patch, tag)] = name
                # A later clean copy may be taken as a duplicate first, and a copy that failed
                # its CRC-32, a DROP notice or a disabled entry may meet the round check before
                # the other one, so these widen the range only
                elif high >= AGE_DROPPED:
                    span[1] += 1

    def check_aged_cells(self):
        """No cell of a segment dropped for its age may leave the crossbar before the next round
        of its round slot can have sent one."""
        path = self.path("dump_xbar.txt")
        if not os.path.exists(path):
            raise CheckError("dump_xbar.txt is missing (an aged-segment case needs +xbar_dump)")
        cells = defaultdict(list)
        for cycle, _port, _kind, _last, link, patch, _slot, round_slot in read_rows(path, "dddddddd"):
            cells[(link, patch, round_slot)].append(cycle)
        starts = {r: cycle for r, cycle, _v in self.rounds}
        for link, patch, tag in sorted(self.aged_out):
            seg = self.expected[(link, patch, tag)]
            arrival = min(c.rx_end for c in seg.copies if c.clean)
            reuse = starts.get((tag + 4) & 0xFFFF, self.size)
            end = reuse + self.fwd_delay[link]
            seen = [cycle for cycle in cells.get((link, patch, tag % 4), []) if arrival <= cycle < end]
            self.stats["aged_cells"] += len(seen)
            if seen:
                self.error(f"link {link} patch {patch} round {tag}: {len(seen)} cells left the crossbar from "
                           f"cycle {seen[0]}, after a copy that reached reconstruction 3 or more rounds old "
                           f"(arrived by {arrival}, round slot reused at {reuse})")

    def allowed_records(self, link, seg, T, ts, bitmap=False):
        if seg is None:
            return {kf.REC_MISSING}, "nothing built"
        cutoff = T - kf.CUTOFF
        pipe = self.window(link, seg, bitmap)
        self.window_sizes.append(pipe)
        expect = kf.REC_DROPPED if seg.dropped else seg.record()
        copies = [c for c in seg.copies if c.header is not None]
        clean = [c for c in copies if c.clean]
        hit = any(not c.clean for c in copies)
        allowed = set()
        if clean:
            first = min(c.rx_end for c in clean)
            if first <= cutoff - pipe:
                allowed = {expect}
                reason = "clean copy in time"
            elif first <= cutoff:
                allowed = {expect, kf.REC_LATE, kf.REC_MISSING}
                reason = "clean copy near the cut-off"
                self.in_window = True
            else:
                allowed = {kf.REC_LATE, kf.REC_MISSING}
                reason = "clean copy after the cut-off"
        else:
            allowed = {kf.REC_MISSING}
            reason = "no clean copy" if copies else "never sent"
        # A clean copy in time must be delivered, so a hit copy excuses CORRUPTED only otherwise
        if hit and not (clean and min(c.rx_end for c in clean) <= cutoff - pipe):
            allowed.add(kf.REC_CORRUPTED)
        span_start = min([c.start for c in copies], default=ts)
        span_end = max([c.rx_end or c.end for c in copies], default=T)
        if self.disturbed(link, min(span_start, ts), max(span_end, T)):
            allowed |= {kf.REC_MISSING, kf.REC_CORRUPTED, kf.REC_LATE}
            reason += ", link disturbed"
        return allowed, reason

    def admission(self, port, seg, bitmap, allowed, reason):
        """VOQ admission: a reservation above the cap always fails, and a port named in
        voq_full_ports may find its queue or the link's store full at any time."""
        if seg is None:
            return allowed, reason
        if seg.kind == kf.KIND_DATA:
            # Exact for RAW and bitmap mode, and a lower bound on the length's bound otherwise
            cells = kf.beats(seg.code) + 1 if bitmap else max(1, -(-len(seg.defects) // 4))
            paired = ksc_pair.reservation(seg, bitmap)
            cells = cells if paired is None else paired
            if cells > self.sc["voq_cap"] and allowed & {kf.REC_DATA, kf.REC_DATA_RESET}:
                self.stats["over_cap"] += 1
                allowed = (allowed - {kf.REC_DATA, kf.REC_DATA_RESET}) | {kf.REC_OVERFLOW, kf.REC_MISSING}
                reason += f", needs {cells} cells against a VOQ cap of {self.sc['voq_cap']}"
        if port in self.sc["checks"]["voq_full_ports"]:
            allowed = allowed | {kf.REC_MISSING}
            if seg.kind == kf.KIND_DATA:
                allowed |= {kf.REC_OVERFLOW}
            reason += ", port's queue may be full"
        return allowed, reason

    def raw_admission(self, seg, rec):
        """RAW record rounds whose exact reservation sits at the VOQ cap or above it."""
        cells = max(1, -(-len(seg.defects) // 4))
        if cells == self.sc["voq_cap"] and rec in (kf.REC_DATA, kf.REC_DATA_RESET):
            self.stats["raw_at_cap"] += 1
        elif cells > self.sc["voq_cap"]:
            self.stats["raw_over_cap"] += 1

    def raw_reservation_lines(self):
        """The raw_reservation check: enough RAW rounds at the cap delivered and above it refused,
        and every refusal counted once in OVERFLOW."""
        spec = self.sc["checks"]["raw_reservation"]
        if spec is None:
            return []
        s = self.stats
        values = [self.counters.get(ks.reg_link_counter(link, 9)) for link in range(self.links)]
        lines = [f"RAW reservation       {s['raw_at_cap']} rounds at the cap of {self.sc['voq_cap']} cells "
                 f"delivered, {s['raw_over_cap']} above it, OVERFLOW counted {values}"]
        if s["raw_at_cap"] < spec["at_cap"]:
            self.error(f"{s['raw_at_cap']} RAW rounds whose reservation equals the VOQ cap were delivered, "
                       f"the case needs at least {spec['at_cap']}")
        if s["raw_over_cap"] < spec["over_cap"]:
            self.error(f"{s['raw_over_cap']} RAW rounds need more cells than the VOQ cap, the case needs "
                       f"at least {spec['over_cap']}")
        if None in values:
            self.error("the OVERFLOW counter of a link was not read")
        elif sum(values) != s["raw_over_cap"]:
            self.error(f"OVERFLOW counters {values} add up to {sum(values)}, but {s['raw_over_cap']} RAW "
                       f"rounds need more cells than the VOQ cap")
        return lines

    def stall_hit(self, port, start, end):
        return intervals_hit(self.stalls[port], start, end)

    def check_ports(self):
        sc = self.sc
        self.delivered = set()
        self.worst_latency = None
        self.worst_tx = None
        self.recovered = 0
        self.hit_segments = 0
        self.corrupted_delivered = 0
        period_of = {}
        slots_by_map = {}
        for port in range(self.ports):
            beats = sorted(self.port_dump[port], key=lambda b: b[1])
            releases = [b for b in beats if b[2] == kf.BEAT_RELEASE]
            release_at = {}
            for b in releases:
                if b[3] in release_at:
                    self.error(f"port {port}: two release words for round {b[3]}")
                release_at[b[3]] = b
            expected_rounds = []
            for (r, ts, version), tag in zip(self.rounds, self.round_tags):
                if version is None:
                    continue
                vmap, P, L = version
                # The versions live as long as self.rounds, so their ids stay unique
                entries = slots_by_map.get((id(vmap), port))
                if entries is None:
                    entries = {}
                    for (link, patch), value in vmap.items():
                        if value & 1 and (value >> 6) & 7 == port:
                            entries[(value >> 2) & 0xF] = (link, patch, (value >> 1) & 1)
                    slots_by_map[(id(vmap), port)] = entries
                if not entries:
                    continue
                T = ts + L
                if T >= self.size or any(ts <= c < T for c in self.rx_reset_cycles) or not self.ctrl_at(T):
                    continue
                expected_rounds.append((r, ts, T, P, entries, tag))
                period_of[(port, r)] = P
            seen = set()
            order = [b[1] for b in beats]
            release_cycles = [b[1] for b in releases]
            for index, (r, ts, T, P, entries, tag) in enumerate(expected_rounds):
                self.stats["releases_expected"] += 1
                word = release_at.get(r)
                stalled = self.stall_hit(port, T - P, T + P)
                if word is None:
                    self.error(f"port {port}: no release word for round {r} (due at cycle {T})")
                    continue
                seen.add(r)
                if (word[0] != T or word[1] != T) and not stalled:
                    self.error(f"port {port}: release word of round {r} presented at {word[0]}, taken at "
                               f"{word[1]}, due at {T} (deviation {word[0] - T})")
                elif stalled and word[0] < T:
                    self.error(f"port {port}: release word of round {r} presented early at {word[0]}")
                if not word[4]:
                    self.error(f"port {port}: release word of round {r} without TLAST")
                records = [(word[5] >> (4 * s)) & 0xF for s in range(16)]
                self.stats["releases"] += 1

                # Data beats up to the next release word of this port
                # A round's data ends at the next release word presented, whichever round it is for
                start = bisect.bisect_right(order, word[1])
                following = bisect.bisect_right(release_cycles, word[1])
                stop_cycle = release_cycles[following] if following < len(release_cycles) else None
                stop = bisect.bisect_left(order, stop_cycle) if stop_cycle is not None else len(beats)
                data_beats = [b for b in beats[start:stop] if b[2] in (kf.BEAT_PATCH, kf.BEAT_DEFECT, kf.BEAT_BITMAP)]
                late_beats = [b for b in beats[start:stop] if b[2] == kf.BEAT_LATE]
                for b in late_beats:
                    self.check_late(port, b)
                self.check_round(port, r, ts, T, P, entries, records, data_beats, stalled, tag)
            for r in release_at:
                if r not in seen:
                    self.error(f"port {port}: unexpected release word for round {r} at cycle {release_at[r][1]}")
            first_release = releases[0][1] if releases else None
            for b in beats:
                if first_release is None or b[1] < first_release:
                    if b[2] != kf.BEAT_RELEASE:
                        self.error(f"port {port}: beat {b} before the first release word")

    def check_late(self, port, beat):
        fields = kf.unpack_late_beat(beat[5])
        self.stats["late_beats"] += 1
        if not beat[4]:
            self.error(f"port {port}: late beat without TLAST at {beat[1]}")
        if fields["zero"]:
            self.error(f"port {port}: late beat reserved bits set at {beat[1]}")
        key = (fields["link"], fields["patch"], fields["round"])
        self.late_keys[key] += 1
        if key in self.delivered:
            self.error(f"port {port}: late beat at {beat[1]} for a patch round that was delivered: {key}")
        if key in self.aged_out:
            self.error(f"port {port}: late beat at {beat[1]} for a patch round whose segment reached "
                       f"reconstruction 3 or more rounds old, which must be dropped without a cell: {key}")

    def check_round(self, port, r, ts, T, P, entries, records, data_beats, stalled, tag=None):
        budget = P - 1
        used = 0
        data_slots = []
        for slot in range(16):
            rec = records[slot]
            if slot not in entries:
                if rec != kf.REC_UNUSED:
                    self.error(f"port {port} round {r}: slot {slot} is unused but shows {kf.REC_NAMES[rec] if rec < 11 else rec}")
                continue
            link, patch, bitmap = entries[slot]
            seg = self.expected.get((link, patch, r if tag is None else tag))
            self.in_window = False
            allowed, reason = self.allowed_records(link, seg, T, ts, bitmap)
            allowed, reason = ksc_pair.adjust_records(self, seg, allowed, reason)
            allowed, reason = self.admission(port, seg, bitmap, allowed, reason)
            # A segment dropped for its age makes no cell, so it can't start a LATE round
            if (link, patch, r) in self.aged_out and "disturbed" not in reason:
                allowed = allowed - {kf.REC_LATE}
                reason += ", dropped at reconstruction for its age"
            name = kf.REC_NAMES[rec] if rec < len(kf.REC_NAMES) else str(rec)
            self.release_records[(link, patch, r)] = (name, T - kf.CUTOFF, "disturbed" in reason)
            if rec >= len(kf.REC_NAMES) or rec == kf.REC_UNUSED:
                self.error(f"port {port} round {r} slot {slot}: record {name} is not a used-slot record")
                continue
            self.cause_counts[name] += 1
            if self.in_window:
                self.window_counts[name] += 1
            if seg is not None and seg.copies and not seg.copies[0].clean and seg.kind != kf.KIND_DROP:
                self.hit_segments += 1
                if rec == seg.record():
                    self.recovered += 1
            nbeats = 0
            if seg is not None and seg.kind == kf.KIND_DATA:
                nbeats = 1 + (kf.beats(seg.code) if bitmap else -(-len(seg.defects) // 2))
            if seg is not None and seg.kind == kf.KIND_DATA and seg.coding == kf.CODING_RAW and not bitmap:
                self.raw_admission(seg, rec)
            if rec in (kf.REC_DATA, kf.REC_DATA_RESET):
                if not any(c.clean for c in (seg.copies if seg else [])) and seg is not None:
                    self.corrupted_delivered += 1
                    self.error(f"port {port} round {r} slot {slot}: delivered as data with no clean copy "
                               f"on the channel ({seg})")
                used += nbeats
                data_slots.append((slot, link, patch, bitmap, seg))
                if rec not in allowed:
                    self.error(f"port {port} round {r} slot {slot} (link {link} patch {patch}): {name}, "
                               f"the model allows {sorted(kf.REC_NAMES[a] for a in allowed)} ({reason})")
                continue
            # An OVERFLOW slot adds no beats, so a smaller later slot may still fit
            if rec == kf.REC_OVERFLOW:
                justified = seg is not None and seg.kind == kf.KIND_DATA and (
                    used + nbeats > budget or kf.REC_OVERFLOW in allowed)
                if not justified and not self.sc["checks"]["allow_overflow"]:
                    self.error(f"port {port} round {r} slot {slot}: OVERFLOW with {used} + {nbeats} beats of "
                               f"{budget} ({reason})")
                if self.sc["checks"]["strict_timing"]:
                    self.error(f"port {port} round {r} slot {slot}: OVERFLOW in a strict-timing case")
                continue
            if rec not in allowed:
                self.error(f"port {port} round {r} slot {slot} (link {link} patch {patch}): {name}, "
                           f"the model allows {sorted(kf.REC_NAMES[a] for a in allowed)} ({reason})")
            if self.sc["checks"]["strict_timing"] and rec in (kf.REC_LATE, kf.REC_DROPPED):
                self.error(f"port {port} round {r} slot {slot}: {name} in a strict-timing case")
        if used > budget:
            self.error(f"port {port} round {r}: {used} data beats exceed the budget of {budget}")

        # Data groups in slot order
        i = 0
        for slot, link, patch, bitmap, seg in data_slots:
            key = (link, patch, r)
            if key in self.delivered:
                self.error(f"port {port}: patch round {key} delivered twice")
            self.delivered.add(key)
            self.stats["data_delivered"] += 1
            # The count field holds the defect count in bitmap mode too
            want = [kf.patch_beat(link, patch, r, seg.code, slot, seg.reset, bitmap, len(seg.defects))]
            kinds = [kf.BEAT_PATCH]
            if bitmap:
                words = kf.bitmap_beats(seg.code, seg.defects)
                kinds += [kf.BEAT_BITMAP] * len(words)
            else:
                words = kf.defect_beats(seg.code, patch, r, seg.defects)
                kinds += [kf.BEAT_DEFECT] * len(words)
            want += words
            got = data_beats[i:i + len(want)]
            i += len(want)
            if len(got) < len(want):
                if stalled:
                    self.stats["stall_cut_groups"] += 1
                    continue
                self.error(f"port {port} round {r} slot {slot}: {len(got)} beats, the model expects {len(want)}")
                continue
            for j, (beat, value, kind) in enumerate(zip(got, want, kinds)):
                last = 1 if j == len(want) - 1 else 0
                if beat[2] != kind or beat[3] != r or beat[4] != last or beat[5] != value:
                    self.error(f"port {port} round {r} slot {slot} beat {j}: got kind {beat[2]} round "
                               f"{beat[3]} last {beat[4]} data {beat[5]:016x}, the model expects kind {kind} "
                               f"round {r} last {last} data {value:016x} (link {link} patch {patch}, "
                               f"defects {seg.defects[:8]}{'...' if len(seg.defects) > 8 else ''})")
                    break
            latency = got[-1][1] - seg.last_cycle - self.fwd_delay[link]
            if self.worst_latency is None or latency > self.worst_latency[0]:
                self.worst_latency = (latency, link, patch, r)
            sent_end = getattr(seg, "sent_end", None)
            if sent_end is not None:
                tx = sent_end - seg.last_cycle
                if self.worst_tx is None or tx > self.worst_tx[0]:
                    self.worst_tx = (tx, link, patch, r)
        if i < len(data_beats):
            if not stalled:
                self.error(f"port {port} round {r}: {len(data_beats) - i} data beats more than the model "
                           f"expects, first {data_beats[i]}")

    # Counters
    def check_counters(self):
        values = {}
        for cycle, op, addr, wdata, rdata, err in self.apb:
            if op == "C":
                values[addr] = rdata
        self.counters = values
        if self.rx_resets:
            self.notes.append("counter comparison skipped: the receiver was reset during the run")
            return
        for link in range(self.links):
            # A segment lost to a full segment buffer is missing, so its NAK is allowed
            wrong = self.clean_naks.get(link, [])
            lost = values.get(ks.reg_link_counter(link, 12))
            self.stats["buffer_losses"] += lost or 0
            if lost is None:
                self.error(f"link {link}: BUFFER counter was not read")
            elif len(wrong) > lost:
                cycle, seq, start, end = wrong[0]
                self.error(f"link {link}: {len(wrong)} NAKs name a number whose original arrived clean "
                           f"before them on an undisturbed link, but BUFFER counts only {lost} lost "
                           f"segments; first NAK of {seq} at cycle {cycle} (original sent at {start}, "
                           f"arrived by {end})")
            self.check_disabled(link, values, lost)
            self.check_window(link, values)
            # NAK_SENT counts NAK messages only, not NAK_REPORTs
            naks = values.get(ks.reg_link_counter(link, 5))
            if naks is not None and naks != self.naks.get(link, 0):
                self.error(f"link {link}: NAK_SENT counter {naks}, the return lane carried {self.naks.get(link, 0)} NAKs")
            # Whether the restart after the first reset of both builds is counted is open
            restart = values.get(ks.reg_link_counter(link, 11))
            if restart is None:
                self.error(f"link {link}: RESTART counter was not read")
            elif restart not in (len(self.tx_resets[link]), len(self.tx_resets[link]) + 1):
                self.error(f"link {link}: RESTART counter {restart}, the run had {len(self.tx_resets[link])} "
                           f"transmitter resets")
        ksc_pair.check_counters(self, values)

    def check_window(self, link, values):
        counted = values.get(ks.reg_link_counter(link, 8))
        low, high = self.window_expected.get(link, (0, 0))
        self.stats["window_counted"] += counted or 0
        if not self.sc["checks"]["aged_segments"]:
            return
        if counted is None:
            self.error(f"link {link}: WINDOW counter was not read")
        elif not low <= counted <= high:
            self.error(f"link {link}: WINDOW counter {counted}, the model expects "
                       + (f"{low}" if low == high else f"{low} to {high}")
                       + " segments of rounds 3 or more rounds old")

    def check_disabled(self, link, values, lost):
        """DISABLED counts every segment that passed both checks for a disabled map entry, which a
        clean link makes exact: one per segment with a clean copy (a DROP notice may count too)."""
        patches = {p["patch"] for p in self.sc["patches"] if p["link"] == link and p["enable"]
                   and not p["rx_enable"]}
        if not patches:
            return
        versions = self.versions_by_tag()
        low = high = 0
        for seg in self.segments_of(link):
            version = versions.get(seg.tag)
            if version is None or version[0].get((link, seg.patch), 0) & 1:
                continue
            if any(c.clean for c in seg.copies):
                high += 1
                low += 0 if seg.dropped else 1
        counted = values.get(ks.reg_link_counter(link, 13))
        self.stats["disabled_counted"] += counted or 0
        self.stats["disabled_expected"] += low
        quiet = not any(l == link and items for (l, _d, _lane), items in
                        list(self.flips.items()) + list(self.losses.items())) \
            and not self.tx_resets[link] and not lost
        if counted is None:
            self.error(f"link {link}: DISABLED counter was not read")
        elif quiet and not low <= counted <= high:
            self.error(f"link {link}: DISABLED counter {counted}, the model counts {low} clean segments "
                       f"of disabled map entries" + (f" ({high - low} more DROP notices)" if high > low else ""))

    def summary(self):
        s = self.stats
        lines = [f"rounds checked        {len(self.rounds)}",
                 *(f"commit of round {R} written at cycle {start}: pending clear {lag} cycles after "
                   f"the access phase" for R, start, lag in self.commit_polls),
                 f"release words         {s['releases']} of {s['releases_expected']} expected",
                 f"DATA delivered        {s['data_delivered']}"]
        for name in kf.REC_NAMES[3:]:
            if self.cause_counts.get(name):
                lines.append(f"  {name:<19} {self.cause_counts[name]}")
        rate = (self.recovered / self.hit_segments) if self.hit_segments else None
        lines += [f"blocks parsed         {s['blocks']}",
                  f"segments clean / hit  {self.clean_copies} / {self.hit_copies}",
                  f"replays sent          {s['replays_sent']}",
                  f"return messages       NAK {s['return_01']}, WRITE {s['return_02']}, LANE {s['return_03']}"
                  + (f", NAK_REPORT {s['return_04']}" if s["return_04"] else ""),
                  f"drops sent            {s['drops_sent']}",
                  f"control segments      {s['control_segments']}",
                  f"late beats            {s['late_beats']}",
                  f"hit segments released {self.hit_segments}, recovered {self.recovered}"
                  + (f" (recovery rate {100 * rate:.2f}%)" if rate is not None else " (recovery rate n/a)"),
                  f"corrupted delivered   {self.corrupted_delivered}",
                  f"NAKs for clean copies {s['naks_for_clean']} (segment-buffer losses {s['buffer_losses']})"]
        window = self.sc["checks"]["rx_pipeline"]
        if window == "bound" and self.window_sizes:
            window = (f"{kf.RX_BOUND_BASE} + {kf.RX_BOUND_PER_CELL} x cells + skew + queue wait "
                      f"(up to {self.max_queue_wait}), {min(self.window_sizes)} to {max(self.window_sizes)}")
        released = ", ".join(f"{name} {count}" for name, count in sorted(self.window_counts.items()))
        lines.append(f"receive window        {window} cycles, {sum(self.window_counts.values())} patch rounds "
                     f"with their first clean copy inside it" + (f" ({released})" if released else ""))
        if self.worst_latency:
            lines.append(f"worst latency to port (channel delay excluded) {self.worst_latency[0]} cycles "
                         f"(link {self.worst_latency[1]} patch {self.worst_latency[2]} round {self.worst_latency[3]})")
        if self.worst_tx:
            lines.append(f"worst last beat in to segment end on the lanes {self.worst_tx[0]} cycles")
        target = self.sc["checks"]["recovery_target"]
        if target is not None:
            if rate is None:
                self.error("recovery target set but no corrupted segment was released")
            elif rate < target:
                self.error(f"recovery rate {rate:.4f} is below the target {target}")
        if self.sc["checks"]["latency_target"] is not None or self.sc["checks"]["all_delivered"]:
            import ksc_perf
            if self.sc["checks"]["all_delivered"]:
                lines += ksc_perf.delivery_lines(self)
            if self.sc["checks"]["latency_target"] is not None:
                lines += ksc_perf.latency_lines(self)
        if self.sc["checks"]["rx_delay_bound"]:
            import ksc_perf
            lines += ksc_perf.delay_bound_lines(self)
        aimed = self.sc["checks"]["aimed"]
        if aimed is not None:
            seg = self.expected.get((aimed["link"], aimed["patch"], ks.tag_of_round(self, aimed["round"])))
            clean = [c for c in (seg.copies if seg else []) if c.clean and c.header.replay]
            arrival = min((c.rx_end for c in clean), default=None)
            lines.append(f"aimed retransmission  link {aimed['link']} patch {aimed['patch']} round "
                         f"{aimed['round']}: arrives by {arrival}, cut-off {aimed['margin']} cycles later")
            if arrival != aimed["arrival"]:
                self.error(f"the aimed retransmission arrives by {arrival}, not by {aimed['arrival']} as in "
                           f"the probe run, so the case no longer hits its corner")
        codings = defaultdict(int)
        for seg in sorted(self.expected.values(), key=lambda seg: seg.coding):
            if seg.kind == kf.KIND_DATA:
                codings[kf.CODING_NAMES.get(seg.coding, seg.coding)] += 1
        lines.append("DATA segments built   " + (", ".join(f"{name} {count}" for name, count in codings.items())
                                                  or "none"))
        if s["over_cap"] or self.sc["checks"]["voq_full_ports"]:
            counted = sum(self.counters.get(ks.reg_link_counter(l, 9)) or 0 for l in range(self.links))
            lines.append(f"VOQ admission         {s['over_cap']} patch rounds over the cap, OVERFLOW counted "
                         f"{counted}, ports that may fill {self.sc['checks']['voq_full_ports']}")
        lines += self.raw_reservation_lines()
        if s["disabled_expected"] or s["disabled_counted"]:
            lines.append(f"disabled map entries  {s['disabled_expected']} clean segments, DISABLED counted "
                         f"{s['disabled_counted']}")
        if s["beats_skipped"]:
            lines.append(f"beats skipped         {s['beats_skipped']}")
        lines += self.aged_lines()
        lines += ksc_pair.summary_lines(self)
        lines += ksc_pair.case_checks(self)
        return lines

    def aged_lines(self):
        classes = defaultdict(list)
        for key, name in self.aged_classes.items():
            classes[name].append(key)
        low = sum(span[0] for span in self.window_expected.values())
        high = sum(span[1] for span in self.window_expected.values())
        expected = f"{low}" if low == high else f"{low} to {high}"
        lines = [f"aged segments         first clean copy at reconstruction: "
                 + (", ".join(f"{name} {len(keys)}" for name, keys in sorted(classes.items())) or "none")
                 + f"; WINDOW counted {self.stats['window_counted']}, the model expects {expected}"]
        if self.sc["checks"]["aged_segments"]:
            lines.append(f"  crossbar cells of segments dropped for their age: {self.stats['aged_cells']}")
        for name, keys in sorted(classes.items()):
            records = defaultdict(int)
            for key in keys:
                records[self.release_records.get(key, ("not released",))[0]] += 1
            late = sum(self.late_keys.get(key, 0) for key in keys)
            lines.append(f"  {name:<19} released " + ", ".join(f"{rec} {count}" for rec, count in
                                                             sorted(records.items()))
                         + f", late beats {late}")
        if self.sc["checks"]["aged_segments"]:
            # Cells of a segment taken at age 2 after its cut-off still reach the release store
            for key in classes.get("age 2", []):
                seg = self.expected[key]
                release = self.release_records.get(key)
                arrival = min(c.rx_end for c in seg.copies if c.clean)
                if release and not release[2] and arrival > release[1] and not self.late_keys.get(key):
                    self.error(f"patch round {key} reached reconstruction at age 2, {arrival - release[1]} "
                               f"cycles after its cut-off, but no late beat names it")
            for age in (2, 3):
                if not classes.get(f"age {age}"):
                    self.error(f"no segment reached reconstruction at age {age}, so the case misses its corner")
        return lines

    def run(self):
        self.load()
        self.check_strobes()
        self.check_ingest()
        self.run_tx()
        self.check_lanes()
        self.run_rx_timeline()
        self.check_commit_polls()
        self.queue_waits()
        self.classify_aged()
        self.references = ksc_pair.References(self)
        self.check_ports()
        ksc_pair.check_reports(self)
        if self.sc["checks"]["aged_segments"]:
            self.check_aged_cells()
        self.check_counters()
        return self.summary()
