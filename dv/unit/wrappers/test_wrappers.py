"""Unit tests of the RAM, FIFO and synchronizer wrappers."""

import math
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

CORE_PERIOD_PS = 2780
LINK_PERIOD_PS = 2560
TIMEOUT_US = 400


class Ports:
    """Ports of one unit in the testbench top, named i_<unit>_x and o_<unit>_x."""

    def __init__(self, dut, unit):
        self._dut = dut
        self._unit = unit

    def __getattr__(self, port):
        direction, rest = port.split("_", 1)
        return getattr(self._dut, f"{direction}_{self._unit}_{rest}")


def read(signal):
    """Integer value of a signal. A bit that is not 0 or 1 fails the test."""
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def idle_inputs(dut):
    """Drive every data and control input low, so that no unit sees an unknown."""
    for handle in dut:
        name = handle._name
        if name.startswith("i_") and not name.endswith("_clk") and name != "i_clk":
            handle.value = 0


async def start_core(dut, reset_cycles=3):
    idle_inputs(dut)
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, reset_cycles, rising=False)
    dut.i_rst_n.value = 1


# Synchronizer


async def run_sync(dut, in_reset, seed):
    """Random levels into the three-stage synchronizer, held in reset in the cycles for
    which in_reset(cycle) is true. The output is checked against a model of the stages."""
    stages = 3
    reset_value = 0b101
    jitter = "ngp_sync_jitter" in cocotb.plusargs
    rng = random.Random(seed)

    idle_inputs(dut)
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()

    # Each stage holds the words it may show, as the first stage may take the
    # input one cycle late under jitter. A reset edge sets every stage.
    pipe = None
    level = 0b010
    previous = level
    resets = 0
    for cycle in range(300):
        await FallingEdge(dut.i_clk)
        if cycle % rng.randint(1, 6) == 0:
            level = rng.getrandbits(3)
        reset = in_reset(cycle)
        resets += int(reset)
        dut.i_rst_n.value = 0 if reset else 1
        dut.i_sync_async.value = level
        await ReadOnly()

        output = read(dut.o_sync_sync)
        if pipe is not None:
            assert output in pipe[-1], (
                f"cycle {cycle}: {output:03b}, expected one of {sorted(pipe[-1])}"
            )
        if reset:
            pipe = [{reset_value}] * stages
        elif pipe is not None:
            pipe = [{level, previous} if jitter else {level}] + pipe[:-1]
        previous = level
    return resets


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sync(dut):
    """Reset value, latency of three stages, and a word one cycle late under jitter."""
    await run_sync(dut, lambda cycle: cycle < 4 or 150 <= cycle < 153, 11)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sync_short_resets(dut):
    """Resets of one and two edges at random cycles, each closer to the last than the
    three stages or further: the output is the reset value at once and then the input."""
    rng = random.Random(12)
    cycles = set(range(4))
    at = 4
    while at < 280:
        at += rng.randint(1, 12)
        cycles.update(range(at, at + rng.choice((1, 1, 2))))
    resets = await run_sync(dut, lambda cycle: cycle in cycles, 13)
    assert resets == len(cycles), f"{resets} reset cycles of {len(cycles)}"


# Synchronous FIFO


class FifoBench:
    """Drives one FIFO a cycle at a time and checks it against a queue."""

    def __init__(self, dut, unit, depth, width, latency, seed):
        self.dut = dut
        self.port = Ports(dut, unit)
        self.depth = depth
        self.width = width
        self.latency = latency
        self.rng = random.Random(seed)
        self.model = deque()
        self.cycle = 0
        self.reset_edges = 0
        self.after_reset = False
        self.pushes = 0
        self.pops = 0

    async def step(self, wr_valid, rd_ready, reset=False):
        port = self.port
        await FallingEdge(self.dut.i_clk)
        data = self.rng.getrandbits(self.width)
        self.dut.i_rst_n.value = 0 if reset else 1
        port.i_wr_valid.value = int(wr_valid)
        port.i_wr_data.value = data
        port.i_rd_ready.value = int(rd_ready)
        await ReadOnly()
        self.cycle += 1

        wr_ready = read(port.o_wr_ready)
        rd_valid = read(port.o_rd_valid)
        count = read(port.o_count)

        if reset:
            self.model.clear()
            if self.reset_edges:
                assert (wr_ready, rd_valid, count) == (0, 0, 0), (
                    f"ready {wr_ready}, valid {rd_valid}, count {count} in reset"
                )
            self.reset_edges += 1
            self.after_reset = True
            return
        self.reset_edges = 0

        assert count == len(self.model), f"count {count}, model holds {len(self.model)}"
        if self.after_reset:
            assert not wr_ready, "ready in the first cycle after reset"
            self.after_reset = False
        else:
            assert wr_ready == (len(self.model) < self.depth), (
                f"ready {wr_ready} with {len(self.model)} of {self.depth}"
            )

        # The head shows after the write latency and then falls through
        head_due = bool(self.model) and self.model[0][1] <= self.cycle - self.latency
        assert rd_valid == head_due, f"valid {rd_valid}, head due {head_due}"
        if rd_valid:
            rd_data = read(port.o_rd_data)
            assert rd_data == self.model[0][0], (
                f"head {rd_data:#x}, expected {self.model[0][0]:#x}"
            )
            if rd_ready:
                self.model.popleft()
                self.pops += 1
        if wr_valid and wr_ready:
            self.model.append((data, self.cycle))
            self.pushes += 1

    async def traffic(self, cycles, p_valid, p_ready):
        for _ in range(cycles):
            await self.step(self.rng.random() < p_valid, self.rng.random() < p_ready)

    async def drain(self):
        while self.model:
            await self.step(False, True)
        for _ in range(4):
            await self.step(False, True)


async def run_fifo(dut, unit, depth, width, latency, seed):
    await start_core(dut)
    bench = FifoBench(dut, unit, depth, width, latency, seed)
    for _ in range(3):
        await bench.step(False, False, reset=True)

    # Random traffic around half full, filling and emptying
    await bench.traffic(300, 0.5, 0.5)
    await bench.traffic(200, 0.9, 0.3)
    await bench.traffic(200, 0.3, 0.9)

    # Full: the writer is held off with exactly DEPTH entries
    for _ in range(depth + 20):
        await bench.step(True, False)
    assert len(bench.model) == depth, f"full at {len(bench.model)} of {depth}"
    await bench.drain()

    # One entry every cycle with both sides always ready
    before = bench.pops
    for _ in range(300):
        await bench.step(True, True)
    assert bench.pops - before >= 300 - latency - 1, (
        f"{bench.pops - before} reads in 300 cycles"
    )

    # Reset under traffic, then an access in the first cycle after it
    await bench.traffic(50, 0.8, 0.4)
    for _ in range(4):
        await bench.step(True, True, reset=True)
    await bench.step(True, True)
    await bench.traffic(300, 0.6, 0.6)
    await bench.drain()
    dut._log.info(f"{unit}: {bench.pushes} writes, {bench.pops} reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fifo_flops(dut):
    """Five-entry flop FIFO against a queue."""
    await run_fifo(dut, "fifo_small", depth=5, width=16, latency=1, seed=21)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fifo_ram(dut):
    """64 x 512 FIFO in register-file tiles against a queue."""
    await run_fifo(dut, "fifo_ram", depth=64, width=512, latency=2, seed=22)


async def run_fifo_short_resets(dut, unit, depth, width, latency, seed):
    """Resets of one to three edges at random fill levels, in traffic and just after the
    writer stops, each followed by an access in the first cycle after it."""
    await start_core(dut)
    bench = FifoBench(dut, unit, depth, width, latency, seed)
    rng = random.Random(seed + 100)
    for _ in range(3):
        await bench.step(False, False, reset=True)
    resets = 0
    for index in range(30):
        p_valid, p_ready = rng.choice(((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.0)))
        await bench.traffic(rng.randrange(2, 3 * depth), p_valid, p_ready)
        if index % 3 == 2:
            for _ in range(rng.randrange(3)):
                await bench.step(False, rng.random() < 0.5)
        words = len(bench.model)
        for _ in range(rng.choice((1, 1, 1, 2, 3))):
            await bench.step(rng.random() < 0.5, rng.random() < 0.5, reset=True)
        resets += int(words > 0)
        await bench.step(True, True)
    assert resets > 15, f"only {resets} resets with words in the FIFO"
    await bench.traffic(200, 0.6, 0.6)
    await bench.drain()
    dut._log.info(f"{unit}: {bench.pushes} writes, {bench.pops} reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fifo_flops_short_resets(dut):
    """Five-entry flop FIFO through resets of one to three edges."""
    await run_fifo_short_resets(dut, "fifo_small", depth=5, width=16, latency=1, seed=23)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fifo_ram_short_resets(dut):
    """64 x 512 FIFO in register-file tiles through resets of one to three edges."""
    await run_fifo_short_resets(dut, "fifo_ram", depth=64, width=512, latency=2, seed=24)


# RAMs


def pick_address(rng, depth, edges):
    if rng.random() < 0.4:
        return rng.choice(edges)
    return rng.randrange(depth)


def tile_edges(depth, tile_depth):
    edges = {0, depth - 1}
    for boundary in range(tile_depth, depth, tile_depth):
        edges.update((boundary - 1, boundary))
    return sorted(edges)


def reset_pulses(rng, cycles):
    """Reset in bursts of one to six cycles, about a third of the time."""
    pattern = []
    while len(pattern) < cycles:
        pattern += [False] * rng.randrange(1, 12)
        pattern += [True] * rng.randrange(1, 7)
    return pattern[:cycles]


async def run_ram_1rw(dut, unit, depth, width, tile_depth, seed, cycles=1500, reset_pattern=None):
    """Random reads and writes against a model, after a first write of every word.

    reset_pattern(rng, cycles) gives the cycles of the random part that are
    held in reset, where the enables must neither write nor read.
    """
    port = Ports(dut, unit)
    rng = random.Random(seed)
    edges = tile_edges(depth, tile_depth)
    await start_core(dut)
    resets = [False] * depth + (reset_pattern(rng, cycles) if reset_pattern else [False] * cycles)

    # Busier enables under reset pulses
    p_enable, p_write = (0.9, 0.5) if reset_pattern else (0.8, 0.4)

    # Every word gets a known value first
    memory = {}
    expected = None
    read_word = None
    ignored = 0
    for step, in_reset in enumerate(resets):
        await FallingEdge(dut.i_clk)
        if step < depth:
            enable, write, addr = True, True, step
        else:
            enable = rng.random() < p_enable
            write = rng.random() < p_write
            addr = pick_address(rng, depth, edges)
        wdata = rng.getrandbits(width)
        dut.i_rst_n.value = 0 if in_reset else 1
        port.i_en.value = int(enable)
        port.i_we.value = int(write)
        port.i_addr.value = addr
        port.i_wdata.value = wdata
        await ReadOnly()

        # A read shows the cycle after and holds through writes, idle cycles and resets
        if read_word is not None:
            expected = read_word
            read_word = None
        if expected is not None:
            rdata = read(port.o_rdata)
            assert rdata == expected, f"step {step}: read {rdata:#x}, expected {expected:#x}"
        if enable and in_reset:
            ignored += 1
        elif enable and write:
            memory[addr] = wdata
        elif enable:
            read_word = memory[addr]
    if reset_pattern:
        assert ignored > cycles // 5, f"only {ignored} enabled cycles in reset"


async def run_ram_1r1w(dut, unit, depth, width, tile_depth, seed, cycles=1500, reset_pattern=None):
    """Random reads and writes against a model, with resets as in run_ram_1rw.

    Without resets a quarter of the writes are read back in the same cycle.
    """
    port = Ports(dut, unit)
    rng = random.Random(seed)
    edges = tile_edges(depth, tile_depth)
    await start_core(dut)
    resets = [False] * depth + (reset_pattern(rng, cycles) if reset_pattern else [False] * cycles)
    p_write, p_read = (0.7, 0.7) if reset_pattern else (0.5, 0.6)

    memory = {}
    expected = None
    read_word = None
    collisions = 0
    ignored = 0
    for step, in_reset in enumerate(resets):
        await FallingEdge(dut.i_clk)
        if step < depth:
            write, waddr, read_enable = True, step, False
        else:
            write = rng.random() < p_write
            waddr = pick_address(rng, depth, edges)
            read_enable = rng.random() < p_read
        if not reset_pattern and step >= depth and write and rng.random() < 0.25:
            raddr = waddr
        else:
            raddr = pick_address(rng, depth, edges)
        wdata = rng.getrandbits(width)
        dut.i_rst_n.value = 0 if in_reset else 1
        port.i_we.value = int(write)
        port.i_waddr.value = waddr
        port.i_wdata.value = wdata
        port.i_re.value = int(read_enable)
        port.i_raddr.value = raddr
        await ReadOnly()

        if read_word is not None:
            expected = read_word
            read_word = None
        if expected is not None:
            rdata = read(port.o_rdata)
            assert rdata == expected, f"step {step}: read {rdata:#x}, expected {expected:#x}"
        if in_reset:
            ignored += int(write or read_enable)
            continue

        # A read of the word written in the same cycle gets the old word
        if read_enable:
            read_word = memory[raddr]
            collisions += int(write and raddr == waddr)
        if write:
            memory[waddr] = wdata
    if reset_pattern:
        assert ignored > cycles // 5, f"only {ignored} enabled cycles in reset"
    else:
        assert collisions > 20, f"only {collisions} same-word read and write cycles"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1rw_stacked(dut):
    """512 x 32 single-port RAM in two stacked tiles."""
    await run_ram_1rw(dut, "ram_stack", depth=512, width=32, tile_depth=256, seed=31)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1rw_tiles(dut):
    """600 x 36 single-port RAM, two tiles wide with a part-filled last row."""
    await run_ram_1rw(dut, "ram_tiles", depth=600, width=36, tile_depth=64, seed=32)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1rw_flops(dut):
    """64 x 16 single-port RAM in flops."""
    await run_ram_1rw(dut, "ram_flops", depth=64, width=16, tile_depth=64, seed=33)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1r1w_tiles(dut):
    """160 x 40 1R1W RAM in five stacked tiles."""
    await run_ram_1r1w(dut, "rf_tiles", depth=160, width=40, tile_depth=32, seed=41)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1r1w_flops(dut):
    """48 x 24 1R1W RAM in flops."""
    await run_ram_1r1w(dut, "rf_flops", depth=48, width=24, tile_depth=48, seed=42)


# RAM enables in reset


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1rw_stacked_reset(dut):
    """512 x 32 single-port RAM: no write or read in reset, and the read word holds."""
    await run_ram_1rw(dut, "ram_stack", depth=512, width=32, tile_depth=256, seed=51, cycles=1200,
                      reset_pattern=reset_pulses)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1rw_flops_reset(dut):
    """64 x 16 single-port RAM in flops: no write or read in reset."""
    await run_ram_1rw(dut, "ram_flops", depth=64, width=16, tile_depth=64, seed=53, cycles=1200,
                      reset_pattern=reset_pulses)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1r1w_tiles_reset(dut):
    """160 x 40 1R1W RAM in tiles: no write or read in reset, and the read word holds."""
    await run_ram_1r1w(dut, "rf_tiles", depth=160, width=40, tile_depth=32, seed=61, cycles=1200,
                       reset_pattern=reset_pulses)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ram_1r1w_flops_reset(dut):
    """48 x 24 1R1W RAM in flops: no write or read in reset."""
    await run_ram_1r1w(dut, "rf_flops", depth=48, width=24, tile_depth=48, seed=62, cycles=1200,
                       reset_pattern=reset_pulses)


# Asynchronous FIFO


class CdcBench:
    """Writer and reader of one asynchronous FIFO, each on its own clock.

    Every accepted word is queued with the count of write resets before it.
    The reader must see exactly the queue head. A read side flush drops the
    words from before the last write reset. A read reset drops the whole
    queue, and so does the write side flush that follows it, for the words
    taken while the reset was on its way. A flush is allowed only after a
    reset of the other side, and each reset allows one. Words from before a
    write reset may be read in order until the read side flushes, and may be
    skipped, but never shown after a later word.
    """

    def __init__(self, dut, unit, width, capacity, seed):
        self.dut = dut
        self.port = Ports(dut, unit)
        self.width = width
        self.capacity = capacity
        self.rng = random.Random(seed)
        self.queue = deque()
        self.sequence = 0
        self.wr_epoch = 0
        self.p_valid = 0.5
        self.p_ready = 0.5
        self.wr_reset_cycles = 0
        self.rd_reset_cycles = 0
        self.wr_in_reset = False
        self.rd_in_reset = False
        self.wr_flush_allowed = False
        self.rd_flush_allowed = False
        self.wr_flushes = 0
        self.rd_flushes = 0
        self.wr_flushed_for_reset = False
        self.rd_flushed_for_reset = False
        self.writes = 0
        self.reads = 0
        self.blocked_cycles = 0
        self.first_cycle_checks = 0

    def reset_write(self, cycles):
        self.wr_reset_cycles = max(self.wr_reset_cycles, cycles)

    def reset_read(self, cycles):
        self.rd_reset_cycles = max(self.rd_reset_cycles, cycles)

    def next_data(self):
        return (self.rng.getrandbits(self.width - 16) << 16) | (self.sequence & 0xFFFF)

    async def writer(self):
        port = self.port
        clk = self.dut.i_wr_clk
        reset_edges = 0
        first_cycle = False
        while True:
            await FallingEdge(clk)
            if self.wr_reset_cycles:
                if not self.wr_in_reset:
                    self.wr_in_reset = True
                    self.wr_epoch += 1
                    self.rd_flush_allowed = True
                    self.rd_flushed_for_reset = False
                    reset_edges = 0
                self.wr_reset_cycles -= 1
            elif self.wr_in_reset:
                self.wr_in_reset = False
                first_cycle = True
            valid = first_cycle or self.rng.random() < self.p_valid
            data = self.next_data()
            port.i_wr_rst_n.value = int(not self.wr_in_reset)
            port.i_wr_valid.value = int(valid)
            port.i_wr_data.value = data
            await ReadOnly()

            ready = read(port.o_wr_ready)
            flush = read(port.o_wr_flush)
            if self.wr_in_reset:
                if reset_edges:
                    assert not ready and not flush, "write side active in its own reset"
                reset_edges += 1
                continue
            if first_cycle:
                assert not ready, "write accepted in the first cycle after its reset"
                self.first_cycle_checks += 1
                first_cycle = False

            if flush:
                assert self.wr_flush_allowed, "write side flush without a read reset"
                self.wr_flush_allowed = False
                self.wr_flushes += 1
                self.wr_flushed_for_reset = True
                self.queue.clear()

            self.blocked_cycles = 0 if ready else self.blocked_cycles + 1
            if valid and ready:
                assert not (self.rd_in_reset and self.wr_flushed_for_reset), (
                    "write accepted while the read side is in reset"
                )
                self.queue.append((data, self.wr_epoch))
                self.sequence += 1
                self.writes += 1

    async def reader(self):
        port = self.port
        clk = self.dut.i_rd_clk
        reset_edges = 0
        first_cycle = False
        while True:
            await FallingEdge(clk)
            if self.rd_reset_cycles:
                if not self.rd_in_reset:
                    self.rd_in_reset = True
                    self.wr_flush_allowed = True
                    self.wr_flushed_for_reset = False
                    self.queue.clear()
                    reset_edges = 0
                self.rd_reset_cycles -= 1
            elif self.rd_in_reset:
                self.rd_in_reset = False
                first_cycle = True
            ready = first_cycle or self.rng.random() < self.p_ready
            port.i_rd_rst_n.value = int(not self.rd_in_reset)
            port.i_rd_ready.value = int(ready)
            await ReadOnly()

            valid = read(port.o_rd_valid)
            flush = read(port.o_rd_flush)
            if self.rd_in_reset:
                if reset_edges:
                    assert not valid and not flush, "read side active in its own reset"
                reset_edges += 1
                continue
            if first_cycle:
                assert not valid, "read offered in the first cycle after its reset"
                self.first_cycle_checks += 1
                first_cycle = False

            if flush:
                assert self.rd_flush_allowed, "read side flush without a write reset"
                self.rd_flush_allowed = False
                self.rd_flushes += 1
                self.rd_flushed_for_reset = True
                self.queue = deque(entry for entry in self.queue if entry[1] == self.wr_epoch)

            if valid:
                data = read(port.o_rd_data)
                # A write reset that meets the read side while it is not running gives no
                # flush, and the words from before it are never shown
                while self.queue and data != self.queue[0][0] and self.queue[0][1] != self.wr_epoch:
                    self.queue.popleft()
                assert self.queue, f"read side offers {data:#x} with nothing written"
                assert data == self.queue[0][0], (
                    f"read side offers {data:#x}, expected {self.queue[0][0]:#x}"
                )
                if ready:
                    assert not (self.wr_in_reset and self.rd_flushed_for_reset), (
                        "read taken while the write side is in reset"
                    )
                    self.queue.popleft()
                    self.reads += 1


async def run_cdc(dut, unit, width, capacity, seed):
    bench = CdcBench(dut, unit, width, capacity, seed)
    rng = random.Random(seed + 1000)
    idle_inputs(dut)
    port = bench.port
    port.i_wr_rst_n.value = 0
    port.i_rd_rst_n.value = 0
    wr_clock = Clock(dut.i_wr_clk, LINK_PERIOD_PS, unit="ps")
    rd_clock = Clock(dut.i_rd_clk, CORE_PERIOD_PS, unit="ps")
    wr_clock.start()
    rd_clock.start()
    rd_clk = dut.i_rd_clk

    async def settle():
        await ClockCycles(rd_clk, 300)
        bench.wr_flush_allowed = False
        bench.rd_flush_allowed = False

    # Power-up: both sides reset, the read side longer
    bench.reset_write(5)
    bench.reset_read(9)
    cocotb.start_soon(bench.writer())
    cocotb.start_soon(bench.reader())
    await settle()

    async def reset_alone(side, cycles):
        before = (bench.wr_flushes, bench.rd_flushes)
        if side == "write":
            bench.reset_write(cycles)
            expected = (0, 1)
        else:
            bench.reset_read(cycles)
            expected = (1, 0)
        await ClockCycles(rd_clk, cycles + 250)
        flushes = (bench.wr_flushes - before[0], bench.rd_flushes - before[1])
        assert flushes == expected, (
            f"{side} reset gave {flushes[0]} write and {flushes[1]} read flushes"
        )

    # Each side reset alone in mid-traffic, short and long, filling and
    # draining, and once with the reader holding off through the whole reset
    cases = ((3, 0.8, 0.5), (1, 0.7, 0.7), (40, 0.9, 0.2), (2, 0.3, 0.9), (4, 0.9, 0.0))
    for cycles, p_valid, p_ready in cases:
        bench.p_valid, bench.p_ready = p_valid, p_ready
        await ClockCycles(rd_clk, rng.randint(40, 90))
        await reset_alone("write", cycles)
        await ClockCycles(rd_clk, rng.randint(40, 90))
        await reset_alone("read", cycles)
    first_cycle_checks = bench.first_cycle_checks
    assert first_cycle_checks == 2 + 2 * len(cases), f"{first_cycle_checks} first-cycle checks"

    # A second reset of the same side at every point of the first one's
    # handshake, where an acknowledge left over from the first could be
    # taken for the answer to the second
    bench.p_valid, bench.p_ready = 0.7, 0.7
    for side in ("write", "read"):
        for gap in range(0, 24, 2):
            if side == "write":
                bench.reset_write(2)
                await ClockCycles(dut.i_wr_clk, 2 + gap)
                bench.reset_write(1)
            else:
                bench.reset_read(2)
                await ClockCycles(rd_clk, 2 + gap)
                bench.reset_read(1)
            await ClockCycles(rd_clk, 60)
    await settle()

    # Resets of either or both sides at random points, overlapping at times
    for _ in range(80):
        bench.p_valid, bench.p_ready = rng.choice((0.3, 0.6, 0.9)), rng.choice((0.2, 0.6, 1.0))
        await ClockCycles(rd_clk, rng.randint(1, 60))
        side = rng.choice(("write", "read", "both"))
        if side in ("write", "both"):
            bench.reset_write(rng.randint(1, 30))
        if side == "both":
            await ClockCycles(rd_clk, rng.randint(0, 20))
        if side in ("read", "both"):
            bench.reset_read(rng.randint(1, 30))
    await settle()
    reads_after_resets = bench.reads

    # Full: the writer is held off with exactly the capacity queued
    bench.p_valid, bench.p_ready = 1.0, 0.0
    while bench.blocked_cycles < 40:
        await ClockCycles(rd_clk, 10)
    assert len(bench.queue) == capacity, f"full at {len(bench.queue)} of {capacity}"

    # Full rate both ways: the slower clock moves a word every cycle
    bench.p_valid, bench.p_ready = 1.0, 1.0
    for wr_period, rd_period in ((LINK_PERIOD_PS, CORE_PERIOD_PS), (CORE_PERIOD_PS, LINK_PERIOD_PS)):
        wr_clock.stop()
        rd_clock.stop()
        wr_clock = Clock(dut.i_wr_clk, wr_period, unit="ps")
        rd_clock = Clock(dut.i_rd_clk, rd_period, unit="ps")
        wr_clock.start()
        rd_clock.start()
        await ClockCycles(rd_clk, capacity + 100)
        slow_clk = rd_clk if rd_period > wr_period else dut.i_wr_clk
        words = bench.reads if slow_clk is rd_clk else bench.writes
        await ClockCycles(slow_clk, 1000)
        words = (bench.reads if slow_clk is rd_clk else bench.writes) - words
        assert words >= 990, f"{words} words in 1000 cycles of the slower clock"

    # Drain: everything written after the resets comes out
    bench.p_valid, bench.p_ready = 0.0, 1.0
    await ClockCycles(rd_clk, capacity + 100)
    assert not bench.queue, f"{len(bench.queue)} words never came out"
    assert bench.reads > reads_after_resets > 1000, f"{bench.reads} reads"
    dut._log.info(
        f"{unit}: {bench.writes} writes, {bench.reads} reads, "
        f"{bench.wr_flushes} write and {bench.rd_flushes} read flushes"
    )


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cdc_flops(dut):
    """16 x 32 asynchronous FIFO in flops: traffic, resets, full and rate."""
    await run_cdc(dut, "cdc_small", width=32, capacity=16, seed=51)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cdc_ram(dut):
    """256 x 40 asynchronous FIFO in register-file tiles, with the head word outside."""
    await run_cdc(dut, "cdc_ram", width=40, capacity=257, seed=52)


# Asynchronous FIFO resets across clock ratios

# Write and read clock periods in ps, with the read clock started a fraction of
# its period after the write clock. The link and core clocks (390.625 and
# 360 MHz) both ways, ratios near 1 and near 2, exactly 1 and 2, and 1.5, 2.8
# and 3.7, whose phases keep moving.
CDC_CLOCKS = (
    (2560, 2778, 0.0),
    (2778, 2560, 0.5),
    (2560, 2778, 0.75),
    (2778, 2790, 0.1),
    (2790, 2778, 0.6),
    (2778, 2778, 0.0),
    (2778, 2778, 0.5),
    (1400, 2778, 0.3),
    (2778, 1400, 0.8),
    (1390, 2780, 0.0),
    (2780, 1390, 0.25),
    (1852, 2778, 0.9),
    (2778, 1852, 0.4),
    (990, 2778, 0.3),
    (2778, 990, 0.2),
    (750, 2778, 0.6),
    (2778, 750, 0.5),
)

SEQUENCE_BITS = 16


def check_pattern(sequence, bits):
    """Upper bits of a word, made from its sequence number alone."""
    return (sequence * 0x9E3779B1 >> 7) & ((1 << bits) - 1)


class CdcResetBench:
    """Strict writer and reader of one asynchronous FIFO, for resets of either side.

    Every word carries its sequence number and a check pattern made from it,
    so a word that is offered twice, out of order or mixed from two writes
    fails at once. After a read reset no word accepted before that reset, or
    before the write side flush that answers it, may be offered. After a read
    side flush no word accepted before the last write reset may be offered.
    Losses and the agreement of the two sides are checked in quiet spells.
    """

    def __init__(self, dut, unit, width, capacity, seed):
        self.dut = dut
        self.port = Ports(dut, unit)
        self.width = width
        self.capacity = capacity
        self.rng = random.Random(seed)
        self.p_valid = 0.5
        self.p_ready = 0.5
        self.wr_reset_cycles = 0
        self.rd_reset_cycles = 0
        self.wr_in_reset = False
        self.rd_in_reset = False
        self.next_sequence = 0
        self.last_written = -1
        self.written = {}
        self.taken = []
        self.taken_set = set()
        self.last_taken = -1
        self.floor = -1
        self.before_write_reset = -1
        self.wr_blocked = 0
        self.rd_valid = 0
        self.wr_ready = 0
        self.wr_resets = 0
        self.rd_resets = 0
        self.wr_flushes = 0
        self.rd_flushes = 0
        self.label = "power-up"
        self.slow_clock = dut.i_rd_clk

    def word(self, sequence):
        tag = sequence & ((1 << SEQUENCE_BITS) - 1)
        return check_pattern(tag, self.width - SEQUENCE_BITS) << SEQUENCE_BITS | tag

    def reset_write(self, cycles):
        self.wr_reset_cycles = max(self.wr_reset_cycles, cycles)

    def reset_read(self, cycles):
        self.rd_reset_cycles = max(self.rd_reset_cycles, cycles)

    @property
    def in_reset(self):
        return bool(self.wr_reset_cycles or self.rd_reset_cycles or self.wr_in_reset or self.rd_in_reset)

    async def writer(self):
        port = self.port
        reset_edges = 0
        first_cycle = False
        while True:
            await FallingEdge(self.dut.i_wr_clk)
            if self.wr_reset_cycles:
                if not self.wr_in_reset:
                    self.wr_in_reset = True
                    self.wr_resets += 1
                    self.before_write_reset = self.last_written
                    reset_edges = 0
                self.wr_reset_cycles -= 1
            elif self.wr_in_reset:
                self.wr_in_reset = False
                first_cycle = True
            valid = self.rng.random() < self.p_valid
            port.i_wr_rst_n.value = int(not self.wr_in_reset)
            port.i_wr_valid.value = int(valid)
            port.i_wr_data.value = self.word(self.next_sequence)
            await ReadOnly()

            ready = read(port.o_wr_ready)
            flush = read(port.o_wr_flush)
            self.wr_ready = ready
            self.write_cycle(ready)
            if self.wr_in_reset:
                # The first edge of a reset may still take a word, which the reset drops
                if reset_edges:
                    assert not ready and not flush, "write side active in its own reset"
                reset_edges += 1
                continue
            if first_cycle:
                assert not ready, "write accepted in the first cycle after its reset"
                first_cycle = False

            # Everything accepted before the write side stops for a read reset is gone
            if flush:
                self.wr_flushes += 1
                self.floor = max(self.floor, self.last_written)
            self.wr_blocked = 0 if ready else self.wr_blocked + 1
            if valid and ready:
                self.written[self.next_sequence] = self.word(self.next_sequence)
                self.accepted(self.next_sequence)
                self.last_written = self.next_sequence
                self.next_sequence += 1

    async def reader(self):
        port = self.port
        reset_edges = 0
        first_cycle = False
        while True:
            await FallingEdge(self.dut.i_rd_clk)
            if self.rd_reset_cycles:
                if not self.rd_in_reset:
                    self.rd_in_reset = True
                    self.rd_resets += 1
                    self.floor = max(self.floor, self.last_written)
                    reset_edges = 0
                self.rd_reset_cycles -= 1
            elif self.rd_in_reset:
                self.rd_in_reset = False
                first_cycle = True
            ready = self.rng.random() < self.p_ready
            port.i_rd_rst_n.value = int(not self.rd_in_reset)
            port.i_rd_ready.value = int(ready)
            await ReadOnly()

            valid = read(port.o_rd_valid)
            flush = read(port.o_rd_flush)
            self.rd_valid = valid
            self.read_cycle()
            if self.rd_in_reset:
                if reset_edges:
                    assert not valid and not flush, "read side active in its own reset"
                reset_edges += 1
                continue
            if first_cycle:
                assert not valid, "read offered in the first cycle after its reset"
                first_cycle = False

            if flush:
                self.rd_flushes += 1
                self.floor = max(self.floor, self.before_write_reset)
            if not valid:
                continue
            data = read(port.o_rd_data)
            tag = data & ((1 << SEQUENCE_BITS) - 1)
            lowest = max(self.last_taken, self.floor) + 1
            sequence = lowest + ((tag - lowest) & ((1 << SEQUENCE_BITS) - 1))
            assert data == self.word(sequence), f"{self.label}: read side offers {data:#x}, never written"
            assert sequence in self.written, (
                f"{self.label}: read side offers word {tag} of 2^{SEQUENCE_BITS}, "
                f"expected {lowest} or later, up to {self.last_written}"
            )
            self.offered(sequence)
            if ready:
                self.taken.append(sequence)
                self.taken_set.add(sequence)
                self.last_taken = sequence

    # Hooks for a stricter bench
    def write_cycle(self, ready):
        pass

    def read_cycle(self):
        pass

    def accepted(self, sequence):
        pass

    def offered(self, sequence):
        pass

    async def slow_cycles(self, count):
        """Wait count cycles of the slower clock."""
        await ClockCycles(self.slow_clock, count)

    async def wait_until(self, done, limit):
        """Wait until done() holds, for at most limit cycles of the slower clock."""
        for _ in range(limit):
            if done():
                return
            await self.slow_cycles(1)

    def drained(self):
        return self.last_taken == self.next_sequence - 1

    async def quiet_check(self, label):
        """With no reset, every word comes out, and an empty FIFO takes exactly its capacity."""
        assert not self.in_reset
        limit = 2 * self.capacity + 40

        # Both handshakes finish, then the FIFO drains
        self.p_valid, self.p_ready = 0.0, 1.0
        await self.slow_cycles(40)
        idle = 0
        for _ in range(limit):
            idle = 0 if self.rd_valid else idle + 1
            if idle == 8:
                break
            await self.slow_cycles(1)
        assert idle == 8, f"{label}: read side still offers words after draining"

        # Every word accepted since the last reset that may drop it came out
        kept = range(max(self.floor, self.before_write_reset) + 1, self.next_sequence)
        lost = [sequence for sequence in kept if sequence not in self.taken_set]
        assert not lost, f"{label}: {len(lost)} of {len(kept)} words lost after the resets, first {lost[0]}"

        # Traffic with no reset loses nothing
        mark = self.next_sequence
        taken_before = len(self.taken)
        self.p_valid, self.p_ready = 0.7, 0.6
        await self.slow_cycles(40)
        self.p_valid, self.p_ready = 0.0, 1.0
        await self.wait_until(self.drained, limit)
        expected = list(range(mark, self.next_sequence))
        got = self.taken[taken_before:]
        assert got == expected, (
            f"{label}: read {len(got)} of {len(expected)} words written in a quiet spell, "
            f"first difference at {next((a, b) for a, b in zip(got + [None], expected + [None]) if a != b)}"
        )

        # Both sides agree that the FIFO is empty
        mark = self.next_sequence
        self.p_valid, self.p_ready = 1.0, 0.0
        await self.wait_until(lambda: self.wr_blocked >= 20, limit)
        accepted = self.next_sequence - mark
        assert accepted == self.capacity, f"{label}: an empty FIFO took {accepted} words, not {self.capacity}"
        self.p_valid, self.p_ready = 0.0, 1.0
        await self.wait_until(self.drained, limit)
        await self.slow_cycles(4)
        assert self.drained(), f"{label}: the full FIFO did not drain"
        assert not self.rd_valid and self.wr_ready, f"{label}: sides do not end empty"


async def switch_clocks(bench, running, wr_period, rd_period, phase):
    """Stops the clocks given, starts a new pair with the read clock phase
    of its period late, and returns the pair."""
    dut = bench.dut
    if running:
        for clock in running:
            clock.stop()
    wr_clock = Clock(dut.i_wr_clk, wr_period, unit="ps")
    rd_clock = Clock(dut.i_rd_clk, rd_period, unit="ps")
    wr_clock.start()
    if phase:
        await Timer(round(phase * rd_period), unit="ps")
    rd_clock.start()
    bench.slow_clock = dut.i_rd_clk if rd_period >= wr_period else dut.i_wr_clk
    bench.periods = (wr_period, rd_period)
    return wr_clock, rd_clock


async def run_cdc_resets(dut, unit, width, capacity, seed, clocks, episodes):
    bench = CdcResetBench(dut, unit, width, capacity, seed)
    rng = random.Random(seed + 1000)
    idle_inputs(dut)
    bench.port.i_wr_rst_n.value = 0
    bench.port.i_rd_rst_n.value = 0
    cocotb.start_soon(bench.writer())
    cocotb.start_soon(bench.reader())
    clocks_running = None

    for wr_period, rd_period, phase in clocks:
        clocks_running = await switch_clocks(bench, clocks_running, wr_period, rd_period, phase)
        name = f"{1e6 / wr_period:.1f} to {1e6 / rd_period:.1f} MHz, phase {phase}"

        # A new clock pair starts from a reset of both sides
        bench.label = f"{name}, start"
        bench.reset_write(4)
        bench.reset_read(4)
        while bench.in_reset:
            await bench.slow_cycles(1)
        await bench.quiet_check(bench.label)

        for kind, first, second, gap in episodes(rng):
            bench.label = f"{name}, {kind} {first} {second} gap {gap}"
            bench.p_valid, bench.p_ready = rng.choice((0.5, 0.9)), rng.choice((0.3, 0.8, 1.0))
            await bench.slow_cycles(rng.randint(20, 40))
            await episode(bench, kind, first, second, gap)
            while bench.in_reset:
                await bench.slow_cycles(1)

            # Traffic goes on through the handshakes that follow
            await bench.slow_cycles(rng.randint(10, 40))
            await bench.quiet_check(bench.label)

    dut._log.info(
        f"{unit}: {bench.next_sequence} writes, {len(bench.taken)} reads, "
        f"{bench.wr_resets} write and {bench.rd_resets} read resets, "
        f"{bench.wr_flushes} write and {bench.rd_flushes} read flushes"
    )
    assert bench.next_sequence < 1 << SEQUENCE_BITS


async def episode(bench, kind, first, second, gap):
    """One pattern of resets, with traffic going on through it."""
    wr_clk, rd_clk = bench.dut.i_wr_clk, bench.dut.i_rd_clk
    if kind == "write":
        bench.reset_write(first)
    elif kind == "read":
        bench.reset_read(first)
    elif kind == "both":
        # Both sides in the same cycle, or the read side gap read cycles later
        bench.reset_write(first)
        if gap:
            await ClockCycles(rd_clk, gap, rising=False)
        bench.reset_read(second)
    elif kind == "read then write":
        bench.reset_read(first)
        await ClockCycles(wr_clk, gap, rising=False)
        bench.reset_write(second)
    elif kind == "write again":
        # A second reset of the same side at a point of its first handshake
        bench.reset_write(first)
        await ClockCycles(wr_clk, first + gap, rising=False)
        bench.reset_write(second)
    elif kind == "read again":
        bench.reset_read(first)
        await ClockCycles(rd_clk, first + gap, rising=False)
        bench.reset_read(second)
    elif kind == "chain":
        # first short resets of random sides, each a few cycles into the restart before it
        for _ in range(first):
            side = bench.rng.choice((bench.reset_write, bench.reset_read))
            side(bench.rng.randint(1, 3))
            await bench.slow_cycles(bench.rng.randint(1, 24))


def full_episodes(rng):
    episodes = []
    for cycles in (1, 2, 5):
        episodes += [("write", cycles, 0, 0), ("read", cycles, 0, 0)]
    episodes += [("both", 1, 1, 0), ("both", 3, 3, 0), ("both", 1, 4, 0)]
    for gap in (1, 2, 3, 5, 8):
        episodes += [("both", rng.randint(1, 3), rng.randint(1, 3), gap)]
        episodes += [("read then write", rng.randint(1, 3), rng.randint(1, 3), gap)]
    for gap in (1, 3, 5, 8, 12):
        episodes += [("write again", rng.randint(1, 2), 1, gap), ("read again", rng.randint(1, 2), 1, gap)]
    return episodes


def short_episodes(rng):
    episodes = [("write", 1, 0, 0), ("read", 1, 0, 0), ("both", 2, 2, 0)]
    for gap in (1, 3, 6):
        episodes += [("both", 1, 2, gap), ("read then write", 2, 1, gap)]
        episodes += [("write again", 1, 1, gap), ("read again", 1, 1, gap)]
    return episodes


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_cdc_flops_resets(dut):
    """16 x 32 asynchronous FIFO through resets of either side at many clock ratios and phases."""
    await run_cdc_resets(dut, "cdc_small", width=32, capacity=16, seed=61,
                         clocks=CDC_CLOCKS, episodes=full_episodes)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_cdc_ram_resets(dut):
    """256 x 40 asynchronous FIFO in register-file tiles through resets at the link ratios and near 2."""
    clocks = tuple(CDC_CLOCKS[index] for index in (0, 1, 7, 8))
    await run_cdc_resets(dut, "cdc_ram", width=40, capacity=257, seed=62,
                         clocks=clocks, episodes=short_episodes)


# Asynchronous FIFO reset stress

# Edges of each clock within which both sides run again after the last reset
CDC_RESTART_EDGES = 32

# Stress episodes at each clock pair. The simulator runs fewer, because its
# run of the whole bench came near the bench's time limit on a loaded machine.
CDC_STRESS_EPISODES = 500 if cocotb.SIM_NAME.lower().startswith("verilator") else 200

# The chip's two clocks both ways, and 2:1 both ways
CDC_STRESS_CLOCKS = (
    (2560, 2778),
    (2778, 2560),
    (1390, 2780),
    (2780, 1390),
)


class CdcStressBench(CdcResetBench):
    """The strict bench with the loss rule taken in time and the restart bound.

    A word may be missing only if a reset of either side was on at some time
    from its write to the read of a later word, or had ended less than the
    restart bound before its write, because the other side may learn of a
    reset only that late. Once each clock has had the restart bound of edges
    since the last reset, the write side must have shown ready.
    """

    def __init__(self, dut, unit, width, capacity, seed):
        super().__init__(dut, unit, width, capacity, seed)
        self.accepted_at = {}
        self.loss_until = math.inf
        self.periods = (CORE_PERIOD_PS, CORE_PERIOD_PS)
        self.wr_edges = 0
        self.rd_edges = 0
        self.restarted = False

    def restart_window(self):
        return CDC_RESTART_EDGES * max(self.periods)

    def count_edge(self, side):
        """Counts one edge of a side's clock since the last reset of either side."""
        if self.wr_in_reset or self.rd_in_reset:
            self.wr_edges = self.rd_edges = 0
            self.restarted = False
            self.loss_until = math.inf
            return False
        if self.loss_until == math.inf:
            self.loss_until = get_sim_time("ps") + self.restart_window()
        if side == "write":
            self.wr_edges += 1
        else:
            self.rd_edges += 1
        return True

    def write_cycle(self, ready):
        if not self.count_edge("write"):
            return
        self.restarted = self.restarted or bool(ready)
        assert self.restarted or min(self.wr_edges, self.rd_edges) <= CDC_RESTART_EDGES, (
            f"{self.label}: write side not ready {self.wr_edges} write and {self.rd_edges} read "
            f"cycles after the last reset"
        )

    def read_cycle(self):
        self.count_edge("read")

    def accepted(self, sequence):
        self.accepted_at[sequence] = get_sim_time("ps")

    def offered(self, sequence):
        if sequence - 1 > self.last_taken:
            self.check_lost(sequence - 1, f"before word {sequence}")

    def check_lost(self, sequence, where):
        """Words up to sequence are missing. The latest is the hardest to excuse."""
        at = self.accepted_at[sequence]
        assert at < self.loss_until, (
            f"{self.label}: word {sequence} written at {at} ps is missing {where}, "
            f"with no reset since {self.loss_until - self.restart_window()} ps"
        )

    async def drain_check(self, label):
        """Traffic past the restart bound, then a drain. With no reset, every
        word that the loss rule keeps comes out."""
        while self.in_reset:
            await self.slow_cycles(1)
        self.p_valid, self.p_ready = 0.7, 0.6
        await self.slow_cycles(2 * CDC_RESTART_EDGES + 40)
        assert self.accepted_at.get(self.last_written, -1) >= self.loss_until, (
            f"{label}: no word written once the restart bound had passed"
        )

        self.p_valid, self.p_ready = 0.0, 1.0
        idle = 0
        for _ in range(self.capacity + 2 * CDC_RESTART_EDGES + 40):
            idle = 0 if self.rd_valid else idle + 1
            if idle == 8:
                break
            await self.slow_cycles(1)
        assert idle == 8, f"{label}: read side still offers words after draining"
        if self.last_written > self.last_taken:
            self.check_lost(self.last_written, "after a drain")


def stress_episode(rng):
    """One random pattern of resets for episode(): one side, both, back to back,
    one side's reset in the other's restart, or a chain of short resets."""
    def length():
        return rng.choice((1, 1, 1, rng.randint(2, 4), rng.randint(5, 40)))

    kind = rng.choice(("write", "read", "both", "both", "read then write", "write again", "read again", "chain"))
    if kind == "chain":
        return kind, rng.randint(3, 6), 0, 0
    if kind == "both":
        gap = rng.choice((0, rng.randint(1, 3), rng.randint(4, 2 * CDC_RESTART_EDGES)))
    elif kind == "read then write":
        gap = rng.randint(0, 2 * CDC_RESTART_EDGES)
    else:
        gap = rng.choice((0, 1, rng.randint(2, 2 * CDC_RESTART_EDGES)))
    return kind, length(), length(), gap


async def run_cdc_stress(dut, unit, width, capacity, seed, episodes):
    bench = CdcStressBench(dut, unit, width, capacity, seed)
    rng = random.Random(seed + 1000)
    idle_inputs(dut)
    bench.port.i_wr_rst_n.value = 0
    bench.port.i_rd_rst_n.value = 0
    cocotb.start_soon(bench.writer())
    cocotb.start_soon(bench.reader())
    clocks_running = None

    for wr_period, rd_period in CDC_STRESS_CLOCKS:
        phase = round(rng.random(), 2)
        clocks_running = await switch_clocks(bench, clocks_running, wr_period, rd_period, phase)
        name = f"{1e6 / wr_period:.1f} to {1e6 / rd_period:.1f} MHz, phase {phase}"
        bench.label = f"{name}, start"
        bench.reset_write(4)
        bench.reset_read(4)
        await bench.drain_check(bench.label)

        # Episodes follow each other with no gap at times, so that a reset can
        # land in any part of the restart before it
        for number in range(episodes):
            kind, first, second, gap = stress_episode(rng)
            bench.label = f"{name}, episode {number}, {kind} {first} {second} gap {gap}"
            if number % 25 == 24:
                await bench.drain_check(bench.label)
            bench.p_valid, bench.p_ready = rng.choice((0.3, 0.7, 1.0)), rng.choice((0.2, 0.6, 1.0))
            await bench.slow_cycles(rng.choice((0, rng.randint(1, 8), rng.randint(9, 48), rng.randint(49, 150))))
            await episode(bench, kind, first, second, gap)
        await bench.drain_check(f"{name}, end")

    resets = bench.wr_resets + bench.rd_resets
    dut._log.info(
        f"{unit}: {bench.next_sequence} writes, {len(bench.taken)} reads, "
        f"{bench.wr_resets} write and {bench.rd_resets} read resets"
    )
    assert resets > 1.2 * episodes * len(CDC_STRESS_CLOCKS) and len(bench.taken) > 5 * resets, (
        f"{resets} resets and {len(bench.taken)} reads"
    )


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_cdc_flops_reset_stress(dut):
    """16 x 32 asynchronous FIFO through random resets of either or both sides at the chip's ratio and 2:1."""
    await run_cdc_stress(dut, "cdc_small", width=32, capacity=16, seed=71, episodes=CDC_STRESS_EPISODES)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_cdc_ram_reset_stress(dut):
    """256 x 40 asynchronous FIFO in register-file tiles through random resets at the chip's ratio and 2:1."""
    await run_cdc_stress(dut, "cdc_ram", width=40, capacity=257, seed=72, episodes=CDC_STRESS_EPISODES)


# Counterexample of the crossing FIFO proof
#
# Each group is one proof step: write clock, read clock, write reset, read
# reset, write valid and read ready. A clock edge takes the inputs of the step
# before. Both sides are reset, the write side again, and the read side is
# reset while the write side still holds the acknowledge of the read side's
# first request. The read side must not take that acknowledge as the answer to
# its new request.
CDC_STALE_ACK_STEPS = (
    "000000 110000 001101 011101 100101 011101 101101 011101 100101 010001 "
    "100101 011101 001101 111101 101101 011001 110101 001001 111001 001111 "
    "111101 011111 100111 011101 101111 111111 001111 110110 000111 110100 "
    "110100 000100 110100 000100 110100"
)

CDC_SYNCHRONIZERS = (
    "u_wr_rd_stop_sync", "u_wr_rd_req_sync", "u_wr_rd_ack_sync", "u_wr_rd_gray_sync",
    "u_rd_wr_stop_sync", "u_rd_wr_req_sync", "u_rd_wr_ack_sync", "u_rd_wr_gray_sync",
)


def start_replay(dut):
    """Holds the small crossing FIFO in reset with both clocks low, and takes the
    jitter off its synchronizers, because a replay must be cycle-exact."""
    idle_inputs(dut)
    port = Ports(dut, "cdc_small")
    dut.i_wr_clk.value = 0
    dut.i_rd_clk.value = 0
    port.i_wr_rst_n.value = 0
    port.i_rd_rst_n.value = 0
    for name in CDC_SYNCHRONIZERS:
        getattr(dut.u_cdc_small, name).jitter_enable.value = 0
    return port


async def drive_replay_step(dut, port, step, data):
    """Drives the clocks of a replay step, then 10 ps later its resets, valid,
    ready and the write data."""
    wr_clk, rd_clk, wr_rst_n, rd_rst_n, wr_valid, rd_ready = (int(bit) for bit in step)
    dut.i_wr_clk.value = wr_clk
    dut.i_rd_clk.value = rd_clk
    await Timer(10, unit="ps")

    port.i_wr_rst_n.value = wr_rst_n
    port.i_rd_rst_n.value = rd_rst_n
    port.i_wr_valid.value = wr_valid
    port.i_wr_data.value = data
    port.i_rd_ready.value = rd_ready


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cdc_stale_acknowledge(dut):
    """The proof's counterexample step by step: nothing is offered that was not written."""
    port = start_replay(dut)

    # Three cycles of both clocks in reset, then the proof's steps, then
    # traffic with the read clock at half the write clock, and a drain
    steps = ["000000", "110000"] * 3 + CDC_STALE_ACK_STEPS.split()
    steps += [f"{index % 2}{index // 2 % 2}1111" for index in range(160)]
    steps += [f"{index % 2}{index // 2 % 2}1101" for index in range(160)]
    written = taken = 0
    before = None
    for step in steps:
        wr_clk, rd_clk, wr_rst_n, rd_rst_n, wr_valid, rd_ready = (int(bit) for bit in step)

        # Edges of this step take what the ports showed in the step before
        if before is not None:
            if wr_clk and not before["wr_clk"] and before["push"]:
                written += 1
            if rd_clk and not before["rd_clk"] and before["pop"]:
                taken += 1
        await drive_replay_step(dut, port, step, written)
        await Timer(990, unit="ps")

        wr_ready = read(port.o_wr_ready)
        rd_valid = read(port.o_rd_valid)
        if rd_rst_n and rd_valid:
            assert taken < written, f"read side offers a word with {written} written and {taken} taken"
        before = dict(wr_clk=wr_clk, rd_clk=rd_clk, push=wr_rst_n and wr_valid and wr_ready,
                      pop=rd_rst_n and rd_valid and rd_ready)
    dut._log.info(f"{written} written, {taken} taken")
    assert written > 16 and taken == written, f"{written} written and {taken} taken after the drain"


# Acknowledge cut short by a write reset
#
# Steps as above, from a trace of the miter proof. After the power-up resets
# the write side is reset again, and the read side is reset while its first
# request is out. The write side's acknowledge of that old request reaches the
# read side just after its new request, and a write reset drops it again, so
# the read side sees it high for one read cycle and finds it low at once in
# its release. Both sides must still run again within the restart bound with
# no further reset.
CDC_RELEASE_STEPS = (
    "000000 110000 100101 011001 000101 111101 000101 011101 101001 011001 "
    "101111 011101 101111 010111 101111 011111 101111 011011 101111 011111 "
    "111101"
)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cdc_write_reset_in_read_release(dut):
    """An acknowledge seen for one cycle: both sides run again within the restart bound."""
    port = start_replay(dut)

    # Three cycles of both clocks in reset, the trace, traffic with the read
    # clock at half the write clock, and a drain
    steps = ["000000", "110000"] * 3 + CDC_RELEASE_STEPS.split()
    steps += [f"{index % 2}{index // 2 % 2}1111" for index in range(4 * 4 * CDC_RESTART_EDGES)]
    steps += [f"{index % 2}{index // 2 % 2}1101" for index in range(160)]
    written = taken = 0
    wr_edges = rd_edges = 0
    restarted = False
    before = None
    for step in steps:
        wr_clk, rd_clk, wr_rst_n, rd_rst_n, wr_valid, rd_ready = (int(bit) for bit in step)

        # Edges of this step take what the ports showed in the step before.
        # Each edge counts towards the restart bound, and a reset edge
        # starts the count again.
        if before is not None:
            wr_edge = wr_clk and not before["wr_clk"]
            rd_edge = rd_clk and not before["rd_clk"]
            if wr_edge and before["push"]:
                written += 1
                restarted = True
            if rd_edge and before["pop"]:
                taken += 1
            if (wr_edge and not before["wr_rst_n"]) or (rd_edge and not before["rd_rst_n"]):
                wr_edges = rd_edges = 0
                restarted = False
            else:
                wr_edges += wr_edge
                rd_edges += rd_edge
        assert restarted or min(wr_edges, rd_edges) < CDC_RESTART_EDGES, (
            f"no word taken in {wr_edges} write and {rd_edges} read cycles after the last reset"
        )
        await drive_replay_step(dut, port, step, written)
        await Timer(990, unit="ps")

        wr_ready = read(port.o_wr_ready)
        rd_valid = read(port.o_rd_valid)
        if rd_rst_n and rd_valid:
            data = read(port.o_rd_data)
            assert taken < written, f"read side offers a word with {written} written and {taken} taken"
            assert data == taken, f"read side offers word {data}, expected {taken}"
        before = dict(wr_clk=wr_clk, rd_clk=rd_clk, wr_rst_n=wr_rst_n, rd_rst_n=rd_rst_n,
                      push=wr_rst_n and wr_valid and wr_ready, pop=rd_rst_n and rd_valid and rd_ready)
    dut._log.info(f"{written} written, {taken} taken")
    assert written > 16 and taken == written, f"{written} written and {taken} taken after the drain"


# Stop flag seen late after a stale acknowledge
#
# Steps as above, from a trace of the proof cdc_metastable, in which each
# synchronizer's first stage may take a bit that has just changed at its old
# value. Both sides are held in reset for three edges first. The read side
# takes a stale acknowledge, runs for one read cycle and is reset. The write
# side takes that short drop of the read stop flag a cycle late and takes a
# word while the read side is in reset. The read side takes a second stale
# acknowledge while the pointer of that word is still crossing, so it sees
# the write pointer at zero and restarts, and after that word it offers a
# slot that was never written. Each late capture is the simulator's own
# jitter, the input as the first stage took it at the edge before, and is
# given as the step whose edge takes it and the synchronizer.
CDC_LATE_STOP_STEPS = (
    "000000 110000 000000 110000 000000 110000 000100 110100 001100 111000 "
    "001100 011100 100000 011000 101100 011000 101100 010100 101100 011000 "
    "101100 011010 101110 011110 101010 011000 100100 011000 101100 011110 "
    "101110 011010 100110 010010 100100 010110 000101 110100 110100"
)
CDC_LATE_STOP_CAPTURES = (
    (15, "u_rd_wr_req_sync"), (20, "u_wr_rd_req_sync"), (22, "u_wr_rd_req_sync"),
    (24, "u_wr_rd_stop_sync"), (26, "u_wr_rd_stop_sync"), (27, "u_rd_wr_ack_sync"),
    (29, "u_rd_wr_ack_sync"), (32, "u_wr_rd_req_sync"), (35, "u_rd_wr_stop_sync"),
)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cdc_late_stop_after_stale_acknowledge(dut):
    """Late captures after a stale acknowledge: no word from before a flush, none twice, none unwritten."""
    port = start_replay(dut)
    fifo = dut.u_cdc_small

    # The trace, traffic with the read clock at half the write clock, and a drain
    preamble = ["000000", "110000"] * 3
    steps = preamble + CDC_LATE_STOP_STEPS.split()
    steps += [f"{index % 2}{index // 2 % 2}1111" for index in range(160)]
    steps += [f"{index % 2}{index // 2 % 2}1101" for index in range(160)]
    late = {}
    for step, name in CDC_LATE_STOP_CAPTURES:
        late.setdefault(len(preamble) + step, []).append(name)

    # The floor is the count of words that may no longer be offered
    written = taken = 0
    floor = 0
    before_write_reset = 0
    last_taken = -1
    before = None
    for index, step in enumerate(steps):
        wr_clk, rd_clk, wr_rst_n, rd_rst_n, wr_valid, rd_ready = (int(bit) for bit in step)

        # Edges of this step take what the ports showed in the step before
        if before is not None:
            wr_edge = wr_clk and not before["wr_clk"]
            rd_edge = rd_clk and not before["rd_clk"]
            if wr_edge and not before["wr_rst_n"]:
                before_write_reset = written
            if wr_edge and before["wr_flush"]:
                floor = max(floor, written)
            if wr_edge and before["push"]:
                written += 1
            if rd_edge and not before["rd_rst_n"]:
                floor = max(floor, written)
            if rd_edge and before["rd_flush"]:
                floor = max(floor, before_write_reset)
            if rd_edge and before["pop"]:
                taken += 1
                last_taken = before["data"]
        await drive_replay_step(dut, port, step, written)
        # The first stage takes the input late at the edge of the next step
        for name in late.get(index + 1, []):
            getattr(fifo, name).late_r.value = 1
        await Timer(990, unit="ps")

        wr_ready = read(port.o_wr_ready)
        rd_valid = read(port.o_rd_valid)
        data = read(port.o_rd_data) if rd_rst_n and rd_valid else None
        if data is not None:
            assert data < written, f"step {index}: read side offers word {data} with {written} written"
            assert data >= floor, f"step {index}: read side offers word {data}, dropped by a flush or reset"
            assert data > last_taken, f"step {index}: read side offers word {data} after word {last_taken}"
        before = dict(wr_clk=wr_clk, rd_clk=rd_clk, wr_rst_n=wr_rst_n, rd_rst_n=rd_rst_n,
                      wr_flush=wr_rst_n and read(port.o_wr_flush), rd_flush=rd_rst_n and read(port.o_rd_flush),
                      push=wr_rst_n and wr_valid and wr_ready, pop=data is not None and rd_ready, data=data)
    dut._log.info(f"{written} written, {taken} taken, floor {floor}")
    assert written - floor > 16 and taken >= written - floor and last_taken == written - 1, (
        f"{written} written, {taken} taken and word {last_taken} last after the drain"
    )
