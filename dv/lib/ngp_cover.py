"""Functional cover points of the top-level, chain and SK unit benches."""

import atexit
import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

# Each run of these benches writes its database into its own run folder
BENCHES = ("top", "chain", "sk")
DATABASE = "cover_points.yml"

ROLES = ("single", "head", "middle", "tail")
MODES = (0, 1, 2, 3)
WIDTHS = (8, 4)
POSITIONS = (0, 1, 2, 13, 14, 15)
TRANSITIONS = tuple(f"{old}->{new}" for old in MODES for new in MODES if old != new)
LANES = (0, 1, 2, 3)
SKEW_BINS = ("0", "1-8", "9-16", "17-24", "25-31", "32")
RECEIVER_EVENTS = ("CRC", "header", "alignment loss", "lane overflow")
COUNTERS = ("CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_RX_CRC", "CNT_RX_ALIGN",
            "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH",
            "CNT_TX_DROP", "CNT_PKT_DROP", "CNT_PKT_SENT", "CNT_FRAMES", "SAT_CNT", "FLAGCNT")
DOMAINS = ("core", "rx", "tx")
RESET_CASES = ("alone under traffic", "access in first cycle")
RESPONSES = ("register write OKAY", "register write SLVERR", "register read OKAY", "register read SLVERR",
             "table write OKAY", "table write SLVERR", "table write DECERR", "table read OKAY",
             "table read DECERR")
RESPONSE_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}
SK_OUTCOMES = ("low", "high", "floor", "untested by flags", "untested by a cut")


def skew_bin(skew):
    """Bin of a lane's skew behind the earliest lane; a skew beyond 32 link cycles has none."""
    if skew <= 0:
        return "0"
    if skew == 32:
        return "32"
    for label in SKEW_BINS[1:-1]:
        low, high = (int(x) for x in label.split("-"))
        if low <= skew <= high:
            return label
    return None


# sampling functions

@CoverPoint("ngp.mode_role.role", xf=lambda role, mode: role, bins=list(ROLES))
@CoverPoint("ngp.mode_role.mode", xf=lambda role, mode: mode, bins=list(MODES))
@CoverCross("ngp.mode_role.cross", items=["ngp.mode_role.role", "ngp.mode_role.mode"])
def mode_in_role(role, mode):
    pass


@CoverPoint("ngp.width_mode.width", xf=lambda width, mode: width, bins=list(WIDTHS))
@CoverPoint("ngp.width_mode.mode", xf=lambda width, mode: mode, bins=list(MODES))
@CoverCross("ngp.width_mode.cross", items=["ngp.width_mode.width", "ngp.width_mode.mode"])
def width_mode(width, mode):
    pass


@CoverPoint("ngp.half", bins=[0, 1])
def half(value):
    pass


@CoverPoint("ngp.branch_saturation", bins=[True])
def branch_saturation(hit):
    pass


@CoverPoint("ngp.width_mismatch", bins=list(WIDTHS))
def width_mismatch(width):
    pass


@CoverPoint("ngp.mode_change", bins=list(TRANSITIONS))
def mode_change(transition):
    pass


@CoverPoint("ngp.position", bins=list(POSITIONS))
def position(value):
    pass


@CoverPoint("ngp.mu_wrap_switch", bins=[0, 3])
def mu_wrap_switch(mode):
    pass


@CoverPoint("ngp.skew_window", bins=["just inside", "just outside"])
def skew_window(side):
    pass


@CoverPoint("ngp.alignment_loss_mid_frame", bins=[True])
def alignment_loss_mid_frame(hit):
    pass


@CoverPoint("ngp.lane_skew.lane", xf=lambda lane, label: lane, bins=list(LANES))
@CoverPoint("ngp.lane_skew.skew", xf=lambda lane, label: label, bins=list(SKEW_BINS))
@CoverCross("ngp.lane_skew.cross", items=["ngp.lane_skew.lane", "ngp.lane_skew.skew"])
def _lane_skew(lane, label):
    pass


def lane_skew(lane, skew):
    _lane_skew(lane, skew_bin(skew))


@CoverPoint("ngp.receiver_event", bins=list(RECEIVER_EVENTS))
def receiver_event(name):
    pass


@CoverPoint("ngp.counter_step", bins=list(COUNTERS))
def counter_step(name):
    pass


@CoverPoint("ngp.reset.domain", xf=lambda domain, case: domain, bins=list(DOMAINS))
@CoverPoint("ngp.reset.case", xf=lambda domain, case: case, bins=list(RESET_CASES))
@CoverCross("ngp.reset.cross", items=["ngp.reset.domain", "ngp.reset.case"])
def reset(domain, case):
    pass


@CoverPoint("ngp.packet_drop", bins=[True])
def packet_drop(hit):
    pass


@CoverPoint("ngp.tail_saturation", bins=["tail"])
def tail_saturation(role):
    pass


@CoverPoint("ngp.table_write_other_bank_active", bins=[True])
def table_write_other_bank_active(hit):
    pass


@CoverPoint("ngp.axi_response", bins=list(RESPONSES))
def _axi_response(name):
    pass


def axi_response(slave, direction, resp):
    _axi_response(f"{slave} {direction} {RESPONSE_NAMES.get(int(resp), resp)}")


@CoverPoint("ngp.sk.outcome", xf=lambda outcome, width, mode: outcome, bins=list(SK_OUTCOMES))
@CoverPoint("ngp.sk.width", xf=lambda outcome, width, mode: width, bins=list(WIDTHS))
@CoverPoint("ngp.sk.mode", xf=lambda outcome, width, mode: mode, bins=list(MODES))
@CoverCross("ngp.sk.cross", items=["ngp.sk.outcome", "ngp.sk.width", "ngp.sk.mode"])
def sk_outcome(outcome, width, mode):
    pass


# samplers of the benches

def _bit(handle):
    text = str(handle.value)
    return 1 if text == "1" else 0 if text == "0" else None


def _any(handle):
    try:
        return int(str(handle.value), 2) != 0
    except ValueError:
        return False


def _low(handle):
    return _bit(handle) != 1


class ResetEdge:
    """Tells the first cycles after a reset ends, from the reset seen once per cycle."""

    def __init__(self, window=1):
        self.window = window
        self.in_reset = False
        self.since = None

    def step(self, in_reset):
        """Returns True in the first window cycles after the reset ends."""
        if in_reset:
            self.in_reset = True
            self.since = None
            return False
        if self.in_reset:
            self.in_reset = False
            self.since = 0
        elif self.since is not None:
            self.since += 1
        return self.since is not None and self.since < self.window


class ChipCover:
    """Samples the cover points of one chip from its register and table accesses, its packets and
    link frames, and the reset inputs the bench drives."""

    def __init__(self, bench, regs):
        self.bench = bench
        self.regs = regs
        self.counters = {regs.values[name]: name for name in COUNTERS if name in regs.values}
        for index in range(regs.NUM_SCALE):
            self.counters[regs.SAT_CNT(index)] = "SAT_CNT"
        for index in range(regs.NUM_ANT):
            self.counters[regs.FLAGCNT(index)] = "FLAGCNT"
        self.branch_sat = regs.values.get("CNT_BF_SAT")
        self.up_mode = regs.values.get("CNT_UP_MODE")
        # the chip whose frames this one receives, set by the chain bench
        self.upstream = None
        self.runs = 0
        self.link_reset = {"rx": False, "tx": False}
        self.alone = {"rx": False, "tx": False}
        self.core_alone = False
        self.clear()

    def clear(self):
        self.ctrl = 0
        self.values = {}
        self.last = None
        self.switch = [0, 0]
        self.switch_tick = None
        self.probe_select = 0
        self.probe_armed = None
        self.runs += 1

    @property
    def role(self):
        regs = self.regs
        return ROLES[(self.ctrl & regs.CTRL_ROLE_MASK) >> regs.CTRL_ROLE_SHIFT]

    @property
    def width(self):
        return 4 if self.ctrl & self.regs.CTRL_WIDTH_MASK else 8

    @property
    def running(self):
        return bool(self.ctrl & self.regs.CTRL_ENABLE) and self.bench.load_cycle is not None

    # registers and tables

    def register_write(self, address, value, resp):
        axi_response("register", "write", resp)
        regs = self.regs
        if resp != 0:
            return
        if address == regs.CTRL:
            if (value ^ self.ctrl) & regs.CTRL_ENABLE:
                self.runs += 1
            self.ctrl = value
        elif address in (regs.SWITCH_LO, regs.SWITCH_HI):
            self.switch[address == regs.SWITCH_HI] = value
        elif address == regs.SWITCH_ARM and value & 1:
            self.switch_tick = self.switch[1] << 32 | self.switch[0]
        elif address == regs.PROBE_SEL:
            self.probe_select = value
        elif address == regs.PROBE_ARM and value & 1:
            slot = (self.probe_select & regs.PROBE_SEL_SLOT_MASK) >> regs.PROBE_SEL_SLOT_SHIFT
            self.probe_armed = (self.width, slot)

    def register_read(self, address, value, resp):
        axi_response("register", "read", resp)
        regs = self.regs
        if resp != 0:
            return
        if address == regs.PROBE_STATE:
            self._probe_state(value)
            return
        name = self.counters.get(address)
        if name is None and address != self.branch_sat:
            return
        previous = self.values.get(address, 0)
        self.values[address] = value
        if value == previous:
            return
        if address == self.branch_sat:
            branch_saturation(True)
            return
        counter_step(name)
        if name == "SAT_CNT" and self.role == "tail":
            tail_saturation("tail")
        if address == self.up_mode and self.upstream is not None and self.upstream.width != self.width:
            width_mismatch(self.width)

    def _probe_state(self, state):
        """A done capture of a 4-bit lane pair with a valid table and an offset in range shows its half contributing."""
        regs = self.regs
        if self.probe_armed is None or not state & regs.PROBE_STATE_DONE:
            return
        width, slot = self.probe_armed
        if width == 4 and state & regs.PROBE_STATE_VALID and not state & regs.PROBE_STATE_CLAMPED:
            half(slot // 2)

    def table_write(self, resp):
        axi_response("table", "write", resp)
        # An accepted write more than a mode 3 block after the last accepted switch
        # tick went to the inactive bank, because the switch had landed by then.
        tb = self.bench.tb
        if resp == 0 and self.switch_tick is not None and tb is not None and tb >= self.switch_tick + 512:
            table_write_other_bank_active(True)

    def table_read(self, resp):
        axi_response("table", "read", resp)

    # output

    def _output(self, tick, mode, position_field, packet):
        role = self.role
        mode_in_role(role, mode)
        if role != "single" and position_field in POSITIONS:
            position(position_field)
        run = (self.runs, self.bench.load_cycle)
        if self.last is not None and self.last[0] == run:
            previous_tick, previous_mode = self.last[1:]
            if tick == previous_tick + 64 and mode != previous_mode:
                mode_change(f"{previous_mode}->{mode}")
            if packet and tick > previous_tick + 64:
                packet_drop(True)
        self.last = (run, tick, mode)

    def packet(self, beats):
        header = beats[0]
        width_mode(4 if (header >> 42) & 1 else 8, (header >> 40) & 3)
        self._output((header >> 128) & ((1 << 64) - 1), (header >> 40) & 3, (header >> 64) & 0xF, True)

    def link_frame(self, frame):
        self._output(frame.tick, frame.mode, frame.position, False)

    # resets

    def core_reset(self):
        """At the first cycle of a core reset, before the bench forgets its input."""
        bench = self.bench
        dut = bench.dut
        queued = bench.pending_index < len(bench.pending) or bench.presented is not None
        self.core_alone = not _low(dut.rx_rst_n) and not _low(dut.tx_rst_n)
        if self.running and queued and self.core_alone:
            reset("core", "alone under traffic")
        self.clear()

    def first_core_cycle(self):
        """In the read-only phase of the first cycle after a core reset."""
        if not self.core_alone:
            return
        top, prefix = self.bench.top, self.bench.prefix
        for bus in ("s_axil", "s_axi"):
            for channel in ("aw", "w", "ar"):
                valid = _bit(getattr(top, f"{prefix}{bus}_{channel}valid"))
                ready = _bit(getattr(top, f"{prefix}{bus}_{channel}ready"))
                if valid and ready:
                    reset("core", "access in first cycle")
                    return

    def cycle(self):
        """Once per core cycle: the start of a link reset, alone and under traffic or not."""
        bench = self.bench
        dut = bench.dut
        low = {"rx": _low(dut.rx_rst_n), "tx": _low(dut.tx_rst_n)}
        for domain, other in (("rx", "tx"), ("tx", "rx")):
            if not low[domain] or self.link_reset[domain]:
                continue
            self.alone[domain] = not low[other] and not bench.core_reset
            if not self.alone[domain] or not self.running:
                continue
            if domain == "rx" and self.role in ("middle", "tail") and _any(dut.rx_valid):
                reset("rx", "alone under traffic")
            if domain == "tx" and self.role in ("head", "middle"):
                reset("tx", "alone under traffic")
        self.link_reset = low

    def lanes(self, domain, edge, in_reset, entries):
        """Once per link cycle from a lane driver (rx) or monitor (tx), with the reset seen there.

        On the receive side an access is a non-IDLE word driven in the first cycle
        after the release. The transmit lanes are registered, so their first column
        shows one cycle later.
        """
        if not edge.step(in_reset) or not self.alone[domain]:
            return
        if domain == "rx":
            hit = any(entry is not None and not (entry[1] and entry[0] == 0x07) for entry in entries)
        else:
            hit = all(entry is not None for entry in entries)
        if hit:
            reset(domain, "access in first cycle")
            self.alone[domain] = False


# the SK unit bench

@CoverPoint("ngp.sk_unit.outcome", bins=list(SK_OUTCOMES))
def sk_unit_outcome(name):
    pass


@CoverPoint("ngp.sk_unit.width_mode.width", xf=lambda width, mode: width, bins=list(WIDTHS))
@CoverPoint("ngp.sk_unit.width_mode.mode", xf=lambda width, mode: mode, bins=list(MODES))
@CoverCross("ngp.sk_unit.width_mode.cross", items=["ngp.sk_unit.width_mode.width", "ngp.sk_unit.width_mode.mode"])
def sk_unit_width_mode(width, mode):
    pass


@CoverPoint("ngp.sk_unit.m", bins=list(range(8, 17)))
def sk_unit_m(value):
    pass


# points and bins

def points():
    """{name: [bin labels]} of every cover point and cross, as the database file writes them."""
    found = {}
    for name, item in coverage_db.items():
        if isinstance(item, (CoverPoint, CoverCross)):
            found[name] = [str(key) for key in item.detailed_coverage]
    return found


# export

_active = False


def run_folder():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    return Path(results).resolve().parent if results else Path.cwd()


def activate():
    """Makes this run write its database when the simulation ends. Any older file goes first."""
    global _active
    if _active:
        return
    _active = True
    path = run_folder() / DATABASE
    if path.exists():
        path.unlink()
    atexit.register(export)


def export():
    path = run_folder() / DATABASE
    coverage_db.export_to_yaml(str(path.with_suffix(".tmp")))
    os.replace(path.with_suffix(".tmp"), path)
