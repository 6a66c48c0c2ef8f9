"""Unit tests of the spectral-kurtosis unit against the model's SK unit."""

import math
import re
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ngp_cover
from ngp_model import sk

ROOT = Path(__file__).resolve().parents[3]
CORE_PERIOD_PS = 2780
TICK_MASK = (1 << 64) - 1
WIDTH_8BIT, WIDTH_4BIT = 0, 1


def package_constant(name):
    text = (ROOT / "rtl" / "ngp_pkg.sv").read_text()
    match = re.search(rf"localparam int {name} = (\d+);", text)
    assert match, f"{name} not found in the package"
    return int(match.group(1))


# The tag of read tick t comes in the cycle TB = t + READ_LAG, the ingest's output for it
# INGEST_LAT cycles later, and the flag in force for it leaves in TB = t + FLAG_LAG.
READ_LAG = package_constant("INGEST_READ_LAG")
INGEST_LAT = package_constant("INGEST_LAT")
FLAG_LAG = READ_LAG + INGEST_LAT - 1
REPORT_DRIVE = sk.DECISION_LAT + sk.REPORT_LAG - 1
# A change of i_width clears the flag register at stage A, which o_flag shows
# from stage D, INGEST_LAT - 1 cycles later
WIDTH_CLEAR_LAG = INGEST_LAT - 1

# packed fields, low bit first
S1_W, S2_W = sk.S1_W, sk.S2_W
CAP_TICK, CAP_S2, CAP_S1 = 0, 64, 64 + S2_W
CAP_OUTCOME = CAP_S1 + S1_W
CAP_DONE = CAP_OUTCOME + 4


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def pack_tag(valid, run, restart, staged, mode, tick):
    return (valid << 69) | (run << 68) | (restart << 67) | (staged << 66) | (mode << 64) | (tick & TICK_MASK)


def pack_ctrl(ctrl):
    return (ctrl.m << 1) | int(ctrl.enable)


def pack_bounds(bounds):
    return (bounds.r_low << 34) | (bounds.r_high << 16) | bounds.floor


def pack_data(values, flags, missing, width):
    """ingest_out_t of one read: values [ap, I/Q] and per-antenna flags and misses."""
    if width == WIDTH_4BIT:
        nibbles = values & 0xF
        fields = (nibbles[:32] | nibbles[32:] << 4).astype(np.uint8)
        flag_bits = np.stack([flags[:16], flags[16:]], axis=-1).repeat(2, axis=0)
    else:
        fields = values[:32].astype(np.int8).view(np.uint8)
        flag_bits = np.repeat(flags[:16, None], 2, axis=1).repeat(2, axis=0)
    word = int.from_bytes(fields.tobytes(), "little")
    flag_word = int(np.packbits(flag_bits.ravel(), bitorder="little").view("<u8")[0])
    return word | flag_word << 512 | int(bool(missing.any())) << 576 | 1 << 577


def gaussian(rng, shape, sigma, width):
    limit = 8 if width == WIDTH_4BIT else 128
    return np.clip(np.rint(rng.normal(0, sigma, shape)), -limit, limit - 1).astype(np.int64)


# stimulus

CHUNK = 4096


class Source:
    """Samples by read tick, the same on every call: Gaussian noise edited by patterns.

    A pattern is function(tick, values, flags, missing) for ticks first to last - 1,
    with values [64, I/Q] and flags and misses per antenna."""

    def __init__(self, seed, sigma=None):
        self.seed = seed
        self.sigma = sigma
        self.patterns = []
        self.chunks = {}

    def add(self, first, last, function):
        self.patterns.append((first, last, function))

    def noise(self, tick, width):
        key = (tick // CHUNK, width)
        if key not in self.chunks:
            if len(self.chunks) > 4:
                self.chunks.clear()
            rng = np.random.default_rng((self.seed, width, tick // CHUNK))
            sigma = self.sigma or (1.3 if width == WIDTH_4BIT else 10.0)
            self.chunks[key] = gaussian(rng, (CHUNK, 64, 2), sigma, width)
        return self.chunks[key][tick % CHUNK].copy()

    def sample(self, tick, width):
        values = self.noise(tick, width)
        flags = np.zeros(32, dtype=bool)
        missing = np.zeros(32, dtype=bool)
        for first, last, function in self.patterns:
            if first <= tick < last:
                function(tick, values, flags, missing)
        antennas = 32 if width == WIDTH_4BIT else 16
        values[2 * antennas:] = 0
        flags[antennas:] = False
        missing[antennas:] = False
        values[np.repeat(missing, 2)] = 0
        return values, flags | missing, missing

    def block(self, first, n, m, width):
        """Values [sample, ap, I/Q] of the block from read tick first, as they will be read."""
        return np.stack([self.sample(first + n * i, width)[0] for i in range(1 << m)])


class Session:
    """One run of the datapath, from a start to a stop, as the model's unit sees it."""

    def __init__(self, t_start, start_tb, width):
        self.t_start = t_start
        self.start_tb = start_tb
        self.stop_tb = None
        self.width = width
        self.width_change_tb = None
        self.arms = []


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.source = Source(seed)
        self.tb = None
        self.lag_tags = []
        self.width = WIDTH_8BIT
        self.enabled = False
        self.t_start = None
        self.mode_active = 0
        self.mode_shadow = 0
        self.ctrl_active = sk.Ctrl()
        self.ctrl_shadow = sk.Ctrl()
        self.pending = False
        self.epoch = None
        self.epoch_done = None
        self.bounds = sk.BoundWrites()
        self.bound_changes = set()
        self.arm = None
        self.reads = {}
        self.in_force = {}
        self.restarts = []
        self.sessions = []
        self.flags_out = {}
        self.reports = []
        self.captures = []
        self.cycles = 0
        self.driven = {}

    # set-up

    async def start(self, timebase, clock):
        dut = self.dut
        if clock:
            Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
        self.drive_reset_inputs()
        dut.i_rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.tb = timebase

    def drive_reset_inputs(self):
        """The inputs as the control unit and the ingest leave them at reset, with the bench's width."""
        for name in ("i_tag", "i_data", "i_capture_req", "i_running", "i_epoch_pending"):
            self.drive(name, 0)
        self.drive("i_width", self.width)
        self.drive("i_ctrl_active", pack_ctrl(self.ctrl_active))
        self.drive("i_ctrl_shadow", pack_ctrl(self.ctrl_shadow))
        self.drive("i_bounds", pack_bounds(sk.Bounds()))

    def set_ctrl(self, enable, m):
        """SK_CTRL while the timebase is not running or between epochs, active and shadow."""
        assert not self.pending
        self.ctrl_active = self.ctrl_shadow = sk.Ctrl(bool(enable), m)

    def write_bounds(self, r_low=None, r_high=None, floor=None, tb=None):
        """A register write whose handshake comes at TB tb, by default in the current cycle."""
        tb = self.tb if tb is None else tb
        self.bounds.write(tb, r_low, r_high, floor)
        self.bound_changes.add(tb + 1)

    def enable(self):
        self.enabled = True
        self.t_start = 512 * (self.tb // 512 + 3)
        self.sessions.append(Session(self.t_start, self.tb, self.width))
        return self.t_start

    def stop(self):
        self.enabled = False
        self.sessions[-1].stop_tb = self.tb

    def set_width(self, width):
        assert not self.enabled
        if width != self.width:
            self.width = width
            if self.sessions:
                self.sessions[-1].width_change_tb = self.tb

    def arm_epoch(self, epoch, mode=None, ctrl=None, done_after=300):
        assert epoch % 512 == 0 and epoch >= self.tb + 2048 and not self.pending
        self.pending = True
        self.epoch = epoch
        self.epoch_done = epoch + READ_LAG + done_after
        self.mode_shadow = self.mode_active if mode is None else mode
        self.ctrl_shadow = self.ctrl_active if ctrl is None else sk.Ctrl(*ctrl)

    def arm_capture(self, ap, tick, tb=None):
        """An arm strobe in TB tb, by default the current cycle."""
        self.arm = (self.tb if tb is None else tb, ap, tick)

    # cycle

    def tag(self):
        tick = self.tb - READ_LAG
        staged = self.pending and tick >= self.epoch
        restart = tick == self.t_start or (staged and tick == self.epoch)
        run = self.enabled and self.t_start is not None and tick >= self.t_start
        mode = self.mode_shadow if staged else self.mode_active
        ctrl = self.ctrl_shadow if staged else self.ctrl_active
        return tick, staged, restart, run, mode, ctrl

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycles += 1
        self.sample_outputs()

        if self.pending and self.tb == self.epoch_done:
            self.pending = False
            self.mode_active = self.mode_shadow
            self.ctrl_active = self.ctrl_shadow

        tick, staged, restart, run, mode, ctrl = self.tag()
        self.drive("i_tag", pack_tag(1, int(run), int(restart), int(staged), mode, tick))
        self.in_force[tick] = (ctrl, mode, self.width)
        if restart:
            self.restarts.append(tick)
        self.lag_tags.append((tick, mode))
        if len(self.lag_tags) > INGEST_LAT:
            read_tick, read_mode = self.lag_tags.pop(0)
            if read_tick % (1 << read_mode) == 0:
                values, flags, missing = self.source.sample(read_tick, self.width)
                self.reads[read_tick] = (values, flags, self.width)
                self.drive("i_data", pack_data(values, flags, missing, self.width))
            else:
                self.drive("i_data", 0)

        self.drive("i_running", int(self.enabled))
        self.drive("i_epoch_pending", int(self.pending))
        self.drive("i_width", self.width)
        self.drive("i_ctrl_active", pack_ctrl(self.ctrl_active))
        self.drive("i_ctrl_shadow", pack_ctrl(self.ctrl_shadow))
        if self.tb in self.bound_changes:
            self.drive("i_bounds", pack_bounds(self.bounds.at(self.tb)))
        if self.arm is not None and self.arm[0] == self.tb:
            _, ap, arm_tick = self.arm
            self.drive("i_capture_req", 1 << 70 | ap << 64 | (arm_tick & TICK_MASK))
            self.sessions[-1].arms.append(self.arm)
            self.arm = None
        else:
            self.drive("i_capture_req", 0)
        self.tb += 1

    def drive(self, name, value):
        """Writes an input only when it changes, which halves the bench's time per cycle."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def sample_outputs(self):
        """Registered outputs of the cycle whose inputs this step drives, TB self.tb."""
        if self.tb is None:
            return
        tb = self.tb
        dut = self.dut
        flag = read(dut.o_flag)
        report = read(dut.o_report)
        self.flags_out[tb] = flag
        assert report & 0xFFFFFFFF == flag, f"TB {tb}: report.flagged {report & 0xFFFFFFFF:#x}, o_flag {flag:#x}"
        if report >> 64 & 1:
            self.reports.append((tb, report >> 32 & 0xFFFFFFFF))
        capture = read(dut.o_capture)
        if capture >> CAP_DONE & 1:
            # sk_outcome_t packs tested, low, high, floor from the top; SK_CAP_STATE has tested at bit 0
            packed = capture >> CAP_OUTCOME & 0xF
            outcome = sum((packed >> (3 - bit) & 1) << bit for bit in range(4))
            self.captures.append((tb, outcome, capture >> CAP_S1 & ((1 << S1_W) - 1),
                                  capture >> CAP_S2 & ((1 << S2_W) - 1), capture >> CAP_TICK & TICK_MASK))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, tb):
        while self.tb < tb:
            await self.step()

    # expected values from the model

    def runs_of(self, session, end):
        """Runs of read ticks of one session, from its start to its stop or the next start."""
        later = [s.t_start for s in self.sessions if s.t_start > session.t_start]
        limit = min(later + [end])
        starts = sorted(t for t in set(self.restarts) if session.t_start <= t < limit)
        runs = []
        for index, first in enumerate(starts):
            last = starts[index + 1] if index + 1 < len(starts) else limit
            ctrl, mode, width = self.in_force[first]
            n = 1 << mode
            ticks = range(first, last - (last - first) % n, n)
            ticks = [t for t in ticks if t in self.reads]
            if not ticks:
                continue
            last_read = ticks[-1] + n
            width_bits = 4 if width == WIDTH_4BIT else 8
            aps = 64 if width == WIDTH_4BIT else 32
            antennas = aps // 2
            values = np.stack([self.reads[t][0] for t in ticks])[:, :aps]
            flags = np.stack([self.reads[t][1] for t in ticks])[:, :antennas]
            assert len(ticks) == (last_read - first) // n, f"reads missing in the run from {first}"
            runs.append(sk.Run(first, n, width_bits, ctrl, values, flags,
                               last_read if index + 1 == len(starts) else last, index + 1 < len(starts)))
        return runs

    def clears(self, start, stop):
        """Read ticks E in [start, stop) at which the SK_CTRL in force changes."""
        ticks = sorted(t for t in self.in_force if start <= t < stop)
        return [t for t in ticks if t - 1 in self.in_force and self.in_force[t][0] != self.in_force[t - 1][0]]

    def expected(self):
        """The model's unit for every session, each starting from the state the one before left."""
        units = []
        end = self.tb - READ_LAG - INGEST_LAT
        for index, session in enumerate(self.sessions):
            flags = report = arm = None
            begin = -(1 << 70)
            if index:
                before, previous = self.sessions[index - 1], units[-1]
                flags = previous.final_flags.copy()
                report = previous.final_report.copy()
                arm = previous.final_arm
                begin = before.stop_tb
                if session.width != before.width:
                    flags[:] = False
                    report.flagged[:] = False
            stop = session.stop_tb if session.stop_tb is not None else 1 << 70
            unit = sk.SkUnit(self.bounds, READ_LAG, session.stop_tb, flags, report, session.arms, arm)
            # a clear belongs to the run in which its tag reaches stage A
            unit.evaluate(self.runs_of(session, end), self.clears(begin - READ_LAG, min(stop - READ_LAG, end)))
            units.append(unit)
        return units

    def check(self, cover=True):
        """Compares o_flag in every cycle, and every report and capture, with the model."""
        units = self.expected()
        assert units, "the datapath was never started"
        horizon = self.tb - 1

        want_reports = []
        want_captures = []
        for unit in units:
            for block in unit.decisions:
                if block.report_tb - 1 <= horizon:
                    want_reports.append((block.report_tb - 1, int(np.packbits(block.out_of_band,
                                                                                bitorder="little").view("<u4")[0])))
            for tb, capture, block in unit.captures:
                if tb - 1 <= horizon:
                    want_captures.append((tb - 1, capture.state & 0xF, capture.s1, capture.s2, capture.block))
        assert self.reports == want_reports, diff("reports (TB, out_of_band)", self.reports, want_reports)
        assert self.captures == want_captures, diff("captures (TB, outcome, S1, S2, block)", self.captures,
                                                    want_captures)

        # session k holds the read ticks whose stage A comes from the stop before it on
        checked = 0
        first_tb = self.sessions[0].start_tb
        stops = [s.stop_tb for s in self.sessions[:-1]]
        for tb, flag in self.flags_out.items():
            if tb < first_tb:
                continue
            stage_a = tb - (FLAG_LAG - READ_LAG)
            index = sum(1 for stop in stops if stop is not None and stop <= stage_a)
            change = self.sessions[index - 1].width_change_tb if index else None
            if change is not None and tb < change + WIDTH_CLEAR_LAG:
                continue
            want = units[index].flags_at(tb - FLAG_LAG)
            want_word = int(np.packbits(want, bitorder="little").view("<u4")[0])
            if flag != want_word:
                before = self.sessions[index - 1] if index else None
                context = f"run {index} from T_START {self.sessions[index].t_start}"
                if before is not None:
                    context += f", stop before it at TB {before.stop_tb}, width change at {before.width_change_tb}"
                raise AssertionError(f"TB {tb} (read tick {tb - FLAG_LAG}, {context}): o_flag {flag:#010x}, "
                                     f"expected {want_word:#010x}")
            checked += 1
        assert checked > 0

        if cover:
            self.cover(units)
        return units

    def cover(self, units):
        for unit in units:
            for block in unit.decisions:
                width = 4 if block.width == 4 else 8
                ngp_cover.sk_unit_width_mode(width, block.n.bit_length() - 1)
                ngp_cover.sk_unit_m(block.m)
                antennas = 32 if width == 4 else 16
                if block.enable and (~block.tested[:antennas]).any():
                    ngp_cover.sk_unit_outcome("untested by flags")
                for name, hits in (("low", block.low), ("high", block.high), ("floor", block.floor)):
                    if (hits & np.repeat(block.tested, 2)).any():
                        ngp_cover.sk_unit_outcome(name)
            if unit.cut:
                ngp_cover.sk_unit_outcome("untested by a cut")


def diff(what, got, want):
    lines = [f"{what} differ: got {len(got)}, expected {len(want)}"]
    for index in range(max(len(got), len(want))):
        one = got[index] if index < len(got) else None
        other = want[index] if index < len(want) else None
        if one != other:
            lines.append(f"  [{index}] got {fmt(one)}, expected {fmt(other)}")
            if len(lines) > 6:
                break
    return "\n".join(lines)


def fmt(entry):
    if entry is None:
        return "nothing"
    return "(" + ", ".join(f"{v:#x}" if isinstance(v, int) and v > 9 else str(v) for v in entry) + ")"


async def new_bench(dut, seed, width=WIDTH_8BIT, clock=True):
    """A bench after a core reset. Pass clock=False after the first in one test."""
    ngp_cover.activate()
    bench = Bench(dut, seed)
    bench.width = width
    await bench.start((5 << 36) + 1000 + seed, clock)
    return bench


def gaussian_bounds(m, sigmas=4.0):
    spread = sigmas * 2 / math.sqrt(1 << m)
    return sk.r_bound(1 - spread, m), sk.r_bound(1 + spread, m)


def stuck(antenna, value=(3, -2)):
    def apply(tick, values, flags, missing):
        values[2 * antenna:2 * antenna + 2] = value
    return apply


def flagged(antenna):
    def apply(tick, values, flags, missing):
        flags[antenna] = True
    return apply


def missed(antenna):
    def apply(tick, values, flags, missing):
        missing[antenna] = True
    return apply


def louder(antenna, gain, width):
    limit = 8 if width == WIDTH_4BIT else 128

    def apply(tick, values, flags, missing):
        span = slice(2 * antenna, 2 * antenna + 2)
        values[span] = np.clip(values[span] * gain, -limit, limit - 1)
    return apply


def shaped(antenna, first, n, scale):
    """64 samples (s, 0), 96 samples (s, s) and 96 zeros in every 256 from first. At m = 8 that
    makes S1 = 256 s^2 and S2 = 448 s^4, so R = 1.75 exactly."""
    def apply(tick, values, flags, missing):
        index = ((tick - first) // n) % 256
        value = (scale, 0) if index < 64 else (scale, scale) if index < 160 else (0, 0)
        values[2 * antenna:2 * antenna + 2] = value
    return apply


def block_edges(t_start, n, m, k):
    first = t_start + sk.START_SAMPLES * n + k * (n << m)
    return first, first + (n << m)


def ratio_edges(values, ap, m):
    """floor and ceil of S2 2^(m+16) / S1^2 for one AP of a block."""
    s1, s2 = (int(v[ap]) for v in sk.block_sums(values))
    scaled = s2 << (m + 16)
    return scaled // (s1 * s1), -(-scaled // (s1 * s1))


async def settle(bench, end):
    await bench.run_until(end + sk.DECISION_LAT + sk.REPORT_LAG + 20)


# tests

@cocotb.test()
async def test_random_noise(dut):
    """Gaussian noise in every mode and both widths, with stuck, loud, flagged and missing antennas."""
    for index, (width, mode, m) in enumerate([(WIDTH_8BIT, 0, 8), (WIDTH_4BIT, 0, 9), (WIDTH_8BIT, 1, 9),
                                              (WIDTH_4BIT, 1, 8), (WIDTH_8BIT, 2, 8), (WIDTH_4BIT, 2, 8),
                                              (WIDTH_8BIT, 3, 8), (WIDTH_4BIT, 3, 8)]):
        bench = await new_bench(dut, 10 + index, width, clock=not index)
        rng = bench.rng
        n = 1 << mode
        bench.mode_active = bench.mode_shadow = mode
        bench.set_ctrl(1, m)
        r_low, r_high = gaussian_bounds(m, 3.0)
        bench.write_bounds(r_low, r_high, 2)
        t_start = bench.enable()
        antennas = 32 if width == WIDTH_4BIT else 16
        blocks = 4 if mode < 2 else 3
        for k in range(blocks):
            first, end = block_edges(t_start, n, m, k)
            length = end - first
            picks = [int(a) for a in rng.choice(antennas, 4, replace=False)]
            bench.source.add(first + length // 3, end + length // 3, stuck(picks[0]))
            bench.source.add(first + int(rng.integers(0, length)), end, flagged(picks[1]))
            spot = first + n * int(rng.integers(0, 1 << m))
            bench.source.add(spot, spot + n, missed(picks[2]))
            burst = first + n * int(rng.integers(0, (1 << m) - 40))
            bench.source.add(burst, burst + 40 * n, louder(picks[3], 6, width))

        # a bound written one cycle late for block 1 and one written just in time
        _, end = block_edges(t_start, n, m, 1)
        bench.write_bounds(r_high=r_high - 300, tb=end + sk.COPY_LAG)
        bench.write_bounds(r_low=r_low + 200, tb=end + sk.COPY_LAG - 1)
        _, end = block_edges(t_start, n, m, blocks - 1)
        await settle(bench, end)
        units = bench.check()
        assert len(units[0].decisions) == blocks
        assert any(b.out_of_band.any() for b in units[0].decisions)
        assert not all(b.tested[:antennas].all() for b in units[0].decisions)


@cocotb.test()
async def test_bound_edges(dut):
    """Sums exactly on, one LSB inside and one LSB outside both bounds, and the floor's edge."""
    for width in (WIDTH_8BIT, WIDTH_4BIT):
        bench = await new_bench(dut, 20 + width, width, clock=not width)
        m, n = 8, 1
        bench.set_ctrl(1, m)
        t_start = bench.enable()
        first0, _ = block_edges(t_start, n, m, 0)
        scale = 3 if width == WIDTH_4BIT else 40
        constant = (2, 1)
        # antenna 0 has R = 1.75 exactly, antenna 1 is noise, antenna 2 stuck with P = 5
        bench.source.add(t_start, t_start + 8192, shaped(0, first0, n, scale))
        bench.source.add(t_start, t_start + 8192, stuck(2, constant))
        plans = []
        for k in range(6):
            first, end = block_edges(t_start, n, m, k)
            values = bench.source.block(first, n, m, width)
            exact = ratio_edges(values, 0, m)
            noise = ratio_edges(values, 2, m)
            assert exact[0] == exact[1] == 114688 and noise[0] < noise[1]
            floor = 5 + k % 2
            bounds = [(exact[0], exact[0]),          # on both bounds
                      (noise[0], noise[1]),          # one LSB inside both
                      (noise[0] + 1, noise[1] - 1),  # one LSB outside both
                      (exact[0] + 1, exact[0] - 1),  # one LSB outside, exact sums
                      (exact[0] - 1, exact[0] + 1),  # one LSB inside, exact sums
                      (65536, 65536)][k]             # the stuck antenna on R = 1
            bench.write_bounds(*bounds, floor, tb=end + sk.COPY_LAG - 1)
            plans.append(bounds)
        _, end = block_edges(t_start, n, m, 5)
        await settle(bench, end)
        units = bench.check()
        decisions = units[0].decisions
        assert len(decisions) == 6
        outcome = [(bool(b.low[0]), bool(b.high[0]), bool(b.low[2]), bool(b.high[2])) for b in decisions]
        assert outcome[0][:2] == (False, False) and outcome[1][2:] == (False, False)
        assert outcome[2][2:] == (True, True) and outcome[3][:2] == (True, True)
        assert outcome[4][:2] == (False, False)
        assert not decisions[5].low[4] and not decisions[5].high[4]
        assert [bool(b.floor[4]) for b in decisions] == [False, True] * 3


@cocotb.test()
async def test_every_m_at_full_scale(dut):
    """One block at every m with one antenna at (-128, -128), or (-8, -8) with 4-bit input, captured."""
    for m in range(8, 17):
        width = WIDTH_4BIT if m % 3 == 0 else WIDTH_8BIT
        bench = await new_bench(dut, 30 + m, width, clock=m == 8)
        bench.set_ctrl(1, m)
        bench.write_bounds(65537, sk.R_HIGH_RESET, 1)
        t_start = bench.enable()
        full = (-8, -8) if width == WIDTH_4BIT else (-128, -128)
        antenna = 29 if width == WIDTH_4BIT else 13
        bench.source.add(t_start, t_start + (3 << m), stuck(antenna, full))
        bench.arm_capture(2 * antenna + 1, 0, tb=bench.tb + 5)
        _, end = block_edges(t_start, 1, m, 0)
        await settle(bench, end)
        units = bench.check()
        block = units[0].decisions[0]
        power = 128 if width == WIDTH_4BIT else 1 << 15
        ap = 2 * antenna + 1
        assert int(block.s1[ap]) == power << m and int(block.s2[ap]) == power * power << m
        assert block.low[ap] and len(bench.captures) == 1


@cocotb.test()
async def test_floor_edge(dut):
    """S1 = SK_FLOOR 2^m passes the floor and one less is below it; zeros pass both bounds."""
    bench = await new_bench(dut, 40)
    m, n = 8, 1
    bench.set_ctrl(1, m)
    t_start = bench.enable()
    first, end = block_edges(t_start, n, m, 0)
    bench.source.add(t_start, t_start + 4096, stuck(0, (3, 4)))
    bench.source.add(t_start, t_start + 4096, stuck(1, (3, 4)))
    bench.source.add(first + 7, first + 8, stuck(1, (3, 3)))
    bench.source.add(t_start, t_start + 4096, stuck(2, (0, 0)))
    bench.write_bounds(65537, 65535, 25)
    bench.arm_capture(2, 0, tb=bench.tb + 3)
    await settle(bench, end)
    units = bench.check()
    block = units[0].decisions[0]
    assert int(block.s1[0]) == 25 << m and int(block.s1[2]) == (25 << m) - 7
    assert [bool(block.floor[2 * a]) for a in range(3)] == [False, True, True]
    assert not block.low[4] and not block.high[4]


@cocotb.test()
async def test_untested_blocks(dut):
    """Flagged and missing samples leave a block untested, and an epoch and a stop cut blocks short."""
    bench = await new_bench(dut, 50)
    m, n = 9, 1
    bench.set_ctrl(1, m)
    r_low, r_high = gaussian_bounds(m)
    bench.write_bounds(r_low, r_high, 1)
    t_start = bench.enable()
    bench.source.add(t_start, t_start + (1 << 20), stuck(4))
    bench.source.add(t_start, t_start + (1 << 20), stuck(5))
    first, end = block_edges(t_start, n, m, 2)
    bench.source.add(first + 100, first + 101, flagged(4))
    bench.source.add(end - 1, end, missed(5))
    # blocks of 512 from t_start + 256 never end on an epoch
    epoch = t_start + 2048
    bench.arm_epoch(epoch)
    await bench.run_until(epoch + 256 + 512 + 300)
    bench.stop()
    await bench.run(600)
    units = bench.check()
    decisions = units[0].decisions
    assert len(units[0].cut) == 2
    assert not decisions[2].tested[4] and not decisions[2].tested[5] and decisions[2].tested[6]
    assert decisions[1].out_of_band[4] and units[0].flags_at(decisions[2].landing)[4]


@cocotb.test()
async def test_epochs(dut):
    """An epoch on a block end that keeps SK_CTRL lets its decision land, one that changes m clears
    the flags and drops it, and one that changes the mode cuts a block and moves to the new N."""
    bench = await new_bench(dut, 60)
    m, n = 8, 1
    bench.set_ctrl(1, m)
    r_low, r_high = gaussian_bounds(m)
    bench.write_bounds(r_low, r_high, 1)
    t_start = bench.enable()
    bench.source.add(t_start, t_start + (1 << 20), stuck(7))
    epochs = [t_start + 1536]
    bench.arm_epoch(epochs[0], done_after=200)
    await bench.run_until(epochs[0] + READ_LAG + 202)
    # the next shadow is written as soon as the epoch is over
    bench.ctrl_shadow = sk.Ctrl(False, 12)
    await bench.run(40)
    epochs.append(512 * -(-(bench.tb + 2048) // 512))
    bench.arm_epoch(epochs[1], ctrl=(1, 9), done_after=150)
    await bench.run_until(epochs[1] + 400)
    epochs.append(512 * -(-(bench.tb + 2048) // 512))
    bench.arm_epoch(epochs[2], mode=1, done_after=100)
    await bench.run_until(epochs[2] + 2 * 256 + 2 * 1024 + 200)
    units = bench.check()
    blocks = units[0].blocks
    assert [b.dropped for b in blocks if b.end in epochs] == [None, "epoch"]
    assert units[0].clears == [epochs[1]] and len(units[0].cut) == 1
    assert any(b.m == 9 and b.n == 2 for b in units[0].decisions)


@cocotb.test()
async def test_stop_start_and_width(dut):
    """A stop drops the decisions not landed, a start keeps the flags, a new width clears them."""
    bench = await new_bench(dut, 70)
    m, n = 8, 1
    bench.set_ctrl(1, m)
    r_low, r_high = gaussian_bounds(m)
    bench.write_bounds(r_low, r_high, 1)
    t_start = bench.enable()
    bench.source.add(t_start, t_start + (1 << 22), stuck(9))
    _, end = block_edges(t_start, n, m, 1)
    await bench.run_until(end + 60)
    bench.stop()
    await bench.run(700)
    t_again = bench.enable()
    await bench.run_until(t_again + 256 + 2 * 256 + 200)
    bench.stop()
    await bench.run(50)
    bench.set_width(WIDTH_4BIT)
    await bench.run(50)
    t_third = bench.enable()
    await bench.run_until(t_third + 256 + 256 + 200)
    units = bench.check()
    assert [b.dropped for b in units[0].blocks] == [None, "stop"]
    assert units[1].flags_at(t_again)[9] and not units[2].flags_at(t_third)[9]
    assert units[2].final_flags[9]


@cocotb.test()
async def test_capture_timing(dut):
    """An arm takes the first block whose bounds are copied at or after it, a later arm cancels
    it, the tick picks the block, an 8-bit AP of 32 or more captures zero, and SK off still captures."""
    bench = await new_bench(dut, 80)
    m, n = 8, 1
    bench.set_ctrl(0, m)
    t_start = bench.enable()
    blocks = [block_edges(t_start, n, m, k) for k in range(9)]
    bench.source.add(t_start, t_start + (1 << 20), stuck(1, (5, 5)))
    bench.arm_capture(3, 0, tb=blocks[0][1] + sk.COPY_LAG)
    await bench.run_until(blocks[0][1] + REPORT_DRIVE + 2)
    bench.arm_capture(5, 0, tb=blocks[1][1] + sk.COPY_LAG + 1)
    await bench.run_until(blocks[2][1] + REPORT_DRIVE + 3)
    bench.arm_capture(40, blocks[5][0] - 3)
    await bench.run_until(blocks[3][1] + 50)
    bench.arm_capture(2, 0)
    await bench.run_until(blocks[4][1] + REPORT_DRIVE + 3)
    bench.arm_capture(40, blocks[6][0] - 3)
    await bench.run_until(blocks[6][1] + REPORT_DRIVE + 3)
    # an arm with block 7's done strobe lets that capture complete and takes block 8
    bench.arm_capture(3, 0)
    await bench.run_until(blocks[7][1] + REPORT_DRIVE)
    bench.arm_capture(2, 0)
    await settle(bench, blocks[8][1])
    bench.check()
    got = [(tb - REPORT_DRIVE, outcome, s1, block) for tb, outcome, s1, _, block in bench.captures]
    assert got == [(blocks[0][1], 0, 50 << m, blocks[0][0]), (blocks[2][1], 0, int(
        (bench.source.block(blocks[2][0], n, m, WIDTH_8BIT)[:, 5] ** 2).sum()), blocks[2][0]),
        (blocks[4][1], 0, 50 << m, blocks[4][0]), (blocks[6][1], 0, 0, blocks[6][0]),
        (blocks[7][1], 0, 50 << m, blocks[7][0]), (blocks[8][1], 0, 50 << m, blocks[8][0])]


@cocotb.test()
async def test_reset_clears(dut):
    """A core reset clears every flag and pending decision."""
    bench = await new_bench(dut, 90)
    m, n = 8, 1
    bench.set_ctrl(1, m)
    bench.write_bounds(65537, sk.R_HIGH_RESET, 1)
    t_start = bench.enable()
    bench.source.add(t_start, t_start + (1 << 20), stuck(0))
    _, end = block_edges(t_start, n, m, 1)
    await bench.run_until(end + 20)
    units = bench.check()
    assert units[0].decisions and read(dut.o_flag) & 1
    for name in ("i_tag", "i_data", "i_capture_req", "i_running", "i_epoch_pending"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert read(dut.o_flag) == 0 and read(dut.o_report) == 0
    dut.i_rst_n.value = 1
    for _ in range(sk.DECISION_LAT + 40):
        await FallingEdge(dut.i_clk)
        assert read(dut.o_flag) == 0 and not read(dut.o_report) >> 64 & 1
        assert not read(dut.o_capture) >> CAP_DONE & 1


async def short_reset(bench, edges, seed):
    """A core reset low for edges rising edges, from the cycle the bench drove last.

    The bench's stimulus goes on while the reset is low. The bench returned
    takes over after it with a model of its own, the control unit's reset
    values on the inputs and the timebase running on."""
    dut = bench.dut
    dut.i_rst_n.value = 0
    for edge in range(edges):
        if edge < edges - 1:
            await bench.step()
        else:
            await FallingEdge(dut.i_clk)
        assert read(dut.o_flag) == 0 and read(dut.o_report) == 0, f"flags or report after reset edge {edge}"
        assert not read(dut.o_capture) >> CAP_DONE & 1
    after = Bench(dut, seed)
    after.width = bench.width
    after.drive_reset_inputs()
    dut.i_rst_n.value = 1
    after.tb = bench.tb + 1
    return after


async def flagging_run(bench, mode, m, blocks):
    """A run with two stuck antennas, out of band from the first decision on, up to the end of
    block blocks - 1. Returns the block edges."""
    n = 1 << mode
    bench.mode_active = bench.mode_shadow = mode
    bench.set_ctrl(1, m)
    r_low, r_high = gaussian_bounds(m)
    bench.write_bounds(r_low, r_high, 1)
    t_start = bench.enable()
    antennas = 32 if bench.width == WIDTH_4BIT else 16
    for antenna in bench.rng.choice(antennas, 2, replace=False):
        bench.source.add(t_start, t_start + (1 << 24), stuck(int(antenna)))
    edges = [block_edges(t_start, n, m, k) for k in range(blocks)]
    bench.arm_capture(int(bench.rng.integers(0, 2 * antennas)), 0)
    await bench.run_until(edges[-1][1])
    return edges


@cocotb.test()
async def test_short_resets(dut):
    """Core resets of one to ten edges in every phase of a block's decision, in traffic and after
    a stop, with an epoch pending or not.

    The flags, reports and captures up to the reset are compared with the
    model, and the run after it from the reset state with a model of its own,
    so that no decision, flag or capture from before the reset may show."""
    # TB after the block's end: its tag, the copy, the pass over both chains, the last compares,
    # the landing and the report
    phases = [0, READ_LAG, sk.COPY_LAG - 1, sk.COPY_LAG, sk.COPY_LAG + 1, sk.COPY_LAG + 40,
              sk.COPY_LAG + 70, sk.COPY_LAG + 80, READ_LAG + sk.DECISION_LAT, sk.DECISION_LAT + sk.REPORT_LAG]
    # mode, width, reset edges, reset after a stop, epoch pending
    cases = [(0, WIDTH_8BIT, 1, False, False), (0, WIDTH_4BIT, 1, False, True),
             (1, WIDTH_8BIT, 1, False, False), (0, WIDTH_8BIT, 1, True, False),
             (1, WIDTH_4BIT, 1, True, True), (2, WIDTH_8BIT, 1, False, False),
             (0, WIDTH_8BIT, 2, False, False), (0, WIDTH_4BIT, 3, True, False),
             (1, WIDTH_8BIT, 5, False, True), (0, WIDTH_8BIT, 10, False, False)]
    for index, (mode, width, edges, after_stop, epoch) in enumerate(cases):
        seed = 110 + index
        bench = await new_bench(dut, seed, width, clock=not index)
        rng = bench.rng
        m = 8
        block_ends = [end for _, end in await flagging_run(bench, mode, m, 2)]
        if epoch:
            bench.arm_epoch(512 * -(-(bench.tb + 2048) // 512), ctrl=(1, 9))
        phase = phases[index] + int(rng.integers(0, 3))
        await bench.run_until(block_ends[-1] + phase)
        if after_stop:
            bench.stop()
            await bench.run(int(rng.integers(0, sk.DECISION_LAT + 20)))
        units = bench.check(cover=False)
        assert units[-1].decisions and read(dut.o_flag), "the reset should come with flags set"
        cocotb.log.info("mode %d width %d: %d-edge reset at TB %d, %d after a block end%s", mode, width, edges,
                        bench.tb, bench.tb - block_ends[-1], " after a stop" if after_stop else "")

        bench = await short_reset(bench, edges, seed + 50)
        await bench.run(int(rng.integers(1, 20)))
        assert not any(bench.flags_out.values()) and not bench.reports and not bench.captures, (
            f"flags {[hex(flag) for flag in bench.flags_out.values()]} after the reset")
        block_ends = [end for _, end in await flagging_run(bench, int(rng.integers(0, 2)), m, 3)]
        await settle(bench, block_ends[-1])
        units = bench.check()
        assert len(units[0].decisions) == 3 and units[0].final_flags.any()


@cocotb.test()
async def test_random_long(dut):
    """Random epochs, stops, starts, width changes, bound writes near the copy and capture arms,
    with stuck, loud, flagged and missing antennas, over about 200,000 cycles."""
    bench = await new_bench(dut, 100)
    rng = bench.rng
    m = 9
    bench.set_ctrl(1, m)
    r_low, r_high = gaussian_bounds(m, 3.0)
    bench.write_bounds(r_low, r_high, 2)
    bench.enable()
    antennas = 16
    finish = bench.tb + 200000
    while bench.tb < finish:
        # input patterns for the next stretch
        first = bench.tb
        for _ in range(6):
            antenna = int(rng.integers(0, 32))
            start = first + int(rng.integers(0, 6000))
            length = int(rng.integers(1, 3000))
            kind = rng.choice(["stuck", "loud", "flagged", "missed"])
            pattern = {"stuck": stuck(antenna, (int(rng.integers(-3, 4)), 1)),
                       "loud": louder(antenna, 4, bench.width), "flagged": flagged(antenna),
                       "missed": missed(antenna)}[kind]
            if kind in ("flagged", "missed"):
                length = int(rng.integers(1, 4))
            bench.source.add(start, start + length, pattern)

        action = rng.choice(["epoch", "stop", "bounds", "arm", "wait"], p=[0.3, 0.15, 0.25, 0.2, 0.1])
        if action == "epoch" and not bench.pending:
            epoch = 512 * -(-(bench.tb + 2048) // 512) + 512 * int(rng.integers(0, 3))
            change = rng.choice(["m", "enable", "mode", "none"])
            ctrl = (bench.ctrl_active.enable, bench.ctrl_active.m)
            mode = None
            if change == "m":
                m = int(rng.integers(8, 12))
                ctrl = (ctrl[0], m)
                r_low, r_high = gaussian_bounds(m, 3.0)
                bench.write_bounds(r_low, r_high, tb=epoch)
            elif change == "enable":
                ctrl = (not ctrl[0], ctrl[1])
            elif change == "mode":
                mode = int(rng.integers(0, 4))
            bench.arm_epoch(epoch, mode=mode, ctrl=ctrl, done_after=int(rng.integers(50, 400)))
            await bench.run_until(epoch + READ_LAG + 500)
            if rng.random() < 0.5:
                bench.ctrl_shadow = sk.Ctrl(bool(rng.integers(0, 2)), int(rng.integers(8, 17)))
        elif action == "stop" and bench.enabled:
            await bench.run(int(rng.integers(0, 1500)))
            bench.stop()
            await bench.run(int(rng.integers(20, 1500)))
            if rng.random() < 0.3 and not bench.pending:
                bench.set_width(WIDTH_4BIT if bench.width == WIDTH_8BIT else WIDTH_8BIT)
                antennas = 32 if bench.width == WIDTH_4BIT else 16
                await bench.run(int(rng.integers(5, 100)))
            bench.enable()
        elif action == "bounds":
            n = 1 << bench.mode_active
            block = n << bench.ctrl_active.m
            end = bench.t_start + 256 * n + block * (-(-(bench.tb - bench.t_start - 256 * n) // block) + 1)
            edge = end + sk.COPY_LAG + int(rng.integers(-2, 1))
            bench.write_bounds(r_low + int(rng.integers(-500, 500)), r_high + int(rng.integers(-500, 500)),
                               int(rng.integers(0, 40)), tb=max(edge, bench.tb))
        elif action == "arm":
            ap = int(rng.integers(0, 2 * antennas + 4)) % 64
            bench.arm_capture(ap, bench.tb - int(rng.integers(-3000, 3000)))
        await bench.run(int(rng.integers(100, 4000)))
    await bench.run(sk.DECISION_LAT + sk.REPORT_LAG + 20)
    units = bench.check()
    assert sum(len(unit.decisions) for unit in units) > 100
