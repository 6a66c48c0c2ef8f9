"""Three-chip chain bench: chips, lane channels, timebase, chain expectation and checks."""

import functools
import random
import zlib
from dataclasses import dataclass, field, replace
from types import SimpleNamespace

import numpy as np

from ngp_cover import ResetEdge
from ngp_env import (ANTENNAS, CORE_PERIOD_PS, LINK_PERIOD_PS, MASK32, OKAY, REGS, Bench, Config, model_lags,
                     random_samples, read_probe, release_reset, run_model, stream)
from ngp_model.arith import wrap
from ngp_model.chip import ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL
from ngp_lanes import ColumnChecker, LaneChannel, LaneDriver, LaneMonitor, LaneReceiver, classify
from ngp_model.packet import build_packet

CHIPS = 3
NEAR = (0, 1, 2)
FAR = (13, 14, 15)
ROLE_NAMES = ("head", "middle", "tail")

# Link clocks run at the nominal period or one picosecond off it, about 390 ppm either way.
LINK_PERIODS_PS = (LINK_PERIOD_PS - 1, LINK_PERIOD_PS, LINK_PERIOD_PS + 1)

# Input runs this long past the last compared frame, and a frame is awaited at most
# this long past its end. Neither is a latency check.
SLACK = 1200


def in_reset(reset):
    return str(reset.value) != "1"


def roles_for(positions):
    """Head, middle and tail, except that a chain not starting at 0 begins with a middle chip.

    The head role requires position 0, so the first chip of a chain segment further down
    is a middle chip with no upstream, and every frame it sends carries the missing flag.
    """
    first = ROLE_HEAD if positions[0] == 0 else ROLE_MIDDLE
    return (first, ROLE_MIDDLE, ROLE_TAIL)


# expectation

def combine(local, upstream):
    """Frame out of an aligner for a local frame and the matched upstream frame, or None."""
    out = replace(local, rows=local.rows.copy(), count_sums=local.count_sums.copy(), samples=None)
    if upstream is None:
        out.up_missing = True
        out.chips = 1
        return out
    out.rows = wrap(local.rows + upstream.rows, 24)
    out.count_sums = local.count_sums + upstream.count_sums
    out.in_missing = bool(local.in_missing or upstream.in_missing)
    out.up_missing = bool(upstream.up_missing)
    out.chips = upstream.chips + 1
    return out


def chain_frames(models, roles, lost=()):
    """Frames sent by each chip, from each chip's model run alone.

    lost holds (link, tick) for every upstream frame that must not be added: link l
    joins chip l to chip l + 1. Frames whose modes or input widths differ are not added either.
    """
    lost = set(lost)
    sent = []
    upstream = {}
    for index, (model, role) in enumerate(zip(models, roles)):
        frames = []
        for local in model.local_frames:
            if role == ROLE_HEAD:
                out = replace(local, rows=local.rows.copy(), count_sums=local.count_sums.copy())
            else:
                partner = upstream.get(local.tick)
                if partner is not None and (partner.mode != local.mode or partner.width != local.width
                                           or (index - 1, local.tick) in lost):
                    partner = None
                out = combine(local, partner)
            frames.append(out)
        sent.append(frames)
        upstream = {frame.tick: frame for frame in frames}
    return sent


def tail_expectation(tail_model, frames):
    """Beam packets of the tail for its aligner frames, scaled with the tail's own settings."""
    packets = []
    out = []
    for frame in frames:
        frame = replace(frame)
        frame.samples, _ = tail_model._tail(frame)
        out.append(frame)
        packets.append(build_packet(frame))
    return SimpleNamespace(frames=out, packets=packets)


def saturation_counts(tail_model, frames):
    total = np.zeros(64, dtype=np.int64)
    for frame in frames:
        _, saturated = tail_model._tail(frame)
        total += saturated
    return total


# chips

@dataclass
class ChipRun:
    config: Config
    load: int = 0
    t_start: int = 0
    switches: list = field(default_factory=list)
    epochs: list = field(default_factory=list)

    def model(self, bench, end, beats=None, upstream=(), stop=None):
        model = run_model(self.config, self.load, self.switches, bench.model_beats() if beats is None else beats,
                          end, self.epochs, upstream, stop)
        assert model.t_start == self.t_start
        return model


class ChainBench:
    """Three chips on one core clock and one sync, with a lane channel between each pair."""

    def __init__(self, dut, seed, positions=NEAR):
        self.dut = dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        self.positions = tuple(positions)
        self.roles = roles_for(self.positions)
        self.chips = [Bench(dut, seed * 7 + index, prefix=f"chip{index}_", name=ROLE_NAMES[index])
                      for index in range(CHIPS)]
        self.head, self.middle, self.tail = self.chips
        for upstream, chip in zip(self.chips, self.chips[1:]):
            chip.cover.upstream = upstream.cover
        self.links = []
        self.monitors = []
        self.checkers = []
        self.periods = {}
        self.findings = []
        self.probes = []
        self.probing = True
        self.last_models = None
        self.clocks = {}

    def finding(self, message):
        """Records a failed check, so that the test goes on and reports every mismatch."""
        self.findings.append(message)
        self.log.error("%s", message)

    def soft(self, check, *args, **kwargs):
        try:
            return check(*args, **kwargs)
        except AssertionError as error:
            self.finding(str(error).splitlines()[0])
            return None

    @property
    def log(self):
        return self.head.log

    @property
    def tb(self):
        return self.head.tb

    async def cycles(self, count):
        await self.head.cycles(count)

    async def until_tb(self, value):
        await self.head.until_tb(value)

    async def start(self, channel_options=None):
        import cocotb
        from cocotb.clock import Clock
        from cocotb.triggers import RisingEdge, Timer

        dut = self.dut
        for chip in self.chips:
            chip.drive_idle()
        dut.sync.value = 0

        # kept by chip and name, so that a test can stop a link clock
        async def clock(key, signal, period, phase):
            await Timer(phase, "ps")
            self.clocks[key] = Clock(signal, period, "ps", period_high=period // 2)
            self.clocks[key].start(start_high=False)

        cocotb.start_soon(clock("clk", dut.clk, CORE_PERIOD_PS, self.random.randrange(1, CORE_PERIOD_PS)))
        for index, chip in enumerate(self.chips):
            for name in ("rx_clk", "tx_clk"):
                period = self.random.choice(LINK_PERIODS_PS)
                self.periods[(index, name)] = period
                cocotb.start_soon(clock((index, name), getattr(chip.dut, name), period,
                                        self.random.randrange(1, period)))
        self.log.info("link clock periods: %s", ", ".join(f"{ROLE_NAMES[i]} {n} {p} ps"
                                                         for (i, n), p in sorted(self.periods.items())))
        for chip in self.chips:
            chip.attach()
        for chip in self.chips:
            checker = ColumnChecker()
            checker.cover = chip.cover.link_frame
            self.checkers.append(checker)
            reset = functools.partial(in_reset, chip.dut.tx_rst_n)
            cover = functools.partial(chip.cover.lanes, "tx", ResetEdge(window=2))
            monitor = LaneMonitor(chip.dut.tx_clk, chip.dut.tx_data, chip.dut.tx_ctrl, chip.dut.tx_valid, reset=reset,
                                  sinks=[lambda cycle, entries, c=checker: c.feed(entries)])
            monitor.sinks.append(lambda cycle, entries, m=monitor, f=cover: f(m.in_reset, entries))
            self.monitors.append(monitor.start())
        for index in range(CHIPS - 1):
            self.links.append(Link(self, index, self.seed * 11 + index, **(channel_options or {})))

        await RisingEdge(dut.clk)
        tasks = []
        for chip in self.chips:
            tasks.append(cocotb.start_soon(release_reset(chip.dut.rx_clk, chip.dut.rx_rst_n,
                                                         self.random.randint(8, 24))))
            tasks.append(cocotb.start_soon(release_reset(chip.dut.tx_clk, chip.dut.tx_rst_n,
                                                         self.random.randint(8, 24))))
        # one core reset for all, so that the chips count the same cycles
        count = self.random.randint(8, 24)
        tasks += [cocotb.start_soon(chip._reset_plan(count, None)) for chip in self.chips]
        for task in tasks:
            await task
        await self.cycles(4)
        cycles = {chip.cycle for chip in self.chips}
        assert len(cycles) == 1, f"chip loops out of step: {cycles}"

    async def quiesce(self):
        import cocotb
        tasks = [cocotb.start_soon(chip.quiesce()) for chip in self.chips]
        for task in tasks:
            await task

    def check_errors(self, findings=()):
        problems = list(findings)
        for chip in self.chips:
            problems += [f"{ROLE_NAMES[self.chips.index(chip)]}: {error}" for error in chip.errors]
        for index, monitor in enumerate(self.monitors):
            problems += [f"{ROLE_NAMES[index]} transmit lanes: {error}" for error in monitor.errors]
        for index, checker in enumerate(self.checkers):
            problems += [f"{ROLE_NAMES[index]} transmit columns: {error}" for error in checker.errors]
        assert not problems, f"{len(problems)} failed checks and monitor errors: " + " | ".join(problems[:8])

    # configuration and start

    def config(self, index, **settings):
        return Config(role=self.roles[index], position=self.positions[index], **settings)

    async def configure(self, configs, banks, beams=None):
        import cocotb
        tasks = [cocotb.start_soon(chip.configure(config, bank, beams))
                 for chip, config, bank in zip(self.chips, configs, banks)]
        for task in tasks:
            await task

    async def start_timebase(self, value):
        """Enables every chip and loads every timebase on one sync pulse."""
        import cocotb
        from cocotb.triggers import FallingEdge

        async def arm(chip):
            ctrl = await chip.read(REGS.CTRL)
            await chip.write(REGS.CTRL, ctrl | REGS.CTRL_ENABLE)
            await chip.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
            await chip.write(REGS.TB_ARM, REGS.ARM)

        tasks = [cocotb.start_soon(arm(chip)) for chip in self.chips]
        for task in tasks:
            await task
        await self.cycles(2)
        head = self.head
        head.load_value = value
        head.sync_request = True
        while head.sync_request:
            await FallingEdge(self.dut.clk)
        for chip in self.chips:
            chip.load_value = value
            chip.load_cycle = head.sync_cycle
        await self.cycles(3)
        for index, chip in enumerate(self.chips):
            status = await chip.read(REGS.STATUS)
            assert status & REGS.STATUS_TB_RUNNING, \
                f"{ROLE_NAMES[index]}: STATUS {status:#x}, timebase not running after the sync"
        return 512 * (value // 512 + 3)

    async def bring_up(self, configs, banks, load, beams=None):
        """Configures the chips, starts them on one sync and arms each chip's first table switch."""
        import cocotb
        await self.configure(configs, banks, beams)
        t_start = await self.start_timebase(load)
        runs = [ChipRun(config, load, t_start) for config in configs]

        async def switch(chip, run, bank):
            if bank is None:
                return
            _, arm_tb = await chip.arm_switch(t_start)
            assert arm_tb <= t_start - 64 * run.config.n - 64, f"first switch armed at TB {arm_tb}, too late"
            run.switches.append((arm_tb, t_start, bank))

        tasks = [cocotb.start_soon(switch(chip, run, bank)) for chip, run, bank in zip(self.chips, runs, banks)]
        for task in tasks:
            await task
        self.start_probes(t_start)
        return runs

    def start_probes(self, first_tick):
        if self.probing and not self.probes:
            self.probes = [ProbeSampler(chip, first_tick, self.rng) for chip in self.chips]

    async def finish_probes(self):
        """Stops the probes and compares every capture with the models the test ran last."""
        for probe in self.probes:
            await probe.stop()
        if not self.probes or self.last_models is None:
            return
        compared = 0
        for index, (probe, model) in enumerate(zip(self.probes, self.last_models)):
            if hasattr(model, "probe"):
                compared += probe.check(model, ROLE_NAMES[index])
        assert compared >= 2, f"stimulus: only {compared} delay probes compared with the models"
        self.log.info("%d delay probes equal to the models", compared)

    # expectation

    def models(self, runs, end, beats=None):
        self.last_models = [run.model(chip, end, None if beats is None else beats[index])
                            for index, (chip, run) in enumerate(zip(self.chips, runs))]
        return self.last_models

    def expectation(self, models, lost=()):
        sent = chain_frames(models, self.roles, lost)
        return sent, tail_expectation(models[-1], sent[-1])

    async def wait_frames(self, last, hold=None):
        """Waits for the tail's packet of frame last, then a little more for the counters to settle."""
        hold = 256 * self.positions[-1] if hold is None else hold
        limit = last + 64 + hold + SLACK
        while self.tb < limit and not any(packet.tick >= last for packet in self.tail.packets):
            await self.cycles(32)
        await self.cycles(100)


class Link:
    """Transmit lanes of chip index through a lane channel to the receive lanes of chip index + 1.

    A word-level receiver model is fed the very words the design receives, so it
    tells which upstream frames the design can commit.
    """

    def __init__(self, bench, index, seed, bubble_rate=0.01, idle_rate=0.01, skew=None):
        sender, receiver = bench.chips[index], bench.chips[index + 1]
        self.index = index
        self.channel = LaneChannel(seed=seed, skew=skew, bubble_rate=bubble_rate, idle_rate=idle_rate)
        self.expected = LaneReceiver(fifo_words=128, position=bench.positions[index + 1])
        self.errors = []
        self.hooks = []
        self.completions = {}
        bench.monitors[index].sinks[:0] = [self._hook, lambda cycle, entries: self.channel.push(entries)]
        self.driver = LaneDriver(receiver.dut.rx_clk, receiver.dut.rx_data, receiver.dut.rx_ctrl,
                                 receiver.dut.rx_valid, source=self.channel)
        self.receiver_reset = receiver.dut.rx_rst_n
        self.receiver_cover = functools.partial(receiver.cover.lanes, "rx", ResetEdge())
        self.driver.tap = self._tap
        self.driver.start()

    def _tap(self, cycle, entries):
        # the receiver ignores its lanes in reset, and searches again afterwards
        held = in_reset(self.receiver_reset)
        self.receiver_cover(held, entries)
        if held:
            self.expected.reset()
            return
        count = len(self.expected.frames)
        self.expected.feed(entries)
        if len(self.expected.frames) > count:
            from cocotb.utils import get_sim_time
            self.completions[self.expected.frames[-1].tick] = get_sim_time("ps")

    def _hook(self, cycle, entries):
        for hook in list(self.hooks):
            hook(cycle, entries)

    @property
    def committed(self):
        return [frame.tick for frame in self.expected.committed]


class FrameWatch:
    """Calls back at the header column of the frame stamped tick on one link, before it is pushed.

    The callback gets the transmitter column index of the frame's ALIGN column, and
    faults are placed from it by the word offsets of the frame (1 header, 50 trailer).
    """

    def __init__(self, link, tick, action):
        self.link = link
        self.tick = tick
        self.action = action
        self.after_align = False
        self.done = False
        link.hooks.append(self)

    def __call__(self, cycle, entries):
        if any(entry is None for entry in entries):
            return
        kinds = {classify(*entry)[0] for entry in entries}
        if kinds == {"ALIGN"}:
            self.after_align = True
            return
        header = self.after_align and kinds == {"DATA"}
        self.after_align = False
        if header and entries[0][0] & ((1 << 64) - 1) == self.tick:
            self.action(self.link.channel.pushed - 1)
            self.done = True
            self.link.hooks.remove(self)



async def rejoin(bench, chip, config, bank, reference, until):
    """Brings a chip back into the running chain after its core reset, as software must.

    The chip gets its settings, tables and ENABLE, and a timebase load on a sync that
    gives it the TB of the reference chip. Its switch to bank is armed for the new
    T_START and its input runs up to stamp until. Returns the new run.
    """
    from cocotb.triggers import FallingEdge
    name = ROLE_NAMES[bench.chips.index(chip)]
    await chip.configure(config, bank)
    ctrl = await chip.read(REGS.CTRL)
    await chip.write(REGS.CTRL, ctrl | REGS.CTRL_ENABLE)
    sync_cycle = reference.cycle + 300
    value = reference.load_value + sync_cycle - reference.load_cycle
    await chip.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
    await chip.write(REGS.TB_ARM, REGS.ARM)
    assert reference.cycle < sync_cycle - 2, "stimulus: the timebase load was written too late for its sync"
    while reference.cycle < sync_cycle - 1:
        await FallingEdge(bench.dut.clk)
    reference.sync_request = True
    while reference.sync_request:
        await FallingEdge(bench.dut.clk)
    assert reference.sync_cycle == sync_cycle, f"sync in cycle {reference.sync_cycle}, planned {sync_cycle}"
    chip.load_value, chip.load_cycle = value, sync_cycle
    bench.log.info("%s timebase loaded with %d on the sync", name, value)
    await bench.cycles(3)
    value, first, final = await chip.read_timebase()
    if not first <= value <= final:
        bench.finding(f"{name} TB {value} after its load, the reference TB ran from {first} to {final}")
    restart = ChipRun(config, value, 512 * (value // 512 + 3))
    _, arm_tb = await chip.arm_switch(restart.t_start)
    restart.switches.append((arm_tb, restart.t_start, bank))
    n = config.n
    lead = int(bench.rng.integers(0, 200)) * n
    stamps = np.arange(first_stamp(chip, lead, n, restart), until + lead, n)
    chip.send(stream(bench.rng, stamps, n, lead, random_samples(bench.rng, stamps.size), None, (1, 200)))
    return restart

# link frame checks

def compare_frames(sent, expected, what):
    """Frames a chip sent against the expectation, by timestamp; returns a message or None."""
    expected = {frame.tick: frame for frame in expected}
    for frame in sent:
        want = expected.get(frame.tick)
        if want is None:
            continue
        problems = []
        for name in ("mode", "width", "chips", "up_missing", "in_missing", "position"):
            if getattr(frame, name) != getattr(want, name):
                problems.append(f"{name} {getattr(frame, name)}, expected {getattr(want, name)}")
        if not np.array_equal(frame.rows, want.rows):
            row = int(np.argwhere((frame.rows != want.rows).any(axis=(1, 2)))[0, 0])
            problems.append(f"row {row} differs")
        if not np.array_equal(frame.count_sums, want.count_sums):
            problems.append("count sums differ")
        if problems:
            return f"{what} frame {frame.tick}: " + ", ".join(problems)
    return None


def chain_test(cycles, positions=NEAR, channel=None):
    """A cocotb test on its own fixed seed with a watchdog of cycles core cycles."""
    import cocotb
    from cocotb.triggers import SimTimeoutError, with_timeout

    def decorate(function):
        @functools.wraps(function)
        async def test(dut):
            bench = ChainBench(dut, zlib.crc32(function.__name__.encode()), positions)
            await bench.start(channel)
            try:
                await with_timeout(function(bench), cycles * CORE_PERIOD_PS, "ps")
            except SimTimeoutError:
                raise AssertionError(f"watchdog: {function.__name__} still running after {cycles} core cycles "
                                     f"(TB {bench.tb})") from None
            await bench.finish_probes()
            await bench.quiesce()
            findings = bench.findings + [f for chip in bench.chips for f in chip.findings]
            bench.check_errors(findings)
        return cocotb.test(test)
    return decorate


# delay probe on random pairs and ticks

class ProbeSampler:
    """Arms the delay probe of one chip on random pairs and ticks while the test runs."""

    def __init__(self, chip, first_tick, rng):
        import cocotb
        self.chip = chip
        self.rng = rng
        self.first_tick = first_tick
        self.samples = []
        self.stopped = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        regs = REGS
        chip = self.chip
        while not self.stopped:
            antenna, slot = int(self.rng.integers(0, ANTENNAS)), int(self.rng.integers(0, 4))
            tick = max(chip.tb + int(self.rng.integers(80, 400)), self.first_tick + int(self.rng.integers(0, 64)))
            await chip.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
            await chip.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
            await chip.write(regs.PROBE_ARM, regs.ARM)
            if chip.tb >= tick:
                # armed too late to be sure of a capture
                continue
            await chip.until_tb(tick + 120)
            state, fields = await read_probe(chip)
            if not state & regs.PROBE_STATE_DONE:
                chip.findings.append(f"probe of antenna {antenna} slot {slot} at tick {tick}: "
                                     f"PROBE_STATE {state:#x} at TB {chip.tb}, expected done")
                continue
            self.samples.append((antenna, slot, tick, fields))

    async def stop(self):
        self.stopped = True
        await self.task

    def check(self, model, what):
        """Every captured offset and mu equal to the model's; returns the number compared."""
        compared = 0
        for antenna, slot, tick, got in self.samples:
            try:
                want = model.probe(antenna, slot, tick)
            except ValueError:
                # a tick past the frames the model ran
                continue
            names = ["context", "valid", "clamped"] + (["offset", "mu", "wx", "wy"] if want["valid"] else [])
            for name in names:
                if got[name] != want[name]:
                    self.chip.findings.append(
                        f"{what} probe (antenna {antenna}, slot {slot}, tick {tick}): {name} read {got[name]}, "
                        f"model {want[name]}")
                    break
            compared += 1
        return compared


# traffic

def chip_settings(bench, index, mode, rng, coarse_limit=48, width=8, coefs=None):
    from ngp_env import random_coefs, random_scales
    from ngp_model.chip import antennas_of
    coarse = rng.integers(0, coarse_limit, antennas_of(width))
    coefs = random_coefs(rng) if coefs is None else coefs
    return bench.config(index, mode=mode, coarse=coarse, coefs=coefs, scales=random_scales(rng), width=width)


def first_stamp(chip, lead, n, run, delay=40):
    """First input stamp: soon, but not before the history that the first frame needs."""
    first = -(-(chip.tb + delay + lead) // n) * n
    return max(first, run.t_start - n * (int(np.max(run.config.coarse)) + 64))


def send_traffic(bench, runs, until, rng, flag_rate=0.002, lengths=(1, 200), samples=None):
    """Full-rate input on every chip, each with its own random lead and its own input width, up to stamp until."""
    from ngp_env import random_samples, sparse_flags, stream
    leads = []
    for index, (chip, run) in enumerate(zip(bench.chips, runs)):
        n = run.config.n
        width = run.config.width
        lead = int(rng.integers(0, 256)) * n
        stamps = np.arange(first_stamp(chip, lead, n, run), until + lead, n)
        data = random_samples(rng, stamps.size, width) if samples is None else samples(index, stamps)
        chip.send(stream(rng, stamps, n, lead, data, sparse_flags(rng, stamps.size, flag_rate, width), lengths,
                         width=width))
        leads.append(lead)
    return leads


def check_sent_frames(bench, sent, first, last):
    """Every frame from first to last sent once, in order, on each link, and equal to the expectation."""
    for index in range(CHIPS - 1):
        frames = [frame.to_model() for frame in bench.checkers[index].frames if first <= frame.tick <= last]
        ticks = [frame.tick for frame in frames]
        wanted = list(range(first, last + 1, 64))
        if ticks != wanted:
            missing = sorted(set(wanted) - set(ticks))
            bench.finding(f"{ROLE_NAMES[index]} sent {len(ticks)} frames of {len(wanted)} from {first} to "
                                  f"{last}" + (f", first missing {missing[0]}" if missing else ", out of order"))
        message = compare_frames(frames, sent[index], f"{ROLE_NAMES[index]} link")
        if message:
            bench.finding(message)
    extra = [frame.tick for frame in bench.checkers[-1].frames]
    if extra:
        bench.finding(f"the tail sent {len(extra)} link frames, from {extra[0]}")
    for index in range(CHIPS - 1):
        if bench.chips[index].packets:
            bench.finding(f"{ROLE_NAMES[index]} sent {len(bench.chips[index].packets)} beam packets")


def match_options(bench, options, allowed, first, last, optional=None):
    """Each tail packet from first to last equal to one of the expectations allowed for its frame.

    options maps a name to an expectation, allowed(tick) lists the names a frame may
    take. Returns {tick: name}, and records a finding for every packet that matches
    none, against the first name allowed. A frame for which optional(tick) holds may
    have no packet, and an expectation without the frame matches no packet.
    """
    from ngp_env import compare_packet
    packets = {packet.tick: packet for packet in bench.tail.packets}
    keyed = {name: {frame.tick: (beats, 1 << frame.mode) for frame, beats in zip(option.frames, option.packets)}
             for name, option in options.items()}
    chosen = {}
    for tick in range(first, last + 1, 64):
        packet = packets.get(tick)
        if packet is None:
            if optional is None or not optional(tick):
                bench.finding(f"no tail packet for frame {tick}")
            continue
        messages = []
        for name in allowed(tick):
            if tick not in keyed[name]:
                messages.append(f"{name}: no such frame")
                continue
            beats, n = keyed[name][tick]
            message = compare_packet(tick, beats, packet.beats, n)
            if message is None:
                chosen[tick] = name
                break
            messages.append(f"{name}: {message}")
        else:
            bench.finding(f"frame {tick} matches none of {allowed(tick)}; " + "; ".join(messages))
    return chosen
