"""Top-level limits: lane skew over its whole range, a full upstream buffer and the end of the table address space."""

import cocotb

from ngp_env import DECERR, OKAY, RESP_NAMES, REGS, Config, check_stream, random_bank
from ngp_model.chip import ROLE_TAIL
from test_link import (READOUT_LAG, Link, check_columns, check_irq, check_link_counters, check_status_running, link_model,
                       local_config, send_input, send_tb, stop_in_readout, summed_run, upstream_frame)
from test_top import bench_test, bring_up, soft

# Each lane takes a skew in every bin from 0 to 32 link cycles over the steps, and
# every step has a lane at 0, so the skews are also the lanes' skews behind the earliest.
SKEW_STEPS = ([0, 5, 13, 21], [5, 0, 21, 28], [13, 21, 0, 32], [21, 28, 32, 0], [28, 32, 28, 0],
              [32, 0, 5, 13], [0, 13, 0, 5])
FRAMES_PER_STEP = 3

UPSTREAM_FRAMES = 6


@bench_test(cycles=20000)
async def test_link_lane_skew_steps(bench):
    """The lane skews change between frames, and every frame is still received and summed."""
    position, mode = 1, 2
    config = Config(role=ROLE_TAIL, position=position, mode=mode)
    steps = []

    def schedule(channel, ticks):
        async def run():
            for number, skews in enumerate(SKEW_STEPS[1:], 1):
                await bench.until_tb(send_tb(config, ticks[FRAMES_PER_STEP * number]) - 8)
                for lane, skew in enumerate(skews):
                    channel.set_skew(lane, skew)
                steps.append(list(channel.skew))

        cocotb.start_soon(run())

    options = dict(skew=list(SKEW_STEPS[0]), ppm=250, bubble_rate=0.01, idle_rate=0.01)
    frames = FRAMES_PER_STEP * len(SKEW_STEPS) + 1
    side, run, last, status = await summed_run(bench, ROLE_TAIL, position, mode, frames, options, faults=schedule)
    assert steps == [list(skews) for skews in SKEW_STEPS[1:]], f"stimulus: skew steps {steps}"

    model = link_model(run, bench, last + 64, side)
    count = (last - run.t_start) // 64 + 1
    assert len(side.expected.committed) == count, "stimulus: a frame was lost on the lanes"
    assert model.counters["CNT_UP_MATCH"] == count, "stimulus: a frame came too late"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, check_status_running, status)
    soft(bench, check_columns, side.checker)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=20000)
async def test_link_upstream_burst_at_window_edge(bench):
    """Seven upstream frames in one burst while the buffer is empty. The first is stamped 384 ticks after
    the frame just read out, so it stays at the head of the queue and holds every frame behind it until
    its own readout. Six frames take the slots and the seventh finds the buffer full."""
    rng = bench.rng
    position = 1
    config = local_config(rng, ROLE_TAIL, position, 0, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=100, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    edge = run.t_start + 64 * 4
    last = edge + 64 * 18
    upstream = [upstream_frame(rng, tick, 0, position - 1) for tick in range(run.t_start, last + 1, 64)]
    burst = [frame for frame in upstream if edge + 384 <= frame.tick < edge + 384 + 64 * (UPSTREAM_FRAMES + 1)]
    after = [frame for frame in upstream if frame.tick >= burst[-1].tick + 64]
    before = [frame for frame in upstream if frame.tick < edge]

    # The burst starts 10 cycles into the readout of frame edge, when its slot has been freed,
    # and its seventh frame arrives about 320 cycles later, well before the first match of the
    # burst ends at the readout of frame edge + 384, 448 cycles on.
    burst_slot = edge + 10 - (send_tb(config, edge) - (edge + config.hold + READOUT_LAG))
    slots = [frame.tick for frame in before] + [burst_slot] * len(burst) + [frame.tick for frame in after]
    side.feed(before + burst + after, config, slots=slots)
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    model = link_model(run, bench, last + 64, side)
    sent = len(before) + len(burst) + len(after)
    assert len(side.expected.committed) == sent, "stimulus: a frame was lost on the lanes"
    assert model.counters["CNT_UP_FULL"] == 1, f"model: CNT_UP_FULL {model.counters['CNT_UP_FULL']}, expected 1"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=20000)
async def test_link_upstream_burst_before_readout(bench):
    """Ten upstream frames stamped from T_START on, in one burst before the first readout of the run.
    The model takes T_START as the next readout's frame, keeps six and finds the buffer full for four."""
    rng = bench.rng
    position = 4
    config = local_config(rng, ROLE_TAIL, position, 0, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, ppm=100, bubble_rate=0.01, idle_rate=0.01).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 16
    upstream = [upstream_frame(rng, tick, 0, position - 1) for tick in range(run.t_start, last + 1, 64)]

    # The burst is sent from T_START + 64 and takes about 470 cycles, while the first
    # readout starts at T_START + 1024 plus the pipeline, so no slot is freed meanwhile.
    burst = 10
    burst_slot = run.t_start + 64 - (send_tb(config, run.t_start) - run.t_start)
    slots = [burst_slot] * burst + [frame.tick for frame in upstream[burst:]]
    side.feed(upstream, config, slots=slots)
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)

    model = link_model(run, bench, last + 64, side)
    assert len(side.expected.committed) == len(upstream), "stimulus: a frame was lost on the lanes"
    assert model.counters["CNT_UP_FULL"] == burst - UPSTREAM_FRAMES, \
        f"model: CNT_UP_FULL {model.counters['CNT_UP_FULL']}, expected {burst - UPSTREAM_FRAMES}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


@bench_test(cycles=2000)
async def test_table_end_decerr(bench):
    """Reads and writes at and above the end of the table space answer DECERR, and the gains below it are kept."""
    data = b"\x3c" * 8
    for address in (REGS.TBL_END, REGS.TBL_END + 0x18, 0xFFF8):
        resp = await bench.write_table_raw(address, data)
        assert resp == DECERR, f"table write at {address:#06x} answered {RESP_NAMES[resp]}, expected DECERR"
        _, resp = await bench.read_table(address, 1)
        assert resp == DECERR, f"table read at {address:#06x} answered {RESP_NAMES[resp]}, expected DECERR"
    last_gain = REGS.TBL_END - 8
    await bench.write_table({last_gain: 0x1234_5678})
    words, resp = await bench.read_table(last_gain, 1)
    assert resp == OKAY and words == [0x1234_5678], f"last gain reads {[hex(w) for w in words]}, {RESP_NAMES[resp]}"
