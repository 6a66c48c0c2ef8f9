"""Unit tests of the beam lane and the adder tree against the lane model, with either input width."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from ngp_model import lane

CORE_PERIOD_PS = 2780
TIMEOUT_MS = 200
NUM_ANT = 16
NUM_SLOT = 4
NUM_CTX = 8
BLOCK_SAMPLES = 64
EPOCH_ALIGN = 512
WINDOW_DEPTH = 32
WINDOW_CENTRE = 16
NUM_BRANCH = 4
BRANCH_W = 20
HALF_W = 11
HALF_EXPAND_SHIFT = 8
FIELD_W = 2 * HALF_W
FIELD_MASK = (1 << FIELD_W) - 1
HALF_MASK = (1 << HALF_W) - 1
WEIGHT_W = 18
LANE_OUT_W = 16
SUM_W = 24
ENTRY_W = 2 + NUM_BRANCH * 2 * FIELD_W
WIDTH_8BIT = 0
WIDTH_4BIT = 1
FIRST_PAIR = (0, 0)
SECOND_PAIR = (6, 1)
THIRD_PAIR = (9, 2)
LAST_PAIR = (NUM_ANT - 1, NUM_SLOT - 1)
PAIRS = {"first": FIRST_PAIR, "second": SECOND_PAIR, "third": THIRD_PAIR, "last": LAST_PAIR}
RESET_CYCLES = 6
LEAD_CYCLES = 3


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


class Packed:
    """A packed struct, fields listed from the most significant."""

    def __init__(self, *fields):
        self.fields = fields

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.pop(name, 0) & ((1 << width) - 1))
        assert not values, f"unknown fields {sorted(values)}"
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


TAG = Packed(("valid", 1), ("run", 1), ("restart", 1), ("staged", 1), ("mode", 2), ("tick", 64))
LOAD = Packed(("valid", 1), ("tick", 64), ("ctx", 3), ("antenna", 4), ("slot", 2),
              ("table_valid", 1), ("offset", 8), ("residue", 32), ("step", 32),
              ("weight_x", 2 * WEIGHT_W), ("weight_y", 2 * WEIGHT_W))
PROBE = Packed(("armed", 1), ("antenna", 4), ("slot", 2), ("tick", 64))
CAPTURE = Packed(("done", 1), ("ctx", 3), ("table_valid", 1), ("clamped", 1), ("offset", 8),
                 ("mu", 16), ("weight_x", 2 * WEIGHT_W), ("weight_y", 2 * WEIGHT_W))
INVALID_TAG = {"valid": 0, "run": 0, "restart": 0, "staged": 0, "mode": 0, "tick": 0}
IDLE_PROBE = {"armed": 0, "antenna": 0, "slot": 0, "tick": 0}


def pack_complex(re, im, width):
    mask = (1 << width) - 1
    return ((im & mask) << width) | (re & mask)


def unpack_complex(word, width):
    return to_signed(word, width), to_signed(word >> width, width)


def pack_load(load):
    if load is None:
        return 0
    fields = dict(load)
    fields["weight_x"] = pack_complex(*load["weight_x"], WEIGHT_W)
    fields["weight_y"] = pack_complex(*load["weight_y"], WEIGHT_W)
    return LOAD.pack(valid=1, **fields)


# Schedule

class Schedule:
    """Modes by epoch and running intervals of a contiguous tick stream."""

    def __init__(self, start, cycles, modes, runs=()):
        self.start = start
        self.end = start + cycles
        self.modes = sorted(modes)
        self.runs = list(runs)
        assert self.modes[0][0] <= start
        assert all(tick % EPOCH_ALIGN == 0 for tick, _ in self.modes[1:])

    def mode(self, tick):
        current = self.modes[0][1]
        for epoch, mode in self.modes:
            if epoch <= tick:
                current = mode
        return current

    def tag(self, tick):
        return {
            "valid": 1,
            "run": int(any(begin <= tick < end for begin, end in self.runs)),
            "restart": int(any(epoch == tick for epoch, _ in self.modes[1:])),
            "staged": 0,
            "mode": self.mode(tick),
            "tick": tick,
        }

    def tags(self):
        lead = [INVALID_TAG] * LEAD_CYCLES
        return lead + [self.tag(tick) for tick in range(self.start, self.end)]


def block_position(schedule, tick):
    """Block start, pair order q and next block's N for an engine issuing at tick."""
    n = 1 << schedule.mode(tick)
    block = tick - tick % (BLOCK_SAMPLES * n)
    next_n = 1 << schedule.mode(block + BLOCK_SAMPLES * n)
    return block, tick - block, next_n


def decode_pair(order):
    return order // 64, (order % 64) // NUM_SLOT, order % NUM_SLOT


# Stimulus

def random_weight(rng):
    limit = 1 << (WEIGHT_W - 1)
    if rng.random() < 0.15:
        return rng.choice([-limit, limit - 1]), rng.choice([-limit, limit - 1, 0])
    return rng.randint(-limit, limit - 1), rng.randint(-limit, limit - 1)


def random_table(rng, clamp_rate=0.1):
    roll = rng.random()
    if roll < clamp_rate:
        offset = rng.randint(-128, 127)
    elif roll < 0.3:
        offset = rng.choice([-1, 1]) * rng.randint(12, 18)
    else:
        offset = rng.randint(-15, 15)
    kind = rng.random()
    if kind < 0.05:
        step = 0
    elif kind < 0.45:
        step = rng.randint(-(1 << 26), 1 << 26)
    elif kind < 0.85:
        step = rng.choice([-1, 1]) * rng.randint(1 << 28, 1 << 30)
    else:
        step = rng.randint(-(1 << 31), (1 << 31) - 1)
    return {
        "table_valid": 1,
        "offset": offset,
        "residue": rng.getrandbits(32),
        "step": step,
        "weight_x": random_weight(rng),
        "weight_y": random_weight(rng),
    }


class RandomEngine:
    """Issues the pairs of the next block in engine order, some skipped or invalid."""

    def __init__(self, rng, schedule, skip_rate=0.05, invalid_rate=0.08, clamp_rate=0.1):
        self.rng = rng
        self.schedule = schedule
        self.skip_rate = skip_rate
        self.invalid_rate = invalid_rate
        self.clamp_rate = clamp_rate

    def load(self, tick):
        _, order, next_n = block_position(self.schedule, tick)
        if order >= BLOCK_SAMPLES * next_n:
            return None
        roll = self.rng.random()
        if roll < self.skip_rate:
            return None
        ctx, antenna, slot = decode_pair(order)
        load = random_table(self.rng, self.clamp_rate)
        load.update(tick=tick, ctx=ctx, antenna=antenna, slot=slot)
        if roll < self.skip_rate + self.invalid_rate:
            load["table_valid"] = 0
        return load


class DirectedEngine:
    """Loads at chosen ticks, keyed by tick."""

    def __init__(self, loads):
        self.loads = loads

    def load(self, tick):
        load = self.loads.get(tick)
        if load is not None:
            load = dict(load, tick=tick)
        return load


class WindowSource:
    """History windows of the X and Y AP of one antenna, shifted on sample ticks.

    An entry keeps its raw 22-bit fields and both flags. With 8-bit input a
    field is a 20-bit value sign-extended and both flags are equal. With 4-bit
    input a field holds two 11-bit halves, each with a flag of its own."""

    def __init__(self, rng, flag_rate=0.08, full_scale_rate=0.2, width=WIDTH_8BIT):
        self.rng = rng
        self.flag_rate = flag_rate
        self.full_scale_rate = full_scale_rate
        self.width = width
        self.flag_plan = None
        self.history = deque(maxlen=WINDOW_DEPTH)
        for _ in range(WINDOW_DEPTH):
            self.history.append(self.random_entry())
        self.words = self.pack()

    def random_value(self):
        if self.rng.random() < self.full_scale_rate:
            return self.rng.randint(-(1 << (BRANCH_W - 1)), (1 << (BRANCH_W - 1)) - 1)
        return self.rng.randint(-(1 << 15), 1 << 15)

    def random_half(self):
        """Mostly within 8 input steps, where the lane output does not saturate."""
        limit = 1 << (HALF_W - 1)
        roll = self.rng.random()
        if roll < self.full_scale_rate:
            return self.rng.choice([-limit, limit - 1])
        if roll < 0.7:
            return self.rng.randint(-128, 127)
        return self.rng.randint(-limit, limit - 1)

    def random_field(self):
        if self.width == WIDTH_4BIT:
            return ((self.random_half() & HALF_MASK) << HALF_W) | (self.random_half() & HALF_MASK)
        return self.random_value() & FIELD_MASK

    def random_flags(self):
        if self.flag_plan is not None:
            return self.flag_plan()
        if self.width == WIDTH_4BIT:
            return tuple(int(self.rng.random() < self.flag_rate) for _ in range(2))
        flag = int(self.rng.random() < self.flag_rate)
        return flag, flag

    def random_entry(self):
        entry = {"flags": self.random_flags()}
        for pol in ("x", "y"):
            entry[pol] = ([self.random_field() for _ in range(NUM_BRANCH)],
                          [self.random_field() for _ in range(NUM_BRANCH)])
        return entry

    def pack(self):
        words = []
        for pol in ("x", "y"):
            word = 0
            for index, entry in enumerate(self.history):
                f_i, f_q = entry[pol]
                flags = entry["flags"]
                packed = (flags[0] | (flags[1] << 1)) << (NUM_BRANCH * 2 * FIELD_W)
                for branch in range(NUM_BRANCH):
                    packed |= (f_i[branch] | (f_q[branch] << FIELD_W)) << (2 * FIELD_W * branch)
                word |= packed << (ENTRY_W * index)
            words.append(word)
        return words

    def advance(self, tag):
        """Shift in a new sample when the tag is a sample tick; True if the window changed."""
        if tag["valid"] and tag["tick"] % (1 << tag["mode"]) == 0:
            self.history.appendleft(self.random_entry())
            self.words = self.pack()
            return True
        return False

    def entry(self, index):
        return self.history[index]


def lane_view(entry, pol, width, slot):
    """Flag and branch values that the lane of `slot` takes from an entry.

    With 4-bit input slots 0 and 1 take half 0 (antenna a) and slots 2 and 3
    half 1 (antenna a + 16), each scaled by 256 to the 20-bit lane scale."""
    f_i, f_q = entry[pol]
    if width == WIDTH_4BIT:
        half = slot // 2

        def value(field):
            return to_signed(field >> (HALF_W * half), HALF_W) << HALF_EXPAND_SHIFT

        flag = entry["flags"][half]
    else:
        def value(field):
            return to_signed(field, BRANCH_W)

        flag = entry["flags"][0]
    return flag, [value(f) for f in f_i], [value(f) for f in f_q]


# Reference of one lane pair

class LaneReference:
    """Shadow and active tables per context, as the schedule defines them."""

    def __init__(self, pair):
        self.pair = pair
        self.shadow = [None] * NUM_CTX
        self.active = [None] * NUM_CTX

    def step(self, tag, load, windows, probe, width=WIDTH_8BIT):
        """Expected (out word, contrib, clamp, capture word) for one lane tag."""
        if not tag["valid"]:
            return 0, 0, 0, 0
        mode = tag["mode"]
        tick = tag["tick"]
        ctx = tick % (1 << mode)
        sample = (tick >> mode) % BLOCK_SAMPLES
        if sample == 0:
            self.active[ctx] = self.shadow[ctx]
            self.shadow[ctx] = None
        if load is not None and (load["antenna"], load["slot"]) == self.pair:
            self.shadow[load["ctx"]] = load

        table = self.active[ctx]
        valid = table is not None and bool(table["table_valid"])
        contrib = clamped = False
        k = mu = None
        if valid:
            k, mu = lane.counter(table["offset"], table["residue"], table["step"], sample)
            clamped = bool(lane.clamped(True, k))
            if not clamped:
                entry = windows.entry(WINDOW_CENTRE + k)
                views = [lane_view(entry, pol, width, self.pair[1]) for pol in ("x", "y")]
                contrib = lane.contributes(True, k, views[0][0])
        running = bool(tag["run"])

        out = 0
        if running and contrib:
            for pol, weight in enumerate((table["weight_x"], table["weight_y"])):
                y_i, y_q = lane.horner(*views[pol][1:], mu)
                z_i, z_q = lane.apply_weight(y_i, y_q, *weight)
                out |= pack_complex(z_i, z_q, LANE_OUT_W) << (2 * LANE_OUT_W * pol)

        capture = 0
        hit = (probe["armed"] and (probe["antenna"], probe["slot"]) == self.pair
               and probe["tick"] == tick)
        if hit:
            fields = {"done": 1, "ctx": ctx, "table_valid": int(valid), "clamped": int(clamped)}
            if valid:
                fields.update(offset=k, mu=mu,
                              weight_x=pack_complex(*table["weight_x"], WEIGHT_W),
                              weight_y=pack_complex(*table["weight_y"], WEIGHT_W))
            capture = CAPTURE.pack(**fields)
        return out, int(running and contrib), int(running and clamped), capture


class ProbeControl:
    """Arms the probe now and then and disarms it after a capture, as control does."""

    def __init__(self, rng, rate):
        self.rng = rng
        self.rate = rate
        self.request = dict(IDLE_PROBE)
        self.deadline = None
        self.captures = 0

    def update(self, tick, captured):
        if captured:
            self.captures += 1
            self.request = dict(IDLE_PROBE)
            self.deadline = None
        elif self.request["armed"] and tick is not None and tick > self.deadline:
            self.request = dict(IDLE_PROBE)
        if not self.request["armed"] and tick is not None and self.rng.random() < self.rate:
            pair = self.rng.choice([FIRST_PAIR, LAST_PAIR, FIRST_PAIR, LAST_PAIR, (5, 2)])
            target = tick + self.rng.randint(2, 300)
            if self.rng.random() < 0.05:
                target = tick - self.rng.randint(1, 50)
            self.request = {"armed": 1, "antenna": pair[0], "slot": pair[1], "tick": target}
            self.deadline = max(target, tick) + 8
        return self.request


# Bench

async def reset(dut):
    Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start()
    dut.rst_n.value = 0
    dut.tag_next.value = 0
    dut.width.value = WIDTH_8BIT
    dut.load.value = 0
    dut.probe.value = 0
    dut.window_x.value = 0
    dut.window_y.value = 0
    dut.tree_lane.value = 0
    dut.tree_contrib.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES, rising=False)
    dut.rst_n.value = 1


def output_due(expected, lane_lat):
    """True if a lane output due in the next cycle is not zero."""
    return any(len(queue) >= lane_lat and queue[-lane_lat][0] != 0 for queue in expected.values())


def start_reset(expected, lane_lat):
    """Expected outputs across a reset that is low from the next rising edge.

    The reset clears the contribution pipeline, so every tag in flight comes
    out idle. The output register has no reset and loads at the reset edge
    from the contribution of the cycle before, so the next cycle still shows
    the output due then, with the contribution low. Returns 1 if that output
    is not zero."""
    stale = int(output_due(expected, lane_lat))
    for queue in expected.values():
        due = queue[-lane_lat] if len(queue) >= lane_lat else None
        for index, entry in enumerate(queue):
            queue[index] = (0, 0, 0, 0, entry[-1])
        if due is not None:
            queue[-lane_lat] = (due[0], 0, 0, 0, due[-1])
    return stale


def drive_tree(dut, lanes):
    """Drive the tree with the X outputs and contributions the lanes show now."""
    word = 0
    mask = 0
    values = []
    for name in lanes:
        antenna = PAIRS[name][0]
        out_x = read(getattr(dut, f"{name}_out")) & ((1 << (2 * LANE_OUT_W)) - 1)
        contrib = read(getattr(dut, f"{name}_contrib"))
        word |= out_x << (2 * LANE_OUT_W * antenna)
        mask |= contrib << antenna
        values.append(unpack_complex(out_x, LANE_OUT_W))
    dut.tree_lane.value = word
    dut.tree_contrib.value = mask
    total_i = to_signed(sum(re for re, _ in values), SUM_W)
    total_q = to_signed(sum(im for _, im in values), SUM_W)
    return (total_i, total_q), bin(mask).count("1")


def check_tree(dut, inputs, tree_lat, reset_sampled):
    """Sum and count of the inputs of tree_lat cycles before.

    The count register is reset and shows zero after an edge that sampled
    reset low. The sum pipeline has no reset and runs through it."""
    if len(inputs) < tree_lat:
        return
    want_sum, want_count = inputs[0]
    if reset_sampled:
        want_count = 0
    got_sum = unpack_complex(read(dut.tree_sum), SUM_W)
    got_count = read(dut.tree_count)
    assert (got_sum, got_count) == (want_sum, want_count), (
        f"tree sum {got_sum} count {got_count}, expected {want_sum} {want_count}")


def describe(tag, word):
    return f"tick {tag['tick']} mode {tag['mode']}: got {word}"


async def run_lanes(dut, rng, schedule, engine, windows, probe_rate=0.0, probes=None,
                    widths=None, resets=None, tree=False):
    """Drive one tag stream through the lanes and check every cycle.

    widths maps a tick to the input width from that tick on; the width is 8-bit
    before the first entry. resets lists (first, last, edges): reset goes low
    for that many rising edges at the first cycle from first on at which a lane
    output in its last stage is not zero, or at last. With tree set, the adder tree
    takes the X outputs of the lanes at their antennas, as in the beamformer,
    and its sum and count are checked against its inputs."""
    await reset(dut)
    lane_lat = read(dut.lane_lat)
    tree_lat = read(dut.tree_lat)
    tags = schedule.tags() + [INVALID_TAG] * (lane_lat + 2)
    resets = sorted(resets or [])
    reset_edges = 0
    tree_inputs = deque(maxlen=tree_lat)
    lanes = {name: LaneReference(pair) for name, pair in PAIRS.items()}
    # The netlist of a gate-level run is lane 0 alone
    if os.environ.get("NGP_GATE_UNIT") == "ngp_beam_lane":
        lanes = {"first": lanes["first"]}
    width_plan = sorted((widths or {}).items())
    width = WIDTH_8BIT
    control = ProbeControl(rng, probe_rate)
    expected = {name: deque() for name in lanes}
    stats = {"contrib": 0, "clamp": 0, "capture": 0, "idle": 0, "resets": 0, "stale": 0}
    stats.update({f"contrib_{name}": 0 for name in lanes})
    probe = dict(IDLE_PROBE)
    previous_probe = dict(IDLE_PROBE)

    for cycle, tag in enumerate(tags):
        await FallingEdge(dut.clk)
        reset_sampled = reset_edges > 0

        # Check outputs of earlier tags
        captured = False
        for name in lanes:
            queue = expected[name]
            if len(queue) >= lane_lat:
                out, contrib, _, _, old_tag = queue[-lane_lat]
                got_out = read(getattr(dut, f"{name}_out"))
                got_contrib = read(getattr(dut, f"{name}_contrib"))
                assert got_contrib == contrib, (
                    f"{name} contrib at {describe(old_tag, got_contrib)}, expected {contrib}")
                assert got_out == out, (
                    f"{name} out at {describe(old_tag, hex(got_out))}, expected {hex(out)}")
                stats["contrib" if contrib else "idle"] += 1
                stats[f"contrib_{name}"] += contrib
            if queue:
                _, _, clamp, capture, old_tag = queue[-1]
                got_clamp = read(getattr(dut, f"{name}_clamp"))
                got_capture = read(getattr(dut, f"{name}_probe"))
                assert got_clamp == clamp, (
                    f"{name} clamp at {describe(old_tag, got_clamp)}, expected {clamp}")
                assert got_capture == capture, (
                    f"{name} probe at {describe(old_tag, CAPTURE.unpack(got_capture))}, "
                    f"expected {CAPTURE.unpack(capture)}")
                stats["clamp"] += clamp
                if capture:
                    stats["capture"] += 1
                    captured = True
            while len(queue) > lane_lat:
                queue.popleft()

        if tree:
            check_tree(dut, tree_inputs, tree_lat, reset_sampled)
            tree_inputs.append(drive_tree(dut, lanes))

        # Stimulus of this cycle
        if reset_edges:
            reset_edges -= 1
            if not reset_edges:
                dut.rst_n.value = 1
        if tag["valid"]:
            for tick, setting in width_plan:
                if tick <= tag["tick"]:
                    width = setting
        windows_changed = windows.advance(tag)
        load = engine.load(tag["tick"]) if tag["valid"] else None
        for name, reference in lanes.items():
            result = reference.step(tag, load, windows, previous_probe, width)
            expected[name].append((*result, tag))

        if probes is not None:
            probe = probes.get(cycle, probe)
        else:
            probe = control.update(tag["tick"] if tag["valid"] else None, captured)
        previous_probe = probe

        next_tag = tags[cycle + 1] if cycle + 1 < len(tags) else INVALID_TAG
        due = resets and resets[0][0] <= cycle
        if due and (cycle >= resets[0][1] or output_due(expected, lane_lat)):
            edges = resets.pop(0)[2]
            stats["resets"] += 1
            stale = start_reset(expected, lane_lat)
            stats["stale"] += stale
            dut._log.info("reset of %d edges at cycle %d, %s output in the last stage", edges,
                          cycle, "a" if stale else "no")
            lanes = {name: LaneReference(PAIRS[name]) for name in lanes}
            for later in range(cycle + 1, min(cycle + 1 + edges, len(tags))):
                tags[later] = INVALID_TAG
            dut.rst_n.value = 0
            reset_edges = edges
        dut.tag_next.value = TAG.pack(**next_tag)
        if windows_changed or cycle == 0:
            dut.window_x.value = windows.words[0]
            dut.window_y.value = windows.words[1]
        dut.load.value = pack_load(load)
        dut.probe.value = PROBE.pack(**probe)
        dut.width.value = width

    dut._log.info("checked %d contributing and %d idle outputs, %d clamps, %d probe captures",
                  stats["contrib"], stats["idle"], stats["clamp"], stats["capture"])
    return stats


# Tests

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_modes(dut):
    """Random tables, flags and probes through every mode and epoch direction."""
    rng = random.Random(1101)
    start = 40 * EPOCH_ALIGN - 150
    modes = [(0, 0), (41 * EPOCH_ALIGN, 3), (44 * EPOCH_ALIGN, 1), (46 * EPOCH_ALIGN, 2),
             (49 * EPOCH_ALIGN, 0), (51 * EPOCH_ALIGN, 3)]
    runs = [(41 * EPOCH_ALIGN, 47 * EPOCH_ALIGN + 77), (48 * EPOCH_ALIGN, 53 * EPOCH_ALIGN)]
    schedule = Schedule(start, 53 * EPOCH_ALIGN - start, modes, runs)
    engine = RandomEngine(rng, schedule)
    stats = await run_lanes(dut, rng, schedule, engine, WindowSource(rng), probe_rate=0.02)
    assert stats["contrib"] > 2000 and stats["clamp"] > 50 and stats["capture"] > 10, stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_full_rate(dut):
    """Full rate with many clamps, skipped pairs and flagged entries."""
    rng = random.Random(2202)
    start = 7 * EPOCH_ALIGN + 33
    schedule = Schedule(start, 2500, [(0, 0)], [(8 * EPOCH_ALIGN, start + 2500)])
    engine = RandomEngine(rng, schedule, skip_rate=0.1, invalid_rate=0.1, clamp_rate=0.3)
    windows = WindowSource(rng, flag_rate=0.2, full_scale_rate=0.5)
    stats = await run_lanes(dut, rng, schedule, engine, windows, probe_rate=0.03)
    assert stats["contrib"] > 600 and stats["clamp"] > 100, stats


def table(offset, residue, step, weight=(40000, -30000), valid=1):
    return {"table_valid": valid, "offset": offset, "residue": residue, "step": step,
            "weight_x": weight, "weight_y": (weight[1], weight[0])}


def pair_load(pair, ctx, values):
    return dict(values, ctx=ctx, antenna=pair[0], slot=pair[1])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_directed_tables(dut):
    """Clamps at both ends, mu wrapping both ways, step reversal, skips and load timing."""
    rng = random.Random(3303)
    block = 10 * EPOCH_ALIGN
    first = [block + BLOCK_SAMPLES * b for b in range(8)]
    loads = {}

    # Loads in block b set up block b + 1. Block 1: the first lane runs up past
    # +15 and the last lane has an invalid table.
    loads[first[0]] = pair_load(FIRST_PAIR, 0, table(15, 0xFFFF_0000, -(1 << 26)))
    loads[first[0] + 63] = pair_load(LAST_PAIR, 0, table(0, 0, 0, valid=0))
    # Block 2: first lane runs down past -15, last lane steps down with mu wrapping
    loads[first[1]] = pair_load(FIRST_PAIR, 0, table(-15, 0x0000_1000, 1 << 26))
    loads[first[1] + 63] = pair_load(LAST_PAIR, 0, table(2, 0x8000_0000, 1 << 28))
    # Block 3: first lane skipped, last lane reverses its step
    loads[first[2] + 63] = pair_load(LAST_PAIR, 0, table(-13, 0x4000_0000, -(1 << 28)))
    # Block 4: both loaded in the opposite order, the first one just before its edge
    loads[first[3] + 1] = pair_load(LAST_PAIR, 0, table(7, 0x1234_5678, -(3 << 27)))
    loads[first[3] + 63] = pair_load(FIRST_PAIR, 0, table(-4, 0xFEDC_BA98, 5 << 27))
    # Block 5: a full-scale step each way
    loads[first[4]] = pair_load(FIRST_PAIR, 0, table(0, 0, (1 << 31) - 1))
    loads[first[4] + 5] = pair_load(LAST_PAIR, 0, table(0, 0, -(1 << 31)))
    # Block 6: nothing, so both lanes fall idle

    # Mode 2 from the epoch: loads on the edge of their own context
    epoch = 11 * EPOCH_ALIGN
    quad = [epoch + 4 * BLOCK_SAMPLES * b for b in range(3)]
    for ctx in range(4):
        loads[quad[0] + ctx] = pair_load(FIRST_PAIR, ctx, table(ctx - 1, rng.getrandbits(32),
                                                                 rng.randint(-(1 << 29), 1 << 29)))
        loads[quad[0] + 255 - ctx] = pair_load(LAST_PAIR, ctx, table(1 - ctx, rng.getrandbits(32),
                                                                      rng.randint(-(1 << 29), 1 << 29)))
    # Filler for the last mode 0 block before the epoch, which only ever loads context 0
    loads[first[7] + 10] = pair_load(FIRST_PAIR, 0, table(1, 0, 1 << 27))

    start = block - 20
    schedule = Schedule(start, quad[2] + 4 * BLOCK_SAMPLES - start, [(0, 0), (epoch, 2)],
                        [(block, quad[2] + 4 * BLOCK_SAMPLES)])
    windows = WindowSource(rng, flag_rate=0.05)
    stats = await run_lanes(dut, rng, schedule, DirectedEngine(loads), windows)
    assert stats["contrib"] > 500 and stats["clamp"] > 20, stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_probe_directed(dut):
    """Captures with a valid, an invalid and a clamped table, and requests that never hit."""
    rng = random.Random(4404)
    block = 12 * EPOCH_ALIGN
    loads = {
        block - 64: pair_load(FIRST_PAIR, 0, table(14, 0xF000_0000, -(1 << 28))),
        block - 1: pair_load(LAST_PAIR, 0, table(0, 0, 0, valid=0)),
    }
    start = block - 100
    schedule = Schedule(start, 400, [(0, 0)], [(block, start + 400)])
    # Probe requests by cycle: the lane tag of cycle c is tick start + c - LEAD_CYCLES
    def cycle_of(tick):
        return tick - start + LEAD_CYCLES - 1

    probes = {}
    plan = [
        (block + 3, FIRST_PAIR),    # valid, in range
        (block + 40, FIRST_PAIR),   # valid, clamped
        (block + 50, LAST_PAIR),    # invalid table
        (block + 60, (3, 1)),       # another lane pair
    ]
    for tick, pair in plan:
        probes[cycle_of(tick) - 5] = {"armed": 1, "antenna": pair[0], "slot": pair[1], "tick": tick}
        probes[cycle_of(tick) + 3] = dict(IDLE_PROBE)
    # A tick already passed
    probes[cycle_of(block + 100)] = {"armed": 1, "antenna": 0, "slot": 0, "tick": block + 90}
    probes[cycle_of(block + 120)] = dict(IDLE_PROBE)
    stats = await run_lanes(dut, rng, schedule, DirectedEngine(loads), WindowSource(rng),
                            probes=probes)
    assert stats["capture"] == 3, stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_adder_tree(dut):
    """Sums and counts of the tree, with full-scale values of both signs."""
    rng = random.Random(5505)
    await reset(dut)
    tree_lat = read(dut.tree_lat)
    low, high = -(1 << (LANE_OUT_W - 1)), (1 << (LANE_OUT_W - 1)) - 1
    vectors = [
        [(high, high)] * NUM_ANT,
        [(low, low)] * NUM_ANT,
        [(high, low)] * NUM_ANT,
        [None] * NUM_ANT,
        [(low, high) if antenna % 2 else None for antenna in range(NUM_ANT)],
    ]
    for _ in range(400):
        vectors.append([
            (rng.choice([low, high, rng.randint(low, high)]), rng.randint(low, high))
            if rng.random() < 0.7 else None
            for _ in range(NUM_ANT)
        ])
    expected = deque()
    for cycle in range(len(vectors) + tree_lat):
        await FallingEdge(dut.clk)
        if len(expected) >= tree_lat:
            want_sum, want_count = expected.popleft()
            got_sum = unpack_complex(read(dut.tree_sum), SUM_W)
            got_count = read(dut.tree_count)
            assert (got_sum, got_count) == (want_sum, want_count), (
                f"vector {cycle - tree_lat}: sum {got_sum} count {got_count}, "
                f"expected {want_sum} {want_count}")
        vector = vectors[cycle] if cycle < len(vectors) else [None] * NUM_ANT
        word = 0
        mask = 0
        total_i = total_q = 0
        for antenna, value in enumerate(vector):
            if value is None:
                continue
            word |= pack_complex(*value, LANE_OUT_W) << (2 * LANE_OUT_W * antenna)
            mask |= 1 << antenna
            total_i += value[0]
            total_q += value[1]
        dut.tree_lane.value = word
        dut.tree_contrib.value = mask
        expected.append(((to_signed(total_i, SUM_W), to_signed(total_q, SUM_W)), bin(mask).count("1")))


# 4-bit input

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_4bit_random_modes(dut):
    """Random tables, half flags and full-scale halves in every mode with 4-bit input."""
    rng = random.Random(6606)
    start = 60 * EPOCH_ALIGN - 100
    modes = [(0, 0), (61 * EPOCH_ALIGN, 2), (63 * EPOCH_ALIGN, 3), (66 * EPOCH_ALIGN, 1),
             (68 * EPOCH_ALIGN, 0)]
    runs = [(61 * EPOCH_ALIGN, 69 * EPOCH_ALIGN)]
    schedule = Schedule(start, 69 * EPOCH_ALIGN - start, modes, runs)
    engine = RandomEngine(rng, schedule)
    windows = WindowSource(rng, flag_rate=0.1, full_scale_rate=0.3, width=WIDTH_4BIT)
    stats = await run_lanes(dut, rng, schedule, engine, windows, probe_rate=0.02,
                            widths={0: WIDTH_4BIT})
    assert stats["contrib"] > 2000 and stats["clamp"] > 50 and stats["capture"] > 5, stats
    for name in PAIRS:
        assert stats[f"contrib_{name}"] > 200, stats


async def run_half_flagged(dut, rng, flags):
    """Every entry flagged in one half, so only the lanes of the other half contribute."""
    start = 70 * EPOCH_ALIGN - 40
    length = 1200
    schedule = Schedule(start, length, [(0, 0)], [(70 * EPOCH_ALIGN, start + length)])
    engine = RandomEngine(rng, schedule, skip_rate=0.0, invalid_rate=0.0, clamp_rate=0.0)
    windows = WindowSource(rng, full_scale_rate=0.3, width=WIDTH_4BIT)
    windows.flag_plan = lambda: flags
    return await run_lanes(dut, rng, schedule, engine, windows, widths={0: WIDTH_4BIT})


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_4bit_half0_lanes(dut):
    """Half 1 flagged throughout: slots 0 and 1 contribute, slots 2 and 3 never do."""
    stats = await run_half_flagged(dut, random.Random(7707), (0, 1))
    assert stats["contrib_first"] > 300 and stats["contrib_second"] > 300, stats
    assert stats["contrib_third"] == 0 and stats["contrib_last"] == 0, stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_4bit_half1_lanes(dut):
    """Half 0 flagged throughout: slots 2 and 3 contribute, slots 0 and 1 never do."""
    stats = await run_half_flagged(dut, random.Random(7717), (1, 0))
    assert stats["contrib_third"] > 300 and stats["contrib_last"] > 300, stats
    assert stats["contrib_first"] == 0 and stats["contrib_second"] == 0, stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_width_changes(dut):
    """8-bit, then 4-bit, then 8-bit input, each width set while the lanes are not running."""
    rng = random.Random(8808)
    base = 80 * EPOCH_ALIGN
    start = base - 30
    end = base + 3 * EPOCH_ALIGN
    runs = [(base, base + 900), (base + 1000, base + 1900), (base + 2000, end)]
    schedule = Schedule(start, end - start, [(0, 0), (base + EPOCH_ALIGN, 1)], runs)
    engine = RandomEngine(rng, schedule, clamp_rate=0.05)
    windows = WindowSource(rng, flag_rate=0.1, full_scale_rate=0.3)
    plan = {base + 950: WIDTH_4BIT, base + 1950: WIDTH_8BIT}
    advance = windows.advance

    # New entries take the format of the width in force, and the older ones
    # are flagged, as the filters' restart at the next start does
    def advance_with_width(tag):
        if tag["valid"] and tag["tick"] in plan:
            windows.width = plan[tag["tick"]]
            for entry in windows.history:
                entry["flags"] = (1, 1)
        return advance(tag)

    windows.advance = advance_with_width
    stats = await run_lanes(dut, rng, schedule, engine, windows, widths=plan)
    assert stats["contrib"] > 2000, stats


# Short resets

async def run_short_resets(dut, rng, edges):
    """Resets of the given number of edges at random cycles of a run in modes 0 and 1 and
    just after a stop, with the tree fed by the lanes."""
    base = 90 * EPOCH_ALIGN
    epoch = base + EPOCH_ALIGN
    start = base - 40
    end = base + 3 * EPOCH_ALIGN
    stop = base + 600
    schedule = Schedule(start, end - start, [(0, 0), (epoch, 1)], [(base, stop), (base + 700, end)])
    engine = RandomEngine(rng, schedule)
    windows = WindowSource(rng)

    def cycle_of(tick):
        return tick - start + LEAD_CYCLES

    # In traffic anywhere, and after each stop at a cycle with rows still in the lanes
    resets = []
    for first in (base + 200, epoch + 250, epoch + 700):
        cycle = cycle_of(rng.randint(first, first + 200))
        resets.append((cycle, cycle, edges))
    for tick in (stop, end):
        resets.append((cycle_of(tick) + rng.randint(0, 3), cycle_of(tick) + LEAD_CYCLES + 5, edges))
    stats = await run_lanes(dut, rng, schedule, engine, windows, probe_rate=0.02,
                            resets=resets, tree=True)
    assert stats["resets"] == len(resets), stats
    assert stats["stale"] > 0, f"stimulus: no reset met an output in the last lane stage, {stats}"
    assert stats["contrib"] > 1000, stats
    return stats


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_one_edge_resets(dut):
    """Resets of one edge in traffic and just after a stop. Every following output and tree
    row is checked, and the outputs afterwards match a reference that starts from reset."""
    await run_short_resets(dut, random.Random(9909), 1)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_two_edge_resets(dut):
    """The same with resets of two edges, one more than the unreset stages behind the last
    reset register of the contribution."""
    await run_short_resets(dut, random.Random(9919), 2)
