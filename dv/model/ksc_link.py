"""Link byte stream parser: blocks, markers, lanes, segments and return-lane messages."""

import bisect

import numpy as np

import ksc_format as kf


class Copy:
    """One segment (or fragment) found in a sent lane stream."""

    __slots__ = ("header", "check_ok", "payload", "crc_ok", "start", "end", "positions", "truncated",
                 "clean", "rx_end", "epoch", "expected", "raw")

    def __init__(self):
        self.truncated = False
        self.clean = None
        self.rx_end = None
        self.expected = None
        self.crc_ok = False
        self.payload = b""


class LinkParser:
    """Parses the sent stream of one transmitter, one epoch (reset to reset) at a time."""

    def __init__(self, link, lane_words, errors, lane_count=2):
        self.link = link
        self.words = lane_words
        self.errors = errors
        self.lane_count = lane_count
        self.copies = []
        self.blocks = 0
        self.masks = {}
        self.idle_bytes = 0

    def error(self, text):
        self.errors.append(f"link {self.link}: {text}")

    def lane_byte(self, offset, lane):
        return (int(self.words[offset]) >> (8 * lane)) & 0xFF

    def parse_epoch(self, first, last, epoch, restart_expected=True):
        words = self.words
        span = words[first:last]
        low = span & 0xFF
        candidates = np.flatnonzero(low == kf.SYNC)
        start = None
        for c in candidates:
            off = first + int(c)
            if off + 4 > last:
                break
            if kf.unpack_marker([self.lane_byte(off + i, 0) for i in range(4)]) is not None:
                start = off
                break
        if start is None:
            if np.any(span != 0xFFFF):
                self.error(f"no marker found in cycles {first}..{last} but the lanes are not idle")
            return
        early = np.flatnonzero(words[first:start] != 0xFFFF)
        if early.size:
            self.error(f"non-idle word before the first marker at cycle offset {first + int(early[0])}")

        # Blocks and logical bytes
        data_bytes, cycles, lanes, block_of, block_starts, block_info = [], [], [], [], [], []
        block = 0
        position = 0
        offset = start
        while offset + kf.MARKER_BYTES <= last:
            markers = []
            for lane in range(2):
                fields = kf.unpack_marker([self.lane_byte(offset + i, lane) for i in range(4)])
                if fields is None:
                    self.error(f"bad marker on lane {lane} at word offset {offset}")
                elif fields["lane"] != lane:
                    self.error(f"marker on lane {lane} carries lane number {fields['lane']} at {offset}")
                markers.append(fields)
            good = [m for m in markers if m]
            if not good:
                break
            mask = good[0]["mask"]
            for m in good:
                if m["mask"] != mask:
                    self.error(f"lane masks differ in the markers at {offset}")
                wanted = 1 if (block < kf.RESTART_BLOCKS and restart_expected) else 0
                if m["restart"] != wanted:
                    self.error(f"restart flag {m['restart']} in block {block} after reset at {offset}")
            if mask == 0:
                self.error(f"active-lane mask 0 at {offset}")
            self.masks[offset] = mask
            end = min(offset + kf.BLOCK_WORDS, last)
            body = np.arange(offset + 4, end)
            block_starts.append(position)
            block_info.append((offset, markers, end - offset == kf.BLOCK_WORDS))
            body_words = words[offset + 4:end]
            if mask == 3:
                pair = np.stack([body_words & 0xFF, body_words >> 8], axis=1).ravel()
                data_bytes.append(pair)
                cycles.append(np.repeat(body, 2))
                lanes.append(np.tile(np.array([0, 1]), len(body)))
                count = 2 * len(body)
            else:
                active = 0 if mask & 1 else 1
                data_bytes.append((body_words >> (8 * active)) & 0xFF)
                cycles.append(body)
                lanes.append(np.full(len(body), active))
                other = (body_words >> (8 * (1 - active))) & 0xFF
                bad = np.flatnonzero(other != kf.IDLE)
                if bad.size:
                    self.error(f"inactive lane {1 - active} not idle at word offset {int(body[bad[0]])}")
                count = len(body)
            block_of.append(np.full(count, block))
            position += count
            block += 1
            offset += kf.BLOCK_WORDS
        if offset < last and np.any(words[offset:last] != 0xFFFF):
            self.error(f"words after the last block of the epoch at offset {offset}")
        self.blocks += block

        # Segments
        if not data_bytes:
            return
        stream = np.concatenate(data_bytes)
        cycles = np.concatenate(cycles)
        lanes = np.concatenate(lanes)
        block_of = np.concatenate(block_of)
        nonidle = np.flatnonzero(stream != kf.IDLE)
        total = len(stream)
        spans = []
        i = 0
        while True:
            k = bisect.bisect_left(nonidle, i)
            if k >= len(nonidle):
                break
            i = int(nonidle[k])
            if i + kf.HEADER_BYTES > total:
                copy = Copy()
                copy.truncated = True
                copy.header, copy.check_ok, copy.raw = None, False, stream[i:].tolist()
                copy.start, copy.end, copy.epoch = int(cycles[i]), int(cycles[-1]), epoch
                copy.positions = (cycles[i:], lanes[i:])
                self.copies.append(copy)
                break
            head = stream[i:i + 5].tolist()
            header, check_ok, valid = kf.unpack_header(head)
            if not valid:
                self.error(f"invalid header {bytes(head).hex()} at cycle {int(cycles[i])} lane {int(lanes[i])}")
                next_block = block_of[i] + 1
                if next_block >= len(block_starts):
                    break
                pointer = block_info[next_block][1][0]
                pointer = pointer["pointer"] if pointer else 0
                i = block_starts[next_block] + (0 if pointer == kf.POINTER_NONE else pointer)
                continue
            size = kf.HEADER_BYTES + header.length + kf.CRC_BYTES
            copy = Copy()
            copy.header = header
            copy.check_ok = True
            copy.epoch = epoch
            copy.start = int(cycles[i])
            if i + size > total:
                copy.truncated = True
                copy.raw = stream[i:].tolist()
                copy.positions = (cycles[i:], lanes[i:])
                copy.end = int(cycles[-1])
                self.copies.append(copy)
                break
            raw = stream[i:i + size].tolist()
            copy.raw = raw
            copy.payload = bytes(raw[5:5 + header.length])
            copy.crc_ok = kf.crc32(raw[:-4]) == int.from_bytes(bytes(raw[-4:]), "little")
            if not copy.crc_ok:
                self.error(f"CRC-32 of a sent segment is wrong at cycle {int(cycles[i])}: {header}")
            copy.positions = (cycles[i:i + size], lanes[i:i + size])
            copy.end = int(cycles[i + size - 1])
            self.copies.append(copy)
            spans.append((i, i + size))
            i += size

        # Marker pointers
        span_index = 0
        for b, (offset, markers, full) in enumerate(block_info):
            s = block_starts[b]
            length = (block_starts[b + 1] if b + 1 < len(block_starts) else total) - s
            while span_index < len(spans) and spans[span_index][1] <= s:
                span_index += 1
            expected = {0}
            if span_index < len(spans) and spans[span_index][0] < s < spans[span_index][1]:
                after = spans[span_index][1] - s
                if after < length:
                    expected = {after}
                # A segment ending on the block's last byte: either reading is taken
                elif after == length:
                    expected = {after, kf.POINTER_NONE}
                else:
                    expected = {kf.POINTER_NONE}
            mask = self.masks[offset]
            for lane, m in enumerate(markers):
                if m and (mask >> lane) & 1 and m["pointer"] not in expected:
                    self.error(f"marker pointer {m['pointer']} at word offset {offset} lane {lane}, "
                               f"expected {sorted(expected)}")


def parse_return(link, words, first, last, errors, restart_expected=True):
    """Return-lane stream of one receiver epoch. Returns a list of (cycle, message bytes)."""
    messages = []
    span = words[first:last]
    candidates = np.flatnonzero(span == kf.SYNC)
    start = None
    for c in candidates:
        off = first + int(c)
        if off + 4 <= last and kf.unpack_marker(words[off:off + 4].tolist()) is not None:
            start = off
            break
    if start is None:
        if np.any(span != kf.IDLE):
            errors.append(f"return lane {link}: no marker in cycles {first}..{last}")
        return messages
    data, cycles = [], []
    block = 0
    offset = start
    while offset + 4 <= last:
        fields = kf.unpack_marker(words[offset:offset + 4].tolist())
        if fields is None:
            errors.append(f"return lane {link}: bad marker at {offset}")
            break
        wanted = 1 if (block < kf.RESTART_BLOCKS and restart_expected) else 0
        if fields["restart"] != wanted or fields["mask"] != 1 or fields["lane"] != 0:
            errors.append(f"return lane {link}: marker fields {fields} in block {block} at {offset}")
        end = min(offset + kf.BLOCK_WORDS, last)
        data.extend(words[offset + 4:end].tolist())
        cycles.extend(range(offset + 4, end))
        block += 1
        offset += kf.BLOCK_WORDS
    i = 0
    while i < len(data):
        if data[i] == kf.IDLE:
            i += 1
            continue
        size = kf.MSG_BYTES.get(data[i])
        if size is None:
            errors.append(f"return lane {link}: unknown message type {data[i]:02x} at {cycles[i]}")
            i += 1
            continue
        if i + size > len(data):
            break
        msg = data[i:i + size]
        if kf.crc8(msg[:-1]) != msg[-1]:
            errors.append(f"return lane {link}: bad message check {bytes(msg).hex()} at {cycles[i]}")
        messages.append((cycles[i], msg))
        i += size
    return messages
