"""Load and latency figures of a back-to-back run: full-width scenarios, crossbar exit latency and the
delivery check of the density sweep."""

import os
from collections import defaultdict

import ksc_check
import ksc_format as kf
import ksc_scenario as ks

FULL_LINKS = 8
FULL_PORTS = 8
CELL_FINAL = 2

# Receive counters that must stay at zero when every round is delivered
LINK_LOSS_COUNTERS = {1: "HEADER_BAD", 2: "CRC_BAD", 3: "MISSING", 7: "NUMBERING", 8: "WINDOW",
                      9: "OVERFLOW", 12: "BUFFER"}
PORT_LOSS_COUNTERS = {1: "STALL_DROPS", 2: "LATE", 3: "ERASURES", 5: "BUDGET"}
PORT_DELIVERED = 4


# A forwarded write takes about 115 cycles with the default channel, so the set-up of 8 links
# needs far less than the generator's default allowance
WRITE_CYCLES = 250


def full_width(name, seed, rounds, lanes, density, patches=16, distance=25, mode=None, period=360,
               latency=1080, checks=None, description=""):
    """Scenario with every link in use and patch p of link l on port (l + p) mod 8, slot 2l + p / 8,
    so each port takes the same number of patches from every link."""
    entries = []
    for link in range(FULL_LINKS):
        for patch in range(patches):
            entry = {"link": link, "patch": patch, "distance": distance,
                     "port": (link + patch) % FULL_PORTS, "slot": 2 * link + patch // 8}
            if mode is not None:
                entry["mode"] = mode
            entries.append(entry)
    scenario = {"name": name, "description": description, "seed": seed, "rounds": rounds,
                "links": FULL_LINKS, "ports": FULL_PORTS, "lanes": lanes, "period": period,
                "latency": latency, "density": density, "write_cycles": WRITE_CYCLES,
                "checks": dict(checks or {}), "patches": entries}
    return scenario


# Delivery at load
def delivery_lines(checker):
    """Every used slot of every round must be DATA, with no loss counted by the receiver."""
    lines = []
    lost = {name: count for name, count in checker.cause_counts.items()
            if name not in ("DATA", "DATA_RESET") and count}
    delivered = checker.stats["data_delivered"]
    expected = checker.stats["releases_expected"]
    lines.append(f"patch rounds released as DATA {delivered}, other records {sum(lost.values())}")
    for name, count in sorted(lost.items()):
        checker.error(f"{count} patch rounds released as {name}, every round must be delivered at this load")
    if checker.stats["late_beats"]:
        checker.error(f"{checker.stats['late_beats']} late beats")
    if checker.stats["drops_sent"]:
        checker.error(f"the transmitters sent {checker.stats['drops_sent']} DROP notices")
    if expected == 0 or delivered == 0:
        checker.error("no release was checked")

    counters = getattr(checker, "counters", {})
    port_delivered = 0
    totals = defaultdict(int)
    for link in range(checker.links):
        for index, name in LINK_LOSS_COUNTERS.items():
            value = counters.get(ks.reg_link_counter(link, index))
            if value is None:
                checker.error(f"link {link}: counter {name} was not read")
            elif value:
                totals[name] += value
                checker.error(f"link {link}: counter {name} is {value}")
    for port in range(checker.ports):
        for index, name in PORT_LOSS_COUNTERS.items():
            value = counters.get(ks.reg_port_counter(port, index))
            if value is None:
                checker.error(f"port {port}: counter {name} was not read")
            elif value:
                totals[name] += value
                checker.error(f"port {port}: counter {name} is {value}")
        value = counters.get(ks.reg_port_counter(port, PORT_DELIVERED))
        if value is None:
            checker.error(f"port {port}: counter DELIVERED was not read")
        else:
            port_delivered += value
    if port_delivered != delivered:
        checker.error(f"the ports count {port_delivered} patch rounds delivered, the dumps show {delivered}")
    lost_text = ", ".join(f"{name} {count}" for name, count in sorted(totals.items())) or "all zero"
    lines.append(f"receiver loss counters over all links and ports: {lost_text}; DELIVERED {port_delivered}")

    codings = defaultdict(int)
    for seg in checker.expected.values():
        if seg.kind == kf.KIND_DATA:
            codings[seg.coding] += 1
    names = {kf.CODING_RAW: "RAW", kf.CODING_SPARSE: "SPARSE"}
    names.update({k: f"RICE{k}" for k in kf.RICE_KS})
    lines.append("DATA segments by coding " + ", ".join(f"{names.get(c, c)} {n}" for c, n in sorted(codings.items())))
    checker.codings = {names.get(c, c): n for c, n in codings.items()}
    want = checker.sc["checks"].get("coding")
    if want is not None:
        other = sum(n for c, n in checker.codings.items() if c != want)
        if other or not checker.codings.get(want):
            checker.error(f"the case wants every DATA segment in {want}, the model built {checker.codings}")
    return lines


# Crossbar exit latency
def read_exits(checker):
    """Cycle of every cell that ends a patch round, per (link, patch, round slot), in cycle order."""
    path = checker.path("dump_xbar.txt")
    if not os.path.exists(path):
        raise ksc_check.CheckError("dump_xbar.txt is missing (the testbench needs +xbar_dump)")
    exits = defaultdict(list)
    cells = 0
    for cycle, _port, kind, last, link, patch, _slot, round_slot in ksc_check.read_rows(path, "dddddddd"):
        cells += 1
        if last or kind == CELL_FINAL:
            exits[(link, patch, round_slot)].append(cycle)
    return exits, cells


def exit_samples(checker):
    """Every patch round released as DATA, matched to the first cell ending it out of the crossbar
    after its last ingest beat: (latency, link, patch, tag, parts, last beat, exit, segment)."""
    exits, cells = read_exits(checker)
    used = defaultdict(int)
    samples = []
    unmatched = []
    for (link, patch, tag), seg in sorted(checker.expected.items(), key=lambda item: item[1].last_cycle or 0):
        if seg.kind != kf.KIND_DATA or (link, patch, tag) not in checker.delivered:
            continue
        key = (link, patch, tag % 4)
        queue = exits.get(key, [])
        position = used[key]
        while position < len(queue) and queue[position] <= seg.last_cycle:
            position += 1
        if position >= len(queue):
            unmatched.append((link, patch, tag))
            continue
        used[key] = position + 1
        leave = queue[position]
        copy = next((c for c in seg.copies if c.clean and c.header is not None and not c.header.replay), None)
        delay = checker.fwd_delay[link]
        parts = None
        if copy is not None:
            parts = (copy.start - seg.last_cycle, copy.end - copy.start + 1, leave - copy.rx_end)
        samples.append((leave - seg.last_cycle - delay, link, patch, tag, parts, seg.last_cycle, leave, seg))
    if unmatched:
        checker.error(f"{len(unmatched)} delivered patch rounds have no last cell out of the crossbar, "
                      f"first {unmatched[0]}")
    return samples, cells


def delay_bound_lines(checker):
    """Receive path delay of every delivered patch round, from its clean copy's last byte at the
    pins to its last cell out of the crossbar, against the specification's bound for its cells."""
    samples, cells = exit_samples(checker)
    bitmap = {}
    for p in checker.sc["patches"]:
        bitmap[(p["link"], p["patch"])] = p["bitmap"]
    over = []
    worst = None
    for sample in samples:
        _value, link, patch, tag, parts, _entered, leave, seg = sample
        if parts is None:
            continue
        delay = parts[2]
        bound = checker.window(link, seg, bitmap.get((link, patch), False))
        if worst is None or delay - bound > worst[0] - worst[1]:
            worst = (delay, bound, link, patch, tag)
        if delay > bound:
            over.append((delay, bound, link, patch, tag))
    lines = [f"receive path delay    {len(samples)} patch rounds, {len(over)} over the bound"]
    # A backlog in the receiver shows as a delay that grows over the segments of a link's round
    rounds = defaultdict(list)
    for sample in samples:
        if sample[4] is not None:
            rounds[(sample[1], sample[3])].append((sample[5], sample[4][2]))
    growth = [sorted(delays)[-1][1] - sorted(delays)[0][1] for delays in rounds.values() if len(delays) > 1]
    if growth:
        lines.append(f"  last segment of a link's round against its first: mean {sum(growth) / len(growth):+.1f}, "
                     f"worst {max(growth):+d} cycles")
    if worst is not None:
        lines.append(f"  worst against the bound: {worst[0]} cycles against {worst[1]} (link {worst[2]} "
                     f"patch {worst[3]} round {worst[4]})")
    if not samples:
        checker.error("no patch round was measured against the receive path bound")
    if over and checker.sc["checks"]["rx_delay_bound"] == "report":
        lines.append("  reported only: this case does not hold the receiver to the bound")
    elif over:
        first = max(over, key=lambda o: o[0] - o[1])
        checker.error(f"{len(over)} patch rounds took longer than the receive path bound from the pins to "
                      f"the crossbar exit, worst {first[0]} cycles against {first[1]} (link {first[2]} "
                      f"patch {first[3]} round {first[4]})")
    return lines


def latency_lines(checker):
    """Latency from a patch round's last beat into the encoder to its last cell out of the crossbar,
    channel delay excluded, for every patch round released as DATA."""
    samples, cells = exit_samples(checker)
    samples = [s[:7] for s in samples]
    lines = [f"crossbar cells dumped {cells}, patch rounds measured {len(samples)}"]
    if not samples:
        checker.error("no patch round was measured")
        return lines
    values = sorted(s[0] for s in samples)
    worst = max(samples, key=lambda s: s[0])
    mean = sum(values) / len(values)
    percentile = values[min(len(values) - 1, int(0.999 * len(values)))]
    lines.append(f"latency to crossbar exit (channel delay excluded): worst {worst[0]} cycles "
                 f"(link {worst[1]} patch {worst[2]} round {worst[3]}), mean {mean:.1f}, "
                 f"99.9th percentile {percentile}")
    # The same figure for a link's whole round and for the round over every link
    for label, group in (("per link round", lambda s: (s[1], s[3])), ("per round, all links", lambda s: s[3])):
        spans = defaultdict(lambda: [None, None, 0])
        for value, link, patch, tag, parts, entered, leave in samples:
            span = spans[group((value, link, patch, tag))]
            span[0] = entered if span[0] is None else max(span[0], entered)
            span[1] = leave if span[1] is None else max(span[1], leave)
            span[2] = checker.fwd_delay[link]
        figures = [leave - entered - delay for entered, leave, delay in spans.values()]
        lines.append(f"  {label:<44} worst {max(figures)}, mean {sum(figures) / len(figures):.1f}")
    with_parts = [s for s in samples if s[4] is not None]
    if with_parts:
        for index, label in enumerate(("last beat in to first byte on the lane",
                                       "segment on the lane, first to last byte",
                                       "last byte at the receiver to crossbar exit")):
            column = [s[4][index] for s in with_parts]
            lines.append(f"  {label:<44} mean {sum(column) / len(column):6.1f}, max {max(column)}")
        if worst[4] is not None:
            lines.append(f"  worst patch round: {worst[4][0]} + {worst[4][1]} + {worst[4][2]} cycles "
                         f"(plus the channel delay {checker.fwd_delay[worst[1]]})")
    checker.latency = {"worst": worst[0], "mean": mean, "count": len(samples)}
    target = checker.sc["checks"]["latency_target"]
    if worst[0] > target:
        checker.error(f"worst latency {worst[0]} cycles is above the target of {target}")
    return lines
