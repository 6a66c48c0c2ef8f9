"""Top-level tests of a stop placed on the cycle at which each stage's work is cut, and a cycle either side."""

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge

import ngp_sk as sk
from ngp_env import (ANTENNAS, NARROW_ANTENNAS, REGS, Config, compare_packet, random_bank, random_coefs,
                     random_samples, random_scales, read_counters, soft, stream)
from ngp_model.chip import COUNTER_NAMES, OUT_LATENCY, ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, ROLE_TAIL
from ngp_model.link import check_frame, pack_frame
from ngp_sk import Handshakes, Noise, SkPlan, Stuck
from test_link import Link, expect, send_tb, upstream_frame
from test_stop_restart import CROSSING, LaneTimes
from test_top import bench_test, bring_up

# Cycles of the specification. The readout of frame f starts at TB f + H + 35 and its
# row r leaves the aligner at f + H + 37 + r. Tick t is read from the coarse delay
# buffers at TB t + 6 and its offsets are checked in the lanes at t + 15.
READOUT_LAG = 35
FIRST_ROW_LAG = READOUT_LAG + 2
READ_LAG = 6
LANE_LAG = 15

UP_COUNTERS = ["CNT_UP_STALE", "CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_FULL", "CNT_UP_MODE"]
OTHER_COUNTERS = ["CNT_FRAMES", "CNT_PKT_SENT", "CNT_TX_DROP", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_BF_SAT",
                  "CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"]

# The input of a run ends this many ticks before its stop, so that every sample read
# around the stop is missing and CNT_UNDERRUN moves in every cycle
INPUT_GAP = 40
INPUT_LEAD = 64

# Frames that arrive after the stop are discarded while the chip waits this long
STOPPED_WAIT = 300


def spec_model(config):
    """The chip model with the cycles of the specification rather than the design's constants."""
    model = config.model()
    model.read_lag = READ_LAG
    model.lane_lag = LANE_LAG
    model.readout_lag = READOUT_LAG
    model.align_lag = FIRST_ROW_LAG
    model.tail_lag = FIRST_ROW_LAG + 1
    model.out_lag = OUT_LATENCY
    return model


def loud_scales(rng):
    """Tail gains at which nearly every output sample saturates, so SAT_CNT moves with every row."""
    return rng.integers(0x8000, 0x10000, 64) | rng.integers(6, 12, 64) << 16


def clamping_bank(rng, width=8):
    """A bank in which lane pair (0, 0) is clamped in every context 0, so CNT_CLAMP moves in every cycle of mode 0."""
    bank = random_bank(rng, width=width)
    bank.c0[0, 0] = 20 << 16
    bank.c1[0, 0] = 0
    bank.c2[0, 0] = 0
    return bank


@dataclass
class Stop:
    """One run of the datapath, from its enable to the stop cycle, and what was read after it."""

    enable_tb: int
    t_start: int
    stop_tb: int
    label: str
    load: bool = False
    beats: list = field(default_factory=list)
    read: tuple = None
    counters: dict = None
    sat: list = None
    sk: dict = None
    packets: list = None
    lane_ticks: list = None


class Sweep:
    """Runs of one chip, each stopped on a planned cycle and started again, with the model of every run."""

    def __init__(self, bench, config, run, lanes=None, times=None, samples=None, sk_plan=None, sat_entries=8,
                 input_gap=INPUT_GAP):
        self.bench = bench
        self.config = config
        self.run = run
        self.lanes = lanes
        self.times = times
        self.samples = samples or (lambda stamps: random_samples(bench.rng, stamps.size, config.width))
        self.sk_plan = sk_plan
        self.sat_entries = sat_entries
        self.input_gap = input_gap
        self.handshakes = Handshakes(bench)
        self.stops = []
        self.enable_tb = run.load
        self.t_start = run.t_start
        self.beats_from = 0
        self.load_marks = []
        self.feeder = None
        self.write_lead = None

    # stimulus

    async def calibrate(self):
        _, self.write_lead = await sk.calibrate(self.bench, self.handshakes)

    def send_input(self, until):
        """Input of the current run, up to stamp until."""
        bench = self.bench
        n = self.config.n
        history = self.t_start - n * (int(np.max(self.config.coarse)) + 64)
        first = max(-(-(bench.tb + 40 + INPUT_LEAD) // n) * n, history)
        stamps = np.arange(first, until, n)
        bench.send(stream(bench.rng, stamps, n, INPUT_LEAD, self.samples(stamps), None, (1, 64),
                          width=self.config.width))

    def feed(self, last=None):
        """Upstream frames of the current timebase on the chain's schedule from T_START, up to frame last."""
        if self.times is None:
            return
        bench, config, rng = self.bench, self.config, self.bench.rng
        sender = config.position - 1

        async def run(tick):
            while last is None or tick <= last:
                await bench.until_tb(send_tb(config, tick))
                frame = upstream_frame(rng, tick, config.mode, sender)
                frame.width = config.width
                self.lanes.source.send(pack_frame(frame), tag=tick)
                tick += 64

        self.feeder = cocotb.start_soon(run(self.t_start))

    async def write_ctrl(self, handshake_tb, value):
        """Writes CTRL with its aw and w handshake in the cycle of TB handshake_tb."""
        bench = self.bench
        assert bench.tb <= handshake_tb - self.write_lead, \
            f"stimulus: TB {bench.tb} is too late for a CTRL write at {handshake_tb}"
        await bench.until_tb(handshake_tb - self.write_lead)
        await bench.write(REGS.CTRL, value)
        seen = self.handshakes.last_write()
        assert seen == handshake_tb, f"stimulus: CTRL write handshake at TB {seen}, aimed at {handshake_tb}"

    async def load_at(self, stop_tb, value):
        """A timebase load armed before, with i_sync in the cycle of TB stop_tb - 1, so that the
        cycle of stop_tb is the first of the new timebase."""
        bench = self.bench
        assert bench.tb < stop_tb - 3, f"stimulus: TB {bench.tb} is too late for a load at {stop_tb}"
        done = Event()
        state = {}

        # The hooks run after the bench has driven i_sync for the cycle, so the request is
        # made a cycle ahead, and the bench's timebase follows the load in the sync cycle
        def hook(cycle):
            if "sync" not in state and bench.tb_of(cycle) == stop_tb - 2:
                bench.sync_request = True
                state["sync"] = cycle + 1
            elif state.get("sync") == cycle and not done.is_set():
                state["driven"] = bench.sync_cycle == cycle
                bench.load_value, bench.load_cycle = value, cycle
                done.set()

        bench.watch.append(hook)
        await done.wait()
        await FallingEdge(bench.dut.clk)
        bench.watch.remove(hook)
        assert state["driven"], "stimulus: i_sync was not driven in the planned cycle"

    async def stop_at(self, stop_tb, label, load_value=None):
        """Stops the current run in the cycle of stop_tb, by a CTRL write or by a timebase load."""
        if load_value is None:
            await self.write_ctrl(stop_tb - 1, self.config.ctrl)
        else:
            await self.load_at(stop_tb, load_value)
        bench = self.bench
        record = Stop(self.enable_tb, self.t_start, stop_tb, label, load=load_value is not None)
        self.stops.append(record)
        if load_value is not None:
            # what follows is on the new timebase
            record.beats = bench.model_beats()[self.beats_from:]
            self.beats_from = len(bench.accepted)
            if self.times is not None:
                self.load_marks.append(len(self.times.spans))
            self.enable_tb = load_value
            self.t_start = 512 * (load_value // 512 + 3)
        return record

    async def read_stopped(self, record):
        """Waits while the rest arrive, then reads the counters, SAT_CNT, the SK report and the output."""
        bench = self.bench
        tb = record.stop_tb + STOPPED_WAIT
        # While stopped the upstream buffer discards a frame in the cycle after each
        # scheduled readout start, and the upstream counters are read between two of them
        tb += (self.config.hold + READOUT_LAG + 2 - tb) % 64
        await bench.until_tb(tb)
        first = bench.tb
        record.counters = await read_counters(bench, UP_COUNTERS)
        record.read = (first, bench.tb)
        assert bench.tb - first < 60, f"stimulus: upstream counters read from TB {first} to {bench.tb}"
        record.counters.update(await read_counters(bench, OTHER_COUNTERS))
        record.sat = [await bench.read(REGS.SAT_CNT(i)) for i in range(self.sat_entries)]
        if self.sk_plan is not None:
            record.sk = {"SK_FLAGGED": await bench.read(REGS.SK_FLAGGED)}
            for a in range(self.config.antennas):
                record.sk[f"SK_CNT[{a}]"] = await bench.read(REGS.SK_CNT(a))
        record.packets = bench.take_packets()
        if self.lanes is not None:
            record.lane_ticks = [frame.tick for frame in self.lanes.checker.frames]
        if not record.load:
            record.beats = bench.model_beats()[self.beats_from:]
            self.beats_from = len(bench.accepted)

    async def start_again(self):
        """Sets ENABLE at once. The handshake is seen, so T_START is known to the cycle."""
        handshake = self.bench.tb + self.write_lead + 2
        await self.write_ctrl(handshake, self.config.ctrl | REGS.CTRL_ENABLE)
        self.enable_tb = handshake + 1
        self.t_start = 512 * (self.enable_tb // 512 + 3)

    async def sweep(self, place, offsets, labels):
        """One run for each offset, stopped at place(T_START) + offset, then started again."""
        for offset, label in zip(offsets, labels):
            stop_tb = place(self.t_start) + offset
            self.send_input(stop_tb - self.input_gap)
            record = await self.stop_at(stop_tb, label)
            await self.read_stopped(record)
            await self.start_again()

    def finish(self):
        if self.feeder is not None and not self.feeder.done():
            self.feeder.cancel()
        if self.lanes is not None:
            self.lanes.stop()
        self.handshakes.remove()

    # models

    def models(self, crossing=CROSSING[len(CROSSING) // 2], moved=None):
        """The model of every run, each started from the one before and stopped as the chip was.

        The upstream frames of one timebase all go to the first run on it, and its buffer
        carries those that come later into the runs after it. With moved, a list of stop
        shifts, each run's model is also built with its stop shifted by each of them, from
        the same model of the run before, and returned by run and shift.
        """
        spans = self.times.spans if self.times is not None else []
        marks = [0] + self.load_marks + [len(spans)]
        segments = [spans[marks[k]:marks[k + 1]] for k in range(len(marks) - 1)]
        models = []
        variants = []
        for record in self.stops:
            own = segments.pop(0) if not models or models[-1].loaded else []
            previous = models[-1] if models else None
            models.append(self._run(previous, record, own, crossing, record.stop_tb))
            variants.append({shift: self._run(previous, record, own, crossing, record.stop_tb + shift)
                             for shift in moved or ()})
        return (models, variants) if moved else models

    def _run(self, previous, record, spans, crossing, stop_tb):
        if previous is None:
            model = spec_model(self.config)
            if self.sk_plan is not None:
                model.set_sk_ctrl(self.sk_plan.ctrl)
                model.write_sk_bounds(sk.BEFORE_START, self.sk_plan.r_low, self.sk_plan.r_high, self.sk_plan.floor)
            model.enable(record.enable_tb)
            for arm_tb, tick, bank in self.run.switches:
                model.arm_switch(arm_tb, tick, bank)
        else:
            model = previous.restarted(record.enable_tb)
        assert model.t_start == record.t_start, f"model T_START {model.t_start}, bench {record.t_start}"
        model.add_beats(record.beats)
        for frame, start, verdict in spans:
            unpacked, reason = check_frame(frame.columns, self.config.position)
            assert reason is None, f"stimulus: upstream frame {frame.tick} rejected ({reason})"
            model.add_upstream_span(unpacked, start + crossing, verdict + crossing)
        model.stop(stop_tb, idle_until=None if record.load else record.read[0], load=record.load)
        model.run(max(stop_tb, record.t_start) + 64)
        return model

    @staticmethod
    def expected_reads(model, record):
        """Counters as the reads after the stop must give them, constant over the upstream reads."""
        counts = model.counters_at(record.read[0])
        later = model.counters_at(record.read[1] + 1)
        moving = [name for name in UP_COUNTERS if counts[name] != later[name]]
        assert not moving, f"stimulus: {moving} of the model change during the reads from TB {record.read}"
        return counts

    # checks

    def check(self, pinned=(), crossings=(CROSSING[0], CROSSING[-1])):
        """Every read after a stop against the models, by what changed since the read before.

        The counters named in pinned, and SAT_CNT with "SAT_CNT" among them, must come out
        otherwise for a stop a cycle earlier or later, so that a stage placed a cycle off fails.
        """
        bench = self.bench
        chains = [self.models(crossing) for crossing in crossings]
        for models in chains[1:]:
            for record, one, other in zip(self.stops, chains[0], models):
                if record.read is not None:
                    assert self.expected_reads(one, record) == self.expected_reads(other, record), \
                        f"stimulus: the model of the stop {record.label} depends on the crossing latency"
        models, variants = self.models(moved=(-1, 1))
        for record, model, near in zip(self.stops, models, variants):
            if record.read is None:
                continue
            for name in pinned:
                values = [other.sat_cnt.sum() if name == "SAT_CNT" else self.expected_reads(other, record)[name]
                          for other in (near[-1], model, near[1])]
                assert values[1] not in (values[0], values[2]), \
                    f"stimulus: {name} of the model is {values} for a stop a cycle before, at and after " \
                    f"the stop {record.label}"
        entries = self.sat_entries
        before = dict.fromkeys(COUNTER_NAMES, 0)
        read_before = dict.fromkeys(COUNTER_NAMES, 0)
        sat_model = np.zeros(entries, dtype=np.int64)
        sat_read = np.zeros(entries, dtype=np.int64)
        frames = []
        lane_ticks = []
        lanes_seen = 0
        for record, model in zip(self.stops, models):
            frames += [(frame, packet, model) for frame, packet in zip(model.frames, model.packets)]
            lane_ticks += model.link_ticks
            if record.read is None:
                continue
            where = f"stop {record.label} (TB {record.stop_tb}, T_START + {record.stop_tb - record.t_start})"
            expected = self.expected_reads(model, record)
            wrong = []
            for name, value in record.counters.items():
                got, want = value - read_before[name], expected[name] - before[name]
                if got != want:
                    wrong.append(f"{name} +{got}, model +{want}")
            soft(bench, expect, not wrong, f"{where}: " + "; ".join(wrong))
            before, read_before = expected, dict(record.counters)

            sat = np.array(record.sat, dtype=np.int64)
            got, want = sat - sat_read, model.sat_cnt[:entries] - sat_model
            soft(bench, expect, np.array_equal(got, want),
                 f"{where}: SAT_CNT[0:{entries}] +{got.tolist()}, model +{want.tolist()}")
            sat_read, sat_model = sat, model.sat_cnt[:entries].copy()

            if record.sk is not None:
                view = model.sk_registers(record.read[1])
                wrong = [f"{name} {value:#x}, model {int(view[name]):#x}" for name, value in record.sk.items()
                         if value != view[name]]
                soft(bench, expect, not wrong, f"{where}: " + "; ".join(wrong))

            if self.config.role in (ROLE_SINGLE, ROLE_TAIL):
                sent = [packet.tick for packet in record.packets]
                wanted = [frame.tick for frame, _, _ in frames]
                soft(bench, expect, sent == wanted, f"{where}: packets of frames {rel(sent, record.t_start)} from "
                                                    f"T_START, model {rel(wanted, record.t_start)}")
                for packet, (frame, beats, owner) in zip(record.packets, frames):
                    if packet.tick == frame.tick:
                        message = compare_packet(frame.tick, beats, packet.beats, 1 << frame.mode)
                        soft(bench, expect, message is None, f"{where}: {message}")
            frames = []

            if record.lane_ticks is not None and self.config.role in (ROLE_HEAD, ROLE_MIDDLE):
                sent = record.lane_ticks[lanes_seen:]
                soft(bench, expect, sent == lane_ticks, f"{where}: frames on the lanes {rel(sent, record.t_start)} "
                                                        f"from T_START, model {rel(lane_ticks, record.t_start)}")
                lanes_seen = len(record.lane_ticks)
            lane_ticks = []

        if self.lanes is not None and self.config.role in (ROLE_HEAD, ROLE_MIDDLE):
            expected = {}
            for model in models:
                expected.update(zip(model.link_ticks, model.link_frames))
            differing = [frame.tick for frame in self.lanes.checker.frames
                         if frame.tick in expected and frame.columns != expected[frame.tick]]
            soft(bench, expect, not differing, f"frames {differing[:4]} on the lanes differ from the model")
            soft(bench, expect, not self.lanes.checker.errors, f"transmit columns: {self.lanes.checker.errors[:1]}")
        return models


def rel(ticks, t_start):
    return [(tick - t_start) // 64 for tick in ticks]


async def sweep_bring_up(bench, config, bank, link=False, sk_plan=None, **options):
    """Brings up the chip, with the lane-level link on a clean channel when link is set, and
    upstream frames on the chain's schedule in the middle and tail roles."""
    rng = bench.rng
    lanes = times = None
    if link:
        lanes = Link(bench, max(config.position, 1), channel=False).start()
        if config.role in (ROLE_MIDDLE, ROLE_TAIL):
            times = LaneTimes(bench, lanes)
    if sk_plan is not None:
        await bench.write_many([(REGS.SK_CTRL, sk_plan.ctrl), (REGS.SK_R_LOW, sk_plan.r_low),
                                (REGS.SK_R_HIGH, sk_plan.r_high), (REGS.SK_FLOOR, sk_plan.floor)])
    run = await bring_up(bench, config, bank, int(rng.integers(1 << 32, 1 << 40)))
    sweeper = Sweep(bench, config, run, lanes, times, sk_plan=sk_plan, **options)
    await sweeper.calibrate()
    sweeper.feed()
    return sweeper


def readout_start(config, frames=2):
    """The readout start of the frame that follows T_START by frames frames."""
    return lambda t_start: t_start + 64 * frames + config.hold + READOUT_LAG


def check_readouts(models, runs, config):
    """The model's matches against the rule by our own arithmetic. With every upstream frame
    committed well before its readout, a run adds exactly the frames whose readout starts
    before its stop cycle."""
    for index in runs:
        model = models[index]
        readouts = [tick for tick in range(model.t_start, model.stop_tb, 64)
                    if tick + config.hold + READOUT_LAG < model.stop_tb]
        earlier = models[index - 1].counters["CNT_UP_MATCH"] if index else 0
        added = model.counters["CNT_UP_MATCH"] - earlier
        assert added == len(readouts), f"model: {added} frames added in a run with readouts of {readouts}"


# The readout of frame g starts in the cycle in which TB reads g + H + READOUT_LAG, and a
# readout that would reach its stage in the stop cycle or later is not handled and
# counts nothing. Frame g then stays at the head of the queue and is discarded as stale
# while stopped. A stop in the readout start cycle or the one after also cuts frame
# g - 64, whose last row leaves the aligner one cycle after the readout start, so at the
# stop two cycles after, g - 64 is the first frame to go out whole.
READOUT_OFFSETS = [-4, -3, -2, -1, 0, 1, 2]

# Each stop of these runs also cuts the coarse delay reads, the lane checks and, in the
# tail, the scaling stage, each of which moves in every cycle around it
PINNED = {ROLE_TAIL: ("CNT_UNDERRUN", "CNT_CLAMP", "SAT_CNT"), ROLE_MIDDLE: ("CNT_UNDERRUN", "CNT_CLAMP")}


async def readout_sweep(bench, role, position, offsets):
    rng = bench.rng
    config = Config(role=role, position=position, mode=0, coarse=rng.integers(0, 8, ANTENNAS),
                    coefs=random_coefs(rng), scales=loud_scales(rng))
    sweeper = await sweep_bring_up(bench, config, clamping_bank(rng), link=True)
    labels = [f"{offset:+d} from the readout start of g" for offset in offsets]
    await sweeper.sweep(readout_start(config), offsets, labels)
    sweeper.finish()
    models = sweeper.check(pinned=PINNED[role])
    check_readouts(models, range(len(models)), config)


@bench_test(cycles=40000)
async def test_stop_at_readout_start_tail(bench):
    """A tail at position 1, stopped from four cycles before to two after the readout start of frame g."""
    await readout_sweep(bench, ROLE_TAIL, 1, READOUT_OFFSETS)


@bench_test(cycles=30000)
async def test_stop_at_readout_start_tail_position4(bench):
    """The same stop at position 4, a cycle either side of the readout start."""
    await readout_sweep(bench, ROLE_TAIL, 4, [-1, 0, 1])


@bench_test(cycles=30000)
async def test_stop_at_readout_start_middle(bench):
    """A middle chip at position 2. Frame g - 64 goes out on the lanes only from the stop two
    cycles after the readout start of g, the cycle after its last row left the aligner."""
    await readout_sweep(bench, ROLE_MIDDLE, 2, [-1, 0, 1, 2])


# A frame is emitted only if its last row left the aligner before the stop cycle, and a
# frame that the aligner does not complete is neither sent nor counted in CNT_TX_DROP.
# With no hold the last row of frame T_START + 64 leaves at T_START + 127 + FIRST_ROW_LAG.
@bench_test(cycles=30000)
async def test_stop_at_frame_end_head(bench):
    rng = bench.rng
    config = Config(role=ROLE_HEAD, mode=0, coarse=rng.integers(0, 8, ANTENNAS), coefs=random_coefs(rng),
                    scales=random_scales(rng))
    sweeper = await sweep_bring_up(bench, config, clamping_bank(rng), link=True)
    offsets = [0, 1, 2]
    labels = ["in the cycle of the last row", "in the cycle after the last row", "two cycles after the last row"]
    await sweeper.sweep(lambda t_start: t_start + 127 + FIRST_ROW_LAG, offsets, labels)
    sweeper.finish()
    models = sweeper.check(pinned=("CNT_UNDERRUN", "CNT_CLAMP"))
    for model, offset in zip(models, offsets):
        sent = model.t_start + 64 in model.link_ticks
        assert sent == (offset > 0), f"model: frame 1 sent {sent} for a stop {offset:+d} from its last row"


# The outputs of sample tick t reach their stage with the coarse delay read of tick t,
# so CNT_BF_SAT counts them if that read comes before the stop cycle. With 4-bit input
# in mode 0 and every output of branch 1 saturated, the count moves in every cycle.
@bench_test(cycles=30000)
async def test_stop_cuts_bf_sat_width4(bench):
    rng = bench.rng
    coefs = np.zeros((4, 8), dtype=np.int64)
    coefs[0, 3] = 65536
    coefs[1] = (1 << 17) - 1
    config = Config(mode=0, width=4, coarse=rng.integers(0, 8, NARROW_ANTENNAS), coefs=coefs,
                    scales=loud_scales(rng))

    def loud(stamps):
        samples = np.full((stamps.size, 64, 2), -8, dtype=np.int64)
        samples[..., 0] = np.where(rng.random((stamps.size, 64)) < 0.9, -8, 7)
        return samples

    # The input runs on past each stop, and its last beats are presented before it
    sweeper = await sweep_bring_up(bench, config, clamping_bank(rng, width=4), samples=loud, sat_entries=4,
                                   input_gap=-(INPUT_LEAD - 16))
    offsets = [-1, 0, 1]
    labels = [f"{offset:+d} from T_START + 200" for offset in offsets]
    await sweeper.sweep(lambda t_start: t_start + 200, offsets, labels)
    sweeper.finish()
    models = sweeper.check(pinned=("CNT_BF_SAT", "CNT_CLAMP", "SAT_CNT"))
    counts = [model.counters["CNT_BF_SAT"] - (models[k - 1].counters["CNT_BF_SAT"] if k else 0)
              for k, model in enumerate(models)]
    bench.log.info("CNT_BF_SAT of each run in the model: %s", counts)
    assert counts[0] < counts[1] < counts[2], "stimulus: CNT_BF_SAT does not move with the stop"


# A decision whose landing read would come in or after the stop cycle is dropped. The
# decision of the block ending at B lands at read tick B + SK_DECISION_LAT, and that
# tick is read at TB B + SK_DECISION_LAT + READ_LAG.
@bench_test(cycles=30000)
async def test_stop_at_sk_landing(bench):
    rng = bench.rng
    m = 8
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    config = Config(mode=0, coarse=rng.integers(0, 8, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    stuck = int(rng.integers(0, ANTENNAS))
    layers = [{a: Noise(10.0) for a in range(ANTENNAS)}, {stuck: Stuck((3, 3))}]

    def samples(stamps):
        return sk.antenna_samples(rng, stamps, 1, 8, config.coarse, layers)

    sweeper = await sweep_bring_up(bench, config, clamping_bank(rng), sk_plan=plan, samples=samples)
    offsets = [-1, 0, 1]
    labels = ["a cycle before the landing read of block 0", "in the cycle of that read", "in the cycle after it"]
    await sweeper.sweep(lambda t_start: sk.Blocks(t_start, m, 1).decision(0) + READ_LAG, offsets, labels)
    sweeper.finish()
    models = sweeper.check(pinned=("CNT_UNDERRUN", "CNT_CLAMP"))
    counts = [model.sk_registers(record.read[1])[f"SK_CNT[{stuck}]"] for model, record in zip(models, sweeper.stops)]
    assert counts == [0, 0, 1], f"model: SK_CNT of the stuck antenna {counts} after the three stops"


# A timebase load while running stops the datapath as a clear of ENABLE would in the
# cycle after the load. The load's stop cycle falls a cycle either side of the readout
# start of frame g, and two cycles after it, where frame g - 64 is the first to go out.
# Each new run is stopped by ENABLE long before its T_START, and the counters are read
# while it is stopped.
@bench_test(cycles=40000)
async def test_load_at_readout_start_tail(bench):
    rng = bench.rng
    config = Config(role=ROLE_TAIL, position=3, mode=0, coarse=rng.integers(0, 8, ANTENNAS),
                    coefs=random_coefs(rng), scales=loud_scales(rng))
    sweeper = await sweep_bring_up(bench, config, clamping_bank(rng), link=True)
    sweeper.feeder.cancel()
    place = readout_start(config)
    offsets = [-1, 0, 1, 2]
    for offset in offsets:
        g = sweeper.t_start + 128
        sweeper.feed(last=g)
        stop_tb = place(sweeper.t_start) + offset
        value = 512 * ((stop_tb + (1 << 30)) // 512) + 500
        await bench.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
        await bench.write(REGS.TB_ARM, REGS.ARM)
        sweeper.send_input(stop_tb - INPUT_GAP)
        await sweeper.stop_at(stop_tb, f"{offset:+d} from the readout start of g, by a load", load_value=value)
        await sweeper.feeder

        label = f"after the load {offset:+d} from the readout start of g"
        record = await sweeper.stop_at(bench.tb + sweeper.write_lead + 8, label)
        await sweeper.read_stopped(record)
        await sweeper.start_again()
    sweeper.finish()
    models = sweeper.check()
    check_readouts(models, range(0, len(models), 2), config)
