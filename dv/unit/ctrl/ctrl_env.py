"""Control unit testbench: register map, clock and reset, AXI4-Lite master, event driver and checks."""

import functools
import logging
import random
import re
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, SimTimeoutError, with_timeout
from ngp_env import RegisterMap as HeaderMap

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "ngp_pkg.sv"

CORE_PERIOD_PS = 2778
MASK32 = (1 << 32) - 1
OKAY, SLVERR = 0, 2
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

# Constants of the specification
EPOCH_ALIGN = 512
EPOCH_MIN_LEAD = 2048
START_BOUNDARIES = 3


class RegisterMap(HeaderMap):
    """The register header's map, with names for addresses in messages."""

    def name_of(self, address):
        for name, value in self.values.items():
            if value == address and not name.endswith(("_VALUE", "_RESET", "_MASK", "_SHIFT")) \
                    and not name.startswith(("NUM_", "ROLE_", "STATUS_", "IRQ_", "CTRL_", "PROBE_STATE_")):
                return name
        for name, function in self.arrays.items():
            if name.startswith("TBL"):
                continue
            for index in range(64):
                if function(index) == address:
                    return f"{name}[{index}]"
        return f"{address:#05x}"


REGS = RegisterMap()


def package_constant(name, path=PACKAGE):
    """A plain integer localparam of the package."""
    match = re.search(rf"^\s*localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", Path(path).read_text(), re.M)
    if not match:
        raise AssertionError(f"{name} is not an integer localparam of {path.name}")
    return int(match.group(1))


SCHED_LEAD = package_constant("SCHED_LEAD")

IRQ_NAMES = ("IN_LATE", "IN_EARLY", "IN_TS", "CLAMP", "SWITCH_LATE", "RX_ALIGN", "RX_CRC", "UP_MISSING",
             "TX_DROP", "PKT_DROP", "SK_FLAG")


@dataclass(frozen=True)
class Event:
    """One event input: its port, the largest count in one cycle, its counter and interrupt bit."""
    port: str
    most: int
    counter: str
    irq: str = None


# The largest counts are one per antenna, per lane pair, per link lane and per AP
EVENTS = (
    Event("in_late", 1, "CNT_IN_LATE", "IN_LATE"),
    Event("in_early", 1, "CNT_IN_EARLY", "IN_EARLY"),
    Event("in_ts", 1, "CNT_IN_TS", "IN_TS"),
    Event("underrun", 32, "CNT_UNDERRUN"),
    Event("clamp", 64, "CNT_CLAMP", "CLAMP"),
    Event("rx_crc", 1, "CNT_RX_CRC", "RX_CRC"),
    Event("rx_align", 1, "CNT_RX_ALIGN", "RX_ALIGN"),
    Event("rx_lane_ovf", 4, "CNT_RX_LANE_OVF"),
    Event("up_missing", 1, "CNT_UP_MISSING", "UP_MISSING"),
    Event("up_stale", 1, "CNT_UP_STALE"),
    Event("up_full", 1, "CNT_UP_FULL"),
    Event("up_mode", 1, "CNT_UP_MODE"),
    Event("up_match", 1, "CNT_UP_MATCH"),
    Event("tx_drop", 1, "CNT_TX_DROP", "TX_DROP"),
    Event("pkt_drop", 1, "CNT_PKT_DROP", "PKT_DROP"),
    Event("pkt_sent", 1, "CNT_PKT_SENT"),
    Event("frame_out", 1, "CNT_FRAMES"),
    Event("bf_sat", 64, "CNT_BF_SAT"),
)
COUNTERS = tuple(event.counter for event in EVENTS)

# Inputs that tests hold at a level, with the STATUS bit each one shows
STATUS_INPUTS = {"switch_pending": "SWITCH_PENDING", "active_bank": "ACTIVE_BANK", "table_valid": "TABLE_VALID",
                 "rx_aligned": "RX_ALIGNED", "up_stale_status": "UP_STALE", "rx_in_reset": "RX_IN_RESET",
                 "tx_in_reset": "TX_IN_RESET"}

# Inputs from the SK unit: its decision report and a completed capture
SK_INPUTS = ("sk_report", "sk_out_of_band", "sk_flagged", "sk_cap_done", "sk_cap_tested", "sk_cap_low",
             "sk_cap_high", "sk_cap_floor", "sk_cap_s1", "sk_cap_s2", "sk_cap_block")

PROBE_INPUTS = ("probe_done", "probe_ctx", "probe_table_valid", "probe_clamped", "probe_offset", "probe_mu",
                "probe_wx_re", "probe_wx_im", "probe_wy_re", "probe_wy_im")

# Outputs sampled in every cycle
TRACED = ("tb", "tb_running", "running", "start_tick", "sched_valid", "sched_run", "sched_restart",
          "sched_staged", "sched_mode", "sched_tick", "epoch_pending", "switch_arm", "sk_cap_arm", "sk_floor", "irq",
          "rst_n")


def irq_bit(name):
    return getattr(REGS, f"IRQ_{name}")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def field_of(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


@dataclass
class Access:
    """A register access at its handshake: the cycle, the timebase and the expected model state then."""
    cycle: int
    tb: int
    address: int
    data: int = 0
    counters: dict = field(default_factory=dict)
    irq_status: int = 0
    irq_enable: int = 0


class Bench:
    """Clock, reset, register access, event traffic and the per-cycle checks of one test."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.log = logging.getLogger("cocotb.ctrl")
        self.cycle = 0
        self.trace = {}
        self.reads = []
        self.writes = []
        self.errors = []
        self.traffic = 0.0
        self.burst = {}
        self.pulses = {}
        self.on_write = None
        self.on_read = None
        self.counts = {name: 0 for name in COUNTERS}
        self.irq_status = 0
        self.irq_enable = 0
        self.expected_irq = []
        self.reset_cycles = set()

    # start

    async def start(self):
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster

        dut = self.dut
        dut.rst_n.value = 0
        dut.sync.value = 0
        dut.epoch_passed.value = 0
        dut.switch_late.value = 0
        for name in STATUS_INPUTS:
            getattr(dut, name).value = 0
        for name in PROBE_INPUTS + SK_INPUTS:
            getattr(dut, name).value = 0
        for event in EVENTS:
            getattr(dut, f"ev_{event.port}").value = 0
        dut.power.value = 0
        dut.flagcnt.value = 0
        dut.sat_cnt.value = 0

        Clock(dut.clk, CORE_PERIOD_PS, "ps").start(start_high=False)

        # The master is not told about the reset, so that it can drive the first cycle after one
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        for interface in (self.axil.write_if, self.axil.read_if):
            interface.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._loop())
        await self.reset(self.random.randint(4, 12))

    async def reset(self, count, hooks=None):
        """Core reset of count cycles. hooks[n] runs at the start of the n-th last cycle in reset."""
        hooks = hooks or {}
        edge = FallingEdge(self.dut.clk)
        await edge
        self.dut.rst_n.value = 0
        for left in range(count, 0, -1):
            if left in hooks:
                hooks[left]()
            if left > 1:
                await edge
        await edge
        self.dut.rst_n.value = 1
        await edge

    # per-cycle driver and model, at the falling edge

    def pulse(self, cycle, **values):
        """Inputs held for the one cycle cycle, then returned to zero."""
        self.pulses.setdefault(cycle, {}).update(values)

    def _events(self):
        """Random event traffic with bursts over consecutive cycles."""
        applied = {}
        if not self.traffic:
            return applied
        for event in EVENTS + (Event("switch_late", 1, None, "SWITCH_LATE"),):
            left = self.burst.get(event.port, 0)
            if not left and self.random.random() < self.traffic:
                left = self.random.choice((1, 1, 2, 3, 6))
            if left:
                self.burst[event.port] = left - 1
                applied[event.port] = self.random.randint(1, event.most)
        return applied

    async def _loop(self):
        dut = self.dut
        edge = FallingEdge(dut.clk)
        driven = set()
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle

            # a write or read presented now is taken at the next rising edge
            write_now = _value(dut.s_axil_awvalid) and _value(dut.s_axil_wvalid) and _value(dut.s_axil_awready)
            read_now = _value(dut.s_axil_arvalid) and _value(dut.s_axil_arready)
            if write_now and self.on_write is not None:
                extra = self.on_write(_value(dut.s_axil_awaddr), _value(dut.s_axil_wdata))
                if extra:
                    self.pulse(cycle, **extra)
            if read_now and self.on_read is not None:
                extra = self.on_read(_value(dut.s_axil_araddr))
                if extra:
                    self.pulse(cycle, **extra)

            events = self._events()
            for name in driven:
                _drive(dut, name, 0)
            driven = set()
            for name, value in events.items():
                _drive(dut, name, value)
                driven.add(name)
            for name, value in self.pulses.pop(cycle, {}).items():
                _drive(dut, name, value)
                events[name.removeprefix("ev_")] = value
                driven.add(name)

            await ReadOnly()
            sample = {name: _value(getattr(dut, name)) for name in TRACED}
            self.trace[cycle] = sample
            in_reset = not sample["rst_n"]
            write_now = not in_reset and _value(dut.s_axil_awvalid) and _value(dut.s_axil_wvalid) \
                and _value(dut.s_axil_awready)
            read_now = not in_reset and _value(dut.s_axil_arvalid) and _value(dut.s_axil_arready)
            if in_reset:
                self.reset_cycles.add(cycle)
                for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                             "s_axil_rvalid"):
                    if _value(getattr(dut, name)):
                        self.error(f"cycle {cycle}: {name} high in reset")

            # the interrupt line follows the enabled status bits a cycle later, and is low after a reset cycle
            expected = 1 if self.irq_status & self.irq_enable and not in_reset else 0
            self.expected_irq.append(expected)
            if len(self.expected_irq) >= 3 and self.expected_irq[-2] == self.expected_irq[-3] \
                    and sample["irq"] != self.expected_irq[-2]:
                self.error(f"cycle {cycle}: o_irq {sample['irq']}, expected {self.expected_irq[-2]} from IRQ_STATUS "
                           f"and IRQ_ENABLE in the two cycles before")
            if len(self.expected_irq) > 4:
                del self.expected_irq[0]

            # accesses see the state before this cycle's events
            if read_now:
                self.reads.append(Access(cycle, sample["tb"], _value(dut.s_axil_araddr), 0, dict(self.counts),
                                         self.irq_status, self.irq_enable))
            if write_now:
                self.writes.append(Access(cycle, sample["tb"], _value(dut.s_axil_awaddr),
                                          _value(dut.s_axil_wdata)))

            # model state after the rising edge
            if in_reset:
                self.counts = {name: 0 for name in COUNTERS}
                self.irq_status = 0
                self.irq_enable = 0
                continue
            for event in EVENTS:
                self.counts[event.counter] = (self.counts[event.counter] + events.get(event.port, 0)) & MASK32
            raised = sum(irq_bit(event.irq) for event in EVENTS if event.irq and events.get(event.port))
            if events.get("switch_late"):
                raised |= irq_bit("SWITCH_LATE")
            if events.get("sk_report") and events.get("sk_out_of_band"):
                raised |= irq_bit("SK_FLAG")
            cleared = 0
            if write_now:
                address, data = self.writes[-1].address, self.writes[-1].data
                if address == REGS.IRQ_STATUS:
                    cleared = data & REGS.IRQ_ALL
                elif address == REGS.IRQ_ENABLE:
                    self.irq_enable = data & REGS.IRQ_ALL
            self.irq_status = (self.irq_status & ~cleared) | raised

    def error(self, message):
        if len(self.errors) < 20:
            self.log.error("%s", message)
        self.errors.append(message)

    def check_errors(self):
        assert not self.errors, f"{len(self.errors)} failed checks, first: {self.errors[0]}"

    # time

    async def cycles(self, count):
        edge = FallingEdge(self.dut.clk)
        for _ in range(count):
            await edge

    async def until(self, condition, limit, what):
        """Waits for condition(sample) at a falling edge, at most limit cycles."""
        edge = FallingEdge(self.dut.clk)
        for _ in range(limit):
            await edge
            await ReadOnly()
            if condition(self.sample()):
                await edge
                return
        raise AssertionError(f"{what} not seen within {limit} cycles")

    def sample(self):
        return {name: _value(getattr(self.dut, name)) for name in TRACED}

    @property
    def tb(self):
        return _value(self.dut.tb)

    # registers

    async def write_resp(self, address, value):
        count = len(self.writes)
        result = await self.axil.write(address, int(value & MASK32).to_bytes(4, "little"))
        return int(result.resp), self.writes[count] if len(self.writes) > count else None

    async def write(self, address, value, resp=OKAY):
        got, access = await self.write_resp(address, value)
        assert got == resp, f"write of {value & MASK32:#010x} to {REGS.name_of(address)} answered " \
                            f"{RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"
        return access

    async def read_access(self, address, resp=OKAY):
        count = len(self.reads)
        result = await self.axil.read(address, 4)
        got = int(result.resp)
        assert got == resp, f"read of {REGS.name_of(address)} answered {RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"
        access = self.reads[count]
        access.data = int.from_bytes(result.data, "little")
        self.check_model_read(access)
        return access

    async def read(self, address, resp=OKAY):
        return (await self.read_access(address, resp)).data

    async def expect(self, address, expected, what=None):
        value = await self.read(address)
        assert value == expected & MASK32, \
            f"{what or REGS.name_of(address)}: read {value:#010x}, expected {expected & MASK32:#010x}"
        return value

    async def write64(self, low, high, value):
        await self.write(low, value & MASK32)
        await self.write(high, (value >> 32) & MASK32)

    def check_model_read(self, access):
        """Counters and interrupt registers against the event model, at the read's own cycle."""
        name = REGS.name_of(access.address)
        if name in access.counters:
            expected = access.counters[name]
        elif access.address == REGS.IRQ_STATUS:
            expected = access.irq_status
        elif access.address == REGS.IRQ_ENABLE:
            expected = access.irq_enable
        else:
            return
        assert access.data == expected, \
            f"{name} read {access.data:#x} in cycle {access.cycle}, expected {expected:#x} from the events before it"

    # timebase

    async def start_timebase(self, load):
        """Loads the timebase by an armed sync. Returns the cycle in which TB first reads the load value."""
        await self.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, load)
        await self.write(REGS.TB_ARM, REGS.ARM)
        await self.cycles(self.random.randint(1, 6))
        sync_cycle = self.cycle + 2
        self.pulse(sync_cycle, sync=1)
        await self.cycles(4)
        return sync_cycle + 1

    async def write_after_sync(self, address, value, timing):
        """A write whose handshake comes in the cycle after a sync pulse. Returns the response, access and sync cycle.

        The sync is placed by the latency of the write timing, (address, value), issued first from the same phase.
        """
        await self.cycles(1)
        issued = self.cycle
        latency = (await self.write(*timing)).cycle - issued

        sync_cycle = self.cycle + 2 + latency
        self.pulse(sync_cycle, sync=1)
        await self.cycles(3)
        resp, access = await self.write_resp(address, value)
        if access is None or access.cycle != sync_cycle + 1:
            raise AssertionError(f"{REGS.name_of(address)} handshake in cycle {access and access.cycle}, "
                                 f"expected {sync_cycle + 1}, the cycle after the sync")
        return resp, access, sync_cycle


def _value(handle):
    value = handle.value
    try:
        return int(value)
    except ValueError as error:
        raise AssertionError(f"{handle._name} is {value}") from error


def _drive(dut, name, value):
    port = name if name in ("sync", "epoch_passed", "switch_late") or name.startswith(("probe_", "ev_", "sk_")) \
        else f"ev_{name}"
    getattr(dut, port).value = value


def ctrl_test(cycles):
    """A cocotb test on its own seed, with a watchdog of cycles core cycles."""
    def decorate(function):
        @functools.wraps(function)
        async def test(dut):
            bench = Bench(dut, zlib.crc32(function.__name__.encode()))
            await bench.start()
            try:
                await with_timeout(function(bench), cycles * CORE_PERIOD_PS, "ps")
            except SimTimeoutError:
                raise AssertionError(f"watchdog: {function.__name__} still running after {cycles} core cycles "
                                     f"(cycle {bench.cycle})") from None
            bench.check_errors()
        return cocotb.test(test)
    return decorate
