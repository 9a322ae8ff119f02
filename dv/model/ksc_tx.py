"""Transmit reference: ingest outcome rules, history, coding choice and sequence numbers."""

import bisect

import ksc_format as kf

HISTORY_RESET, HISTORY_VALID, HISTORY_INVALID = 0, 1, 2

# A readout-flagged round leaves the history invalid even when it is reported as HISTORY
# (rule 3 before rule 4). The specification's reason for rule 4 covers this case too.
FLAG_INVALIDATES_AFTER_HISTORY = True


class Segment:
    """One expected DATA or ERASURE segment of a link, in build order."""

    def __init__(self, link, seq, kind, coding, reset, patch, code, tag, defects, payload):
        self.link = link
        self.seq = seq
        self.kind = kind
        self.coding = coding
        self.reset = reset
        self.patch = patch
        self.code = code
        self.tag = tag
        self.defects = defects
        # Bytes rather than a list of ints, so that a long run's segments fit in memory
        self.payload = bytes(payload)
        self.first_cycle = None
        self.last_cycle = None
        self.deadline_ref = None
        self.build_cycle = None
        self.epoch = None
        # PAIR alternative of a DATA round that may pair, and the round it is coded against
        self.pair_payload = None
        self.pair_mode = kf.PAIR_OFF
        self.base = None
        self.sent_pair = None
        # What the checker finds on the lanes, set here so that every segment keeps the same compact
        # attribute layout (one added later gives each of millions of segments a dictionary of its own)
        self.copies = []
        self.dropped = False
        self.sent_end = None

    def header(self, replay=0):
        return kf.Header(self.kind, self.coding, replay, self.reset, self.patch, self.code,
                         self.tag & 0xF, self.seq, len(self.payload))

    def pair_header(self, replay=0):
        return kf.Header(self.kind, kf.CODING_PAIR, replay, 0, self.patch, self.code,
                         self.tag & 0xF, self.seq, len(self.pair_payload))

    def record(self):
        if self.kind == kf.KIND_DATA:
            return kf.REC_DATA_RESET if self.reset else kf.REC_DATA
        return kf.CAUSE_RECORD[self.coding]

    def __repr__(self):
        return (f"segment(link {self.link} patch {self.patch} tag {self.tag} seq {self.seq} "
                f"kind {self.kind} coding {self.coding})")


class PatchConfig:
    __slots__ = ("enable", "code", "mode", "history_reset", "pair_mode")

    def __init__(self, value=0):
        self.enable = value & 1
        self.code = (value >> 1) & 0xF
        self.mode = (value >> 5) & 3
        self.history_reset = (value >> 7) & 1
        self.pair_mode = (value >> 8) & 3


class TxState:
    def __init__(self):
        self.ctrl = 0
        self.staged = [0] * 16
        self.old = [PatchConfig() for _ in range(16)]
        self.new = [PatchConfig() for _ in range(16)]
        self.switch = None
        # Versions are numbered by the COMMITs applied, the new one being number commits
        self.commits = 0
        self.pending_reset = [None] * 16
        # Last round known to have begun, and whether a round 4 to 2^15 - 1 after R has begun
        self.begun = None
        self.settled = False
        self.history = [HISTORY_RESET] * 16
        self.previous_tag = [None] * 16
        # Measurement results as integers, bit i for stabilizer i
        self.results = [0] * 16
        self.open = None
        self.discard = None
        self.seq = 0
        self.last_built = [None] * 16

    def begin(self, round_number):
        self.begun = round_number
        if self.switch is not None and 4 <= ((round_number - self.switch) & 0xFFFF) < 0x8000:
            self.settled = True

    def strobe(self):
        if self.begun is not None:
            self.begin((self.begun + 1) & 0xFFFF)

    def version(self, tag):
        if self.switch is not None and (self.settled or kf.round_after(tag, self.switch)):
            return self.commits
        return self.commits - 1

    def config(self, tag, patch):
        return self.new[patch] if self.version(tag) == self.commits else self.old[patch]

    def write(self, addr, data):
        if addr == 0x00:
            self.ctrl = data & 1
        elif 0x10 <= addr < 0x20:
            self.staged[addr - 0x10] = data & 0x3FF
        elif addr == 0x04:
            switch = data & 0xFFFF
            staged = [PatchConfig(v) for v in self.staged]
            if any(c.enable and not 1 <= c.code <= 12 for c in staged):
                return
            self.commits += 1
            for patch in range(16):
                if staged[patch].history_reset or staged[patch].code != self.new[patch].code:
                    self.pending_reset[patch] = self.commits
            self.old = self.new
            self.new = staged
            self.switch = switch
            self.settled = False


def pair_alternative(seg, previous, pair_mode):
    """Gives a DATA round its PAIR payload where the ingest-level rules let it pair: pair mode not
    OFF, round r - 1 built as DATA with tag r - 1 and the same distance, no reset bit, and under
    AUTO strictly shorter than the independent coding (under ALWAYS not longer than RAW). The key
    rules that depend on timing are left to the checker."""
    seg.pair_mode = pair_mode if pair_mode in (kf.PAIR_AUTO, kf.PAIR_ALWAYS) else kf.PAIR_OFF
    if previous is None or previous.kind != kf.KIND_DATA or previous.code != seg.code:
        return
    if previous.tag != ((seg.tag - 1) & 0xFFFF):
        return
    seg.base = previous
    if seg.pair_mode == kf.PAIR_OFF or seg.reset:
        return
    size = kf.pair_size(seg.code, previous.defects, seg.defects)
    if seg.pair_mode == kf.PAIR_AUTO and size >= len(seg.payload):
        return
    if seg.pair_mode == kf.PAIR_ALWAYS and size > kf.raw_bytes(seg.code):
        return
    seg.pair_payload = bytes(kf.encode_pair(seg.code, previous.defects, seg.defects))


class Epoch:
    def __init__(self, start, end):
        self.start = start
        self.end = end
        self.segments = []


class OpenRound:
    def __init__(self, patch, tag, version, config, cycle, strobe):
        self.patch = patch
        self.tag = tag
        self.version = version
        self.config = config
        self.code = config.code
        self.beats = kf.beats(self.code)
        self.words = []
        self.flag = False
        self.first_cycle = cycle
        self.last_cycle = cycle
        self.deadline_ref = strobe


def unpack_words(words, n):
    value = 0
    for index, word in enumerate(words):
        value |= int(word) << (64 * index)
    return value & ((1 << n) - 1)


def set_bits(value):
    out = []
    while value:
        low = value & -value
        out.append(low.bit_length() - 1)
        value ^= low
    return out


def run_link(link, beats, strobes, resets, writes, stats=None):
    """Replays the ingest of one transmitter and returns its epochs of expected segments.

    beats: (cycle, patch, tag, erasure, last, data) as accepted; strobes: strobe cycles;
    resets: (assert, release) cycles; writes: (cycle, addr, data) transmit register writes."""
    stats = stats if stats is not None else {}
    for key in ("discarded_disabled", "discarded_tlast", "discarded_ctrl"):
        stats.setdefault(key, 0)
    events = []
    for cycle in strobes:
        events.append((cycle, 1, "strobe", None))
    for start, end in resets:
        events.append((start, 0, "reset", end))
    for cycle, addr, data in writes:
        events.append((cycle, 2, "write", (addr, data)))
    for beat in beats:
        events.append((beat[0], 3, "beat", beat))
    events.sort(key=lambda e: (e[0], e[1]))

    epochs = [Epoch(0, None)]
    state = TxState()

    def last_strobe(cycle):
        i = bisect.bisect_right(strobes, cycle)
        return strobes[i - 1] if i else None

    def build(rnd, cycle, incomplete):
        patch = rnd.patch
        pending = state.pending_reset[patch]
        if pending is not None and rnd.version >= pending:
            state.history[patch] = HISTORY_RESET
            state.pending_reset[patch] = None
        n = kf.stabilizers(rnd.code)
        history = state.history[patch]
        if incomplete:
            kind, coding, reset, defects = kf.KIND_ERASURE, kf.CAUSE_INCOMPLETE, 0, []
            state.history[patch] = HISTORY_INVALID
        else:
            results = unpack_words(rnd.words, n)
            previous = state.previous_tag[patch]
            out_of_order = previous is None or rnd.tag != ((previous + 1) & 0xFFFF)
            if history == HISTORY_INVALID or (history == HISTORY_VALID and out_of_order):
                kind, coding, reset, defects = kf.KIND_ERASURE, kf.CAUSE_HISTORY, 0, []
                invalid = rnd.flag and FLAG_INVALIDATES_AFTER_HISTORY
                state.history[patch] = HISTORY_INVALID if invalid else HISTORY_VALID
            elif rnd.flag:
                kind, coding, reset, defects = kf.KIND_ERASURE, kf.CAUSE_READOUT, 0, []
                state.history[patch] = HISTORY_INVALID
            else:
                base = state.results[patch] if history == HISTORY_VALID else 0
                defects = set_bits((results ^ base) & ((1 << n) - 1))
                reset = 1 if history == HISTORY_RESET else 0
                mode = rnd.config.mode
                coding = kf.choose_coding(rnd.code, defects, mode)
                kind = kf.KIND_DATA
                state.history[patch] = HISTORY_VALID
            state.results[patch] = results
        state.previous_tag[patch] = rnd.tag
        payload = kf.encode_payload(rnd.code, coding, defects) if kind == kf.KIND_DATA else []
        seg = Segment(link, state.seq, kind, coding, reset, patch, rnd.code, rnd.tag, defects, payload)
        if kind == kf.KIND_DATA:
            pair_alternative(seg, state.last_built[patch], rnd.config.pair_mode)
        state.last_built[patch] = seg
        seg.first_cycle = rnd.first_cycle
        seg.last_cycle = rnd.last_cycle
        seg.deadline_ref = rnd.deadline_ref
        seg.build_cycle = cycle
        seg.epoch = len(epochs) - 1
        epochs[-1].segments.append(seg)
        state.seq = (state.seq + 1) % kf.SEQ_SPACE

    for cycle, _order, what, arg in events:
        if what == "reset":
            epochs[-1].end = cycle
            epochs.append(Epoch(arg, None))
            state = TxState()
            continue
        if what == "write":
            state.write(*arg)
            continue
        if what == "strobe":
            state.strobe()
            if state.open is not None:
                build(state.open, cycle, True)
                state.open = None
            continue

        # Strobes sort ahead of beats, so a strobe in this cycle has already begun the round after
        # the one known before the cycle, and its round counts for this beat's version
        _cycle, patch, tag, erasure, last, data = arg
        state.begin(tag)
        if not state.ctrl:
            stats["discarded_ctrl"] += 1
            continue
        # A beat of a disabled patch is dropped before the completeness rules, so we let it
        # leave an open round of another patch untouched (the specification does not say).
        version = state.version(tag)
        cfg = state.config(tag, patch)
        if not cfg.enable:
            stats["discarded_disabled"] += 1
            continue
        if state.discard is not None:
            if state.discard == (patch, tag):
                stats["discarded_tlast"] += 1
                if last:
                    state.discard = None
                continue
            state.discard = None
        # The beat that cuts a round short starts a round of its own
        if state.open is not None and (state.open.patch, state.open.tag) != (patch, tag):
            build(state.open, cycle, True)
            state.open = None
        # The round keeps the version of its first beat for its mode, pair mode and pending
        # reset (a reading, which matters only for a COMMIT applied inside a round)
        if state.open is None:
            state.open = OpenRound(patch, tag, version, cfg, cycle, last_strobe(cycle))
        rnd = state.open
        rnd.words.append(data)
        rnd.flag = rnd.flag or bool(erasure)
        rnd.last_cycle = cycle
        expected = rnd.beats
        index = len(rnd.words) - 1
        if last and index < expected - 1:
            build(rnd, cycle, True)
            state.open = None
        elif index == expected - 1:
            build(rnd, cycle, not last)
            state.open = None
            if not last:
                state.discard = (patch, tag)
    return epochs
