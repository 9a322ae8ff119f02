"""Ideal stand-in for the testbench and both builds, used only to exercise the checker.

It writes the dump files that a correct run of a scenario could give: every beat taken at
once, segments sent in build order right after they are built, a plain channel, and release
words at exactly ts(r) + L. It has no replay, so a corrupted segment ends as CORRUPTED."""

import os

import numpy as np

import ksc_format as kf
import ksc_scenario as ks
import ksc_tx


def read_stimulus(outdir):
    config = {}
    with open(os.path.join(outdir, "config.txt")) as f:
        for line in f:
            name, index, value = line.split()
            config[(name, int(index))] = int(value)
    apb = []
    with open(os.path.join(outdir, "apb.txt")) as f:
        for line in f:
            at, op, addr, data, mask, err = line.split()
            apb.append((int(at), op, int(addr, 16), int(data, 16), int(mask, 16), int(err, 16)))
    beats = []
    for link in range(config[("links", 0)]):
        rows = []
        with open(os.path.join(outdir, f"beats_{link}.txt")) as f:
            for line in f:
                k, patch, tag, erasure, last, data = line.split()
                rows.append((int(k), int(patch), int(tag), int(erasure), int(last), int(data, 16)))
        beats.append(rows)
    channel = []
    with open(os.path.join(outdir, "channel.txt")) as f:
        for line in f:
            c, kind, link, direction, lane, arg = line.split()
            channel.append((int(c), int(kind), int(link), int(direction), int(lane), int(arg, 16)))
    return config, apb, beats, channel


def run(sc, outdir, mask=3, pairing=None):
    """pairing: None, or {"nak_wait": cycles, "key_interval": rounds} to pair every round that the
    key rules allow, with "ignore_interval" set to plant a fault."""
    config, apb, beat_plan, channel = read_stimulus(outdir)
    links = config[("links", 0)]
    ports = config[("ports", 0)]
    first = config[("first_strobe", 0)]
    period = config[("strobe_period", 0)]
    count = config[("strobes", 0)]
    end_cycle = config[("end_cycle", 0)]
    strobes = [first + k * period for k in range(count)]
    tx_resets = {link: [] for link in range(links)}
    opened = {}
    for c, kind, link, _d, _l, _a in channel:
        if kind == 3:
            opened[link] = c
        elif kind == 4:
            tx_resets[link].append((opened.pop(link), c))

    # APB with fixed costs; a forwarded write is acknowledged 100 cycles after it is sent
    apb_dump = []
    cycle = 30
    for at, op, addr, data, m, err in apb:
        start = strobes[at - 1] + 2 if 0 < at <= count else (end_cycle if at > count else 30)
        cycle = max(cycle, start)
        value = 0
        if op == "P":
            cycle += 100
            value = data
        elif op == "R":
            value = data
        elif op == "C":
            value = 0
            if 0x800 <= addr < 0xC00 and (addr - 0x800) % 64 == 44:
                value = len(tx_resets[(addr - 0x800) // 64]) + 1
        apb_dump.append((cycle, op, addr, data if op == "W" else 0, value, err))
        cycle += 2
    size = max(cycle, end_cycle) + 10

    # Ingest: back to back from the cycle after the strobe
    ingest = []
    for link in range(links):
        rows = []
        busy = 0
        for k, patch, tag, erasure, last, data in beat_plan[link]:
            c = max(busy, strobes[k] + 1)
            if any(a <= c < b + 2 for a, b in tx_resets[link]):
                continue
            rows.append((c, patch, tag, erasure, last, data))
            busy = c + 1
        ingest.append(rows)

    writes = {link: [] for link in range(links)}
    data = {}
    for c, op, addr, wdata, _r, _e in apb_dump:
        if 0x400 <= addr < 0x480 and op == "W":
            link, offset = (addr - 0x400) // 16, addr % 16
            if offset == 0:
                data[link] = wdata
            elif offset == 4:
                writes[link].append((c + 100, wdata & 0xFF, data[link]))

    files = {}
    expected_segments = {}
    for link in range(links):
        epochs = ksc_tx.run_link(link, ingest[link], strobes, tx_resets[link], writes[link])
        words = np.full(size + 512, 0xFFFF, dtype=np.int64)
        bounds = [0] + [b for _a, b in tx_resets[link]]
        ends = [a for a, _b in tx_resets[link]] + [size]
        for epoch, lo, hi in zip(epochs, bounds, ends):
            start = lo + 12
            slots_per_block = 504 if mask == 3 else 252
            blocks = (hi - start + 255) // 256
            slot_cycle = []
            slot_lane = []
            for b in range(blocks):
                base = start + 256 * b
                for i in range(slots_per_block):
                    if mask == 3:
                        slot_cycle.append(base + 4 + i // 2)
                        slot_lane.append(i % 2)
                    else:
                        slot_cycle.append(base + 4 + i)
                        slot_lane.append(0)
            slot_cycle = np.array(slot_cycle, dtype=np.int64)
            slot_lane = np.array(slot_lane, dtype=np.int64)
            stream = np.full(len(slot_cycle), 0xFF, dtype=np.int64)
            position = 0
            spans = []
            ended = {}
            run_length = {}
            for seg in epoch.segments:
                body = kf.segment_bytes(seg.header(), seg.payload)
                seg.loop_pair = False
                if pairing and seg.pair_payload is not None and seg.base is not None:
                    ready = ended.get(id(seg.base), None)
                    interval = run_length.get(seg.patch, 0) < pairing["key_interval"] or pairing.get("ignore_interval")
                    if ready is not None and ready + pairing["nak_wait"] <= seg.build_cycle and interval:
                        body = kf.segment_bytes(seg.pair_header(), seg.pair_payload)
                        seg.loop_pair = True
                run_length[seg.patch] = run_length.get(seg.patch, 0) + 1 if seg.loop_pair else 0
                ready = seg.build_cycle + 5
                position = max(position, int(np.searchsorted(slot_cycle, ready)))
                if position + len(body) > len(stream):
                    break
                stream[position:position + len(body)] = body
                spans.append((position, position + len(body)))
                position += len(body)
                expected_segments[(link, seg.patch, seg.tag)] = (
                    seg, slot_cycle[position - len(body):position], slot_lane[position - len(body):position])
                ended[id(seg)] = int(slot_cycle[position - 1])
            span_index = 0
            for b in range(blocks):
                base = start + 256 * b
                s = b * slots_per_block
                while span_index < len(spans) and spans[span_index][1] <= s:
                    span_index += 1
                pointer = 0
                if span_index < len(spans) and spans[span_index][0] < s < spans[span_index][1]:
                    after = spans[span_index][1] - s
                    pointer = after if after < slots_per_block else kf.POINTER_NONE
                for lane in range(2):
                    mk = kf.marker(1 if b < 8 else 0, mask, lane, pointer)
                    for i in range(4):
                        words[base + i] = (words[base + i] & ~(0xFF << (8 * lane))) | (mk[i] << (8 * lane))
                chunk = stream[s:s + slots_per_block]
                if mask == 3:
                    lo_bytes = chunk[0::2]
                    hi_bytes = chunk[1::2]
                    words[base + 4:base + 256] = lo_bytes | (hi_bytes << 8)
                else:
                    words[base + 4:base + 256] = chunk | (0xFF << 8)
        files[link] = words[:size]

    # Channel
    delays = {link: config[("fwd_delay", link)] for link in range(links)}
    rx = {}
    for link in range(links):
        sent = files[link]
        got = np.full(size, 0xFFFF, dtype=np.int64)
        valid = np.full(size, 3, dtype=np.int64)
        flipped = sent.copy()
        for c, kind, l, d, lane, arg in channel:
            if kind == 0 and l == link and d == 0 and c < size:
                flipped[c] ^= arg << (8 * lane)
        dly = delays[link]
        got[dly:] = flipped[:size - dly]
        rx[link] = (got, valid)

    # Releases
    version_map = {}
    latency = sc["latency"]
    for p in sc["patches"]:
        if p["enable"]:
            version_map.setdefault(p["port"], {})[p["slot"]] = (p["link"], p["patch"], p["bitmap"])
    port_rows = {o: [] for o in range(ports)}
    rx_commit_round = None
    for c, op, addr, wdata, _r, _e in apb_dump:
        if op == "W" and addr == ks.REG_COMMIT and rx_commit_round is None:
            rx_commit_round = wdata
    for k, ts in enumerate(strobes):
        r = (sc["first_round"] + k) & 0xFFFF
        if not kf.round_after(r, rx_commit_round):
            continue
        T = ts + latency
        if T >= size - 2000:
            continue
        for o, slots in version_map.items():
            records = 0
            cursor = T + 1
            used = 0
            beats_out = []
            for slot in sorted(slots):
                link, patch, bitmap = slots[slot]
                found = expected_segments.get((link, patch, r))
                rec = kf.REC_MISSING
                if found is not None:
                    seg, cycles, lanes = found
                    end = int(cycles[-1])
                    rx_words, _v = rx[link]
                    d = delays[link]
                    sent_bytes = (files[link][cycles] >> (8 * lanes)) & 0xFF
                    got_bytes = (rx_words[cycles + d] >> (8 * lanes)) & 0xFF
                    clean = bool(np.all(sent_bytes == got_bytes))
                    base = expected_segments.get((link, patch, (r - 1) & 0xFFFF))
                    if not clean:
                        rec = kf.REC_CORRUPTED
                    elif getattr(seg, "loop_pair", False) and (base is None or base[0] is not seg.base):
                        rec = kf.REC_REFERENCE
                    elif end + d > T - kf.CUTOFF - 40:
                        rec = kf.REC_LATE
                    else:
                        rec = seg.record()
                    if rec in (kf.REC_DATA, kf.REC_DATA_RESET):
                        need = 1 + (kf.beats(seg.code) if bitmap else -(-len(seg.defects) // 2))
                        if used + need > sc["period"] - 1:
                            rec = kf.REC_OVERFLOW
                        else:
                            used += need
                    if rec in (kf.REC_DATA, kf.REC_DATA_RESET):
                        beats_out.append((kf.BEAT_PATCH, 0 if (seg.defects or bitmap) else 1,
                                          kf.patch_beat(link, patch, r, seg.code, slot, seg.reset, bitmap,
                                                        len(seg.defects))))
                        words_out = (kf.bitmap_beats(seg.code, seg.defects) if bitmap
                                     else kf.defect_beats(seg.code, patch, r, seg.defects))
                        kind = kf.BEAT_BITMAP if bitmap else kf.BEAT_DEFECT
                        for j, w in enumerate(words_out):
                            beats_out.append((kind, 1 if j == len(words_out) - 1 else 0, w))
                records |= rec << (4 * slot)
            port_rows[o].append((T, T, kf.BEAT_RELEASE, r, 1, records))
            for kind, last, w in beats_out:
                port_rows[o].append((cursor, cursor, kind, r, last, w))
                cursor += 1

    # PAIR and REFERENCE counters, from the rounds paired above
    paired = {link: 0 for link in range(links)}
    for seg, _cycles, _lanes in expected_segments.values():
        if getattr(seg, "loop_pair", False):
            paired[seg.link] += 1
    for index, (c, op, addr, wdata, value, err) in enumerate(apb_dump):
        if op == "C" and 0x800 <= addr < 0xC00 and (addr - 0x800) % 64 == 56:
            apb_dump[index] = (c, op, addr, wdata, paired[(addr - 0x800) // 64], err)

    # Files
    def write(name, rows, fmt):
        with open(os.path.join(outdir, name), "w") as f:
            for row in rows:
                f.write(fmt(row) + "\n")

    write("dump_strobe.txt", strobes, lambda c: f"{c}")
    for link in range(links):
        write(f"dump_ingest_{link}.txt", ingest[link],
              lambda r: f"{r[0]} {r[1]} {r[2]} {r[3]} {r[4]} {r[5]:016x}")
        sent = files[link]
        idx = np.flatnonzero(sent != 0xFFFF)
        write(f"dump_lane_tx_{link}.txt", idx, lambda c, s=sent: f"{c} {int(s[c]):04x}")
        got, valid = rx[link]
        idx = np.flatnonzero((got != 0xFFFF) | (valid != 3))
        write(f"dump_lane_rx_{link}.txt", idx, lambda c, g=got, v=valid: f"{c} {int(g[c]):04x} {int(v[c])}")
        write(f"dump_ret_tx_{link}.txt", [], str)
        write(f"dump_ret_rx_{link}.txt", [], str)
    for o in range(ports):
        write(f"dump_port_{o}.txt", port_rows[o],
              lambda r: f"{r[0]} {r[1]} {r[2]} {r[3]} {r[4]} {r[5]:016x}")
    write("dump_apb.txt", apb_dump, lambda r: f"{r[0]} {r[1]} {r[2]:03x} {r[3]:08x} {r[4]:08x} {r[5]:x}")
    write("dump_end.txt", [("end_cycle", size - 1), ("tb_errors", 0)], lambda r: f"{r[0]} {r[1]}")
