"""Scenario loading and stimulus generation for the back-to-back testbench."""

import copy
import json
import os

import numpy as np

import ksc_format as kf

# Receive registers
REG_ID, REG_CTRL, REG_PERIOD, REG_LATENCY, REG_ROUND = 0x000, 0x004, 0x008, 0x00C, 0x010
REG_RETRY_BUDGET, REG_LANE_CFG, REG_LANE_ALLOW, REG_VOQ_CAP = 0x014, 0x018, 0x01C, 0x020
REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_COMMIT, REG_LANE_STATUS = 0x024, 0x028, 0x02C, 0x030
REG_CYCLE, REG_FWD_CFG = 0x034, 0x038
LINK_COUNTERS, PORT_COUNTERS = 14, 6

# Transmit registers
TX_CTRL, TX_SEND_DEADLINE, TX_RETRY_HORIZON, TX_COMMIT, TX_PATCH_BASE = 0x00, 0x01, 0x02, 0x04, 0x10
TX_KEY_INTERVAL, TX_NAK_WAIT = 0x05, 0x06
KEY_INTERVAL_RESET, NAK_WAIT_RESET = 8, 1024
# Link counters PAIR and REFERENCE, read only in scenarios that use pair coding
PAIR_LINK_COUNTERS = 16


def reg_map(link, patch):
    return 0x100 + 4 * (16 * link + patch)


def reg_fwd(link, offset):
    return 0x400 + 16 * link + offset


def reg_link_counter(link, index):
    return 0x800 + 64 * link + 4 * index


def reg_port_counter(port, index):
    return 0xC00 + 32 * port + 4 * index


TOP_DEFAULTS = {
    "name": None, "description": "", "seed": None, "rounds": None, "first_round": 0,
    "links": 1, "ports": 1, "num_links": 8, "num_ports": 8, "lanes": 2,
    "period": 360, "strobe_period": None, "latency": 1024, "retry_budget": 512, "voq_cap": 256,
    "lane_cfg": None, "send_deadline": None, "retry_horizon": 65535, "density": 0.01,
    "bursts": None, "missing": 0.0, "incomplete": 0.0, "readout": 0.0, "patches": None,
    "channel": None, "channels": None, "events": None, "random_init": 0, "checks": None,
    "initial_results": "zero", "layout": None, "aim": None, "commit_round": None,
}
PATCH_DEFAULTS = {"link": None, "patch": None, "distance": None, "mode": "auto", "density": None,
                  "port": 0, "slot": None, "bitmap": False, "enable": True, "rx_enable": None}
CHANNEL_DEFAULTS = {"link": None, "fwd_delay": 40, "ret_delay": 40, "fwd_skew": 0,
                    "word_error_rate": 0.0, "ret_error_rate": 0.0, "error_lanes": [0, 1]}
CHECK_DEFAULTS = {"strict_timing": False, "recovery_target": None, "latency_target": None,
                  "allow_overflow": False, "rx_pipeline": "bound", "aimed": None}
LAYOUT_DEFAULTS = {"ports": "spread", "distances": "mixed", "hot_density": None, "hot_distance": 25}
LANE_CFG_DEFAULTS = {"bad": 3, "good": 2, "invalid": 64}
CHECK_DEFAULTS.update({"all_delivered": False, "coding": None, "voq_full_ports": [], "rx_delay_bound": False})
CHECK_DEFAULTS.update({"aged_segments": False})
CHECK_DEFAULTS.update({"raw_reservation": None})
TOP_DEFAULTS.update({"write_cycles": None, "idle": None})
TOP_DEFAULTS.update({"pair": "off", "key_interval": None, "nak_wait": None, "measurement_share": 0.0,
                     "data_share": 0.0, "aim_nak": None})
PATCH_DEFAULTS.update({"pair": None})
CHECK_DEFAULTS.update({"pair_when_certain": True, "pair_min": None, "pair_none_min": None,
                       "reference_releases": None, "messages": None, "back_to_back": None,
                       "drops_min": None, "replay_after_next": None})
CHECK_DEFAULTS.update({"loss_chain": None, "voq_cap_pair": None, "drop_after_decision": None, "pair_windows": None,
                       "rx_enable_pair": None, "pair_bitmap_min": None, "pair_none_distances": None,
                       "pair_adjacent_min": None})
EVENT_KEYS = {
    "flip": {"link", "dir", "lane", "mask", "offset"},
    "segment_flip": {"link", "patch", "byte", "mask", "copy", "find_pair"},
    "segment_lane_loss": {"link", "patch", "byte", "copy", "lane", "length", "mode"},
    "lane_loss": {"link", "dir", "lane", "length", "mode", "offset"},
    "tx_reset": {"link", "length", "offset", "reconfigure_after"},
    "rx_reset": {"length", "offset", "reconfigure_after"},
    "stall": {"port", "length", "offset"},
    "missing": {"link", "patch"},
    "readout": {"link", "patch"},
    "incomplete": {"link", "patch", "shape"},
    "config": {"switch_after", "patches", "period", "latency", "side", "apply_poll"},
    "rx_ctrl": {"enable", "offset"},
    "round_write": {"shift", "readout"},
    "message_flip": {"link", "patch", "message", "byte", "after"},
}
CONFIG_PATCH_KEYS = {"link", "patch", "distance", "mode", "port", "slot", "bitmap", "enable",
                     "rx_enable", "history_reset", "pair"}
# Events that act on one patch round, or on every patch of the link in that round with "all"
ROUND_EVENTS = ("missing", "readout", "incomplete")

RESET_CYCLES = 20
# Receive allowance in the default SEND_DEADLINE, unchanged from the earlier fixed window
RX_PIPELINE_ALLOWANCE = 96
# Largest SEND_DEADLINE the transmitter takes
TX_SEND_DEADLINE_MAX = 965
POLL_TIMEOUT = 200000
TX_RELOCK_ROUNDS = 4


class ScenarioError(Exception):
    pass


def _fill(obj, defaults, what):
    unknown = set(obj) - set(defaults)
    if unknown:
        raise ScenarioError(f"{what}: unknown keys {sorted(unknown)}")
    out = dict(defaults)
    out.update(obj)
    return out


def load(path):
    with open(path) as handle:
        raw = json.load(handle)
    return normalize(raw)


def layout_patches(sc):
    """Patch list of a full-width layout: every link of the case carries 16 patches."""
    layout = _fill(sc["layout"], LAYOUT_DEFAULTS, "layout")
    ports = sc["ports"]
    if ports != 8:
        raise ScenarioError("layout: needs 8 ports")
    patches = []
    for link in range(sc["links"]):
        for patch in range(16):
            if layout["distances"] == "mixed":
                distance = 3 + 2 * ((patch + 3 * link) % 12)
            else:
                distance = int(layout["distances"])
            entry = {"link": link, "patch": patch, "distance": distance}

            # spread: two patches of every link on each port, neighbours on different ports
            if layout["ports"] == "spread":
                entry["port"] = (link + patch) % 8
                entry["slot"] = 2 * link + (1 if patch >= 8 else 0)
            # pairs: patches 2o and 2o + 1 of every link on port o, so all links land together
            elif layout["ports"] == "pairs":
                entry["port"] = patch // 2
                entry["slot"] = 2 * link + patch % 2
            # hot: patches 0 and 1 of every link on port 0, the other 112 on ports 1 to 7
            elif layout["ports"] == "hot":
                if patch < 2:
                    entry["port"] = 0
                    entry["slot"] = 2 * link + patch
                    entry["distance"] = layout["hot_distance"]
                    if layout["hot_density"] is not None:
                        entry["density"] = layout["hot_density"]
                else:
                    index = 14 * link + patch - 2
                    entry["port"] = 1 + index % 7
                    entry["slot"] = index // 7
            else:
                raise ScenarioError(f"layout: ports {layout['ports']!r}")
            patches.append(entry)
    return patches


def normalize(raw):
    sc = _fill(raw, TOP_DEFAULTS, "scenario")
    if sc["layout"] is not None:
        if sc["patches"] is not None:
            raise ScenarioError("scenario: give either 'layout' or 'patches'")
        sc["patches"] = layout_patches(sc)
    for key in ("name", "seed", "rounds", "patches"):
        if sc[key] is None:
            raise ScenarioError(f"scenario: '{key}' is required")
    if sc["strobe_period"] is None:
        sc["strobe_period"] = sc["period"]
    sc["lane_cfg"] = _fill(sc["lane_cfg"] or {}, LANE_CFG_DEFAULTS, "lane_cfg")
    sc["checks"] = _fill(sc["checks"] or {}, CHECK_DEFAULTS, "checks")
    if sc["lanes"] not in (1, 2):
        raise ScenarioError("lanes must be 1 or 2")

    base_channel = _fill(sc["channel"] or {}, CHANNEL_DEFAULTS, "channel")
    channels = []
    overrides = {c.get("link"): c for c in (sc["channels"] or [])}
    for link in range(sc["links"]):
        entry = dict(base_channel)
        override = overrides.get(link, {})
        _fill(override, CHANNEL_DEFAULTS, f"channel of link {link}")
        entry.update(override)
        entry["link"] = link
        if not entry["error_lanes"] or not set(entry["error_lanes"]) <= {0, 1}:
            raise ScenarioError("error_lanes must list lanes 0 and 1")
        if not 0 <= entry["fwd_skew"] <= 16:
            raise ScenarioError("fwd_skew must be 0 to 16")
        channels.append(entry)
    sc["channels"] = channels

    patches = []
    seen = set()
    for entry in sc["patches"]:
        p = _fill(entry, PATCH_DEFAULTS, "patch entry")
        for key in ("link", "patch", "distance"):
            if p[key] is None:
                raise ScenarioError(f"patch entry: '{key}' is required")
        if p["slot"] is None:
            p["slot"] = p["patch"]
        if p["density"] is None:
            p["density"] = sc["density"]
        if p["rx_enable"] is None:
            p["rx_enable"] = p["enable"]
        if p["pair"] is None:
            p["pair"] = sc["pair"]
        if p["mode"] not in kf.MODE_NAMES:
            raise ScenarioError(f"patch entry: mode {p['mode']}")
        if p["pair"] not in kf.PAIR_NAMES:
            raise ScenarioError(f"patch entry: pair mode {p['pair']}")
        kf.distance_code(p["distance"])
        if not (0 <= p["link"] < sc["links"] and 0 <= p["patch"] < 16 and 0 <= p["port"] < sc["ports"]
                and 0 <= p["slot"] < 16):
            raise ScenarioError(f"patch entry out of range: {entry}")
        if (p["link"], p["patch"]) in seen:
            raise ScenarioError(f"patch ({p['link']}, {p['patch']}) given twice")
        seen.add((p["link"], p["patch"]))
        patches.append(p)
    sc["patches"] = patches

    events = []
    for event in sc["events"] or []:
        kind = event.get("type")
        if kind not in EVENT_KEYS:
            raise ScenarioError(f"event type {kind!r}")
        unknown = set(event) - EVENT_KEYS[kind] - {"type", "round"}
        if unknown:
            raise ScenarioError(f"{kind} event: unknown keys {sorted(unknown)}")
        if "round" not in event or not 0 <= event["round"] < sc["rounds"]:
            raise ScenarioError(f"{kind} event: round missing or outside the run")
        if kind == "config":
            for change in event.get("patches", []):
                bad = set(change) - CONFIG_PATCH_KEYS
                if bad:
                    raise ScenarioError(f"config event: unknown patch keys {sorted(bad)}")
        if kind in ROUND_EVENTS and event.get("patch") != "all" and not 0 <= event.get("patch", -1) < 16:
            raise ScenarioError(f"{kind} event: patch must be 0 to 15 or \"all\"")
        events.append(dict(event))
    sc["events"] = events
    shares = sc["measurement_share"] + sc["data_share"]
    if sc["measurement_share"] < 0 or sc["data_share"] < 0 or shares > 1:
        raise ScenarioError("measurement_share and data_share must be 0 to 1 together")
    if sc["key_interval"] is not None and not 1 <= sc["key_interval"] <= 15:
        raise ScenarioError("key_interval must be 1 to 15")
    for event in events:
        if event["type"] == "round_write" and event.get("shift", 16) % 16 and not event.get("readout"):
            raise ScenarioError("round_write: the shift must be a multiple of 16 unless the readout follows")
        if event["type"] == "config" and event.get("side", "both") not in ("both", "receive", "transmit"):
            raise ScenarioError("config event: side must be both, receive or transmit")
    idle = []
    for span in sc["idle"] or []:
        if len(span) != 2 or not 0 <= span[0] <= span[1] < sc["rounds"]:
            raise ScenarioError(f"idle: {span} is not a range of rounds inside the run")
        idle.append((span[0], span[1]))
    sc["idle"] = idle
    return sc


def uses_pair(sc):
    """True when any patch may pair or a pair-coding register or event is given."""
    changes = [c for e in sc["events"] if e["type"] == "config" for c in e.get("patches", [])]
    return (any(p["pair"] != "off" for p in sc["patches"]) or any(c.get("pair", "off") != "off" for c in changes)
            or sc["key_interval"] is not None or sc["nak_wait"] is not None
            or any(e["type"] in ("round_write", "message_flip") for e in sc["events"]))


def tag_of(sc, k):
    # A ROUND write that the readout follows moves the tags of every later round with the counter
    tag = sc["first_round"] + k
    for event in sc["events"]:
        if event["type"] == "round_write" and event.get("readout") and event["round"] < k:
            tag += event.get("shift", 16)
    return tag & 0xFFFF


def rx_round_of(sc, k):
    # Number that the receiver gives strobe k, which a ROUND write without the readout moves away
    # from the tag
    number = tag_of(sc, k)
    for event in sc["events"]:
        if event["type"] == "round_write" and not event.get("readout") and event["round"] < k:
            number += event.get("shift", 16)
    return number & 0xFFFF


def idle_round(sc, k):
    return any(first <= k <= last for first, last in sc["idle"])


def tag_of_round(checker, k):
    return tag_of(checker.sc, k)


def strobe_cycle(sc, k):
    return sc["first_strobe"] + k * sc["strobe_period"]


# Configuration timeline by traffic round index
def config_timeline(sc):
    """List of (first round index, patch table) with patch table keyed by (link, patch)."""
    table = {}
    for p in sc["patches"]:
        table[(p["link"], p["patch"])] = dict(p, history_reset=False)
    steps = [(0, copy.deepcopy(table), sc["period"], sc["latency"])]
    period, latency = sc["period"], sc["latency"]
    for event in sorted((e for e in sc["events"] if e["type"] == "config"), key=lambda e: e["round"]):
        switch = event["round"] + event.get("_switch_after", event.get("switch_after", 8))
        for change in event.get("patches", []):
            key = (change["link"], change["patch"])
            entry = table.get(key)
            if entry is None:
                entry = dict(PATCH_DEFAULTS, link=key[0], patch=key[1], slot=key[1],
                             density=sc["density"], enable=False, distance=3)
            entry = dict(entry)
            entry.update(change)
            entry.setdefault("history_reset", False)
            table[key] = entry
        period = event.get("period", period)
        latency = event.get("latency", latency)
        steps.append((switch, copy.deepcopy(table), period, latency))
        for entry in table.values():
            entry["history_reset"] = False
    return steps


def config_at(steps, k):
    current = steps[0]
    for step in steps:
        if step[0] <= k:
            current = step
    return current


# APB operation list
class ApbList:
    def __init__(self):
        self.ops = []

    def add(self, at, op, addr, data=0, mask=0, err=0):
        self.ops.append((at, op, addr, data & 0xFFFFFFFF, mask & 0xFFFFFFFF, err))

    def tx_write(self, at, link, addr, data):
        self.add(at, "W", reg_fwd(link, 0x0), data)
        self.add(at, "W", reg_fwd(link, 0x4), addr)
        self.add(at, "P", reg_fwd(link, 0x8), 0, 0x1)
        self.add(at, "R", reg_fwd(link, 0x8), 0x2, 0xE)


def tx_patch_value(entry):
    if not entry["enable"]:
        return 0
    return (1 | (kf.distance_code(entry["distance"]) << 1) | (kf.MODE_NAMES[entry["mode"]] << 5)
            | ((1 if entry.get("history_reset") else 0) << 7)
            | (kf.PAIR_NAMES[entry.get("pair") or "off"] << 8))


def map_value(entry):
    # A patch can be enabled at the transmitter alone, so its segments reach a disabled map entry
    receive = entry.get("rx_enable")
    if not entry["enable"] or receive is False:
        return 0
    return 1 | ((1 if entry["bitmap"] else 0) << 1) | (entry["slot"] << 2) | (entry["port"] << 6)


def lane_allow(sc):
    if sc["lanes"] == 2:
        return 0xFFFF
    return sum(1 << (2 * link) for link in range(8))


def rx_setup(sc, apb, at, table, period, latency, commit_at, commit_round, round_value):
    if round_value is not None:
        apb.add(at, "W", REG_ROUND, round_value)
    lc = sc["lane_cfg"]
    apb.add(at, "W", REG_LANE_CFG, lc["bad"] | (lc["good"] << 4) | (lc["invalid"] << 8))
    apb.add(at, "W", REG_LANE_ALLOW, lane_allow(sc))
    apb.add(at, "W", REG_PERIOD, period)
    apb.add(at, "W", REG_LATENCY, latency)
    apb.add(at, "W", REG_RETRY_BUDGET, sc["retry_budget"])
    apb.add(at, "W", REG_VOQ_CAP, sc["voq_cap"])
    apb.add(at, "W", REG_IRQ_ENABLE, 0x7F)
    for (link, patch), entry in sorted(table.items()):
        apb.add(at, "W", reg_map(link, patch), map_value(entry))
    apb.add(at, "W", REG_CTRL, 1)
    apb.add(commit_at, "W", REG_COMMIT, commit_round)
    apb.add(commit_at, "R", REG_COMMIT, 0, 1 << 17)


def tx_setup(sc, apb, at, link, table, commit_round):
    apb.add(at, "W", REG_IRQ_STATUS, 0x7F)
    apb.tx_write(at, link, TX_SEND_DEADLINE, sc["send_deadline"])
    apb.tx_write(at, link, TX_RETRY_HORIZON, sc["retry_horizon"])
    if sc["key_interval"] is not None:
        apb.tx_write(at, link, TX_KEY_INTERVAL, sc["key_interval"])
    if sc["nak_wait"] is not None:
        apb.tx_write(at, link, TX_NAK_WAIT, sc["nak_wait"])
    for (entry_link, patch), entry in sorted(table.items()):
        if entry_link == link:
            apb.tx_write(at, link, TX_PATCH_BASE + patch, tx_patch_value(entry))
    apb.tx_write(at, link, TX_COMMIT, commit_round)
    apb.tx_write(at, link, TX_CTRL, 1)


def tx_write_count(sc, table, link):
    registers = sum(1 for key in ("key_interval", "nak_wait") if sc[key] is not None)
    return 4 + registers + sum(1 for (l, _p) in table if l == link)


def write_cycles(sc, link):
    if sc["write_cycles"] is not None:
        return sc["write_cycles"]
    channel = sc["channels"][link]
    return 2 * (channel["fwd_delay"] + channel["ret_delay"]) + 600


# Set-up allowance per forwarded write before the first strobe. On an idle link a write is
# acknowledged one round trip and about 40 cycles after it is sent, so twice the longest round
# trip plus 100 leaves a margin of two. Writes during traffic wait behind segments and keep the
# wider spacing of write_cycles.
def setup_write_cycles(sc):
    if sc["write_cycles"] is not None:
        return sc["write_cycles"]
    trip = max(c["fwd_delay"] + c["fwd_skew"] + c["ret_delay"] for c in sc["channels"])
    return 2 * trip + 100


# Measurement beats
def _shape_for(rng, code, position, count, requested):
    shapes = ["no_last", "strobe"]
    if kf.beats(code) >= 2:
        shapes.append("early_last")
    if position < count - 1:
        shapes.append("interleave")
    if requested in shapes:
        return requested
    if requested is not None:
        return "no_last"
    return shapes[rng.integers(len(shapes))]


def neighbour(rng, code, index):
    """A stabilizer of the same type next to index in its row or column."""
    n = kf.stabilizers(code)
    half = n // 2
    width = code + 1
    base = 0 if index < half else half
    j = index - base
    row, column = divmod(j, width)
    rows = half // width
    options = []
    if column + 1 < width:
        options.append(j + 1)
    if column > 0:
        options.append(j - 1)
    if row + 1 < rows:
        options.append(j + width)
    if row > 0:
        options.append(j - width)
    return base + options[int(rng.integers(len(options)))]


def pair_noise(rng, sc, code, density, carried, key):
    """Detection events of one patch round at the given density, of which the measurement share
    comes from measurement errors (the same stabilizer in this round and the next) and the data
    share from data errors (two neighbouring stabilizers of one type in this round)."""
    n = kf.stabilizers(code)
    measurement = sc["measurement_share"] * density
    data = sc["data_share"] * density
    events = (rng.random(n) < density - measurement - data).astype(np.uint8)
    previous = carried.get(key)
    if previous is not None and len(previous) == n:
        events ^= previous
    # Each error gives two events, so half as many errors as events
    flips = (rng.random(n) < measurement / 2).astype(np.uint8)
    events ^= flips
    carried[key] = flips
    for index in rng.choice(n, size=rng.binomial(n, data / 2), replace=True):
        events[int(index)] ^= 1
        events[neighbour(rng, code, int(index))] ^= 1
    return events


def generate(sc, outdir):
    rng = np.random.default_rng(sc["seed"])
    links = sc["links"]
    rounds = sc["rounds"]
    P = sc["strobe_period"]
    if sc["send_deadline"] is None:
        worst = max(c["fwd_delay"] for c in sc["channels"])
        pipe = sc["checks"]["rx_pipeline"]
        if pipe == "bound":
            pipe = RX_PIPELINE_ALLOWANCE
        sc["send_deadline"] = min(TX_SEND_DEADLINE_MAX,
                                  max(64, sc["latency"] - worst - pipe - kf.CUTOFF))
    if sc["send_deadline"] > TX_SEND_DEADLINE_MAX:
        raise ScenarioError(f"send_deadline {sc['send_deadline']} is above {TX_SEND_DEADLINE_MAX}")

    # Switch rounds of configuration events need room for the forwarded writes
    for event in sc["events"]:
        if event["type"] == "config" and event.get("side", "both") == "receive":
            event["_switch_after"] = event.get("switch_after", 8)
        elif event["type"] == "config":
            cycles = sum((1 + sum(1 for c in event.get("patches", []) if c["link"] == link))
                         * write_cycles(sc, link) for link in range(links))
            need = -(-cycles // P) + 4
            event["_switch_after"] = max(event.get("switch_after", 8), need)
    steps = config_timeline(sc)
    table0 = steps[0][1]

    setup_cycles = 6000 + sum(tx_write_count(sc, table0, l) for l in range(links)) * setup_write_cycles(sc)
    sc["first_strobe"] = RESET_CYCLES + setup_cycles
    last_strobe = strobe_cycle(sc, rounds - 1)
    max_latency = max(step[3] for step in steps)
    sc["end_cycle"] = last_strobe + max_latency + 3 * P + 2000

    apb = ApbList()
    rx_commit_at, rx_commit_round = 0, tag_of(sc, 0)
    if sc["commit_round"] is not None:
        rx_commit_round = sc["commit_round"] & 0xFFFF
    elif rx_commit_round >= 0x7FFF:
        rx_commit_at, rx_commit_round = 1, tag_of(sc, 2)
    for link in range(links):
        apb.add(0, "P", REG_LANE_STATUS, 1 << (2 * link), 1 << (2 * link))
    rx_setup(sc, apb, 0, table0, steps[0][2], steps[0][3], rx_commit_at, rx_commit_round, tag_of(sc, 0))
    for link in range(links):
        apb.add(0, "P", reg_fwd(link, 0xC), 0x2, 0x2)
        tx_setup(sc, apb, 0, link, table0, tag_of(sc, 0) if sc["commit_round"] is None else rx_commit_round)
    apb.add(0, "W", REG_IRQ_STATUS, 0x7F)

    channel_events = []
    stall_windows = []

    # Directed events
    directed = {}
    for event in sc["events"]:
        k = event["round"]
        kind = event["type"]
        base = strobe_cycle(sc, k)
        if kind in ROUND_EVENTS:
            patches = range(16) if event["patch"] == "all" else [event["patch"]]
            for patch in patches:
                directed[(k, event["link"], patch)] = (kind, event.get("shape"))
        elif kind == "flip":
            direction = 1 if event.get("dir", "fwd") == "ret" else 0
            channel_events.append((base + event.get("offset", 0), 0, event["link"], direction,
                                   event.get("lane", 0), event.get("mask", 1)))
        elif kind == "lane_loss":
            direction = 1 if event.get("dir", "fwd") == "ret" else 0
            mode = 1 if event.get("mode", "invalid") == "garbage" else 0
            start = base + event.get("offset", 0)
            channel_events.append((start, 1, event["link"], direction, event.get("lane", 0), mode))
            channel_events.append((start + event["length"], 2, event["link"], direction,
                                   event.get("lane", 0), 0))
        elif kind == "tx_reset":
            start = base + event.get("offset", P - 60)
            link = event["link"]
            channel_events.append((start, 3, link, 0, 0, 0))
            channel_events.append((start + event.get("length", 16), 4, link, 0, 0, 0))
            after = event.get("reconfigure_after", TX_RELOCK_ROUNDS)
            at = k + after + 1
            table = config_at(steps, at)[1]
            need = -(-tx_write_count(sc, table, link) * write_cycles(sc, link) // P) + 3
            commit_round = tag_of(sc, at + need)
            event["_commit_round"] = commit_round
            apb.add(at, "P", REG_IRQ_STATUS, 1, 1)
            tx_setup(sc, apb, at, link, config_at(steps, at + need)[1], commit_round)
        elif kind == "rx_reset":
            start = base + event.get("offset", P // 2)
            channel_events.append((start, 5, 0, 0, 0, 0))
            channel_events.append((start + event.get("length", 16), 6, 0, 0, 0, 0))
            after = event.get("reconfigure_after", 1)
            at = k + after + 1
            _, table, period, latency = config_at(steps, at + 4)
            apb.add(at, "W", REG_ROUND, tag_of(sc, at))
            rx_setup(sc, apb, at + 1, table, period, latency, at + 1, tag_of(sc, at + 4), None)
        elif kind == "round_write":
            # Written after strobe k, so strobe k + 1 takes the shifted number of its own round
            apb.add(k + 1, "W", REG_ROUND, (tag_of(sc, k) + 1 + event.get("shift", 16)) & 0xFFFF)
        elif kind == "stall":
            start = base + event.get("offset", 0)
            channel_events.append((start, 7, event["port"], 0, 0, 0))
            channel_events.append((start + event["length"], 8, event["port"], 0, 0, 0))
            stall_windows.append((event["port"], start, start + event["length"]))
        elif kind == "config":
            switch = k + event["_switch_after"]
            _, table, period, latency = config_at(steps, switch)
            previous = config_at(steps, switch - 1)[1]
            changed = {(c["link"], c["patch"]) for c in event.get("patches", [])}
            changed |= {key for key, entry in previous.items() if entry.get("history_reset")}
            side = event.get("side", "both")
            if side != "transmit":
                for key in sorted(changed):
                    apb.add(k, "W", reg_map(*key), map_value(table[key]))
                if period != config_at(steps, switch - 1)[2]:
                    apb.add(k, "W", REG_PERIOD, period)
                if latency != config_at(steps, switch - 1)[3]:
                    apb.add(k, "W", REG_LATENCY, latency)
            if side != "receive":
                for link in range(links):
                    for key in sorted(changed):
                        if key[0] == link:
                            apb.tx_write(k, link, TX_PATCH_BASE + key[1], tx_patch_value(table[key]))
                    apb.tx_write(k, link, TX_COMMIT, tag_of(sc, switch))
            if side != "transmit":
                # R is counted from the round in which COMMIT is written, so a ROUND write between
                # the commit and its switch does not enter it
                number = (rx_round_of(sc, k - 1) + switch - (k - 1)) & 0xFFFF
                apb.add(k, "W", REG_COMMIT, number)
                # The poll must end on the first read at or after the decision (see ksc_check)
                if event.get("apply_poll"):
                    apb.add(k, "P", REG_COMMIT, 0, 1 << 16)
                    apb.add(k, "R", REG_COMMIT, (1 << 18) | number, 0x7FFFF)
                else:
                    apb.add(k, "R", REG_COMMIT, 0, 1 << 17)
        elif kind == "rx_ctrl":
            # Placed inside round k by a wait from its strobe
            apb.add(k + 1, "D", 0, event.get("offset", 0))
            apb.add(k + 1, "W", REG_CTRL, 1 if event.get("enable", True) else 0)

    # Targeted events wait for a probe run (see ksc_target.py)
    unresolved = any(e["type"] in ("segment_flip", "segment_lane_loss", "message_flip") for e in sc["events"]) \
        or sc["aim"] is not None or sc["aim_nak"] is not None

    # Random channel errors inside the traffic window
    window = (sc["first_strobe"], last_strobe + P)
    for channel in sc["channels"]:
        for direction, rate, lanes in ((0, channel["word_error_rate"], channel["error_lanes"]),
                                       (1, channel["ret_error_rate"], [0])):
            if rate <= 0:
                continue
            words = (window[1] - window[0]) * len(lanes)
            count = rng.binomial(words, rate)
            positions = rng.choice(words, size=count, replace=False)
            for position in sorted(int(x) for x in positions):
                cycle = window[0] + position // len(lanes)
                lane = lanes[position % len(lanes)]
                channel_events.append((cycle, 0, channel["link"], direction, lane,
                                       1 << int(rng.integers(8))))

    # Measurement beats
    beat_lines = [[] for _ in range(links)]
    results = {}
    burst_left = {}
    for p in sc["patches"]:
        key = (p["link"], p["patch"])
        if sc["initial_results"] == "random":
            results[key] = rng.integers(0, 2, size=640, dtype=np.uint8)
        else:
            results[key] = np.zeros(640, dtype=np.uint8)
        burst_left[key] = 0
    bursts = sc["bursts"]
    carried = {}
    for k in range(rounds):
        # No readout and no draws in an idle round
        if idle_round(sc, k):
            continue
        tag = tag_of(sc, k)
        _, table, _, _ = config_at(steps, k)
        for link in range(links):
            active = sorted(patch for (l, patch), e in table.items() if l == link and e["enable"])
            order = []
            tail = []
            for position, patch in enumerate(active):
                key = (link, patch)
                entry = table[key]
                code = kf.distance_code(entry["distance"])
                n = kf.stabilizers(code)
                density = entry.get("density", sc["density"])
                if bursts:
                    if burst_left.get(key, 0) == 0 and rng.random() < bursts["probability"]:
                        low, high = bursts["rounds"]
                        burst_left[key] = int(rng.integers(low, high + 1))
                    if burst_left.get(key, 0) > 0:
                        density = bursts["density"]
                        burst_left[key] -= 1
                if sc["measurement_share"] or sc["data_share"]:
                    events = pair_noise(rng, sc, code, density, carried, key)
                else:
                    events = (rng.random(n) < density).astype(np.uint8)
                state = results.setdefault(key, np.zeros(640, dtype=np.uint8))
                state[:n] ^= events
                fate = directed.get((k, link, patch))
                if fate is None:
                    draw = rng.random()
                    if draw < sc["missing"]:
                        fate = ("missing", None)
                    elif draw < sc["missing"] + sc["incomplete"]:
                        fate = ("incomplete", None)
                    elif draw < sc["missing"] + sc["incomplete"] + sc["readout"]:
                        fate = ("readout", None)
                if fate and fate[0] == "missing":
                    continue
                count = kf.beats(code)
                words = []
                for b in range(count):
                    bits = state[64 * b:64 * b + 64].copy()
                    valid = max(0, min(64, n - 64 * b))
                    bits[valid:] = rng.integers(0, 2, size=64 - valid, dtype=np.uint8)
                    words.append(int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little"))
                rows = [[k, patch, tag, 0, 1 if b == count - 1 else 0, w] for b, w in enumerate(words)]
                if fate and fate[0] == "readout":
                    rows[int(rng.integers(count))][3] = 1
                elif fate and fate[0] == "incomplete":
                    shape = _shape_for(rng, code, position, len(active), fate[1])
                    if shape == "early_last":
                        rows = [rows[0]]
                        rows[0][4] = 1
                    elif shape == "no_last":
                        rows[-1][4] = 0
                        rows.append([k, patch, tag, 0, 1, 0])
                    elif shape == "interleave":
                        rows = [rows[0]]
                        rows[0][4] = 0
                    elif shape == "strobe":
                        rows[0][4] = 0
                        tail.append(rows[0])
                        rows = []
                order.extend(rows)
            order.extend(tail)
            beat_lines[link].extend(order)

    # Final reads
    final = rounds + 1
    for link in range(links):
        for index in range(PAIR_LINK_COUNTERS if uses_pair(sc) else LINK_COUNTERS):
            apb.add(final, "C", reg_link_counter(link, index))
    for port in range(sc["ports"]):
        for index in range(PORT_COUNTERS):
            apb.add(final, "C", reg_port_counter(port, index))
    apb.add(final, "C", REG_IRQ_STATUS)
    apb.add(final, "C", REG_ROUND)
    apb.add(final, "R", REG_ID, 0x4B534331, 0xFFFFFFFF)

    # Files
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "config.txt"), "w") as f:
        rows = [("num_links", 0, sc["num_links"]), ("num_ports", 0, sc["num_ports"]),
                ("links", 0, links), ("ports", 0, sc["ports"]), ("reset_cycles", 0, RESET_CYCLES),
                ("first_strobe", 0, sc["first_strobe"]), ("strobe_period", 0, P),
                ("strobes", 0, rounds), ("end_cycle", 0, sc["end_cycle"]),
                ("poll_timeout", 0, POLL_TIMEOUT), ("random_init", 0, sc["random_init"])]
        for channel in sc["channels"]:
            for name in ("fwd_delay", "fwd_skew", "ret_delay"):
                rows.append((name, channel["link"], channel[name]))
        for name, index, value in rows:
            f.write(f"{name} {index} {value}\n")
    # Operations run in file order, so an operation that waits for a later strobe must not
    # hold up the set-up operations behind it; the sort is stable within one strobe
    apb.ops.sort(key=lambda operation: operation[0])
    with open(os.path.join(outdir, "apb.txt"), "w") as f:
        for at, op, addr, data, mask, err in apb.ops:
            f.write(f"{at} {op} {addr:03x} {data:08x} {mask:08x} {err:x}\n")
    for link in range(links):
        with open(os.path.join(outdir, f"beats_{link}.txt"), "w") as f:
            for k, patch, tag, erasure, last, data in beat_lines[link]:
                f.write(f"{k} {patch} {tag} {erasure} {last} {data:016x}\n")
    marker = os.path.join(outdir, "unresolved.txt")
    if unresolved:
        with open(marker, "w") as f:
            f.write("targeted events wait for a probe run\n")
    elif os.path.exists(marker):
        os.remove(marker)
    channel_events.sort(key=lambda e: (e[0], e[1]))
    with open(os.path.join(outdir, "channel.txt"), "w") as f:
        for cycle, kind, link, direction, lane, arg in channel_events:
            f.write(f"{cycle} {kind} {link} {direction} {lane} {arg:x}\n")
    return {"apb": apb.ops, "beats": beat_lines, "channel": channel_events, "steps": steps}
