"""Unit tests of one AP's branch filters and history window, with 8-bit and 4-bit input."""

import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ngp_model import farrow

CORE_PERIOD_PS = 2780
ROOT = Path(__file__).resolve().parents[3]

TICK_W = 64
COEF_W = 18
BRANCH_W = 20
HALF_W = 11
HALF_ROUND = 12
FIELD_W = 2 * HALF_W
TAPS = 8
BRANCHES = 4
DEPTH = 32
ENTRY_W = 2 + BRANCHES * 2 * FIELD_W
FIELD_MASK = (1 << FIELD_W) - 1
HALF_MASK = (1 << HALF_W) - 1
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1
WIDTH_8BIT = 0
WIDTH_4BIT = 1


def package_constant(name):
    text = (ROOT / "rtl" / "ngp_pkg.sv").read_text()
    match = re.search(rf"localparam int {name} = (\d+);", text)
    assert match, f"{name} not found in the package"
    return int(match.group(1))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def pack_tag(valid, run, restart, staged, mode, tick):
    return ((valid << 69) | (run << 68) | (restart << 67) | (staged << 66) | (mode << 64)
            | (tick & ((1 << TICK_W) - 1)))


def pack_coefs(coefs):
    word = 0
    for r in range(BRANCHES):
        for k in range(TAPS):
            word |= (coefs[r][k] & ((1 << COEF_W) - 1)) << (COEF_W * (TAPS * r + k))
    return word


def unpack_window(word):
    """Each entry as (flags of half 0 and 1, raw I fields, raw Q fields)."""
    entries = []
    for i in range(DEPTH):
        entry = word >> (ENTRY_W * i)
        flags = ((entry >> (BRANCHES * 2 * FIELD_W)) & 1,
                 (entry >> (BRANCHES * 2 * FIELD_W + 1)) & 1)
        f_i = [(entry >> (2 * FIELD_W * r)) & FIELD_MASK for r in range(BRANCHES)]
        f_q = [(entry >> (2 * FIELD_W * r + FIELD_W)) & FIELD_MASK for r in range(BRANCHES)]
        entries.append((flags, f_i, f_q))
    return entries


def describe_field(field, width):
    if width == WIDTH_8BIT:
        return str(to_signed(field, FIELD_W))
    return f"({to_signed(field >> HALF_W, HALF_W)}, {to_signed(field, HALF_W)})"


# The specification's split products, written out independently of the model

def round_half_up(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return min(max(value, low), high), not low <= value <= high


def nibbles(byte, width):
    """High nibble, always signed, and low nibble, signed only with 4-bit input."""
    byte &= 0xFF
    high = to_signed(byte >> 4, 4)
    low = to_signed(byte, 4) if width == WIDTH_4BIT else byte & 0xF
    return high, low


def split_fields(coefs, taps, width):
    """Raw 22-bit fields of the four branches and the clamps of each half."""
    fields = []
    clamped = [False, False]
    for r in range(BRANCHES):
        high = sum(coefs[r][k] * nibbles(taps[k], width)[0] for k in range(TAPS))
        low = sum(coefs[r][k] * nibbles(taps[k], width)[1] for k in range(TAPS))
        if width == WIDTH_8BIT:
            value, _ = saturate(round_half_up((high << 4) + low, 8), BRANCH_W)
            fields.append(value & FIELD_MASK)
        else:
            u0, clamp0 = saturate(round_half_up(low, HALF_ROUND), HALF_W)
            u1, clamp1 = saturate(round_half_up(high, HALF_ROUND), HALF_W)
            clamped[0] |= clamp0
            clamped[1] |= clamp1
            fields.append(((u1 & HALF_MASK) << HALF_W) | (u0 & HALF_MASK))
    return fields, clamped


def random_coefs(rng, style):
    if isinstance(style, list):
        return [row[:] for row in style]
    if style == "reset":
        return [row[:] for row in farrow.RESET_COEFS]
    if style == "extreme":
        return [[rng.choice([COEF_MIN, COEF_MAX, COEF_MIN + 1, 0, -1])
                 for _ in range(TAPS)] for _ in range(BRANCHES)]
    return [[rng.randint(COEF_MIN, COEF_MAX) for _ in range(TAPS)] for _ in range(BRANCHES)]


def random_byte(rng, width):
    if width == WIDTH_4BIT:
        return ((rng.randint(-8, 7) << 4) | (rng.randint(-8, 7) & 0xF)) & 0xFF
    return rng.randint(-128, 127) & 0xFF


class History:
    """Samples taken since reset, and the window and saturation the specification expects."""

    def __init__(self):
        self.samples = []
        self.last_restart = None

    def add(self, byte_i, byte_q, flags, coefs, restart, width, run):
        j = len(self.samples)
        if restart:
            self.last_restart = j
        taps = [j - k for k in range(TAPS)]
        flagged = tuple(int(any(n < 0 or self.tap_flagged(n, j, flags, half) for n in taps))
                        for half in range(2))
        result = None
        sat = 0
        if taps[-1] >= 0:
            taps_i = [byte_i if n == j else self.samples[n]["i"] for n in taps]
            taps_q = [byte_q if n == j else self.samples[n]["q"] for n in taps]
            fields_i, clamped_i = split_fields(coefs, taps_i, width)
            fields_q, clamped_q = split_fields(coefs, taps_q, width)
            result = (fields_i, fields_q)
            if width == WIDTH_8BIT:
                self.check_model(coefs, taps_i, taps_q, result)
            elif run:
                for half in range(2):
                    if (clamped_i[half] or clamped_q[half]) and not flagged[half]:
                        sat |= 1 << half
        self.samples.append({"i": byte_i, "q": byte_q, "flags": flags, "flagged": flagged,
                             "result": result, "width": width, "sat": sat, "run": run})
        return sat

    @staticmethod
    def check_model(coefs, taps_i, taps_q, result):
        """The split form and the model's whole-byte form must agree with 8-bit input."""
        want_i, want_q = farrow.branch_outputs(coefs, [to_signed(x, 8) for x in taps_i],
                                               [to_signed(x, 8) for x in taps_q])
        got_i = [to_signed(f, FIELD_W) for f in result[0]]
        got_q = [to_signed(f, FIELD_W) for f in result[1]]
        assert (got_i, got_q) == (list(want_i), list(want_q)), "split form disagrees with the model"

    def tap_flagged(self, n, j, new_flags, half):
        own = new_flags[half] if n == j else self.samples[n]["flags"][half]
        return own or (self.last_restart is not None and n < self.last_restart)

    def window(self):
        newest = len(self.samples) - 1
        out = []
        for i in range(DEPTH):
            n = newest - i
            if n < 0:
                out.append(((1, 1), None, None))
                continue
            sample = self.samples[n]
            stale = self.last_restart is not None and n < self.last_restart
            flags = tuple(int(flag or stale) for flag in sample["flagged"])
            out.append((flags, sample["result"], sample["width"]))
        return out


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.latency = package_constant("BF_LAT")
        # The saturation leaves with the rounding stage, a cycle ahead of the window
        self.sat_latency = self.latency - 1
        self.history = History()
        self.expected = deque()
        self.expected_sat = {}
        self.cycle = 0
        self.checked = 0
        self.sat_seen = [0, 0]
        self.flag_rate = 0.08
        self.active = random_coefs(rng, "reset")
        self.shadow = random_coefs(rng, "reset")
        self.sample_style = "random"
        self.width = WIDTH_8BIT

    async def start(self, width=WIDTH_8BIT):
        dut = self.dut
        self.width = width
        dut.i_width.value = width
        dut.i_tag.value = 0
        dut.i_strobe.value = 0
        dut.i_sample.value = 0
        dut.i_flag.value = 0
        dut.i_epoch_pending.value = 0
        dut.i_coef_active.value = pack_coefs(self.active)
        dut.i_coef_shadow.value = pack_coefs(self.shadow)
        Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.i_rst_n.value = 0
        self.dut.i_tag.value = 0
        self.dut.i_strobe.value = 0
        await FallingEdge(self.dut.i_clk)
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            assert read(self.dut.o_tag) >> 69 == 0, "valid tag in reset"
        self.dut.i_rst_n.value = 1
        self.history = History()
        self.expected.clear()
        self.expected_sat.clear()

    async def set_width(self, width):
        """Change the width with nothing in flight, as while the datapath is stopped."""
        for _ in range(self.latency + 2):
            await self.step()
        self.width = width
        self.dut.i_width.value = width

    def set_coefs(self, active=None, shadow=None):
        if active is not None:
            self.active = active
            self.dut.i_coef_active.value = pack_coefs(active)
        if shadow is not None:
            self.shadow = shadow
            self.dut.i_coef_shadow.value = pack_coefs(shadow)

    def new_sample(self):
        """I and Q bytes; with 4-bit input antenna a + 16 in the high nibble."""
        style = self.sample_style
        if callable(style):
            return style()
        if isinstance(style, int):
            return style & 0xFF, style & 0xFF
        if style == "extreme":
            return self.rng.choice([-128, 127, -127]) & 0xFF, self.rng.choice([-128, 127, -127]) & 0xFF
        return random_byte(self.rng, self.width), random_byte(self.rng, self.width)

    def new_flags(self):
        if self.width == WIDTH_4BIT:
            return tuple(int(self.rng.random() < self.flag_rate) for _ in range(2))
        flag = int(self.rng.random() < self.flag_rate)
        return flag, flag

    async def step(self, valid=0, run=0, restart=0, staged=0, mode=0, tick=0, stale=False):
        """Drive one cycle's tag, and check whatever the DUT presents in this cycle.

        A stale tick is staged for an epoch that has ended, so it takes the active set."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.check_output()

        strobe = valid and tick % (1 << mode) == 0
        self.dut.i_tag.value = pack_tag(valid, run, restart, staged, mode, tick)
        self.dut.i_strobe.value = int(strobe)
        if strobe:
            byte_i, byte_q = self.new_sample()
            flags = self.new_flags()
            self.dut.i_sample.value = (byte_q << 8) | byte_i
            self.dut.i_flag.value = flags[0] | (flags[1] << 1)
            coefs = self.shadow if staged and not stale else self.active
            sat = self.history.add(byte_i, byte_q, flags, coefs, restart, self.width, run)
            if sat:
                self.expected_sat[self.cycle + self.sat_latency] = sat
        else:
            self.dut.i_sample.value = self.rng.getrandbits(16)
            self.dut.i_flag.value = self.rng.getrandbits(2)
        if valid:
            tag = pack_tag(valid, run, restart, staged, mode, tick)
            self.expected.append((self.cycle, tag, self.history.window()))

    def check_output(self):
        sat = read(self.dut.o_sat)
        want_sat = self.expected_sat.pop(self.cycle, 0)
        assert sat == want_sat, f"cycle {self.cycle}: o_sat {sat:02b}, expected {want_sat:02b}"
        for half in range(2):
            self.sat_seen[half] += (sat >> half) & 1

        tag = read(self.dut.o_tag)
        if not tag >> 69:
            return
        assert self.expected, f"cycle {self.cycle}: valid output tag without an input"
        driven_cycle, want_tag, want_window = self.expected.popleft()
        assert self.cycle - driven_cycle == self.latency, (
            f"output after {self.cycle - driven_cycle} cycles, BF_LAT is {self.latency}")
        assert tag == want_tag, f"tag {tag:#x}, expected {want_tag:#x}"
        window = unpack_window(read(self.dut.o_window))
        tick = tag & ((1 << TICK_W) - 1)
        for i, ((flags, f_i, f_q), (want_flags, want, width)) in enumerate(zip(window, want_window)):
            assert flags == want_flags, f"tick {tick}: w[{i}] flags {flags}, expected {want_flags}"
            if want is None:
                continue
            if (f_i, f_q) != tuple(want):
                got = [describe_field(f, width) for f in f_i + f_q]
                expected = [describe_field(f, width) for f in want[0] + want[1]]
                raise AssertionError(f"tick {tick}: w[{i}] I, Q {got}, expected {expected}")
        self.checked += 1

    async def drain(self):
        for _ in range(self.latency + 2):
            await self.step()
        assert not self.expected, f"{len(self.expected)} tags never came out"
        assert not self.expected_sat, f"saturations never reported at {sorted(self.expected_sat)}"


async def run_segments(bench, segments, tick, run=1):
    """Each segment is (mode, ticks, restart, epoch, coefficient style).

    An epoch segment arms new shadow coefficients before it starts, runs its
    first ticks staged, and then makes the shadow set active, as the control
    unit does when the epoch row has passed the tail."""
    rng = bench.rng
    for mode, length, restart, epoch, style in segments:
        staged_ticks = 0
        if epoch:
            bench.set_coefs(shadow=random_coefs(rng, style))
            staged_ticks = rng.randint(1, min(length - 1, 96))
        assert not restart or tick % 8 == 0, "a restart must fall on a sample tick of every mode"
        for n in range(length):
            staged = int(n < staged_ticks)
            if epoch and n == staged_ticks:
                bench.set_coefs(active=bench.shadow)
            await bench.step(1, run, int(restart and n == 0), staged, mode, tick)
            tick += 1
    return tick


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_reset_coefficients(dut):
    """Reset coefficient set in mode 0 with random samples, flags and a start restart."""
    rng = random.Random(101)
    bench = Bench(dut, rng)
    await bench.start()
    for _ in range(3):
        await bench.step()
    await run_segments(bench, [(0, 300, True, False, "reset")], 1024 * 7)
    await bench.drain()
    assert bench.checked >= 300


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_random_coefficients_all_modes(dut):
    """Random and extreme coefficient sets at epochs that visit every mode."""
    rng = random.Random(202)
    bench = Bench(dut, rng)
    await bench.start()
    tick = 512 * 40
    segments = [(0, 200, True, False, "reset")]
    for mode in (1, 3, 2, 0, 3, 1, 2):
        style = rng.choice(["random", "random", "extreme"])
        segments.append((mode, 8 * 64 + rng.randint(0, 3) * 8, True, True, style))
    await run_segments(bench, segments, tick)
    await bench.drain()
    assert bench.checked > 2000


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_saturation(dut):
    """Constant full-scale input against full-scale coefficients.

    Only the positive limit can be reached: the most negative sum of eight
    products rounds to -524284, which the second branch must give exactly."""
    rng = random.Random(303)
    bench = Bench(dut, rng)
    await bench.start()
    bench.flag_rate = 0.0
    high = (1 << (BRANCH_W - 1)) - 1
    low_reachable = -524284
    full_scale = [[COEF_MIN] * TAPS, [COEF_MAX] * TAPS, [COEF_MIN] * 7 + [COEF_MAX],
                  [COEF_MAX] * 4 + [COEF_MIN] * 4]
    tick = 0
    seen = set()
    for value, style in ((-128, full_scale), (127, full_scale), ("extreme", "extreme"),
                         (-128, "extreme")):
        bench.sample_style = value
        tick = await run_segments(bench, [(0, 64, True, True, style)], tick)
        for sample in bench.history.samples:
            if sample["result"] is not None:
                for fields in sample["result"]:
                    seen.update(to_signed(f, FIELD_W) for f in fields)
    await bench.drain()
    assert high in seen and low_reachable in seen, "full-scale sums were not reached"
    assert bench.sat_seen == [0, 0], "saturation reported with 8-bit input"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_restarts_and_gaps(dut):
    """Restarts inside the history, a gap in the schedule and a timebase reload."""
    rng = random.Random(404)
    bench = Bench(dut, rng)
    await bench.start()
    bench.flag_rate = 0.02
    await run_segments(bench, [(2, 128, True, False, "reset"), (2, 96, True, False, "reset")], 4096)
    for _ in range(17):
        await bench.step()
    segments = [(0, 40, False, False, "reset"), (0, 48, True, False, "reset"),
                (3, 304, True, True, "random"), (1, 120, True, True, "random")]
    await run_segments(bench, segments, rng.randrange(0, 1 << 40) * 8)
    await bench.drain()


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_reset_mid_stream(dut):
    """A core reset while samples flow, then a strobe in the first cycle after it."""
    rng = random.Random(505)
    bench = Bench(dut, rng)
    await bench.start()
    tick = await run_segments(bench, [(1, 150, True, False, "reset")], 2048)
    await bench.reset(3)
    tick = await run_segments(bench, [(1, 2, False, False, "reset")], tick + 64)
    segments = [(0, 120, False, False, "reset"), (0, 60, True, True, "random")]
    await run_segments(bench, segments, tick)
    await bench.drain()
    assert bench.checked > 150


# 4-bit input

@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_4bit_random_coefficients(dut):
    """Both halves with random coefficients and per-half flags through every mode."""
    rng = random.Random(606)
    bench = Bench(dut, rng)
    await bench.start(WIDTH_4BIT)
    bench.flag_rate = 0.05
    tick = 512 * 60
    segments = [(0, 152, True, False, "reset")]
    for mode, style in ((2, "random"), (0, "extreme"), (3, "random"), (1, "extreme"), (0, "random")):
        segments.append((mode, 6 * 64 + rng.randint(0, 3) * 8, True, True, style))
    await run_segments(bench, segments, tick)
    await bench.drain()
    assert bench.checked > 1000
    assert min(bench.sat_seen) > 0, f"no saturation in one half: {bench.sat_seen}"


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_width_changes(dut):
    """Random coefficients with 8-bit, then 4-bit, then 8-bit input, each after a stop and start."""
    rng = random.Random(707)
    bench = Bench(dut, rng)
    await bench.start(WIDTH_8BIT)
    tick = 512 * 90
    for width in (WIDTH_8BIT, WIDTH_4BIT, WIDTH_8BIT, WIDTH_4BIT):
        if width != bench.width:
            await bench.set_width(width)
        segments = [(rng.randint(0, 3), 200, True, True, "random"),
                    (rng.randint(0, 3), 200, True, True, "random")]
        tick = await run_segments(bench, segments, tick)
        tick += 8 - tick % 8
    await bench.drain()
    assert bench.checked > 700


def edge_row(total, taps=TAPS):
    """A coefficient row of `taps` equal values (and zeros) summing to about `total`."""
    return [total // taps] * taps + [0] * (TAPS - taps)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_4bit_saturation(dut):
    """Halves at 64 input steps either way, just inside and just beyond the 11-bit range.

    With every tap at 7, a row summing to 598600 gives L = 4190200, which rounds
    to 1023 and is not clamped, while 598896 rounds to 1024 and is. With every
    tap at -8, a row summing to 524288 gives exactly -1024, and COEF_MAX gives
    -2048 before the clamp."""
    rng = random.Random(808)
    bench = Bench(dut, rng)
    await bench.start(WIDTH_4BIT)
    bench.flag_rate = 0.1
    inside_7 = [edge_row(598600), edge_row(-598600), [0] * TAPS, edge_row(262144)]
    inside_8 = [edge_row(524288), edge_row(-523000), [0] * TAPS, edge_row(-262144)]
    edges = [edge_row(598600), edge_row(598896), edge_row(524288), [COEF_MAX] * TAPS]
    mirrored = [[-h for h in row] for row in edges]
    cases = [
        (0x77, inside_7), (0x88, inside_8), (0x77, edges), (0x88, edges), (0x78, edges),
        (0x87, edges), (0x70, edges), (0x08, edges), (0x77, mirrored), (0x88, mirrored),
        (0x7F, mirrored), (0xF8, edges), (0x87, inside_8),
    ]
    tick = 512 * 120
    seen = [set(), set()]
    for value, coefs in cases:
        bench.sample_style = value
        tick = await run_segments(bench, [(0, 48, True, True, coefs)], tick)
    # Random bytes against extreme sets, with a stretch that is not running
    bench.sample_style = "random"
    tick = await run_segments(bench, [(1, 200, True, True, "extreme")], tick)
    tick = await run_segments(bench, [(0, 64, False, False, "extreme")], tick, run=0)
    tick = await run_segments(bench, [(0, 64, True, True, "extreme")], tick)
    for sample in bench.history.samples:
        if sample["result"] is not None:
            for fields in sample["result"]:
                for field in fields:
                    seen[0].add(to_signed(field, HALF_W))
                    seen[1].add(to_signed(field >> HALF_W, HALF_W))
    await bench.drain()
    for half in range(2):
        assert {1023, -1024} <= seen[half], f"half {half} never reached both limits"
        assert bench.sat_seen[half] > 20, f"half {half} saturated only {bench.sat_seen[half]} times"
    unclamped = [s for s in bench.history.samples if s["result"] is not None and s["run"]
                 and not s["sat"] and not any(s["flagged"])]
    assert unclamped, "every unflagged step saturated"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_4bit_flags_per_half(dut):
    """Flags of one half alone, restarts flagging both, and saturation masked by the half's flag."""
    rng = random.Random(909)
    bench = Bench(dut, rng)
    await bench.start(WIDTH_4BIT)
    pattern = [(0, 0)] * 12 + [(1, 0)] + [(0, 0)] * 10 + [(0, 1)] + [(0, 0)] * 9 + [(1, 1)]

    def flags():
        return pattern[len(bench.history.samples) % len(pattern)]

    bench.new_flags = flags
    full = [[COEF_MAX] * TAPS for _ in range(BRANCHES)]
    bench.sample_style = lambda: (0x77, rng.choice([0x77, 0x70, 0x07, 0x88]))
    tick = 512 * 150
    tick = await run_segments(bench, [(0, 160, True, True, full)], tick)
    bench.sample_style = "random"
    segments = [(2, 128, False, False, "random"), (2, 64, True, False, "random"),
                (3, 200, True, True, "random")]
    tick = await run_segments(bench, segments, tick)
    await bench.drain()
    one_half = [s for s in bench.history.samples if s["flagged"][0] != s["flagged"][1]]
    assert len(one_half) > 50, "too few entries with one half flagged"
    assert min(bench.sat_seen) > 10, bench.sat_seen


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_epoch_armed_before_staged_ticks_end(dut):
    """The epoch ends while its staged ticks still arrive, and the next one is armed with
    new shadow coefficients before the last of them. Those ticks keep their own epoch's
    set, which is active by then."""
    rng = random.Random(1010)
    bench = Bench(dut, rng)
    await bench.start()
    for _ in range(3):
        await bench.step()
    tick = await run_segments(bench, [(0, 40, True, False, "random")], 512 * 170)

    own = random_coefs(rng, "random")
    bench.set_coefs(shadow=own)
    dut.i_epoch_pending.value = 1
    end, arm = 60, 64
    for n in range(200):
        if n == end:
            dut.i_epoch_pending.value = 0
            bench.set_coefs(active=own)
        if n == arm:
            dut.i_epoch_pending.value = 1
            bench.set_coefs(shadow=random_coefs(rng, "extreme"))
        await bench.step(1, 1, int(n == 0), 1, 0, tick, stale=n >= arm)
        tick += 1
    for _ in range(64):
        await bench.step(1, 1, 0, 0, 0, tick)
        tick += 1
    await bench.drain()
    assert bench.checked >= 300


# Short resets

async def short_resets(dut, seed, edges, width):
    """Resets of the given numbers of rising edges in the middle of a run and just after a
    stop, with samples still in the pipeline, in modes 0 to 2. The windows and tags that
    follow are checked against a history that starts from reset."""
    rng = random.Random(seed)
    bench = Bench(dut, rng)
    await bench.start(width)
    if width == WIDTH_4BIT:
        bench.set_coefs(active=random_coefs(rng, "extreme"))
    tick = 8192
    resets = 0
    for mode in (0, 1, 2):
        count = edges[resets % len(edges)]
        tick = (tick + 64) // 8 * 8
        length = rng.randint(40, 120) << mode
        tick = await run_segments(bench, [(mode, length, True, False, "reset")], tick)
        await bench.reset(count - 1)
        resets += 1

        count = edges[resets % len(edges)]
        tick = await run_segments(bench, [(mode, 64 << mode, False, False, "reset")], tick + 64)
        stop = rng.randint(1, bench.latency - 1)
        tick = await run_segments(bench, [(mode, stop, False, False, "reset")], tick, run=0)
        await bench.reset(count - 1)
        resets += 1

    tick = (tick + 64) // 8 * 8
    before = bench.checked
    await run_segments(bench, [(0, 200, True, False, "reset")], tick)
    await bench.drain()
    assert bench.checked - before >= 200
    return bench


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_one_edge_resets(dut):
    """Core resets of one edge in traffic and after a stop, with 8-bit input."""
    await short_resets(dut, 707, [1], WIDTH_8BIT)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_4bit_one_edge_resets(dut):
    """The same with 4-bit input, where saturations are counted."""
    bench = await short_resets(dut, 717, [1], WIDTH_4BIT)
    assert min(bench.sat_seen) > 0, f"no saturation in one half: {bench.sat_seen}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_short_resets(dut):
    """Resets of two to four edges, one more than the unreset flag stages behind the taps."""
    await short_resets(dut, 727, [2, 3, 4], WIDTH_4BIT)
