"""Kagu-SCL link and port formats: sizes, checks, headers, payload codings, beats."""

import math
import zlib

import numpy as np

# Segment kinds, codings and causes
KIND_DATA, KIND_ERASURE, KIND_DROP, KIND_CONTROL = 0, 1, 2, 3
CODING_RAW, CODING_SPARSE, CODING_PAIR = 0, 1, 7
RICE_KS = (2, 3, 4, 5, 6)
CODING_NAMES = {CODING_RAW: "RAW", CODING_SPARSE: "SPARSE", 2: "RICE2", 3: "RICE3", 4: "RICE4", 5: "RICE5", 6: "RICE6",
                CODING_PAIR: "PAIR"}
INNER_NONE = 0
INNER_BITS = 3
INNER_NAMES = {INNER_NONE: "NONE", CODING_SPARSE: "SPARSE", 2: "RICE2", 3: "RICE3", 4: "RICE4", 5: "RICE5",
               6: "RICE6"}
CAUSE_READOUT, CAUSE_INCOMPLETE, CAUSE_HISTORY = 0, 1, 2
CONTROL_STATUS, CONTROL_WRITE_ACK = 0, 1

MODE_AUTO, MODE_RAW, MODE_SPARSE, MODE_RICE = 0, 1, 2, 3
MODE_NAMES = {"auto": MODE_AUTO, "raw": MODE_RAW, "sparse": MODE_SPARSE, "rice": MODE_RICE}
PAIR_OFF, PAIR_AUTO, PAIR_ALWAYS = 0, 1, 2
PAIR_NAMES = {"off": PAIR_OFF, "auto": PAIR_AUTO, "always": PAIR_ALWAYS}

# Release records
REC_UNUSED, REC_DATA, REC_DATA_RESET, REC_MISSING, REC_CORRUPTED = 0, 1, 2, 3, 4
REC_DROPPED, REC_READOUT, REC_INCOMPLETE, REC_OVERFLOW, REC_LATE, REC_HISTORY = 5, 6, 7, 8, 9, 10
REC_REFERENCE = 11
REC_NAMES = ["UNUSED", "DATA", "DATA_RESET", "MISSING", "CORRUPTED", "DROPPED", "READOUT",
             "INCOMPLETE", "OVERFLOW", "LATE", "HISTORY", "REFERENCE"]
CAUSE_RECORD = {CAUSE_READOUT: REC_READOUT, CAUSE_INCOMPLETE: REC_INCOMPLETE,
                CAUSE_HISTORY: REC_HISTORY}

# Port beat kinds
BEAT_RELEASE, BEAT_PATCH, BEAT_DEFECT, BEAT_BITMAP, BEAT_LATE = 0, 1, 2, 3, 4

IDLE = 0xFF
SYNC = 0xF6
BLOCK_WORDS = 256
MARKER_BYTES = 4
POINTER_NONE = 0x3FF
RESTART_BLOCKS = 8
HEADER_BYTES = 5
CRC_BYTES = 4
MAX_PAYLOAD = 78
SEQ_SPACE = 128
CUTOFF = 32
# Receive path bound, lane pins to the final cell at the release store, K cells with 8 links contending
RX_BOUND_BASE = 20
RX_BOUND_PER_CELL = 8

# Wait behind earlier segments of the link (Receive path delay): the head reaches reconstruction
# 7 cycles after the last byte, and each earlier segment still there holds it for its own time
RX_HEAD_CYCLES = 7
DECODE_PER_CYCLE = 4
DECODE_CODED_MIN = 1
DECODE_CODED_CYCLES = 1
DECODE_RAW_CYCLES = 0
# A code longer than this takes a decoder cycle of its own, and so does every run of this many ones
DECODE_LONG_CODE = 16
DECODE_UNARY_RUN = 64
FRONT_CYCLES = 2
STATUS_CYCLES = 2
# Not stated: cycles from the decoder's last cycle to the last cell enqueued, which a bitmap
# segment waits for (the decoder and record mapper part of the 10 cycles to the first cell)
BITMAP_DRAIN_CYCLES = 8

MSG_NAK, MSG_WRITE, MSG_LANE, MSG_NAK_REPORT = 0x01, 0x02, 0x03, 0x04
MSG_BYTES = {MSG_NAK: 3, MSG_WRITE: 8, MSG_LANE: 3, MSG_NAK_REPORT: 3}


# Patch geometry
def distance_code(distance):
    if distance % 2 == 0 or not 3 <= distance <= 25:
        raise ValueError(f"distance {distance} is not odd 3 to 25")
    return (distance - 1) // 2


def code_distance(code):
    return 2 * code + 1


def stabilizers(code):
    d = code_distance(code)
    return d * d - 1


def beats(code):
    return -(-stabilizers(code) // 64)


def raw_bytes(code):
    return -(-stabilizers(code) // 8)


def index_width(code):
    return math.ceil(math.log2(stabilizers(code)))


def coordinates(code, index):
    n = stabilizers(code)
    width = code + 1
    half = n // 2
    stype = 0 if index < half else 1
    j = index % half
    return stype, j // width, j % width


# Checks
def crc_bits(bits, poly, width):
    """Bitwise CRC, initial value 0, no reflection, no final XOR, bits most significant first."""
    reg = 0
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    for bit in bits:
        feedback = ((reg & top) != 0) ^ bit
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly
    return reg


def crc8_bitwise(data):
    bits = [(byte >> (7 - i)) & 1 for byte in data for i in range(8)]
    return crc_bits(bits, 0x07, 8)


def crc7_bitwise(fields33):
    bits = [(fields33 >> (32 - i)) & 1 for i in range(33)]
    return crc_bits(bits, 0x09, 7)


# Both CRCs start at 0 with no final XOR, so they are linear in the message and can be read from
# tables: CRC-8 one byte at a time, CRC-7 as the XOR of one entry per byte of the 33 fields bits
CRC8_TABLE = [crc8_bitwise([value]) for value in range(256)]
CRC7_TABLES = [[crc7_bitwise(value << (8 * chunk)) for value in range(256)] for chunk in range(5)]


def crc8(data):
    reg = 0
    for byte in data:
        reg = CRC8_TABLE[reg ^ byte]
    return reg


def crc7_fields(fields33):
    tables = CRC7_TABLES
    return (tables[0][fields33 & 0xFF] ^ tables[1][(fields33 >> 8) & 0xFF] ^ tables[2][(fields33 >> 16) & 0xFF]
            ^ tables[3][(fields33 >> 24) & 0xFF] ^ tables[4][(fields33 >> 32) & 1])


def crc32(data):
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


# Segment header
class Header:
    __slots__ = ("kind", "coding", "replay", "reset", "patch", "distance", "round", "seq", "length")

    def __init__(self, kind, coding, replay, reset, patch, distance, round_, seq, length):
        self.kind = kind
        self.coding = coding
        self.replay = replay
        self.reset = reset
        self.patch = patch
        self.distance = distance
        self.round = round_
        self.seq = seq
        self.length = length

    def fields(self):
        return ((self.kind << 31) | (self.coding << 28) | (self.replay << 27) | (self.reset << 26)
                | (self.patch << 22) | (self.distance << 18) | ((self.round & 0xF) << 14)
                | ((self.seq & 0x7F) << 7) | self.length)

    def pack(self):
        fields = self.fields()
        value = (fields << 7) | crc7_fields(fields)
        return list(value.to_bytes(5, "big"))

    def key(self):
        return (self.kind, self.coding, self.reset, self.patch, self.distance, self.round, self.seq,
                self.length)

    def __repr__(self):
        return (f"Header(kind={self.kind} coding={self.coding} replay={self.replay} "
                f"reset={self.reset} patch={self.patch} dist={self.distance} round={self.round} "
                f"seq={self.seq} len={self.length})")


def unpack_header(data):
    """Returns (header, check_ok, valid) for 5 header bytes."""
    value = int.from_bytes(bytes(data[:5]), "big")
    fields = value >> 7
    check_ok = crc7_fields(fields) == (value & 0x7F)
    header = Header((fields >> 31) & 3, (fields >> 28) & 7, (fields >> 27) & 1, (fields >> 26) & 1,
                    (fields >> 22) & 0xF, (fields >> 18) & 0xF, (fields >> 14) & 0xF,
                    (fields >> 7) & 0x7F, fields & 0x7F)
    return header, check_ok, check_ok and header_fields_valid(header)


def header_fields_valid(h):
    if h.kind == KIND_CONTROL:
        if h.coding == CONTROL_STATUS:
            return h.length == 8
        if h.coding == CONTROL_WRITE_ACK:
            return h.length == 4
        return False
    if not 1 <= h.distance <= 12:
        return False
    if h.kind == KIND_ERASURE:
        return h.coding <= 2 and h.length == 0
    if h.kind == KIND_DROP:
        return h.coding == 0 and h.length == 0
    if h.coding == CODING_RAW:
        return h.length == raw_bytes(h.distance)
    if h.coding == CODING_PAIR:
        return 1 <= h.length <= raw_bytes(h.distance)
    return h.length <= raw_bytes(h.distance)


def segment_bytes(header, payload):
    body = header.pack() + list(payload)
    return body + list(crc32(body).to_bytes(4, "little"))


# Bit streams, least significant bit first
def stream_bits(payload):
    return [(byte >> i) & 1 for byte in payload for i in range(8)]


# Payload codings
def encode_raw(code, defects):
    events = np.zeros(raw_bytes(code) * 8, dtype=np.uint8)
    events[list(defects)] = 1
    return [int(sum(int(events[8 * b + i]) << i for i in range(8))) for b in range(raw_bytes(code))]


def decode_raw(code, payload):
    bits = stream_bits(payload)
    n = stabilizers(code)
    return [i for i in range(n) if bits[i]]


def _pack(value, bits, pad):
    total = -(-bits // 8) * 8
    if pad:
        value |= ((1 << (total - bits)) - 1) << bits
    return list(value.to_bytes(total // 8, "little"))


def encode_sparse(code, defects):
    width = index_width(code)
    value = 0
    for position, index in enumerate(defects):
        value |= index << (width * position)
    return _pack(value, width * len(defects), 0)


def decode_sparse(code, payload):
    bits = stream_bits(payload)
    width = index_width(code)
    out = []
    pos = 0
    while pos + width <= len(bits):
        value = sum(bits[pos + i] << i for i in range(width))
        if out and value <= out[-1]:
            break
        out.append(value)
        pos += width
    return out


def encode_rice(k, defects):
    value = 0
    bits = 0
    previous = -1
    low_mask = (1 << k) - 1
    for index in defects:
        gap = index - previous - 1
        quotient = gap >> k
        value |= (((1 << quotient) - 1) | ((gap & low_mask) << (quotient + 1))) << bits
        bits += quotient + 1 + k
        previous = index
    return _pack(value, bits, 1)


def decode_rice(k, payload):
    bits = stream_bits(payload)
    out = []
    pos = 0
    previous = -1
    while True:
        quotient = 0
        while pos < len(bits) and bits[pos] == 1:
            quotient += 1
            pos += 1
        if pos >= len(bits):
            break
        pos += 1
        if pos + k > len(bits):
            break
        low = sum(bits[pos + i] << i for i in range(k))
        pos += k
        previous = previous + 1 + ((quotient << k) | low)
        out.append(previous)
    return out


def rice_bits(k, defects):
    total = 0
    previous = -1
    for index in defects:
        gap = index - previous - 1
        total += (gap >> k) + 1 + k
        previous = index
    return total


def rice_sizes(defects):
    """Bits of the RICE k payload for every k of RICE_KS, from one pass over the gaps."""
    gaps = []
    previous = -1
    for index in defects:
        gaps.append(index - previous - 1)
        previous = index
    count = len(gaps)
    return [sum(gap >> k for gap in gaps) + count * (1 + k) for k in RICE_KS]


def coding_sizes(code, defects):
    """Payload bytes of coding 0 (RAW), 1 (SPARSE) and 2..6 (RICE k)."""
    sizes = [raw_bytes(code), -(-len(defects) * index_width(code) // 8)]
    sizes += [-(-bits // 8) for bits in rice_sizes(defects)]
    return sizes


def choose_coding(code, defects, mode):
    sizes = coding_sizes(code, defects)
    if mode == MODE_AUTO:
        best = min(range(7), key=lambda c: (sizes[c], c))
    elif mode == MODE_RAW:
        best = CODING_RAW
    elif mode == MODE_SPARSE:
        best = CODING_SPARSE
    else:
        best = min(range(2, 7), key=lambda c: (sizes[c], c))
    if sizes[best] > sizes[CODING_RAW]:
        best = CODING_RAW
    return best


def encode_payload(code, coding, defects):
    if coding == CODING_RAW:
        return encode_raw(code, defects)
    if coding == CODING_SPARSE:
        return encode_sparse(code, defects)
    return encode_rice(coding, defects)


def decode_payload(code, coding, payload):
    if coding == CODING_RAW:
        return decode_raw(code, payload)
    if coding == CODING_SPARSE:
        return decode_sparse(code, payload)
    return decode_rice(coding, payload)


# Pair coding
def inner_bits(code, inner, events):
    if inner == INNER_NONE:
        return 0
    if inner == CODING_SPARSE:
        return len(events) * index_width(code)
    return rice_bits(inner, events)


def pair_inner(code, new):
    """Inner coding of the new events: the fewest bits, ties to the lowest inner code."""
    if not new:
        return INNER_NONE
    bits = [len(new) * index_width(code)] + rice_sizes(new)
    return CODING_SPARSE + bits.index(min(bits))


def pair_split(previous, current):
    """Repeat mask (one bit per element of D(r - 1) in ascending order) and the new events."""
    now = set(current)
    mask = [1 if index in now else 0 for index in sorted(previous)]
    new = sorted(now - set(previous))
    return mask, new


def pair_bits(code, previous, current):
    mask, new = pair_split(previous, current)
    return INNER_BITS + len(mask) + inner_bits(code, pair_inner(code, new), new)


def pair_size(code, previous, current):
    return -(-pair_bits(code, previous, current) // 8)


def encode_pair(code, previous, current):
    mask, new = pair_split(previous, current)
    inner = pair_inner(code, new)
    value = inner
    position = INNER_BITS
    for bit in mask:
        value |= bit << position
        position += 1
    if inner == INNER_NONE:
        return _pack(value, position, 0)
    body = encode_payload(code, inner, new)
    bits = inner_bits(code, inner, new)
    value |= (int.from_bytes(bytes(body), "little") & ((1 << bits) - 1)) << position
    # SPARSE pads with zeros and RICE with ones, as in an independent payload
    return _pack(value, position + bits, 0 if inner == CODING_SPARSE else 1)


def decode_pair(code, previous, payload):
    """Events of a PAIR round from the receiver's copy of D(r - 1), or None when the mask does not
    fit the payload. Inner code 7 reads as NONE."""
    bits = stream_bits(payload)
    m = len(previous)
    if INNER_BITS + m > len(bits):
        return None
    inner = bits[0] | (bits[1] << 1) | (bits[2] << 2)
    repeats = [index for j, index in enumerate(sorted(previous)) if bits[INNER_BITS + j]]
    rest = bits[INNER_BITS + m:]
    new = []
    if inner not in (INNER_NONE, CODING_PAIR) and rest:
        tail = [sum(rest[8 * b + i] << i for i in range(8) if 8 * b + i < len(rest))
                for b in range(-(-len(rest) // 8))]
        # The tail is read bit by bit, so a last byte shorter than 8 bits is padded for the reader
        # with the coding's own pad value, which ends the stream the same way
        if len(rest) % 8:
            pad = 0 if inner == CODING_SPARSE else 1
            fill = ((1 << (8 - len(rest) % 8)) - 1) << (len(rest) % 8) if pad else 0
            tail[-1] |= fill
        n = stabilizers(code)
        if inner == CODING_SPARSE:
            width = index_width(code)
            found = []
            for position in range(0, len(rest) - width + 1, width):
                value = sum(rest[position + i] << i for i in range(width))
                if found and value <= found[-1]:
                    break
                found.append(value)
        else:
            found = decode_rice(inner, tail)
        for index in found:
            if index >= n:
                break
            new.append(index)
    return sorted(set(repeats) | set(new))


def pair_reservation(code, reference_count, inner, length):
    """Cells that a PAIR segment reserves in record mode."""
    if inner in (INNER_NONE, CODING_PAIR):
        shortest = None
    elif inner == CODING_SPARSE:
        shortest = index_width(code)
    else:
        shortest = inner + 1
    added = 0 if shortest is None else max(0, 8 * length - INNER_BITS - reference_count) // shortest
    cells = max(1, -(-(reference_count + added) // 4))
    return min(cells, -(-stabilizers(code) // 4))


# Markers and return-lane messages
def marker(restart, mask, lane, pointer):
    data = [SYNC, (restart << 7) | (mask << 5) | (lane << 4) | ((pointer >> 8) & 3), pointer & 0xFF]
    return data + [crc8(data)]


def unpack_marker(data):
    """Returns dict of fields, or None if sync, check or reserved bits are wrong."""
    if len(data) < 4 or data[0] != SYNC or crc8(data[:3]) != data[3] or data[1] & 0x0C:
        return None
    return {"restart": data[1] >> 7, "mask": (data[1] >> 5) & 3, "lane": (data[1] >> 4) & 1,
            "pointer": ((data[1] & 3) << 8) | data[2]}


def message(kind, *fields):
    data = [kind] + list(fields)
    return data + [crc8(data)]


# Port beats
def patch_beat(link, patch, round_, code, slot, reset, bitmap, count):
    return ((link << 61) | (patch << 57) | ((round_ & 0xFFFF) << 41) | (code << 37) | (slot << 33)
            | (reset << 32) | (bitmap << 31) | (count << 21))


def unpack_patch_beat(value):
    return {"link": value >> 61, "patch": (value >> 57) & 0xF, "round": (value >> 41) & 0xFFFF,
            "distance": (value >> 37) & 0xF, "slot": (value >> 33) & 0xF, "reset": (value >> 32) & 1,
            "bitmap": (value >> 31) & 1, "count": (value >> 21) & 0x3FF, "zero": value & 0x1FFFFF}


def defect_record(code, patch, round_, index):
    stype, y, x = coordinates(code, index)
    return (1 << 31) | (stype << 30) | (patch << 26) | ((round_ & 0xFFFF) << 10) | (y << 5) | x


def defect_beats(code, patch, round_, defects):
    records = [defect_record(code, patch, round_, i) for i in defects]
    if len(records) % 2:
        records.append(0)
    return [records[i] | (records[i + 1] << 32) for i in range(0, len(records), 2)]


def bitmap_beats(code, defects):
    words = [0] * beats(code)
    for index in defects:
        words[index // 64] |= 1 << (index % 64)
    return words


def unpack_late_beat(value):
    return {"link": value >> 61, "patch": (value >> 57) & 0xF, "round": (value >> 41) & 0xFFFF,
            "slot": (value >> 37) & 0xF, "status": (value >> 33) & 0xF, "zero": value & ((1 << 33) - 1)}


def round_after(a, b):
    """True when round a is at or after round b, modulo 2^16."""
    return ((a - b) & 0xFFFF) < 0x8000


def decode_cycles(coding, code, defects):
    """Decoder time of one DATA segment in reconstruction, from its start to the next start."""
    if coding == CODING_RAW:
        return sum(raw_word_cycles(code, defects)) + DECODE_RAW_CYCLES
    if coding == CODING_SPARSE:
        width = index_width(code)
        length = -(-len(defects) * width // 8)
        # A zero field in the padding ends the stream and is read as a field
        fields = len(defects) + (1 if defects and 8 * length - len(defects) * width >= width else 0)
        extra = 0
    else:
        fields = extra = 0
        previous = -1
        for index in defects:
            gap = index - previous - 1
            previous = index
            if (gap >> coding) + 1 + coding > DECODE_LONG_CODE:
                extra += 1
            else:
                fields += 1
            extra += (gap >> coding) // DECODE_UNARY_RUN
    return max(DECODE_CODED_MIN, -(-fields // DECODE_PER_CYCLE)) + extra + DECODE_CODED_CYCLES


def raw_word_cycles(code, defects):
    counts = [0] * beats(code)
    for index in defects:
        counts[index // 64] += 1
    return [max(1, -(-b // DECODE_PER_CYCLE)) for b in counts]


def hold_cycles(coding, code, defects, length):
    """Cycles a DATA segment holds its link's reconstruction: its decoder time, or the front end's
    2 cycles after its last word went in, whichever is longer."""
    decoder = decode_cycles(coding, code, defects)
    if coding == CODING_RAW:
        words = raw_word_cycles(code, defects)
        last_in = sum(words[:-1])
    else:
        last_in = max(0, -(-length // 8) - 1)
    return max(decoder, last_in + FRONT_CYCLES)
