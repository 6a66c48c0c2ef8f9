"""Unit tests of one AP's branch filters and history window against the model."""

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
TAPS = 8
BRANCHES = 4
DEPTH = 32
ENTRY_W = 1 + BRANCHES * 2 * BRANCH_W
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1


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
    entries = []
    for i in range(DEPTH):
        entry = word >> (ENTRY_W * i)
        flag = (entry >> (BRANCHES * 2 * BRANCH_W)) & 1
        v_i = [to_signed(entry >> (2 * BRANCH_W * r), BRANCH_W) for r in range(BRANCHES)]
        v_q = [to_signed(entry >> (2 * BRANCH_W * r + BRANCH_W), BRANCH_W) for r in range(BRANCHES)]
        entries.append((flag, v_i, v_q))
    return entries


def random_coefs(rng, style):
    if isinstance(style, list):
        return [row[:] for row in style]
    if style == "reset":
        return [row[:] for row in farrow.RESET_COEFS]
    if style == "extreme":
        return [[rng.choice([COEF_MIN, COEF_MAX, COEF_MIN + 1, 0, -1])
                 for _ in range(TAPS)] for _ in range(BRANCHES)]
    return [[rng.randint(COEF_MIN, COEF_MAX) for _ in range(TAPS)] for _ in range(BRANCHES)]


class History:
    """Samples taken since reset, and the window the specification expects."""

    def __init__(self):
        self.samples = []
        self.last_restart = None

    def add(self, value_i, value_q, flag, coefs, restart):
        j = len(self.samples)
        if restart:
            self.last_restart = j
        taps = [j - k for k in range(TAPS)]
        flagged = any(n < 0 or self.samples_flag(n, j, flag) for n in taps)
        result = None
        if taps[-1] >= 0:
            taps_i = [value_i if n == j else self.samples[n][0] for n in taps]
            taps_q = [value_q if n == j else self.samples[n][1] for n in taps]
            result = farrow.branch_outputs(coefs, taps_i, taps_q)
        self.samples.append((value_i, value_q, flag, flagged, result))

    def samples_flag(self, n, j, new_flag):
        own = new_flag if n == j else self.samples[n][2]
        return own or (self.last_restart is not None and n < self.last_restart)

    def window(self):
        newest = len(self.samples) - 1
        out = []
        for i in range(DEPTH):
            n = newest - i
            if n < 0:
                out.append((1, None))
                continue
            _, _, _, flagged, result = self.samples[n]
            stale = self.last_restart is not None and n < self.last_restart
            out.append((int(flagged or stale), result))
        return out


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.latency = package_constant("BF_LAT")
        self.history = History()
        self.expected = deque()
        self.cycle = 0
        self.checked = 0
        self.flag_rate = 0.08
        self.active = random_coefs(rng, "reset")
        self.shadow = random_coefs(rng, "reset")
        self.sample_style = "random"

    async def start(self):
        dut = self.dut
        dut.i_tag.value = 0
        dut.i_strobe.value = 0
        dut.i_sample.value = 0
        dut.i_flag.value = 0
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
            assert read(self.dut.o_tag) >> 69 == 0, "valid tag in reset"
        self.dut.i_rst_n.value = 1
        self.history = History()
        self.expected.clear()

    def set_coefs(self, active=None, shadow=None):
        if active is not None:
            self.active = active
            self.dut.i_coef_active.value = pack_coefs(active)
        if shadow is not None:
            self.shadow = shadow
            self.dut.i_coef_shadow.value = pack_coefs(shadow)

    def new_sample(self):
        if isinstance(self.sample_style, int):
            return self.sample_style, self.sample_style
        if self.sample_style == "extreme":
            return self.rng.choice([-128, 127, -127]), self.rng.choice([-128, 127, -127])
        return self.rng.randint(-128, 127), self.rng.randint(-128, 127)

    async def step(self, valid=0, run=0, restart=0, staged=0, mode=0, tick=0):
        """Drive one cycle's tag, and check whatever the DUT presents in this cycle."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.check_output()

        strobe = valid and tick % (1 << mode) == 0
        self.dut.i_tag.value = pack_tag(valid, run, restart, staged, mode, tick)
        self.dut.i_strobe.value = int(strobe)
        if strobe:
            value_i, value_q = self.new_sample()
            flag = int(self.rng.random() < self.flag_rate)
            self.dut.i_sample.value = ((value_q & 0xFF) << 8) | (value_i & 0xFF)
            self.dut.i_flag.value = flag
            coefs = self.shadow if staged else self.active
            self.history.add(value_i, value_q, flag, coefs, restart)
        else:
            self.dut.i_sample.value = self.rng.getrandbits(16)
            self.dut.i_flag.value = self.rng.getrandbits(1)
        if valid:
            tag = pack_tag(valid, run, restart, staged, mode, tick)
            self.expected.append((self.cycle, tag, self.history.window()))

    def check_output(self):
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
        for i, ((flag, v_i, v_q), (want_flag, want)) in enumerate(zip(window, want_window)):
            assert flag == want_flag, f"tick {tick}: w[{i}] flag {flag}, expected {want_flag}"
            if want is not None:
                assert (v_i, v_q) == tuple(want), (
                    f"tick {tick}: w[{i}] I {v_i} Q {v_q}, expected I {want[0]} Q {want[1]}")
        self.checked += 1

    async def drain(self):
        for _ in range(self.latency + 2):
            await self.step()
        assert not self.expected, f"{len(self.expected)} tags never came out"


async def run_segments(bench, segments, tick):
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
            await bench.step(1, 1, int(restart and n == 0), staged, mode, tick)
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
        for _, _, _, _, result in bench.history.samples:
            if result is not None:
                for values in result:
                    seen.update(values)
    await bench.drain()
    assert high in seen and low_reachable in seen, "full-scale sums were not reached"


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
