"""Spectral-kurtosis flagging: block sums, exact compares, decisions, flags and the report.

The unit sees the samples and flags that the coarse delay read returns on every sample
tick, before any SK flag is added. We take a run of read ticks at a time (from a start or
an epoch to the next), cut it into blocks, and turn each complete block into a decision
that lands at a read tick and is reported at a TB. The flags in force then follow from
the decisions and the clearing epochs, in read ticks.
"""

from dataclasses import dataclass, field, replace
from fractions import Fraction
from typing import Optional

import numpy as np

M_LOG2_MIN = 8
M_LOG2_MAX = 16
M_LOG2_RESET = 10
BOUND_W = 18
BOUND_FRAC = 16
FLOOR_W = 16
R_LOW_RESET = 0
R_HIGH_RESET = (1 << BOUND_W) - 1
FLOOR_RESET = 1
START_SAMPLES = 256
COPY_LAG = 16
DECISION_LAT = 128
REPORT_LAG = 10
S1_W = M_LOG2_MAX + 16
S2_W = M_LOG2_MAX + 31

ANTENNAS = 32
APS = 64

CTRL_ENABLE = 1 << 0
CTRL_M_SHIFT = 8
CTRL_M_MASK = 31 << CTRL_M_SHIFT
CTRL_RESET = M_LOG2_RESET << CTRL_M_SHIFT

CAP_TESTED = 1 << 0
CAP_LOW = 1 << 1
CAP_HIGH = 1 << 2
CAP_FLOOR = 1 << 3
CAP_ARMED = 1 << 30
CAP_DONE = 1 << 31


# SK_CTRL

@dataclass(frozen=True)
class Ctrl:
    enable: bool = False
    m: int = M_LOG2_RESET

    @property
    def word(self):
        return (self.m << CTRL_M_SHIFT) | int(bool(self.enable))

    @classmethod
    def from_word(cls, word):
        return cls(bool(word & CTRL_ENABLE), (word & CTRL_M_MASK) >> CTRL_M_SHIFT)

    @classmethod
    def of(cls, value):
        """A Ctrl from a Ctrl, a register word or (enable, m)."""
        if isinstance(value, Ctrl):
            ctrl = value
        elif isinstance(value, tuple):
            ctrl = cls(bool(value[0]), int(value[1]))
        else:
            ctrl = cls.from_word(int(value))
        if not accepted_m(ctrl.m):
            raise ValueError(f"SK_CTRL with m = {ctrl.m} is refused")
        return ctrl


def accepted_m(m):
    return M_LOG2_MIN <= m <= M_LOG2_MAX


# arithmetic

def power(values):
    """I^2 + Q^2 of samples [..., I/Q]."""
    values = np.asarray(values, dtype=np.int64)
    return values[..., 0] ** 2 + values[..., 1] ** 2


def block_sums(values):
    """S1 and S2 per AP of one block of samples [sample, ap, I/Q]. Both fit int64 exactly."""
    p = power(values)
    return p.sum(axis=0), (p * p).sum(axis=0)


def compare(s1, s2, m, r_low, r_high, floor):
    """The three compares of one AP, exactly: (low, high, floor)."""
    s1, s2 = int(s1), int(s2)
    left = s2 << (m + BOUND_FRAC)
    square = s1 * s1
    return left < r_low * square, left > r_high * square, s1 < floor << m


def estimate(s1, s2, m):
    """SK of Nita and Gary from the sums, in float64."""
    big_m = float(1 << m)
    return (big_m + 1) / (big_m - 1) * (big_m * float(s2) / float(s1) ** 2 - 1)


def r_bound(sk, m):
    """Register value of a bound on SK: R = 1 + SK (M - 1)/(M + 1), times 2^16, rounded to nearest."""
    big_m = 1 << m
    r = 1 + Fraction(sk) * (big_m - 1) / (big_m + 1)
    scaled = r * (1 << BOUND_FRAC)
    value = int(scaled + Fraction(1, 2)) if scaled >= 0 else 0
    return min(max(value, 0), (1 << BOUND_W) - 1)


# bounds and floor as the registers hold them

@dataclass(frozen=True)
class Bounds:
    r_low: int = R_LOW_RESET
    r_high: int = R_HIGH_RESET
    floor: int = FLOOR_RESET


@dataclass
class BoundWrites:
    """Writes of SK_R_LOW, SK_R_HIGH and SK_FLOOR by the TB of their handshake, in force from the cycle after."""

    writes: list = field(default_factory=list)

    def write(self, tb, r_low=None, r_high=None, floor=None):
        self.writes.append((tb, r_low, r_high, floor))
        self.writes.sort(key=lambda entry: entry[0])

    def at(self, tb):
        values = Bounds()
        for handshake, r_low, r_high, floor in self.writes:
            if handshake > tb - 1:
                break
            if r_low is not None:
                values = replace(values, r_low=int(r_low) & ((1 << BOUND_W) - 1))
            if r_high is not None:
                values = replace(values, r_high=int(r_high) & ((1 << BOUND_W) - 1))
            if floor is not None:
                values = replace(values, floor=int(floor) & ((1 << FLOOR_W) - 1))
        return values


# runs of read ticks and their blocks

@dataclass
class Run:
    """Read ticks from a start or an epoch up to end, with one mode, width and SK_CTRL.

    values [sample, ap, I/Q] and flags [sample, antenna] are what the coarse delay read
    returns for the ticks start + n * i, before SK flags. cut_at_end says whether end is
    an epoch (a block reaching past it is cut) or only the end of what was simulated.
    """

    start: int
    n: int
    width: int
    ctrl: Ctrl
    values: np.ndarray
    flags: np.ndarray
    end: int
    cut_at_end: bool

    @property
    def antennas(self):
        return ANTENNAS if self.width == 4 else ANTENNAS // 2

    @property
    def aps(self):
        return 2 * self.antennas


@dataclass
class Block:
    first: int
    end: int
    m: int
    n: int
    width: int
    enable: bool
    s1: np.ndarray
    s2: np.ndarray
    tested: np.ndarray
    bounds: Bounds
    low: np.ndarray
    high: np.ndarray
    floor: np.ndarray
    landing: int
    report_tb: int
    dropped: Optional[str] = None

    @property
    def ap_out(self):
        """APs out of band, only in tested blocks."""
        return np.repeat(self.tested, 2) & (self.low | self.high | self.floor)

    @property
    def out_of_band(self):
        out = self.ap_out
        return out[0::2] | out[1::2]

    def outcome(self, ap):
        """SK_CAP_STATE bits [3:0] of one AP: tested, then the compares that found it out of band."""
        tested = bool(self.tested[ap // 2])
        bits = CAP_TESTED if tested else 0
        if tested:
            bits |= (CAP_LOW if self.low[ap] else 0) | (CAP_HIGH if self.high[ap] else 0) \
                | (CAP_FLOOR if self.floor[ap] else 0)
        return bits


def blocks_of_run(run, bounds, read_lag=0, stop_tb=None):
    """Complete blocks of one run, and the first tick of the block cut short after them, or None.

    A block is complete when its end tick is at or before an epoch ending the run and
    the read of its last sample comes before the stop cycle. Blocks that reach past the
    simulated end are left out.
    """
    m = run.ctrl.m
    big_m = 1 << m
    length = big_m * run.n
    first = run.start + START_SAMPLES * run.n
    blocks = []
    cut = None
    while True:
        end = first + length
        stopped = stop_tb is not None and end - run.n + read_lag >= stop_tb
        if end > run.end or stopped:
            started = first < run.end and (stop_tb is None or first + read_lag < stop_tb)
            if started and (stopped or run.cut_at_end):
                cut = first
            break
        index = (first - run.start) // run.n
        values = np.zeros((big_m, APS, 2), dtype=np.int64)
        values[:, :run.aps] = run.values[index:index + big_m, :run.aps]
        s1, s2 = block_sums(values)
        flagged = run.flags[index:index + big_m, :run.antennas].any(axis=0)
        tested = np.zeros(ANTENNAS, dtype=bool)
        tested[:run.antennas] = ~flagged & bool(run.ctrl.enable)
        held = bounds.at(end + COPY_LAG)
        outcome = np.array([compare(s1[p], s2[p], m, held.r_low, held.r_high, held.floor) for p in range(APS)],
                           dtype=bool)
        outcome[run.aps:] = False
        blocks.append(Block(first, end, m, run.n, run.width, bool(run.ctrl.enable), s1, s2, tested, held,
                            outcome[:, 0], outcome[:, 1], outcome[:, 2],
                            end + DECISION_LAT, end + DECISION_LAT + REPORT_LAG))
        first = end
    return blocks, cut


# the unit over a sequence of runs

@dataclass
class Capture:
    state: int = 0
    s1: int = 0
    s2: int = 0
    block: int = 0

    def registers(self):
        return {"SK_CAP_STATE": self.state, "SK_CAP_S1": self.s1,
                "SK_CAP_S2_LO": self.s2 & 0xFFFFFFFF, "SK_CAP_S2_HI": self.s2 >> 32,
                "SK_CAP_BLOCK_LO": self.block & 0xFFFFFFFF, "SK_CAP_BLOCK_HI": (self.block >> 32) & 0xFFFFFFFF}


@dataclass
class Report:
    """What software reads: SK_FLAGGED, SK_CNT, IRQ_STATUS.SK_FLAG and the capture."""

    flagged: np.ndarray = field(default_factory=lambda: np.zeros(ANTENNAS, dtype=bool))
    counts: np.ndarray = field(default_factory=lambda: np.zeros(ANTENNAS, dtype=np.int64))
    irq: bool = False
    capture: Capture = field(default_factory=Capture)

    def copy(self):
        return Report(self.flagged.copy(), self.counts.copy(), self.irq, replace(self.capture))

    @property
    def flagged_word(self):
        return int(sum(1 << a for a in range(ANTENNAS) if self.flagged[a]))

    def registers(self):
        out = {"SK_FLAGGED": self.flagged_word, "IRQ_SK_FLAG": self.irq}
        out.update({f"SK_CNT[{a}]": int(self.counts[a]) & 0xFFFFFFFF for a in range(ANTENNAS)})
        out.update(self.capture.registers())
        return out


class SkUnit:
    """Decisions, flags in force and the report of one run of the datapath.

    flags and report are the state carried in from before the start. Arms are
    (tb, ap, tick) with tb the cycle of the arm strobe, one after the SK_CAP_ARM
    handshake, from which the armed bit shows. An arm takes the first block whose
    bounds are copied at or after its strobe (tb <= end + COPY_LAG) and replaces an
    earlier arm that has not completed from its strobe on. So an arm whose strobe
    comes with a capture's done strobe (report_tb - 1) drops that capture, and one
    whose strobe comes in the report cycle lets it complete and is armed again
    after it.
    """

    def __init__(self, bounds=None, read_lag=0, stop_tb=None, flags=None, report=None, arms=(),
                 pending_arm=None):
        self.bounds = bounds if bounds is not None else BoundWrites()
        self.read_lag = read_lag
        self.stop_tb = stop_tb
        self.initial_flags = np.zeros(ANTENNAS, dtype=bool) if flags is None else np.array(flags, dtype=bool)
        self.initial_report = Report() if report is None else report.copy()
        self.arms = sorted(arms, key=lambda arm: arm[0])
        self.pending_arm = pending_arm
        self.blocks = []
        self.clears = []

    def evaluate(self, runs, clears=()):
        """Blocks of every run; clears are the read ticks of clearing epochs (or of a start that clears)."""
        self.runs = runs
        self.clears = sorted(clears)
        self.blocks = []
        self.cut = []
        for run in runs:
            blocks, cut = blocks_of_run(run, self.bounds, self.read_lag, self.stop_tb)
            self.blocks.extend(blocks)
            if cut is not None:
                self.cut.append(cut)
        for block in self.blocks:
            if self.stop_tb is not None and block.landing + self.read_lag >= self.stop_tb:
                block.dropped = "stop"
            elif any(block.end <= clear <= block.landing for clear in self.clears):
                block.dropped = "epoch"
        self._events()
        return self.blocks

    @property
    def decisions(self):
        return [block for block in self.blocks if block.dropped is None]

    def _events(self):
        """Flag changes by read tick, and report changes by TB."""
        events = [(clear, 0, None) for clear in self.clears]
        events += [(block.landing, 1, block) for block in self.decisions]
        events.sort(key=lambda event: (event[0], event[1]))
        flags = self.initial_flags.copy()
        self.flag_changes = []
        for tick, _, block in events:
            if block is None:
                flags = np.zeros(ANTENNAS, dtype=bool)
            else:
                flags = np.where(block.tested, block.out_of_band, flags)
            self.flag_changes.append((tick, flags.copy()))
        self.final_flags = flags

        report = self.initial_report.copy()
        self.report_changes = []
        updates = [(clear + REPORT_LAG, 0, None) for clear in self.clears]
        updates += [(block.report_tb, 1, block) for block in self.decisions]
        updates += [(arm[0], 2, None) for arm in self.arms]
        updates += [(arm[0], 3, arm) for arm in self.arms]
        updates.sort(key=lambda update: (update[0], update[1]))
        armed = self.pending_arm
        self.captures = []
        for tb, kind, item in updates:
            if kind >= 2:
                if item is not None:
                    armed = item
                report.capture = replace(report.capture, state=(report.capture.state & ~CAP_DONE) | CAP_ARMED)
            elif kind == 0:
                report.flagged = np.zeros(ANTENNAS, dtype=bool)
            else:
                block = item
                out = block.out_of_band & block.tested
                report.flagged = np.where(block.tested, out, report.flagged)
                report.counts = report.counts + out
                report.irq = report.irq or bool(out.any())
                if armed is not None and block.first >= armed[2] and armed[0] <= block.end + COPY_LAG:
                    ap = armed[1]
                    report.capture = Capture(block.outcome(ap) | CAP_DONE, int(block.s1[ap]), int(block.s2[ap]),
                                             block.first)
                    armed = None
                    self.captures.append((tb, report.capture, block))
            self.report_changes.append((tb, report.copy()))
        self.final_report = report
        self.final_arm = armed

    def flags_at(self, tick):
        """SK flags in force at read tick."""
        flags = self.initial_flags
        for change, value in self.flag_changes:
            if change > tick:
                break
            flags = value
        return flags

    def flags_for(self, run):
        """SK flags [sample, antenna] in force on every read tick of a run."""
        count = run.values.shape[0]
        out = np.zeros((count, run.antennas), dtype=bool)
        out[:] = self.flags_at(run.start - 1)[:run.antennas]
        for tick, value in self.flag_changes:
            index = max(0, -(-(tick - run.start) // run.n))
            if index < count:
                out[index:] = value[:run.antennas]
        return out

    def report_at(self, tb):
        """The report as a read whose ar handshake comes at TB tb sees it."""
        report = self.initial_report
        for change, value in self.report_changes:
            if change > tb:
                break
            report = value
        return report
