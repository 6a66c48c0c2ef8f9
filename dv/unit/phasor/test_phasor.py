"""Unit tests of the phasor: CORDIC and calibration weights against the model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from ngp_model import phasor

CORE_PERIOD_PS = 2780
TIMEOUT_US = 2000
PHASE_MASK = (1 << 24) - 1
GAIN_EXTREMES = [-32768, -32767, -16384, -1, 0, 1, 16384, 32767]


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def pack_gain(re, im):
    return ((im & 0xFFFF) << 16) | (re & 0xFFFF)


def unpack_weight(value):
    return to_signed(value, 18), to_signed(value >> 18, 18)


def expected(theta, gain_x, gain_y):
    cos, sin = phasor.cordic(theta)
    return phasor.weight(cos, sin, *gain_x), phasor.weight(cos, sin, *gain_y)


async def start(dut):
    dut.i_valid.value = 0
    dut.i_theta.value = 0
    dut.i_gain_x.value = 0
    dut.i_gain_y.value = 0
    dut.i_side.value = 0
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4, rising=False)
    assert read(dut.o_valid) == 0, "o_valid high in reset"
    dut.i_rst_n.value = 1


async def run_vectors(dut, vectors, rng, idle_rate=0.1, resets=None):
    """Drive (theta, gain_x, gain_y) vectors with random gaps and check every output in order.

    resets maps a vector index to (idle, edges): before that vector the input
    stays idle for idle cycles and reset is then low for edges rising edges.
    The vectors in flight are lost, and the outputs after it follow the vectors
    driven after it."""
    # The bench widens the side bus, and a netlist keeps the default width
    side_width = len(dut.i_side)
    resets = dict(resets or {})
    pending = deque()
    checked = 0
    lost = 0
    index = 0
    cycles = 0
    idle = 0
    low = 0
    limit = 4 * len(vectors) + 200 + 40 * len(resets)
    while checked + lost < len(vectors):
        await FallingEdge(dut.i_clk)
        cycles += 1
        assert cycles < limit, f"watchdog: {checked} of {len(vectors)} checked in {cycles} cycles"

        if read(dut.o_valid):
            assert pending, "output without an input"
            number, side, want_x, want_y = pending.popleft()
            got_side = read(dut.o_side)
            got_x = unpack_weight(read(dut.o_weight_x))
            got_y = unpack_weight(read(dut.o_weight_y))
            assert got_side == side, f"side {got_side:#x}, expected {side:#x}"
            assert (got_x, got_y) == (want_x, want_y), (
                f"vector {number}: WX {got_x} WY {got_y}, expected WX {want_x} WY {want_y}")
            checked += 1

        start_reset = False
        if idle:
            idle -= 1
            start_reset = not idle
        elif low:
            low -= 1
            if not low:
                dut.i_rst_n.value = 1
        elif index in resets:
            idle, low = resets.pop(index)
            start_reset = not idle
        if start_reset:
            dut.i_rst_n.value = 0
            lost += len(pending)
            pending.clear()
        if index < len(vectors) and not idle and not low and rng.random() >= idle_rate:
            theta, gain_x, gain_y = vectors[index]
            side = index & ((1 << side_width) - 1)
            dut.i_valid.value = 1
            dut.i_theta.value = theta
            dut.i_gain_x.value = pack_gain(*gain_x)
            dut.i_gain_y.value = pack_gain(*gain_y)
            dut.i_side.value = side
            pending.append((index, side, *expected(theta, gain_x, gain_y)))
            index += 1
        else:
            dut.i_valid.value = 0
            dut.i_theta.value = rng.getrandbits(24)
            dut.i_gain_x.value = rng.getrandbits(32)
            dut.i_gain_y.value = rng.getrandbits(32)
            dut.i_side.value = rng.getrandbits(side_width)
    for _ in range(30):
        await FallingEdge(dut.i_clk)
        assert read(dut.o_valid) == 0, "output without an input"


def random_gain(rng):
    return rng.randint(-32768, 32767), rng.randint(-32768, 32767)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_octant_edges(dut):
    """Phases around every multiple of 2^21, theta 0 and 2^24 - 1, with unit gains."""
    rng = random.Random(1)
    await start(dut)
    unit = (16384, 0)
    vectors = []
    for octant in range(8):
        for offset in range(-3, 4):
            theta = (octant * (1 << 21) + offset) & PHASE_MASK
            vectors.append((theta, unit, (0, 16384)))
    vectors += [(0, unit, unit), (PHASE_MASK, unit, unit), (1 << 23, unit, unit)]
    await run_vectors(dut, vectors, rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_quadrants_sweep(dut):
    """A sweep of phases in steps of 2^13 covers all four quadrants densely."""
    rng = random.Random(2)
    await start(dut)
    vectors = []
    for step in range(1 << 11):
        theta = (step << 13) | rng.getrandbits(13)
        vectors.append((theta, random_gain(rng), random_gain(rng)))
    await run_vectors(dut, vectors, rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_gain_extremes(dut):
    """Every pair of extreme gain values, so the weight saturates at both ends."""
    rng = random.Random(3)
    await start(dut)
    vectors = []
    for re in GAIN_EXTREMES:
        for im in GAIN_EXTREMES:
            for theta in (0, 1 << 21, 1 << 22, 3 << 21, 1 << 23, 7 << 21, rng.getrandbits(24)):
                vectors.append((theta, (re, im), (im, re)))
    saturating = 0
    for theta, gain_x, _ in vectors:
        want_x, _ = expected(theta, gain_x, gain_x)
        saturating += any(abs(v) == 1 << 17 or v == (1 << 17) - 1 for v in want_x)
    assert saturating > 0, "no vector reaches a saturated weight"
    await run_vectors(dut, vectors, rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random(dut):
    """Random phases and gains, back to back and with gaps."""
    rng = random.Random(4)
    await start(dut)
    vectors = [(rng.getrandbits(24), random_gain(rng), random_gain(rng)) for _ in range(3000)]
    await run_vectors(dut, vectors[:1500], rng, idle_rate=0.0)
    await run_vectors(dut, vectors[1500:], rng, idle_rate=0.3)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_resets(dut):
    """Resets of one to three edges with the pipeline full and just after the input stops,
    then random vectors checked from the first one after each reset."""
    rng = random.Random(5)
    await start(dut)
    vectors = [(rng.getrandbits(24), random_gain(rng), random_gain(rng)) for _ in range(600)]
    resets = {}
    for number, edges in enumerate((1, 1, 2, 3, 1, 2)):
        index = 100 * number + rng.randint(30, 90)
        idle = rng.randint(1, 8) if number % 2 else 0
        resets[index] = (idle, edges)
    await run_vectors(dut, vectors, rng, idle_rate=0.1, resets=resets)
