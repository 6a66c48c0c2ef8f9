"""Link clocks that the role leaves idle, from power-up or stopped in a state that a reset would clear."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from ngp_env import CORE_PERIOD_PS, LINK_PERIOD_PS, REGS, Bench, Config, aligner_out_lag, check_stream, irq_bits, \
    random_bank, release_reset, run_model
from ngp_lanes import LANES, ColumnChecker, LaneMonitor
from ngp_model import link
from ngp_model.chip import ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, ROLE_TAIL
from test_link import LINK_COUNTERS, UP_COUNTERS, Link, check_columns, check_link_counters, check_tx_frames, expect, \
    link_model, local_config, send_input, stop_in_readout, upstream_frame
from test_top import bench_test, bring_up, check_irq, read_counters, soft

LINK_IRQS = irq_bits(["RX_ALIGN", "RX_CRC", "UP_MISSING", "TX_DROP"])
RUN_FRAMES = 12
ALIGNER_OUT_LAG = aligner_out_lag()


class IdleClockBench(Bench):
    """The top bench with a handle on each clock, so that a link clock can stay idle or be stopped."""

    async def start(self, idle=()):
        dut = self.dut
        self.drive_idle()
        dut.sync.value = 0
        self.clocks = {}

        async def clock(name, period, phase):
            await Timer(phase, "ps")
            self.clocks[name] = Clock(getattr(dut, name), period, "ps")
            self.clocks[name].start(start_high=False)

        # An idle clock is held low with its reset released, so its domain keeps whatever it holds
        for name, period in (("clk", CORE_PERIOD_PS), ("rx_clk", LINK_PERIOD_PS), ("tx_clk", LINK_PERIOD_PS)):
            phase = self.random.randrange(1, period)
            if name in idle:
                getattr(dut, name).value = 0
                getattr(dut, name.replace("clk", "rst_n")).value = 1
            else:
                cocotb.start_soon(clock(name, period, phase))
        self.attach()

        await RisingEdge(dut.clk)
        links = [cocotb.start_soon(release_reset(getattr(dut, name), getattr(dut, name.replace("clk", "rst_n")),
                                                 self.random.randint(8, 24)))
                 for name in ("rx_clk", "tx_clk") if name not in idle]
        await self._reset_plan(self.random.randint(8, 24), None)
        for task in links:
            await task
        await self.cycles(4)

    def stop_clock(self, name):
        """Stops a running link clock for good. Call it at a falling edge, so the clock stays low."""
        self.clocks.pop(name).stop()
        getattr(self.dut, name).value = 0


def idle_test(cycles, idle=()):
    """A cocotb test on its own fixed seed, with the clocks in idle never started."""
    return bench_test(cycles, IdleClockBench, idle=idle)


# adverse states of a link domain

async def stop_receiver_aligned(bench, position, mode, send_tb=None):
    """Stops i_rx_clk with the receiver of a middle or tail chip aligned on a clean stream, in the middle
    of a frame and a few link cycles after the verdict of a frame with a CRC error.

    An alignment loss and a lane overflow come first, so every receive event counter is off zero. The
    frames start at TB send_tb when it is given."""
    rng = bench.rng
    side = Link(bench, position, skew=[int(rng.integers(0, 9)) for _ in range(LANES)])
    side.driver.start()
    await bench.cycles(300)
    assert side.expected.aligned, "stimulus: the lane-level receiver is not aligned on the idle link"

    first = 64 * int(rng.integers(1 << 20, 1 << 30))
    frames = [upstream_frame(rng, first + 64 * number, mode, position - 1) for number in range(18)]
    ticks = [frame.tick for frame in frames]
    lost, dark, bad = ticks[0], ticks[3], ticks[14]
    side.channel.flip(int(rng.integers(0, LANES)), 0, 128, frame=lost)
    side.channel.flip(int(rng.integers(0, LANES)), int(rng.integers(2, 49)), int(rng.integers(0, 128)), frame=bad)
    dark_lane = int(rng.integers(0, LANES))
    delay = int(rng.integers(3, 7))
    marks = {}

    def action(cycle):
        start = side.source.starts.get(dark)
        if "dark" not in marks and start is not None and side.source.cycle - start >= 10:
            side.channel.darken(dark_lane, 300)
            marks["dark"] = cycle
        verdicts = [frame.start for frame in side.expected.rejected if frame.tick == bad]
        if "stop" not in marks and verdicts and cycle >= verdicts[0] + delay:
            bench.stop_clock("rx_clk")
            marks["stop"] = cycle
            marks["aligned"] = side.expected.aligned
            marks["columns"] = None if side.expected.frame is None else len(side.expected.frame)

    side.rx_action = action
    if send_tb is not None:
        await bench.until_tb(send_tb)
    for frame in frames:
        side.source.send(link.pack_frame(frame), tag=frame.tick)
    while "stop" not in marks:
        await bench.cycles(4)
    side.stop()

    counts = side.expected.counters
    assert counts["CNT_RX_ALIGN"] and counts["CNT_RX_LANE_OVF"] and counts["CNT_RX_CRC"], \
        f"stimulus: receive events {counts} before the stop"
    assert marks["aligned"] and marks["columns"], \
        f"stimulus: i_rx_clk stopped with the receiver aligned {marks['aligned']}, {marks['columns']} data columns " \
        f"into a frame"
    bench.log.info("i_rx_clk stopped at TB %s, %d link cycles after a CRC verdict and %d data columns into a "
                   "frame, receive events %s", bench.tb, delay, marks["columns"], counts)


async def check_stopped_aligned(bench):
    status = await bench.read(REGS.STATUS)
    assert status & REGS.STATUS_RX_ALIGNED, f"stimulus: STATUS {status:#x} with the receiver stopped aligned"


async def stop_transmitter_mid_frame(bench, hold, ready=lambda: True):
    """Stops i_tx_clk 10 to 24 data columns into a frame on the lanes of a running head or middle chip,
    once ready() holds, while the next frame's rows are going into the crossing FIFO.

    The caller resets the core at once, before the next frame's last row leaves the aligner, because a
    transmitter that a running head or middle chip still feeds is below the rated link clock."""
    rng = bench.rng
    checker = ColumnChecker()
    column = int(rng.integers(10, 25))
    marks = {}

    def sink(cycle, entries):
        if "stop" in marks:
            return
        checker.feed(entries)
        if ready() and checker.frames and checker.frame is not None and len(checker.frame) == column:
            bench.stop_clock("tx_clk")
            marks["stop"] = cycle
            marks["tb"] = bench.tb
            marks["tick"] = (checker.frame[0] & ((1 << 64) - 1)) + 64

    dut = bench.dut
    monitor = LaneMonitor(dut.tx_clk, dut.tx_data, dut.tx_ctrl, dut.tx_valid, sinks=[sink]).start()
    while "stop" not in marks:
        await bench.cycles(2)
    monitor.stop()
    assert not checker.errors, f"stimulus: transmit column errors before the stop, first {checker.errors[0]}"
    rows = marks["tb"] - (marks["tick"] + hold + ALIGNER_OUT_LAG)
    assert 4 <= rows <= 40, f"stimulus: {rows} rows of frame {marks['tick']} out of the aligner at the stop"
    bench.log.info("i_tx_clk stopped at TB %d, %d data columns into frame %d, with %d rows of the next frame out "
                   "of the aligner", marks["tb"], column, len(checker.frames), rows)


# checks

def status_while(running, aligned=False):
    """STATUS of a run with its first table switch landed, no epoch or load pending and both link resets high."""
    value = REGS.STATUS_TB_RUNNING | REGS.STATUS_ACTIVE_BANK | REGS.STATUS_TABLE_VALID
    if running:
        value |= REGS.STATUS_RUNNING
    if aligned:
        value |= REGS.STATUS_RX_ALIGNED
    return value


def check_status(bench, status, wanted, when):
    soft(bench, expect, status == wanted, f"STATUS {status:#x} {when}, expected {wanted:#x}")


async def reset_and_check(bench):
    """Core reset, then STATUS, IRQ_STATUS and the link-fed counters at their reset values."""
    bench.take_packets()
    await bench.reset_core()
    bench.clear_accepted()
    await bench.cycles(40)
    check_status(bench, await bench.read(REGS.STATUS), 0, "after the core reset")
    counters = await read_counters(bench, LINK_COUNTERS + UP_COUNTERS)
    wrong = [f"{name} {value}" for name, value in counters.items() if value]
    soft(bench, expect, not wrong, f"after the core reset {', '.join(wrong)}, expected 0")
    irq = await bench.read(REGS.IRQ_STATUS)
    soft(bench, expect, irq == 0, f"IRQ_STATUS {irq:#x} after the core reset, expected 0")


async def run_with_reads(bench, config, side=None):
    """A run started as software starts one: tables written and switched in, timebase loaded, ENABLE set,
    input flowing, and with side an upstream frame sent on time for every frame. STATUS is read four times
    while running and once after the stop."""
    rng = bench.rng
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * RUN_FRAMES
    if side is not None:
        side.feed([upstream_frame(rng, tick, config.mode, config.position - 1)
                   for tick in range(run.t_start, last + 1, 64)], config)
    send_input(bench, run, last)

    def aligned():
        return side is not None and side.expected.aligned

    for frame in (1, 4, 7, 10):
        await bench.until_tb(run.t_start + config.hold + 64 * frame + 20)
        status = await bench.read(REGS.STATUS)
        check_status(bench, status, status_while(True, aligned()), f"while running, frame {frame}")
    await stop_in_readout(bench, run, last)
    status = await bench.read(REGS.STATUS)
    check_status(bench, status, status_while(False, aligned()), "after the stop")
    return run, last


async def check_head_run(bench):
    """Head role at mode 2 with frames checked on the lanes."""
    config = local_config(bench.rng, ROLE_HEAD, 0, 2, irq_enable=LINK_IRQS)
    side = Link(bench, 1, channel=False)
    side.monitor.start()
    run, last = await run_with_reads(bench, config)
    model = run_model(run.config, run.load, run.switches, bench.model_beats(), last + 64)
    soft(bench, check_columns, side.checker)
    soft(bench, check_tx_frames, side.checker, model, run.t_start, last - 64)
    soft(bench, expect, not bench.take_packets(), "beam packets in the head role")
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


async def check_single_run(bench):
    """Single role at mode 2 with the beam packets checked."""
    config = local_config(bench.rng, ROLE_SINGLE, 0, 2, irq_enable=LINK_IRQS)
    run, last = await run_with_reads(bench, config)
    model = run_model(run.config, run.load, run.switches, bench.model_beats(), last + 64)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)


async def check_tail_run(bench, position=1):
    """Tail role at mode 2 with an upstream frame on time for every frame and the beam packets checked."""
    config = local_config(bench.rng, ROLE_TAIL, position, 2, irq_enable=LINK_IRQS)
    side = Link(bench, position, ppm=100, bubble_rate=0.01, idle_rate=0.01)
    side.driver.start()
    run, last = await run_with_reads(bench, config, side)
    model = link_model(run, bench, last + 64, side)
    assert model.counters["CNT_UP_MATCH"] == RUN_FRAMES + 1, \
        f"stimulus: {model.counters['CNT_UP_MATCH']} upstream frames added in the model"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


# tests

@idle_test(cycles=8000, idle=("rx_clk",))
async def test_head_rx_clock_idle_from_power_up(bench):
    """i_rx_clk never runs: after a core reset a head run shows STATUS, the counters and the frames on the
    lanes as specified, whatever state the receive domain started in."""
    await reset_and_check(bench)
    await check_head_run(bench)


@idle_test(cycles=8000, idle=("rx_clk", "tx_clk"))
async def test_single_link_clocks_idle_from_power_up(bench):
    """Neither link clock ever runs: after a core reset a single run shows STATUS, the counters and the
    packets as specified."""
    await reset_and_check(bench)
    await check_single_run(bench)


@idle_test(cycles=9000, idle=("tx_clk",))
async def test_tail_tx_clock_idle_from_power_up(bench):
    """i_tx_clk never runs: after a core reset a tail run at position 1 shows STATUS, the counters and the
    packets as specified."""
    await reset_and_check(bench)
    await check_tail_run(bench)


@idle_test(cycles=12000)
async def test_tail_tx_clock_stopped_mid_frame(bench):
    """A head chip's transmitter stopped mid-frame with the next frame going into the crossing FIFO, then a
    core reset and a tail run at position 1 with upstream frames on time: STATUS, the counters and the
    packets are the model's."""
    rng = bench.rng
    await bring_up(bench, Config(role=ROLE_HEAD), None, int(rng.integers(0, 1 << 40)))
    await stop_transmitter_mid_frame(bench, 0)
    await reset_and_check(bench)
    await check_tail_run(bench)


@idle_test(cycles=12000)
async def test_head_rx_clock_stopped_aligned(bench):
    """A middle chip's receiver stopped aligned, mid-frame and just after a CRC error, then a core reset and
    a head run: STATUS shows RX_ALIGNED clear, no receive or upstream event is counted and the frames on
    the lanes are the model's."""
    await bench.write(REGS.CTRL, Config(role=ROLE_MIDDLE, position=1).ctrl)
    await stop_receiver_aligned(bench, 1, 2)
    await check_stopped_aligned(bench)
    await reset_and_check(bench)
    await check_head_run(bench)


@idle_test(cycles=12000)
async def test_single_link_clocks_stopped(bench):
    """A running middle chip with its receiver stopped aligned and then its transmitter stopped mid-frame,
    then a core reset and a single run: STATUS, the link-fed counters and the packets are the model's."""
    rng = bench.rng
    middle = Config(role=ROLE_MIDDLE, position=1)
    run = await bring_up(bench, middle, None, int(rng.integers(0, 1 << 40)))
    receiver = cocotb.start_soon(stop_receiver_aligned(bench, middle.position, middle.mode, run.t_start))
    await stop_transmitter_mid_frame(bench, middle.hold, receiver.done)
    await receiver
    await check_stopped_aligned(bench)
    await reset_and_check(bench)
    await check_single_run(bench)
