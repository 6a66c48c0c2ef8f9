"""Top-level link tests of ngp_top against the chip model and the lane-level receiver model."""

import cocotb
import numpy as np

from ngp_cover import ResetEdge
from ngp_env import (ANTENNAS, REGS, TX_RESTART_CYCLES, Config, aligner_out_lag, check_stream, model_lags, random_bank,
                     random_coefs, random_samples, random_scales, run_model, sparse_flags, stream, tx_reset_drops)
from ngp_lanes import (LANES, ColumnChecker, FrameSource, LaneChannel, LaneDriver, LaneMonitor, LaneReceiver,
                       classify, with_crc)
from ngp_model import link
from ngp_model.chip import ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, ROLE_TAIL
from ngp_model.frame import Frame
from test_top import SLACK, bench_test, bring_up, check_irq, first_stamp, read_counters, soft

LINK_COUNTERS = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_TX_DROP"]
UP_COUNTERS = ["CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH"]
READOUT_LAG = model_lags()["readout_lag"]

# Row 0 of frame f leaves the aligner in the cycle of TB f + ALIGNER_OUT_LAG
ALIGNER_OUT_LAG = aligner_out_lag()

# A chip upstream sends a frame about one frame of rows after its readout starts,
# because its transmitter waits for the whole frame. We send each frame that long
# after the upstream readout, which leaves about 180 cycles of the 256-cycle hop
# for the lanes, the skew and the receiver.
SEND_DELAY = 70

# The model commits each frame this long before the readout of the frame whose time
# it was sent in, in the middle of the window in which a timely frame can arrive.
COMMIT_MARGIN = 50


# stimulus

def upstream_frame(rng, tick, mode, sender, chips=None, wide=False):
    """A frame as chip sender would send it, with random sums and count sums within the chain's limits."""
    n = 1 << mode
    chips = int(rng.integers(1, sender + 2)) if chips is None else chips
    span = 1 << 23 if wide else 1 << 17
    count_sums = np.zeros(32, dtype=np.int64)
    count_sums[:4 * n] = rng.integers(0, chips * 16 * 64 // n + 1, 4 * n)
    return Frame(tick=tick, mode=mode, chips=chips, up_missing=bool(rng.random() < 0.1),
                 in_missing=bool(rng.random() < 0.2), position=sender,
                 rows=rng.integers(-span, span, (64, 8, 2)), count_sums=count_sums)


def local_config(rng, role, position, mode, **options):
    return Config(role=role, position=position, mode=mode, coarse=rng.integers(0, 40, ANTENNAS),
                  coefs=random_coefs(rng), scales=random_scales(rng), **options)


def send_input(bench, run, last, gaps=0):
    """Input with sparse flags from just before T_START until well past frame last, with gaps runs missing."""
    rng = bench.rng
    n = run.config.n
    lead = int(rng.integers(0, 256)) & ~(n - 1)
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    keep = np.ones(stamps.size, dtype=bool)
    inside = np.flatnonzero((stamps > run.t_start) & (stamps < last))
    for start in rng.choice(inside[:-40], gaps, replace=False) if gaps else ():
        keep[start:start + int(rng.integers(1, 24))] = False
    stamps = stamps[keep]
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size),
                      sparse_flags(rng, stamps.size, 0.002), (1, 120)))


def send_tb(config, tick):
    return tick + config.hold - 256 + READOUT_LAG + SEND_DELAY


# link side of the bench

class Link:
    """Receive lanes fed from the model through a channel, and the transmit lanes checked column by column.

    expected is the lane-level receiver fed with exactly the words driven, in the
    cycles the design samples them, with the receive reset applied.
    """

    def __init__(self, bench, position, channel=True, **channel_options):
        dut = bench.dut
        self.bench = bench
        self.dut = dut
        self.source = FrameSource(sequence=bench.random.randrange(256))
        self.channel = LaneChannel(seed=bench.seed, source=self.source, **channel_options) if channel else None
        self.expected = LaneReceiver(position=position)
        self.rx_reset = False
        self.rx_action = None
        self.driver = LaneDriver(dut.rx_clk, dut.rx_data, dut.rx_ctrl, dut.rx_valid,
                                 source=self.channel or self.source)
        self.driver.tap = self._rx_tap
        self.driver.hook = self._rx_hook
        self.rx_edge = ResetEdge()

        self.checker = ColumnChecker()
        self.checker.cover = bench.cover.link_frame
        self.tx_edge = ResetEdge(window=2)
        self.tx_reset = False
        self.tx_action = None
        self.monitor = LaneMonitor(dut.tx_clk, dut.tx_data, dut.tx_ctrl, dut.tx_valid,
                                   reset=lambda: self.tx_reset, sinks=[self._tx_sink])
        self.slots = {}
        self.feeder = None

    def start(self):
        self.driver.start()
        self.monitor.start()
        return self

    def stop(self):
        self.driver.stop()
        self.monitor.stop()
        if self.feeder is not None and not self.feeder.done():
            self.feeder.cancel()

    # receive side

    def _rx_hook(self, cycle):
        if self.rx_action is not None:
            self.rx_action(cycle)

    def _rx_tap(self, cycle, entries):
        self.bench.cover.lanes("rx", self.rx_edge, self.rx_reset, entries)
        self.expected.feed([None] * LANES if self.rx_reset else entries)

    def set_rx_reset(self, low):
        """Drives i_rx_rst_n for the next rising edge, from within an rx action."""
        self.dut.rx_rst_n.value = 0 if low else 1
        if low and not self.rx_reset:
            self.expected.reset()
        self.rx_reset = low

    def feed(self, frames, config, columns=None, skip=(), slots=None):
        """Sends each upstream frame at its time, columns[tick] in place of the packed frame when given.

        slots[n], when given, is the frame tick whose time frame n takes, so that a
        frame can be sent in another frame's place.
        """
        columns = columns or {}

        async def run():
            for number, frame in enumerate(frames):
                slot = frame.tick if slots is None else slots[number]
                await self.bench.until_tb(send_tb(config, slot))
                if frame.tick in skip:
                    continue
                packed = columns.get(frame.tick) or link.pack_frame(frame)
                self.slots[packed[0], packed[-1]] = slot
                self.source.send(packed, tag=frame.tick)

        self.feeder = cocotb.start_soon(run())
        return self.feeder

    def prepare(self, model):
        """Frames that the lane-level receiver completed, committed at the time of the slot they were sent in."""
        for frame in self.expected.frames:
            slot = self.slots.get((frame.columns[0], frame.columns[-1]))
            commit_tb = None if slot is None else model.readout_tb(slot) - COMMIT_MARGIN
            model.receive(frame.columns, commit_tb)
        model.add_link_events(len(self.expected.align_losses), len(self.expected.overflows),
                              released=len(self.expected.released))

    # transmit side

    def _tx_sink(self, cycle, entries):
        self.bench.cover.lanes("tx", self.tx_edge, self.tx_reset, entries)
        if self.tx_reset:
            self.checker.restart()
        else:
            self.checker.feed(entries)
        if self.tx_action is not None:
            self.tx_action(cycle, entries)

    def set_tx_reset(self, low):
        """Drives i_tx_rst_n for the next rising edge, from within a tx action."""
        self.dut.tx_rst_n.value = 0 if low else 1
        self.tx_reset = low


def link_model(run, bench, end, link_side):
    """The chip model of run with the upstream frames and link events of link_side."""
    model = run.config.model()
    model.enable(run.load)
    assert not run.epochs, "link tests run without epochs"
    for arm_tb, tick, bank in run.switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(bench.model_beats())
    link_side.prepare(model)
    model.run(end)
    return model


async def stop_in_readout(bench, run, last):
    """Clears ENABLE in the middle of the readout of frame last, so that the counters hold frames up to last.

    Frame last itself is cut and never leaves the chip.
    """
    ctrl = await bench.read(REGS.CTRL)
    await bench.until_tb(last + run.config.hold + READOUT_LAG + 24)
    await bench.write(REGS.CTRL, ctrl & ~REGS.CTRL_ENABLE)
    await bench.cycles(600)


# checks

PAYLOAD_FIELDS = (("timestamp", 0, 64), ("mode", 64, 2), ("chips summed", 66, 5), ("upstream missing", 71, 1),
                  ("input missing", 72, 1), ("position", 73, 4), ("reserved [511:77]", 77, 435))


def describe_column(tick, index, expected, actual):
    """Names the fields of one data column that differ."""
    def bits(value, low, width):
        return (value >> low) & ((1 << width) - 1)

    problems = []
    if index == 0:
        for name, low, width in PAYLOAD_FIELDS:
            if bits(expected, low, width) != bits(actual, low, width):
                problems.append(f"{name}: expected {bits(expected, low, width):#x}, got {bits(actual, low, width):#x}")
    elif index == 49:
        for beam in range(32):
            if bits(expected, 15 * beam, 15) != bits(actual, 15 * beam, 15):
                problems.append(f"count sum of beam {beam}: expected {bits(expected, 15 * beam, 15)}, "
                                f"got {bits(actual, 15 * beam, 15)}")
        if bits(expected, 480, 32) != bits(actual, 480, 32):
            problems.append(f"CRC: expected {bits(expected, 480, 32):#010x}, got {bits(actual, 480, 32):#010x}")
    else:
        group, part = (index - 1) // 3, (index - 1) % 3
        for field in range(512 // 24 + 1):
            low = 24 * field
            if low >= 512:
                break
            width = min(24, 512 - low)
            if bits(expected, low, width) != bits(actual, low, width):
                bit = 512 * part + low
                row = 4 * group + bit // 384
                element = (bit % 384) // 48
                part_name = "IQ"[(bit % 48) // 24]
                problems.append(f"row {row} element {element} {part_name}")
    shown = "; ".join(problems[:4])
    more = f" and {len(problems) - 4} more" if len(problems) > 4 else ""
    return f"frame {tick} column {index + 1}: {shown}{more}"


def check_tx_frames(checker, model, first, last):
    """Every frame first..last on the lanes, in order, with a zlib CRC that holds and bit-exact to the model."""
    expected = dict(zip(model.link_ticks, model.link_frames))
    frames = [frame for frame in checker.frames if frame.tick <= last]
    bad_crc = [frame.tick for frame in checker.frames if not frame.crc_ok]
    assert not bad_crc, f"frames {bad_crc[:4]} on the lanes with a CRC that zlib.crc32 does not give"
    ticks = [frame.tick for frame in frames]
    wanted = list(range(first, last + 1, 64))
    assert ticks == wanted, f"frames on the lanes {ticks[:6]}..., expected {first} to {last} in steps of 64 " \
                            f"(missing {sorted(set(wanted) - set(ticks))[:4]}, extra {sorted(set(ticks) - set(wanted))[:4]})"
    differing = []
    for frame in frames:
        for index, (want, got) in enumerate(zip(expected[frame.tick], frame.columns)):
            if want != got:
                differing.append(describe_column(frame.tick, index, want, got))
                break
    assert not differing, f"{differing[0]} ({len(differing)} of {len(frames)} frames differ)"
    return len(frames)


def check_idle_only(checker):
    assert not checker.frames and not checker.data_columns, \
        f"{len(checker.frames)} frames and {checker.data_columns} data columns on the lanes, expected IDLE and ALIGN only"
    assert checker.align_columns and checker.idle_columns, \
        f"{checker.align_columns} ALIGN and {checker.idle_columns} IDLE columns"


def check_columns(checker):
    assert not checker.errors, f"{len(checker.errors)} transmit column errors, first: {checker.errors[0]}"
    assert checker.longest_gap <= 64, f"ALIGN columns {checker.longest_gap} link cycles apart"


async def check_link_counters(bench, model, names=LINK_COUNTERS + UP_COUNTERS):
    """Counters after stop_in_readout, which cuts the model's last frame.

    CNT_UP_MISSING counts local-only frames sent, so the cut frame is not counted
    there, while the other upstream counters count at the start of its readout.
    """
    values = await read_counters(bench, names)
    expected = dict(model.counters)
    cut = model.frames[-1]
    if cut.up_missing and cut.chips == 1:
        expected["CNT_UP_MISSING"] -= 1
    wrong = [f"{name}: read {values[name]}, model {expected[name]}" for name in names if values[name] != expected[name]]
    soft(bench, expect, not wrong, "; ".join(wrong))
    return values


def expect(condition, message):
    assert condition, message


def check_status_running(status):
    """STATUS while timely upstream frames arrive: aligned and no persistent stale upstream."""
    assert status & REGS.STATUS_RX_ALIGNED, f"STATUS {status:#x}: RX_ALIGNED clear while frames arrive"
    assert not status & REGS.STATUS_UP_STALE, f"STATUS {status:#x}: UP_STALE set with every frame on time"


# transmit side

@bench_test(cycles=16000)
async def test_link_head_frames(bench):
    rng = bench.rng
    config = local_config(rng, ROLE_HEAD, 0, 0, irq_enable=REGS.IRQ_TX_DROP)
    side = Link(bench, 1).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(1 << 32, 1 << 40)))
    last = run.t_start + 64 * 24
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    model = link_model(run, bench, last + 64, side)
    soft(bench, check_columns, side.checker)
    soft(bench, check_tx_frames, side.checker, model, run.t_start, last - 64)
    bench.log.info("%d frames on the lanes, longest ALIGN gap %d, %d IDLE columns",
                   len(side.checker.frames), side.checker.longest_gap, side.checker.idle_columns)
    soft(bench, expect, side.checker.idle_columns > 0, "no IDLE column between frames")
    assert not bench.take_packets(), "beam packets in the head role"
    await check_link_counters(bench, model, LINK_COUNTERS)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=16000)
async def test_link_head_frames_mode_3(bench):
    rng = bench.rng
    config = local_config(rng, ROLE_HEAD, 0, 3)
    side = Link(bench, 1).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 20
    send_input(bench, run, last, gaps=4)
    await stop_in_readout(bench, run, last)

    model = link_model(run, bench, last + 64, side)
    flagged = [frame.tick for frame in model.frames if frame.in_missing]
    assert 0 < len(flagged) < len(model.frames), f"stimulus: frames {flagged} with the input-missing flag"
    soft(bench, check_columns, side.checker)
    soft(bench, check_tx_frames, side.checker, model, run.t_start, last - 64)
    await check_link_counters(bench, model, LINK_COUNTERS)
    side.stop()


@bench_test(cycles=16000)
async def test_link_single_ignores_lanes(bench):
    rng = bench.rng
    config = local_config(rng, ROLE_SINGLE, 0, 3, irq_enable=REGS.IRQ_RX_CRC | REGS.IRQ_RX_ALIGN)
    side = Link(bench, 0, bubble_rate=0.02, idle_rate=0.02).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 16

    # frames with errors of every kind, which this role must not even count
    frames = [upstream_frame(rng, tick, 3, 0) for tick in range(run.t_start, last + 1, 64)]
    for number, frame in enumerate(frames):
        lane = number % LANES
        kind = number % 3
        if kind == 0:
            side.channel.flip(lane, 20, int(rng.integers(0, 128)), frame=frame.tick)
        elif kind == 1:
            side.channel.drop(lane, 30, frame=frame.tick)
        else:
            side.channel.flip(lane, 0, 128, frame=frame.tick)
    side.feed(frames, Config(role=ROLE_TAIL, position=1))
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    model = run_model(run.config, run.load, run.switches, bench.model_beats(), last + 64)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, check_columns, side.checker)
    soft(bench, check_idle_only, side.checker)
    assert side.expected.counters["CNT_RX_CRC"] and side.expected.counters["CNT_RX_ALIGN"], \
        f"stimulus: the faults would not have been seen by a receiver ({side.expected.counters})"
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


# receive side

async def summed_run(bench, role, position, mode, frames, channel_options, wide=False, faults=None):
    """Upstream frames every frame time, faults(channel, ticks) placed before they are sent."""
    rng = bench.rng
    config = local_config(rng, role, position, mode,
                          irq_enable=REGS.IRQ_RX_CRC | REGS.IRQ_RX_ALIGN | REGS.IRQ_UP_MISSING | REGS.IRQ_TX_DROP)
    side = Link(bench, position, **channel_options).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * frames
    upstream = [upstream_frame(rng, tick, mode, position - 1, wide=wide) for tick in range(run.t_start, last + 1, 64)]
    if faults is not None:
        faults(side.channel, [frame.tick for frame in upstream])
    side.feed(upstream, config)
    send_input(bench, run, last)

    await bench.until_tb(run.t_start + config.hold + 64 * 4)
    status = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)
    return side, run, last, status


@bench_test(cycles=20000)
async def test_link_tail_sums(bench):
    options = dict(skew=[0, 32, 11, 25], ppm=-300, bubble_rate=0.01, idle_rate=0.01)
    side, run, last, status = await summed_run(bench, ROLE_TAIL, 3, 1, 20, options)
    model = link_model(run, bench, last + 64, side)
    assert len(side.expected.committed) == (last - run.t_start) // 64 + 1, "stimulus: a frame was lost on the lanes"
    assert model.counters["CNT_UP_MATCH"] == (last - run.t_start) // 64 + 1, "stimulus: a frame came too late"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, check_status_running, status)
    soft(bench, check_columns, side.checker)
    soft(bench, check_idle_only, side.checker)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    bench.log.info("channel: skew %s, inserted idles %s, deleted idles %s, bubbles %s", side.channel.skew,
                   side.channel.inserted_idles, side.channel.deleted_idles, side.channel.bubbles)
    side.stop()


@bench_test(cycles=20000)
async def test_link_middle_sums(bench):
    seed_skew = [bench.random.randint(0, 32) for _ in range(LANES)]
    options = dict(skew=seed_skew, ppm=350, bubble_rate=0.02, idle_rate=0.02)
    hit = {}

    def faults(channel, ticks):
        hit["crc"], hit["slip"] = ticks[7], ticks[13]
        channel.flip(1, 33, 90, frame=hit["crc"])
        channel.drop(3, 17, frame=hit["slip"])

    side, run, last, status = await summed_run(bench, ROLE_MIDDLE, 2, 2, 20, options, wide=True, faults=faults)
    model = link_model(run, bench, last + 64, side)
    local_only = [frame.tick for frame in model.frames if frame.chips == 1]
    assert local_only == [hit["crc"], hit["slip"]], f"stimulus: local-only frames {local_only} in the model"
    assert model.counters["CNT_UP_MATCH"] == (last - run.t_start) // 64 - 1, "stimulus: a frame was lost or late"
    soft(bench, check_columns, side.checker)
    soft(bench, check_tx_frames, side.checker, model, run.t_start, last - 64)
    soft(bench, check_status_running, status)
    assert not bench.take_packets(), "beam packets in the middle role"
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=20000)
async def test_link_upstream_mismatch(bench):
    rng = bench.rng
    position = 1
    mode = 1
    config = local_config(rng, ROLE_TAIL, position, mode, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=100, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 22

    # frames sent in the time of another: other mode, stale, far future and early
    slots = list(range(run.t_start, last + 1, 64))
    ticks = list(slots)
    modes = [mode] * len(slots)
    modes[3] = 3
    ticks[6] = slots[6] - 128
    ticks[9] = slots[9] + 1024
    ticks[12] = slots[12] + 128
    upstream = [upstream_frame(rng, tick, m, position - 1) for tick, m in zip(ticks, modes)]
    side.feed(upstream, config, slots=slots)
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    assert len(side.expected.committed) == len(slots), "stimulus: a frame was lost on the lanes"
    model = link_model(run, bench, last + 64, side)
    counts = {name: model.counters[name] for name in UP_COUNTERS}
    assert counts["CNT_UP_MODE"] == 1 and counts["CNT_UP_STALE"] >= 3, f"stimulus: model counters {counts}"
    bench.log.info("model counters %s", counts)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=20000)
async def test_link_late_upstream(bench):
    """Upstream frames one hop late, as when the position is set one too low, show as stale."""
    rng = bench.rng
    position = 1
    config = local_config(rng, ROLE_TAIL, position, 0, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=-50, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 24

    # Each frame arrives between two readouts, well clear of both, and none arrives
    # after the readout of frame last.
    late = 256 + 16
    ticks = list(range(run.t_start, last - late - 63, 64))
    upstream = [upstream_frame(rng, tick, 0, position - 1) for tick in ticks]
    side.feed(upstream, config, slots=[tick + late for tick in ticks])
    send_input(bench, run, last)
    await bench.until_tb(run.t_start + config.hold + READOUT_LAG + 64 * 14)
    status = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)

    assert len(side.expected.committed) == len(ticks), "stimulus: a frame was lost on the lanes"
    model = link_model(run, bench, last + 64, side)
    assert model.counters["CNT_UP_MATCH"] == 0 and model.counters["CNT_UP_STALE"] >= 10, \
        f"stimulus: model counters {model.counters}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, expect, status & REGS.STATUS_UP_STALE, f"STATUS {status:#x}: UP_STALE clear with every frame late")
    await check_link_counters(bench, model)
    side.stop()


# faults on the lanes

def header_error_columns(frame, change):
    """The packed frame with one header field made invalid, and a CRC that holds."""
    columns = link.pack_frame(frame)
    header = columns[0]
    if change == "chips 0":
        header &= ~(0x1F << 66)
    elif change == "chips 16":
        header = header & ~(0x1F << 66) | 16 << 66
    elif change == "position":
        header ^= 1 << 73
    elif change == "reserved":
        header |= 1 << 300
    columns[0] = header
    return with_crc(columns)


@bench_test(cycles=24000)
async def test_link_bad_frames(bench):
    rng = bench.rng
    position = 1
    config = local_config(rng, ROLE_TAIL, position, 0,
                          irq_enable=REGS.IRQ_RX_CRC | REGS.IRQ_RX_ALIGN | REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=200, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 50
    upstream = [upstream_frame(rng, tick, 0, position - 1) for tick in range(run.t_start, last + 1, 64)]

    # one fault every third frame, so that each hit frame has good neighbours
    channel = side.channel
    columns = {}
    faults = {}
    plan = ["payload bit", "slip back", "slip forward", "ALIGN control bit", "chips 0", "chips 16", "position",
            "reserved", "trailer bit", "extra word", "data control bit", "keep-alive ALIGN", "ALIGN lane index",
            "IDLE bit", "lost columns", "sequence restart"]
    restarts = set()
    for number, kind in enumerate(plan):
        frame = upstream[2 + 3 * number]
        tick = frame.tick
        lane = int(rng.integers(0, LANES))
        faults[tick] = kind
        if kind == "payload bit":
            channel.flip(lane, int(rng.integers(2, 50)), int(rng.integers(0, 128)), frame=tick)
        elif kind == "slip back":
            channel.drop(lane, int(rng.integers(1, 50)), frame=tick)
        elif kind == "slip forward":
            channel.repeat(lane, int(rng.integers(1, 50)), frame=tick)
        elif kind == "ALIGN control bit":
            channel.flip(lane, 0, 128, frame=tick)
        elif kind in ("chips 0", "chips 16", "position", "reserved"):
            columns[tick] = header_error_columns(frame, kind)
        elif kind == "trailer bit":
            channel.flip(lane, 50, 96 + int(rng.integers(0, 32)) if lane == 3 else int(rng.integers(0, 96)),
                         frame=tick)
        elif kind == "extra word":
            channel.insert(lane, int(rng.integers(1, 50)), frame=tick)
        elif kind == "data control bit":
            channel.flip(lane, int(rng.integers(2, 50)), 128, frame=tick)
        elif kind == "keep-alive ALIGN":
            channel.flip(lane, 64, 128, frame=tick)
        elif kind == "ALIGN lane index":
            channel.flip(lane, 0, 8 + int(rng.integers(0, 8)), frame=tick)
        elif kind == "IDLE bit":
            channel.flip(lane, 56, int(rng.integers(8, 128)), frame=tick)
        elif kind == "lost columns":
            for each in range(LANES):
                channel.drop(each, 30, length=10, frame=tick)
        elif kind == "sequence restart":
            restarts.add(tick)

    # the sequence restarts after a frame, as after a reset of the upstream transmitter
    def action(cycle):
        for tick in list(restarts):
            start = side.source.starts.get(tick)
            if start is not None and side.source.cycle - start == 55:
                side.source.sequence = (side.source.sequence + 101) % 256
                restarts.discard(tick)

    side.rx_action = action
    side.feed(upstream, config, columns)
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    # stimulus: each fault costs its own frame, except those that a receiver must ride through
    committed = {frame.tick for frame in side.expected.committed}
    lost = sorted(tick for tick in range(run.t_start, last + 1, 64) if tick not in committed)
    survived = ("data control bit", "keep-alive ALIGN", "IDLE bit", "sequence restart")
    wanted = sorted(tick for tick, kind in faults.items() if kind not in survived)
    assert lost == wanted, f"stimulus: frames {lost} lost on the lanes, expected {wanted}"
    bench.log.info("faults: %s", [(kind, tick) for tick, kind in sorted(faults.items())])
    bench.log.info("expected receiver counters %s", side.expected.counters)

    model = link_model(run, bench, last + 64, side)
    missing = [frame.tick for frame in model.frames if frame.up_missing and frame.chips == 1]
    assert missing == wanted, f"model: local-only frames {missing}, expected {wanted}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    soft(bench, check_columns, side.checker)
    side.stop()


@bench_test(cycles=24000)
async def test_link_lane_dark(bench):
    rng = bench.rng
    position = 1
    config = local_config(rng, ROLE_TAIL, position, 0, irq_enable=REGS.IRQ_RX_ALIGN | REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=-150, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 26
    upstream = [upstream_frame(rng, tick, 0, position - 1) for tick in range(run.t_start, last + 1, 64)]
    target = upstream[6].tick
    dark_lane = int(rng.integers(0, LANES))
    dark_cycles = 420
    marks = {}

    def action(cycle):
        start = side.source.starts.get(target)
        if start is not None and "dark" not in marks and side.source.cycle - start >= 24:
            side.channel.darken(dark_lane, dark_cycles)
            marks["dark"] = cycle

    side.rx_action = action
    side.feed(upstream, config)
    send_input(bench, run, last)

    # the receiver searches once a FIFO has overflowed, and aligns again after the lane returns
    while "dark" not in marks:
        await bench.cycles(16)
    await bench.cycles(300)
    dark_status = await bench.read(REGS.STATUS)
    expected_aligned = side.expected.aligned
    await stop_in_readout(bench, run, last)
    after_status = await bench.read(REGS.STATUS)

    committed = {frame.tick for frame in side.expected.committed}
    lost = [tick for tick in range(run.t_start, last + 1, 64) if tick not in committed]
    bench.log.info("lane %d dark for %d cycles: frames %s lost, overflows %s, losses %s", dark_lane, dark_cycles,
                   lost, side.expected.overflows, len(side.expected.align_losses))
    assert side.expected.overflows and lost and lost[-1] < last - 64 * 4, \
        "stimulus: the dark lane should overflow the others and cost a few frames"

    model = link_model(run, bench, last + 64, side)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    assert not expected_aligned, "stimulus: the lane-level model is aligned while the lane is dark"
    soft(bench, expect, not dark_status & REGS.STATUS_RX_ALIGNED,
         f"STATUS {dark_status:#x} during the dark lane, expected RX_ALIGNED clear")
    soft(bench, expect, after_status & REGS.STATUS_RX_ALIGNED, f"STATUS {after_status:#x} after the lane returned")
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


# resets of one link domain

@bench_test(cycles=20000)
async def test_link_rx_reset(bench):
    rng = bench.rng
    position = 1
    config = local_config(rng, ROLE_TAIL, position, 1, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, channel=False).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 20
    upstream = [upstream_frame(rng, tick, 1, position - 1) for tick in range(run.t_start, last + 1, 64)]

    # The reset hits column 25 of frame cut and ends when frame first is due, whose
    # ALIGN column is on the lanes in the first cycle after the reset.
    cut, skipped, first = upstream[8], upstream[9], upstream[10]
    marks = {}
    due = {}

    def action(cycle):
        start = side.source.starts.get(cut.tick)
        if "low" not in marks and start is not None and side.source.cycle - start >= 25:
            side.set_rx_reset(True)
            marks["low"] = cycle
        elif "low" in marks and "high" not in marks and due.get("first"):
            side.set_rx_reset(False)
            assert side.source.idle, "frame cut still on the lanes at the end of the reset"
            side.source.send(link.pack_frame(first), tag=first.tick)
            marks["high"] = cycle

    side.rx_action = action
    side.feed(upstream, config, skip=(skipped.tick, first.tick))
    send_input(bench, run, last)

    await bench.until_tb(send_tb(config, skipped.tick) + 20)
    in_reset = await bench.read(REGS.STATUS)
    await bench.until_tb(send_tb(config, first.tick))
    due["first"] = True
    while "high" not in marks:
        await bench.cycles(1)
    await bench.cycles(40)
    after_reset = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)

    assert side.source.starts[first.tick] == marks["high"], "stimulus: frame first did not start with the reset's end"
    committed = {frame.tick for frame in side.expected.committed}
    assert first.tick in committed and cut.tick not in committed, "stimulus: the reset did not fall as planned"
    model = link_model(run, bench, last + 64, side)
    missing = [frame.tick for frame in model.frames if frame.chips == 1]
    assert missing == [cut.tick, skipped.tick], f"model: local-only frames {missing}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, expect, in_reset & REGS.STATUS_RX_IN_RESET, f"STATUS {in_reset:#x} during the receive reset")
    soft(bench, expect, not after_reset & REGS.STATUS_RX_IN_RESET, f"STATUS {after_reset:#x} after the receive reset")
    await check_link_counters(bench, model)
    side.stop()


def check_after_tx_reset(cycles):
    """IDLE columns from the first cycle after a transmit reset, then ALIGN with sequence 0 within five cycles."""
    kinds = []
    for entries in cycles:
        if any(entry is None for entry in entries):
            kinds.append("invalid")
            continue
        kind = {classify(*entry)[0] for entry in entries}
        kinds.append(kind.pop() if len(kind) == 1 else "mixed")
        if kinds[-1] == "ALIGN":
            sequences = {classify(*entry)[2] for entry in entries}
            assert sequences == {0}, f"first ALIGN column after the transmit reset has sequence numbers {sequences}"
            break
    assert "ALIGN" in kinds[:5] and set(kinds[:-1]) <= {"IDLE"}, \
        f"columns after the transmit reset: {kinds}, expected IDLE from the first cycle and ALIGN within five"


@bench_test(cycles=20000)
async def test_link_tx_reset(bench):
    rng = bench.rng
    config = local_config(rng, ROLE_HEAD, 0, 0, irq_enable=REGS.IRQ_TX_DROP)
    side = Link(bench, 1).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 24
    send_input(bench, run, last)

    # The reset starts at a row of frame cut and ends at a row of the frame
    # spans later, each far enough from a frame edge that the restart bound
    # decides every frame
    cut = run.t_start + 64 * 8
    spans = int(rng.integers(2, 4))
    low_target = cut + ALIGNER_OUT_LAG + int(rng.integers(16, 31))
    high_target = cut + 64 * spans + ALIGNER_OUT_LAG + int(rng.integers(4, 28))
    marks = {}

    def action(cycle, entries):
        if "low" not in marks and bench.tb is not None and bench.tb >= low_target:
            side.set_tx_reset(True)
            marks["low"] = cycle
            marks["low_tb"] = bench.tb
        elif "low" in marks and "high" not in marks and bench.tb >= high_target:
            side.set_tx_reset(False)
            marks["high"] = cycle
            marks["high_tb"] = bench.tb
        elif "high" in marks and marks["high"] < cycle <= marks["high"] + 8:
            marks.setdefault("after", []).append(entries)

    side.tx_action = action
    while "low" not in marks:
        await bench.cycles(4)
    await bench.cycles(40)
    in_reset = await bench.read(REGS.STATUS)
    while len(marks.get("after", ())) < 8:
        await bench.cycles(4)
    await bench.cycles(40)
    after_reset = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)

    wanted = list(range(run.t_start, last, 64))
    counted, undecided = tx_reset_drops(wanted, ALIGNER_OUT_LAG, marks["low_tb"], marks["high_tb"])
    assert not undecided, f"stimulus: frames {undecided} start or end within the restart bound of a reset edge"
    assert len(counted) == spans + 1, f"stimulus: frames {counted} counted"
    model = link_model(run, bench, last + 64, side)
    sent = [frame.tick for frame in side.checker.frames]
    gone = [tick for tick in wanted if tick not in sent]
    bench.log.info("transmit reset at TB %d to %d (%d link cycles): frames %s not sent, %s counted",
                   marks["low_tb"], marks["high_tb"], marks["high"] - marks["low"], gone, counted)
    soft(bench, check_columns, side.checker)
    assert gone and gone == list(range(gone[0], gone[-1] + 1, 64)), f"frames not sent: {gone}"
    sent_counted = [tick for tick in counted if tick in sent]
    assert not sent_counted, f"frames {sent_counted} sent, which the transmit reset drops"
    late = [tick for tick in gone if tick + ALIGNER_OUT_LAG >= marks["high_tb"] + TX_RESTART_CYCLES]
    assert not late, f"frames {late} leaving the aligner after the crossing FIFO's restart were not sent"

    expected = dict(zip(model.link_ticks, model.link_frames))
    differing = [frame.tick for frame in side.checker.frames
                 if frame.tick in expected and frame.columns != expected[frame.tick]]
    soft(bench, expect, not differing, f"frames {differing[:4]} differ from the model around the transmit reset")
    soft(bench, check_after_tx_reset, marks["after"])
    soft(bench, expect, in_reset & REGS.STATUS_TX_IN_RESET, f"STATUS {in_reset:#x} during the transmit reset")
    soft(bench, expect, not after_reset & REGS.STATUS_TX_IN_RESET, f"STATUS {after_reset:#x} after the transmit reset")
    drops = await bench.read(REGS.CNT_TX_DROP)
    soft(bench, expect, drops == len(counted),
         f"CNT_TX_DROP {drops}, expected {len(counted)} for frames {counted} around the transmit reset")
    status = await bench.read(REGS.IRQ_STATUS)
    soft(bench, expect, status & REGS.IRQ_TX_DROP, f"IRQ_STATUS {status:#x} without TX_DROP after dropped frames")
    side.stop()
