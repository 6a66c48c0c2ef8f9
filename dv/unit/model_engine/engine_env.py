"""Drivers, reference schedule and checker for the model engine bench."""

import re
import random
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiBus, AxiMaster

from ngp_model import engine, phasor

CORE_PERIOD_PS = 2780
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
NUM_PAIR = 512
NUM_AP = 64
GAIN_BASE = 0x4000
MAP_END = 0x4200
WIDTH_8BIT, WIDTH_4BIT = 0, 1
RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3

# Window around the reference decision in which the design must flip its bank
DECISION_WINDOW = 8


def package_constant(name):
    """A latency constant of the chip, as the top uses it."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "ngp_pkg.sv").read_text()
    match = re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", text)
    assert match, f"{name} not found in ngp_pkg.sv"
    return int(match.group(1))


ENGINE_LAT = package_constant("ENGINE_LAT")
SCHED_LEAD = package_constant("SCHED_LEAD")


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def pack_tag(valid, tick, mode):
    return (int(valid) << 69) | ((mode & 3) << 64) | (tick & MASK64)


@dataclass
class Load:
    valid: int
    tick: int
    ctx: int
    antenna: int
    slot: int
    table_valid: int
    offset: int
    residue: int
    step: int
    weight_x: tuple
    weight_y: tuple


def unpack_load(value):
    def weight(bits):
        return to_signed(bits, 18), to_signed(bits >> 18, 18)

    return Load(
        valid=(value >> 218) & 1,
        tick=(value >> 154) & MASK64,
        ctx=(value >> 151) & 7,
        antenna=(value >> 147) & 15,
        slot=(value >> 145) & 3,
        table_valid=(value >> 144) & 1,
        offset=to_signed(value >> 136, 8),
        residue=(value >> 104) & MASK32,
        step=to_signed(value >> 72, 32),
        weight_x=weight(value >> 36),
        weight_y=weight(value),
    )


def lane_pair(width, pair):
    """Lane pair (antenna, slot, context) of table pair q under the input width."""
    if width == WIDTH_4BIT:
        antenna, beta = pair >> 4, pair & 15
        return antenna % 16, beta % 2 + 2 * (antenna // 16), beta // 2
    antenna, beam = pair >> 5, pair & 31
    return antenna, beam % 4, beam // 4


def gain_antenna(width, antenna, slot):
    """Antenna whose gains weight lane pair (antenna, slot)."""
    return antenna + 16 * (slot // 2) if width == WIDTH_4BIT else antenna


class Banks:
    """Contents of both table banks as the AXI4 map defines them.

    Pairs are held by lane pair and context, and each access is mapped with the
    width in force, so a table written with the other width reads back moved.
    """

    def __init__(self, width=WIDTH_8BIT):
        self.width = width
        self.pair = [{} for _ in range(2)]
        self.gain = [[0] * NUM_AP for _ in range(2)]
        self.written = [set(), set()]

    def fields(self, bank, key):
        return self.pair[bank].setdefault(key, [0] * 5)

    def write(self, bank, addr, data):
        word = addr >> 3
        if addr < GAIN_BASE:
            key = lane_pair(self.width, word >> 2)
            fields = self.fields(bank, key)
            kind = word & 3
            self.written[bank].add((key, kind))
            if kind == 0:
                fields[0], fields[1] = data & MASK32, data >> 32
            elif kind == 1:
                fields[2], fields[3] = data & MASK32, data >> 32
            elif kind == 2:
                fields[4] = data & MASK32
        else:
            self.written[bank].add(("gain", word % NUM_AP))
            self.gain[bank][word % NUM_AP] = data & MASK32

    def read(self, bank, addr):
        word = addr >> 3
        if addr < GAIN_BASE:
            fields = self.fields(bank, lane_pair(self.width, word >> 2))
            kind = word & 3
            if kind == 0:
                return fields[0] | fields[1] << 32
            if kind == 1:
                return fields[2] | fields[3] << 32
            if kind == 2:
                return fields[4]
            return 0
        return self.gain[bank][word % NUM_AP]

    def known(self, bank, addr):
        word = addr >> 3
        if addr < GAIN_BASE and word & 3 == 3:
            return True
        if addr < GAIN_BASE:
            return (lane_pair(self.width, word >> 2), word & 3) in self.written[bank]
        return ("gain", word % NUM_AP) in self.written[bank]

    def snapshot(self, bank):
        pairs = {key: list(fields) for key, fields in self.pair[bank].items()}
        return pairs, list(self.gain[bank])


def gain_parts(raw):
    return to_signed(raw, 16), to_signed(raw >> 16, 16)


def random_table(rng, kind="wild"):
    """Pair fields and gains. 'wild' uses all 32 bits; 'physical' keeps delays near the window."""
    pairs = []
    for _ in range(NUM_PAIR):
        if kind == "wild":
            pairs.append([rng.getrandbits(32) for _ in range(5)])
        else:
            c0 = rng.randint(-12 << 16, 12 << 16)
            c1 = rng.randint(-(1 << 24), 1 << 24)
            c2 = rng.randint(-(1 << 12), 1 << 12)
            pairs.append([c0 & MASK32, c1 & MASK32, c2 & MASK32, rng.getrandbits(32),
                          rng.getrandbits(32)])
    gains = []
    for _ in range(NUM_AP):
        if kind == "wild":
            gains.append(rng.getrandbits(32))
        else:
            re_, im = rng.randint(-20000, 20000), rng.randint(-20000, 20000)
            gains.append((re_ & 0xFFFF) | (im & 0xFFFF) << 16)
    return pairs, gains


@dataclass
class Block:
    start: int
    mode: int
    k: int
    valid: bool
    table: tuple


class Reference:
    """The engine schedule of the specification, processed in tag order.

    Block modes, switch landings and table time origins follow the rules of the
    specification, and every value comes from ngp_model.
    """

    def __init__(self, banks, base_mode):
        self.banks = banks
        self.base_mode = base_mode
        self.active = 0
        self.valid = False
        self.table = None
        self.arms = deque()
        self.epochs = []
        self.start_tick = None
        self.t_ref = None
        self.block = None
        self.last_tick = None
        self.landings = []

    def mode_at(self, tick):
        mode = self.base_mode
        for epoch, new_mode in sorted(self.epochs):
            if tick >= epoch:
                mode = new_mode
        return mode

    def decide(self, cycle, block, previous, mode_prev):
        mode = self.mode_at(block)
        land = False
        if self.arms:
            switch_tick, arm_tb = self.arms[0]
            if block >= switch_tick and arm_tb + 64 * (1 << mode_prev) + 64 <= block:
                land = True
                self.arms.popleft()
                self.active ^= 1
                self.valid = True
                self.table = self.banks.snapshot(self.active)
                late = previous >= switch_tick
                self.landings.append((cycle, block, late))
        origin = (land or any(block == epoch for epoch, _ in self.epochs)
                  or block == self.start_tick)
        if origin:
            self.t_ref = block
        k = 0
        if self.t_ref is not None:
            span = block - self.t_ref
            assert span % (64 << mode) == 0, "block not aligned to the table time origin"
            k = span >> (6 + mode)
        self.block = Block(block, mode, k, self.valid, self.table)

    def process(self, cycle, valid, tick, mode):
        """Expected load for a tag, 'skip' for a pair not issued, or None for no tag."""
        if not valid:
            self.last_tick = None
            return None
        length = 64 << mode
        order = tick % length
        previous = tick - order
        block = previous + length
        first = order == 0 or self.last_tick is None or tick != self.last_tick + 1
        self.last_tick = tick
        if first:
            self.decide(cycle, block, previous, mode)
        if order >= 64 << self.block.mode:
            return "skip"
        ctx, antenna, slot = order >> 6, (order >> 2) & 15, order & 3
        if not self.block.valid:
            return Load(1, tick, ctx, antenna, slot, 0, None, None, None, None, None)
        pairs, gains = self.block.table
        c0, c1, c2, p0, p1 = pairs.get((antenna, slot, ctx), [0] * 5)
        tau, delta, phi = engine.state(c0, c1, c2, p0, p1, self.block.k)
        k0, r0, w, theta = engine.lane_values(tau, delta, phi)
        cos, sin = phasor.cordic(theta)
        served = gain_antenna(self.banks.width, antenna, slot)
        weight_x = phasor.weight(cos, sin, *gain_parts(gains[2 * served]))
        weight_y = phasor.weight(cos, sin, *gain_parts(gains[2 * served + 1]))
        return Load(1, tick, ctx, antenna, slot, 1, k0, r0, w, tuple(weight_x), tuple(weight_y))


class EngineBench:
    """Clock, reset, AXI4 master, tag driver and per-cycle checker."""

    def __init__(self, dut, seed, base_mode=0, lead=SCHED_LEAD, width=WIDTH_8BIT):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lead = lead
        self.banks = Banks(width)
        self.ref = Reference(self.banks, base_mode)
        self.cycle = 0
        self.next_tick = None
        self.tags = deque()
        self.scheduled = {}
        self.flips = []
        self.lates = []
        self.bank_seen = 0
        self.checked = 0
        self.checked_valid = 0
        self.skipped = 0
        self.loads = []
        self.keep_loads = False
        self.watchdog = 0
        self.axi = None
        self.mode_active = base_mode
        self.now_actions = []
        self.arms_scheduled = 0

    # Start-up

    def idle_inputs(self):
        dut = self.dut
        for name in ("tbl_awvalid", "tbl_wvalid", "tbl_arvalid", "tbl_bready", "tbl_rready",
                     "tbl_awid", "tbl_awaddr", "tbl_awlen", "tbl_awsize", "tbl_awburst",
                     "tbl_wdata", "tbl_wstrb", "tbl_wlast", "tbl_arid", "tbl_araddr",
                     "tbl_arlen", "tbl_arsize", "tbl_arburst", "tag", "epoch_pending",
                     "epoch_tick", "mode_shadow", "running", "start_tick", "switch_arm",
                     "switch_tick", "switch_arm_tb"):
            getattr(dut, name).value = 0
        dut.mode_active.value = self.mode_active
        dut.width.value = self.banks.width

    def set_width(self, width):
        """A new input width, set while no tag runs, for the design and the table model."""
        assert self.next_tick is None, "width changed while tags run"
        self.banks.width = width
        self.dut.width.value = width

    async def reset(self, cycles=4, check_idle=True):
        """Hold reset and check that no ready or valid is high meanwhile."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if check_idle:
                for name in ("tbl_awready", "tbl_wready", "tbl_bvalid", "tbl_arready",
                             "tbl_rvalid"):
                    assert read(getattr(self.dut, name)) == 0, f"{name} high in reset"

    async def start(self, with_axi=True):
        self.idle_inputs()
        Clock(self.dut.clk, CORE_PERIOD_PS, unit="ps").start()
        await self.reset()
        self.dut.rst_n.value = 1
        if with_axi:
            self.start_axi()
        cocotb.start_soon(self.cycle_loop())

    def start_axi(self):
        self.axi = AxiMaster(AxiBus.from_prefix(self.dut, "tbl"), self.dut.clk, self.dut.rst_n,
                             reset_active_level=False)

    # Schedule

    def start_tag(self, tick):
        self.next_tick = tick

    def at_tick(self, tick, action):
        self.scheduled.setdefault(tick, []).append(action)

    def arm_switch(self, at_tick, switch_tick, early=0):
        """Arm as control would at tag tick at_tick, with TB lead ticks behind the tag.

        early moves the captured timebase value back, to reach a rule edge exactly.
        """
        self.arms_scheduled += 1

        def action(tick):
            assert read(self.dut.switch_pending) == 0, "arm while a switch is pending"
            self.arms_scheduled -= 1
            arm_tb = tick - 1 - self.lead - early
            self.dut.switch_arm.value = 1
            self.dut.switch_tick.value = switch_tick & MASK64
            self.dut.switch_arm_tb.value = arm_tb & MASK64
            self.ref.arms.append((switch_tick, arm_tb))
        self.at_tick(at_tick, action)

    def arm_now(self, switch_tick, arm_tb):
        """Arm in the next cycle with a given timebase value, whatever the tag does."""
        def action():
            self.dut.switch_arm.value = 1
            self.dut.switch_tick.value = switch_tick & MASK64
            self.dut.switch_arm_tb.value = arm_tb & MASK64
            self.ref.arms.append((switch_tick, arm_tb))
        self.now_actions.append(action)

    def plan_epoch(self, epoch, new_mode, arm_tick, clear_tick):
        assert epoch % 512 == 0 and arm_tick + 1024 <= epoch < clear_tick

        def arm(tick):
            self.dut.epoch_pending.value = 1
            self.dut.epoch_tick.value = epoch
            self.dut.mode_shadow.value = new_mode
            self.ref.epochs.append((epoch, new_mode))

        def clear(tick):
            self.dut.epoch_pending.value = 0
            self.mode_active = new_mode
            self.dut.mode_active.value = new_mode
        self.at_tick(arm_tick, arm)
        self.at_tick(clear_tick, clear)

    def set_start(self, start_tick):
        self.dut.running.value = 1
        self.dut.start_tick.value = start_tick
        self.ref.start_tick = start_tick

    # Per-cycle loop

    async def cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            dut.switch_arm.value = 0
            for action in self.now_actions:
                action()
            self.now_actions.clear()
            if self.next_tick is None:
                dut.tag.value = 0
                self.tags.append((self.cycle, False, 0, 0))
                continue
            tick = self.next_tick
            for action in self.scheduled.pop(tick, []):
                action(tick)
            mode = self.ref.mode_at(tick)
            dut.tag.value = pack_tag(1, tick, mode)
            self.tags.append((self.cycle, True, tick, mode))
            self.next_tick = tick + 1

    def sample(self):
        dut = self.dut
        load = unpack_load(read(dut.load))
        bank = read(dut.active_bank)
        if bank != self.bank_seen:
            self.flips.append(self.cycle)
            self.bank_seen = bank
        if read(dut.switch_late):
            self.lates.append(self.cycle)

        expected = None
        if self.tags and self.tags[0][0] == self.cycle - ENGINE_LAT:
            cycle, valid, tick, mode = self.tags.popleft()
            landings = len(self.ref.landings)
            expected = self.ref.process(cycle, valid, tick, mode)
            if len(self.ref.landings) != landings:
                self.match_landing(*self.ref.landings[-1])
        self.compare(load, expected)

    def match_landing(self, cycle, block, late):
        flips = [c for c in self.flips if cycle <= c <= cycle + DECISION_WINDOW]
        assert len(flips) == 1, (
            f"landing at block {block:#x}: bank flips at {self.flips}, decision at cycle {cycle}")
        self.flips.remove(flips[0])
        lates = [c for c in self.lates if cycle <= c <= cycle + DECISION_WINDOW]
        assert len(lates) == int(late), (
            f"landing at block {block:#x} late={late}: late pulses at {self.lates}")
        for c in lates:
            self.lates.remove(c)

    def compare(self, load, expected):
        where = f"cycle {self.cycle}"
        if expected is None or expected == "skip":
            assert load.valid == 0, f"{where}: load for tick {load.tick:#x} where none is due"
            self.skipped += expected == "skip"
            return
        assert load.valid == 1, f"{where}: no load for tick {expected.tick:#x}"
        if self.keep_loads:
            self.loads.append(load)
        got = (load.tick, load.ctx, load.antenna, load.slot, load.table_valid)
        want = (expected.tick, expected.ctx, expected.antenna, expected.slot,
                expected.table_valid)
        assert got == want, f"{where}: tick, ctx, antenna, slot, table_valid {got}, expected {want}"
        self.checked += 1
        if not expected.table_valid:
            return
        got = (load.offset, load.residue, load.step, load.weight_x, load.weight_y)
        want = (expected.offset, expected.residue, expected.step, expected.weight_x,
                expected.weight_y)
        assert got == want, (
            f"{where}: tick {load.tick:#x} pair ({load.ctx}, {load.antenna}, {load.slot}) "
            f"k={self.ref.block.k} block {self.ref.block.start:#x} origin {self.ref.t_ref:#x} "
            f"landings {[(c, hex(b), l) for c, b, l in self.ref.landings]}: "
            f"offset, residue, step, WX, WY {got}, expected {want}")
        self.checked_valid += 1

    def finish(self):
        assert not self.flips, f"bank flips without a landing at cycles {self.flips}"
        assert not self.lates, f"late pulses without a late landing at cycles {self.lates}"

    # Waiting

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count, rising=False)

    async def until_tick(self, tick, limit=200000):
        """Wait until the reference has processed the tag of this tick."""
        waited = 0
        while self.ref.last_tick is None or self.ref.last_tick < tick:
            await FallingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, f"watchdog: tick {tick:#x} not reached"

    def current_tick(self):
        return self.next_tick

    # Tables over AXI4

    async def write_table(self, pairs, gains, bank=None, indices=None):
        """Write pair words and all gains into the inactive bank, with random reserved fields.

        indices limits the pairs written, and each run of consecutive pairs is one write.
        """
        assert not self.ref.arms, "table write while the reference has a switch pending"
        if bank is None:
            bank = self.ref.active ^ 1
        runs = []
        for index in (range(len(pairs)) if indices is None else indices):
            if runs and runs[-1][-1] == index - 1:
                runs[-1].append(index)
            else:
                runs.append([index])
        for run in runs:
            data = bytearray()
            for c0, c1, c2, p0, p1 in (pairs[index] for index in run):
                words = [c0 | c1 << 32, c2 | p0 << 32, p1 | self.rng.getrandbits(32) << 32,
                         self.rng.getrandbits(64)]
                for word in words:
                    data += word.to_bytes(8, "little")
            base = 32 * run[0]
            result = await self.axi.write(base, bytes(data))
            assert result.resp == RESP_OKAY, f"table write answered {result.resp}"
            for index in range(len(data) // 8):
                self.banks.write(bank, base + 8 * index,
                                 int.from_bytes(data[8 * index:8 * index + 8], "little"))
        data = bytearray()
        for gain in gains:
            data += (gain | self.rng.getrandbits(32) << 32).to_bytes(8, "little")
        result = await self.axi.write(GAIN_BASE, bytes(data))
        assert result.resp == RESP_OKAY, f"gain write answered {result.resp}"
        for index in range(len(gains)):
            self.banks.write(bank, GAIN_BASE + 8 * index,
                             int.from_bytes(data[8 * index:8 * index + 8], "little"))

    async def check_words(self, bank, addresses):
        for addr in addresses:
            result = await self.axi.read(addr, 8)
            assert result.resp == RESP_OKAY, f"read {addr:#x} answered {result.resp}"
            got = int.from_bytes(result.data, "little")
            want = self.banks.read(bank, addr)
            assert got == want, f"bank {bank} word {addr:#x}: {got:#x}, expected {want:#x}"
