"""Spectral-kurtosis stimulus, bounds, expected rates, block times and register access of the benches."""

import math
from dataclasses import dataclass, field

import numpy as np

from ngp_env import MASK32, REGS

START_SAMPLES = REGS.SK_START_SAMPLES
COPY_LAG = REGS.SK_COPY_LAG
DECISION_LAT = REGS.SK_DECISION_LAT
REPORT_LAG = REGS.SK_REPORT_LAG
FRACTION = REGS.SK_BOUND_FRAC
BOUND_MAX = (1 << 18) - 1
M_MIN, M_MAX = REGS.SK_M_MIN, REGS.SK_M_MAX
LIMITS = {8: (-128, 127), 4: (-8, 7)}


@dataclass
class SkPlan:
    """SK settings of one run: SK_CTRL and the bounds before the start, then what was written while running.

    writes holds (TB of the handshake, address, value) of bounds and floor writes, and captures
    (TB of the SK_CAP_ARM handshake, AP, tick).
    """

    ctrl: int
    r_low: int
    r_high: int
    floor: int
    writes: list = field(default_factory=list)
    captures: list = field(default_factory=list)


# bounds

def sk_ctrl(enable, m):
    return (REGS.SK_CTRL_ENABLE if enable else 0) | m << REGS.SK_CTRL_M_SHIFT


def r_of_sk(sk, m):
    size = 1 << m
    return 1 + sk * (size - 1) / (size + 1)


def r_register(r):
    """R times 2^16, rounded to nearest, as software writes it."""
    return min(max(int(math.floor(r * (1 << FRACTION) + 0.5)), 0), BOUND_MAX)


def sk_deviation(m):
    """Standard deviation of the estimator on Gaussian noise, the square root of 4 M^2 / ((M - 1)(M + 2)(M + 3))."""
    size = 1 << m
    return math.sqrt(4.0 * size * size / ((size - 1) * (size + 2) * (size + 3)))


def gaussian_bounds(m, deviations):
    """SK_R_LOW and SK_R_HIGH for SK bounds of 1 plus or minus deviations standard deviations."""
    spread = deviations * sk_deviation(m)
    return r_register(r_of_sk(1 - spread, m)), r_register(r_of_sk(1 + spread, m))


def quantized_r(width, sigma):
    """Expected R at large M of Gaussian noise of sigma steps in I and Q, rounded and clipped.

    With x one rounded component, P = I^2 + Q^2 has E[P] = 2 E[x^2] and
    E[P^2] = 2 E[x^4] + 2 E[x^2]^2, and R tends to E[P^2] / E[P]^2.
    """
    low, high = LIMITS[width]
    values = np.arange(low, high + 1, dtype=float)
    edges = np.concatenate([[-np.inf], values[:-1] + 0.5, [np.inf]]) / (sigma * math.sqrt(2))
    cdf = 0.5 * (1 + np.array([math.erf(e) if np.isfinite(e) else math.copysign(1, e) for e in edges]))
    weights = np.diff(cdf)
    second = float(np.sum(weights * values ** 2))
    fourth = float(np.sum(weights * values ** 4))
    return (2 * fourth + 2 * second ** 2) / (2 * second) ** 2


def centred_bounds(m, r_limit, deviations):
    """Bounds around the R of quantized input, with the Gaussian width in standard deviations.

    For Gaussian input (R of 2) these are the bounds of gaussian_bounds.
    """
    size = 1 << m
    scale = (size - 1) / (size + 1) * (r_limit - 1)
    spread = deviations * sk_deviation(m)
    return r_register(1 + (1 - spread) * scale), r_register(1 + (1 + spread) * scale)


# expected rates by float64 Monte Carlo

def quantize(values, width):
    low, high = LIMITS[width]
    return np.clip(np.round(values), low, high)


def out_of_band_rate(width, sigma, m, r_low, r_high, floor, blocks, seed, chunk=1 << 22):
    """Probability that one AP of Gaussian noise is out of band in a block, and its standard error.

    Each block draws its own rounded and clipped samples and is tested in float64 from R = M S2 / S1^2,
    without the design's integer compares.
    """
    rng = np.random.default_rng(seed)
    size = 1 << m
    per_chunk = max(1, chunk // size)
    hits = done = 0
    low, high = r_low / (1 << FRACTION), r_high / (1 << FRACTION)
    while done < blocks:
        count = min(per_chunk, blocks - done)
        parts = quantize(rng.normal(0, sigma, (count, size, 2)), width)
        power = (parts ** 2).sum(axis=2)
        s1 = power.sum(axis=1)
        s2 = (power ** 2).sum(axis=1)
        with np.errstate(divide="ignore", invalid="ignore"):
            r = np.where(s1 > 0, size * s2 / s1 ** 2, 0.0)
        out = (s1 > 0) & ((r > high) | (r < low))
        out |= s1 < floor * size
        hits += int(out.sum())
        done += count
    rate = hits / blocks
    return rate, math.sqrt(max(rate * (1 - rate), 1.0 / blocks) / blocks)


def antenna_rate(ap_rate, ap_error):
    """An antenna is out of band when either of its two independent APs is."""
    rate = 1 - (1 - ap_rate) ** 2
    return rate, 2 * (1 - ap_rate) * ap_error


def rate_band(trials, rate, error, sigmas=5.0):
    """Band of counts of out-of-band antenna blocks, five standard deviations of the binomial spread and
    the Monte Carlo error either way. A correct design falls outside it with a probability of about 1e-6."""
    spread = sigmas * math.sqrt(trials * rate * (1 - rate) + (trials * error) ** 2)
    centre = trials * rate
    return max(0, math.floor(centre - spread)), math.ceil(centre + spread)


# stimulus by read tick

class Behaviour:
    """Samples of both polarizations of one antenna, [tick, pol, I/Q], for the read ticks given."""

    def __init__(self, start=None, end=None):
        self.start = start
        self.end = end

    def active(self, ticks):
        inside = np.ones(ticks.shape, dtype=bool)
        if self.start is not None:
            inside &= ticks >= self.start
        if self.end is not None:
            inside &= ticks < self.end
        return inside

    def samples(self, ticks, rng, width):
        raise NotImplementedError


class Noise(Behaviour):
    def __init__(self, sigma, start=None, end=None):
        super().__init__(start, end)
        self.sigma = sigma

    def samples(self, ticks, rng, width):
        return quantize(rng.normal(0, self.sigma, (ticks.size, 2, 2)), width)


class Tone(Behaviour):
    """A complex tone on both polarizations: nearly constant power, so R close to 1."""

    def __init__(self, amplitude, cycles, start=None, end=None):
        super().__init__(start, end)
        self.amplitude = amplitude
        self.cycles = cycles

    def samples(self, ticks, rng, width):
        phase = 2 * np.pi * self.cycles * np.arange(ticks.size)
        wave = self.amplitude * np.stack([np.cos(phase), np.sin(phase)], axis=-1)
        return quantize(np.repeat(wave[:, None, :], 2, axis=1), width)


class Pulses(Behaviour):
    """Quiet noise with bursts of loud noise, on for on ticks in every period: R well above 2."""

    def __init__(self, quiet, loud, period, on, start=None, end=None):
        super().__init__(start, end)
        self.quiet = quiet
        self.loud = loud
        self.period = period
        self.on = on

    def samples(self, ticks, rng, width):
        sigma = np.where((ticks % self.period) < self.on, self.loud, self.quiet)
        return quantize(rng.normal(0, 1, (ticks.size, 2, 2)) * sigma[:, None, None], width)


class Stuck(Behaviour):
    """A constant value on both polarizations; (0, 0) falls below the floor."""

    def __init__(self, value, start=None, end=None):
        super().__init__(start, end)
        self.value = value

    def samples(self, ticks, rng, width):
        return np.broadcast_to(np.asarray(self.value, dtype=float), (ticks.size, 2, 2)).copy()


class Gated(Behaviour):
    """A constant value on the first on ticks of every period and zeros between: R of exactly period / on."""

    def __init__(self, value, period, on, start=None, end=None):
        super().__init__(start, end)
        self.value = value
        self.period = period
        self.on = on

    def samples(self, ticks, rng, width):
        gate = ((ticks % self.period) < self.on).astype(float)
        return gate[:, None, None] * np.asarray(self.value, dtype=float)[None, None, :]


def antenna_samples(rng, stamps, n, width, coarse, layers):
    """Input samples [stamp, AP, I/Q] from layers of {antenna: Behaviour}, later layers on top.

    Each antenna's behaviour is given by read tick, and stamp s of antenna a is read at
    tick s + N d_a, so a change from a read tick reaches that antenna's blocks at that tick.
    """
    antennas = 32 if width == 4 else 16
    samples = np.zeros((stamps.size, 2 * antennas, 2), dtype=np.int64)
    for antenna in range(antennas):
        ticks = stamps + n * int(coarse[antenna])
        values = np.zeros((stamps.size, 2, 2))
        for layer in layers:
            behaviour = layer.get(antenna)
            if behaviour is None:
                continue
            inside = behaviour.active(ticks)
            if inside.any():
                values[inside] = behaviour.samples(ticks[inside], rng, width)
        samples[:, 2 * antenna:2 * antenna + 2] = values.astype(np.int64)
    return samples


# block times

class Blocks:
    """Blocks of a run of blocks from first (T_START or an epoch plus 256 N), in read ticks.

    Block k covers first + k M N to first + (k + 1) M N - 1, and its end tick B is the first tick after it.
    """

    def __init__(self, origin, m, n):
        self.first = origin + START_SAMPLES * n
        self.m = m
        self.n = n
        self.span = (1 << m) * n

    def start(self, k):
        return self.first + k * self.span

    def end(self, k):
        return self.start(k + 1)

    def copy(self, k):
        return self.end(k) + COPY_LAG

    def decision(self, k):
        return self.end(k) + DECISION_LAT

    def report(self, k):
        return self.decision(k) + REPORT_LAG

    def index(self, tick):
        return (tick - self.first) // self.span

    def ends_before(self, tick):
        """Number of blocks whose end tick is at or before tick."""
        return max(0, (tick - self.first) // self.span)


# handshakes

class Handshakes:
    """TB of every register read and write handshake of one chip, seen once per core cycle.

    The chip samples a handshake at the rising edge after the falling edge at which both
    valid and ready are seen, which is the cycle whose TB the bench gives at that edge.
    """

    def __init__(self, bench):
        self.bench = bench
        self.reads = []
        self.writes = []
        self.address = []
        self.data = []
        self._aw = self._w = None
        bench.watch.append(self)

    def __call__(self, cycle):
        dut = self.bench.dut
        tb = self.bench.tb_of(cycle)
        if _both(dut.s_axil_arvalid, dut.s_axil_arready):
            self.reads.append((tb, int(dut.s_axil_araddr.value)))
        if _both(dut.s_axil_awvalid, dut.s_axil_awready):
            self.address.append(tb)
        if _both(dut.s_axil_wvalid, dut.s_axil_wready):
            self.data.append(tb)

    def remove(self):
        self.bench.watch.remove(self)

    def read_since(self, count, address):
        """TB of the one read handshake of address after the first count, which other reads may share."""
        found = [tb for tb, seen in self.reads[count:] if seen == address]
        assert len(found) == 1, f"stimulus: {len(found)} ar handshakes of {REGS.name_of(address)} for one read"
        return found[0]

    def last_write(self):
        """TB of the later of the aw and w handshakes of the last write."""
        return max(self.address[-1], self.data[-1])


def _both(valid, ready):
    return str(valid.value) == "1" and str(ready.value) == "1"


async def calibrate(bench, handshakes):
    """Cycles from the call of a read and of a write to their handshakes, on an idle bus.

    Each call is made as read_at and write_at make theirs, at the falling edge that
    until_tb returns on.
    """
    await bench.until_tb(bench.tb + 4)
    start = bench.tb
    count = len(handshakes.reads)
    await bench.read(REGS.SK_CTRL)
    read_lead = handshakes.read_since(count, REGS.SK_CTRL) - start
    value = await bench.read(REGS.SK_FLOOR)
    await bench.until_tb(bench.tb + 4)
    start = bench.tb
    await bench.write(REGS.SK_FLOOR, value)
    write_lead = handshakes.last_write() - start
    return read_lead, write_lead


# registers

async def read_report(bench, antennas=32):
    """SK_FLAGGED, SK_CNT of every antenna and IRQ_STATUS."""
    flagged = await bench.read(REGS.SK_FLAGGED)
    counts = [await bench.read(REGS.SK_CNT(a)) for a in range(antennas)]
    irq = await bench.read(REGS.IRQ_STATUS)
    return flagged, counts, irq


async def arm_capture(bench, ap, tick):
    await bench.write(REGS.SK_CAP_SEL, ap)
    await bench.write64(REGS.SK_CAP_TICK_LO, REGS.SK_CAP_TICK_HI, tick)
    return await bench.write(REGS.SK_CAP_ARM, REGS.ARM)


def mask_of(antennas):
    return sum(1 << a for a in antennas) & MASK32


# reads checked against the model at their handshakes

class ReadLog:
    """SK register reads of one chip with the TB of each ar handshake, for a check against the model."""

    def __init__(self, bench, handshakes):
        self.bench = bench
        self.handshakes = handshakes
        self.entries = []

    async def read(self, address):
        count = len(self.handshakes.reads)
        value = await self.bench.read(address)
        tb = self.handshakes.read_since(count, address)
        self.entries.append((tb, address, value))
        return value

    async def read_at(self, address, tb, lead):
        """Reads with the ar handshake aimed at TB tb, lead cycles after the call; returns the value and its TB.

        A handshake in any other cycle fails the test as a stimulus error.
        """
        assert self.bench.tb <= tb - lead, f"stimulus: TB {self.bench.tb} is too late for a read at {tb}"
        await self.bench.until_tb(tb - lead)
        value = await self.read(address)
        seen = self.entries[-1][0]
        assert seen == tb, f"stimulus: read of {REGS.name_of(address)} at TB {seen}, aimed at {tb}"
        return value, seen

    async def write_at(self, address, value, tb, lead):
        """Writes with the handshake aimed at TB tb; returns the TB of the handshake."""
        assert self.bench.tb <= tb - lead, f"stimulus: TB {self.bench.tb} is too late for a write at {tb}"
        await self.bench.until_tb(tb - lead)
        await self.bench.write(address, value)
        return self.handshakes.last_write()

    async def read_counts(self, antennas):
        return [await self.read(REGS.SK_CNT(a)) for a in range(antennas)]

    async def read_report(self, antennas):
        flagged = await self.read(REGS.SK_FLAGGED)
        counts = await self.read_counts(antennas)
        irq = await self.read(REGS.IRQ_STATUS)
        return flagged, counts, irq

    async def read_capture(self):
        values = {name: await self.read(address) for address, name in SkView.CAPTURE.items()}
        return {"state": values["SK_CAP_STATE"], "s1": values["SK_CAP_S1"],
                "s2": values["SK_CAP_S2_HI"] << 32 | values["SK_CAP_S2_LO"],
                "block": values["SK_CAP_BLOCK_HI"] << 32 | values["SK_CAP_BLOCK_LO"]}

    def check(self, view, after_tb=None, before_tb=None):
        """Every logged read from after_tb and before before_tb against the model's state at its handshake.

        Returns the mismatches.
        """
        wrong = []
        for tb, address, value in self.entries:
            if (after_tb is not None and tb < after_tb) or (before_tb is not None and tb >= before_tb):
                continue
            if address == REGS.SK_FLAGGED:
                want, got, name = view.flagged_at(tb), value, "SK_FLAGGED"
            elif address == REGS.IRQ_STATUS:
                want, got, name = int(view.irq_at(tb)), int(bool(value & REGS.IRQ_SK_FLAG)), "IRQ_STATUS.SK_FLAG"
            elif address == REGS.SK_CTRL_ACTIVE:
                want, got, name = view.ctrl_active_at(tb), value, "SK_CTRL_ACTIVE"
            elif address in SkView.CAPTURE:
                want, got, name = view.capture_at(address, tb), value, SkView.CAPTURE[address]
            elif REGS.SK_CNT(0) <= address <= REGS.SK_CNT(31):
                antenna = (address - REGS.SK_CNT(0)) // 4
                want, got, name = view.count_at(antenna, tb), value, f"SK_CNT[{antenna}]"
            else:
                continue
            if want != got:
                wrong.append(f"{name} read {got:#x} at TB {tb}, model {want:#x}")
        if len(wrong) > 6:
            wrong = wrong[:6] + [f"and {len(wrong) - 6} more SK reads differ"]
        return wrong


def sample_cover(view, width):
    """Cover points of the decisions and cut blocks of a run whose packets and reads matched the model."""
    import ngp_cover
    antennas = 32 if width == 4 else 16
    for decision in view.decisions:
        if not decision.landed:
            continue
        for antenna in range(antennas):
            if decision.tested[antenna]:
                for outcome in decision.outcomes(antenna):
                    ngp_cover.sk_outcome(outcome, width, decision.mode)
            elif decision.enabled:
                ngp_cover.sk_outcome("untested by flags", width, decision.mode)
    for mode in view.cut_modes():
        ngp_cover.sk_outcome("untested by a cut", width, mode)


# the chip model with its SK unit

BEFORE_START = -(1 << 62)


def chip_model(config, load, switches, epochs, beats, end, plan, upstream=(), stop=None):
    """The chip model of a run with its SK settings, as ngp_env.run_model builds it otherwise."""
    model = config.model()
    model.set_sk_ctrl(plan.ctrl)
    model.write_sk_bounds(BEFORE_START, plan.r_low, plan.r_high, plan.floor)
    for tb, address, value in plan.writes:
        name = {REGS.SK_R_LOW: "r_low", REGS.SK_R_HIGH: "r_high", REGS.SK_FLOOR: "floor"}[address]
        model.write_sk_bounds(tb, **{name: value})
    for tb, ap, tick in plan.captures:
        model.arm_sk_capture(tb, ap, tick)
    model.enable(load)
    for arm_tb, tick, settings in epochs:
        assert model.arm_epoch(arm_tb, tick, **settings), f"model refused the epoch at {tick}"
    for arm_tb, tick, bank in switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(beats)
    for frame in upstream:
        model.add_upstream(frame)
    if stop is not None:
        model.stop(stop)
    model.run(end)
    return model


def restarted_model(model, start_tb, beats, end):
    """The run after a start, from a model run up to its stop, with every SK state carried."""
    second = model.restarted(start_tb)
    second.add_beats(beats)
    second.run(end)
    return second


class Decision:
    """One complete block of the model and what it decided, per antenna."""

    def __init__(self, block):
        self.block = block
        self.first = block.first
        self.end = block.end
        self.landing = block.landing
        self.landed = block.dropped is None
        self.tested = np.asarray(block.tested, dtype=bool)
        self.out_of_band = np.asarray(block.out_of_band, dtype=bool)
        self.enabled = block.enable
        self.mode = block.n.bit_length() - 1

    def outcomes(self, antenna):
        """The compares that found either AP of a tested antenna out of band."""
        if not self.tested[antenna]:
            return set()
        found = set()
        for ap in (2 * antenna, 2 * antenna + 1):
            for name in ("low", "high", "floor"):
                if getattr(self.block, name)[ap]:
                    found.add(name)
        return found


class SkView:
    """What the model's SK unit decided and what a register read sees at each TB."""

    CAPTURE = {REGS.SK_CAP_STATE: "SK_CAP_STATE", REGS.SK_CAP_S1: "SK_CAP_S1", REGS.SK_CAP_S2_LO: "SK_CAP_S2_LO",
               REGS.SK_CAP_S2_HI: "SK_CAP_S2_HI", REGS.SK_CAP_BLOCK_LO: "SK_CAP_BLOCK_LO",
               REGS.SK_CAP_BLOCK_HI: "SK_CAP_BLOCK_HI"}

    def __init__(self, model):
        self.model = model
        self.unit = model.sk
        self.decisions = [Decision(block) for block in self.unit.blocks]

    def registers(self, tb):
        return self.model.sk_registers(tb)

    def flagged_at(self, tb):
        return self.registers(tb)["SK_FLAGGED"]

    def count_at(self, antenna, tb):
        return self.registers(tb)[f"SK_CNT[{antenna}]"]

    def irq_at(self, tb):
        return bool(self.registers(tb)["IRQ_SK_FLAG"])

    def ctrl_active_at(self, tb):
        return self.registers(tb)["SK_CTRL_ACTIVE"]

    def capture_at(self, address, tb):
        return self.registers(tb)[self.CAPTURE[address]]

    def decision_of(self, first):
        for decision in self.decisions:
            if decision.first == first:
                return decision
        return None

    def flag_changes(self):
        """Changes of any antenna's flag in force."""
        changes = 0
        previous = self.unit.initial_flags
        for _, flags in self.unit.flag_changes:
            changes += int(np.sum(flags != previous))
            previous = flags
        return changes

    def cut_modes(self):
        """Modes of the enabled blocks that an epoch or the stop cut short."""
        stop = self.unit.stop_tb
        modes = []
        for run in self.unit.runs:
            if not run.ctrl.enable:
                continue
            span = (1 << run.ctrl.m) * run.n
            done = [b for b in self.unit.blocks if run.start <= b.first < run.end]
            first = done[-1].end if done else run.start + START_SAMPLES * run.n
            if run.cut_at_end and first < run.end < first + span:
                modes.append(run.n.bit_length() - 1)
            elif stop is not None and first + self.unit.read_lag < stop and first < run.end:
                modes.append(run.n.bit_length() - 1)
        return modes
