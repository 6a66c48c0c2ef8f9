"""Upstream frames of a tail across a quick restart, a timebase load while running, and the hold after a load."""

from dataclasses import replace

import numpy as np

from ngp_ctrl_write import WRITE_WINDOW, busy_phases, clear_tb, write_ctrl_at
from ngp_env import REGS, check_stream, random_bank, random_samples, read_counters, stream
from ngp_model.chip import ROLE_TAIL
from ngp_model.link import check_frame, pack_frame
from ngp_runs import output_lags
from test_link import COMMIT_MARGIN, UP_COUNTERS, Link, check_link_counters, expect, local_config, send_input, \
    stop_in_readout, upstream_frame
from test_stop_restart import CROSSING, LaneTimes, window_models
from test_top import SLACK, bench_test, bring_up, check_irq, first_stamp, soft

POSITION = 2
MODE = 1
RESTART_CYCLES = 30
FIRST_RUN_FRAMES = 5
SECOND_RUN_FRAMES = 6


def clean_frames(rng, ticks, mode, sender):
    """Upstream frames without the upstream-missing flag, so that a local-only frame shows in the header."""
    return [replace(upstream_frame(rng, tick, mode, sender), up_missing=False) for tick in ticks]


def send_segment(bench, config, t_start, end_tb, lead):
    """Input for the run from t_start, presented up to TB end_tb."""
    n = config.n
    first = max(first_stamp(bench, lead, n), t_start - n * (int(np.max(config.coarse)) + 64))
    stamps = np.arange(first, end_tb + lead, n)
    bench.send(stream(bench.rng, stamps, n, lead, random_samples(bench.rng, stamps.size), None, (1, 64)))


def plan_stop(t_start, timing, phases):
    """A stop just after the readout of some frame, clear of the busy phases, whose restart
    RESTART_CYCLES later writes ENABLE within one 512-tick block."""
    frame = t_start + 64 * (FIRST_RUN_FRAMES - 1)
    while True:
        stop = clear_tb(timing.readout_tb(frame) + 8, phases)
        start = stop + RESTART_CYCLES
        if stop < timing.readout_tb(frame + 64) - WRITE_WINDOW and start % 512 < 512 - 2 * WRITE_WINDOW:
            return frame, stop
        frame += 64


def stopped_model(run, beats, stop, load=False):
    model = run.config.model()
    for name, value in output_lags().items():
        setattr(model, name, value)
    model.enable(run.load)
    for arm_tb, tick, bank in run.switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(beats)
    model.stop(stop, load=load)
    return model


def commit_frames(side, model, ticks):
    """Frames of the lane-level receiver sent in the slots of ticks, each committed just before its readout."""
    for frame in side.expected.frames:
        slot = side.slots.get((frame.columns[0], frame.columns[-1]))
        if slot in ticks:
            model.receive(frame.columns, model.readout_tb(slot) - COMMIT_MARGIN)


def header_fields(packet):
    header = packet.beats[0]
    return (header >> 48) & 0x1F, (header >> 56) & 1


async def restart_with_upstream(bench, reload):
    """A tail run with upstream frames, then a restart by ENABLE or by a timebase load, and the
    upstream frames of the new run on the chain's schedule."""
    rng = bench.rng
    config = local_config(rng, ROLE_TAIL, POSITION, MODE, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, POSITION, channel=False).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(1 << 32, 1 << 40)))
    timing = config.model()
    phases = busy_phases(config.hold, True)
    last_old, stop = plan_stop(run.t_start, timing, phases)
    old_ticks = list(range(run.t_start, last_old + 1, 64))
    old_frames = clean_frames(rng, old_ticks, MODE, POSITION - 1)
    side.feed(old_frames, config)
    lead = int(rng.integers(0, 256)) & ~(config.n - 1)
    send_segment(bench, config, run.t_start, stop - 40, lead)

    # restart
    if reload:
        new_load = stop + int(rng.integers(1 << 20, 1 << 30))
        await bench.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, new_load)
        await bench.write(REGS.TB_ARM, REGS.ARM)
        await bench.until_tb(stop + 4)
        stop_tb = await bench.pulse_sync(new_load)
        await bench.cycles(3)
        assert stop + 4 <= stop_tb <= stop + WRITE_WINDOW, f"stimulus: load in the cycle after old TB {stop_tb - 1}"
        enable_tb = new_load
        bench.log.info("timebase loaded with %d in the cycle after old TB %d", new_load, stop_tb - 1)
    else:
        ctrl = await bench.read(REGS.CTRL)
        stop_window = await write_ctrl_at(bench, stop, ctrl & ~REGS.CTRL_ENABLE)
        start_window = await write_ctrl_at(bench, stop + RESTART_CYCLES, ctrl)
        enable_tb = start_window[1]
        assert start_window[0] // 512 == (start_window[1] + 1) // 512, f"stimulus: start {start_window} spans 512 ticks"
        bench.log.info("ENABLE cleared at TB %s and set again at TB %s", stop_window, start_window)
    t_restart = 512 * (enable_tb // 512 + 3)
    old_beats = bench.model_beats()
    bench.clear_accepted()

    # the new run, its upstream frames on time
    last = t_restart + 64 * SECOND_RUN_FRAMES
    new_ticks = list(range(t_restart, last + 1, 64))
    assert not set(new_ticks) & set(old_ticks), "stimulus: the two runs share frame ticks"
    new_frames = clean_frames(rng, new_ticks, MODE, POSITION - 1)
    side.feed(new_frames, config)
    send_segment(bench, config, t_restart, last + 64 + SLACK, lead)
    await stop_in_readout(bench, run, last)
    packets = bench.take_packets()

    # models of both runs
    def make(stop_at):
        model = stopped_model(run, old_beats, stop_at, load=reload)
        commit_frames(side, model, old_ticks)
        model.run(stop_at + 64)
        return model

    first = make(stop_tb) if reload else window_models(make, stop_window, UP_COUNTERS + ["CNT_FRAMES"])
    second = first.restarted(enable_tb)
    assert second.t_start == t_restart, f"model T_START {second.t_start}, bench {t_restart}"
    second.add_beats(bench.model_beats())
    commit_frames(side, second, new_ticks)
    second.add_link_events(len(side.expected.align_losses), len(side.expected.overflows),
                           released=len(side.expected.released))
    second.run(last + 64)

    committed = {frame.tick for frame in side.expected.committed}
    assert committed == set(old_ticks + new_ticks), f"stimulus: frames {sorted(committed)} committed"
    summed = [(frame.tick, frame.chips, frame.up_missing) for frame in second.frames[:2]]
    wanted = [(frame.tick, frame.chips + 1, False) for frame in new_frames[:2]]
    assert summed == wanted, f"model: first frames of the new run {summed}, expected {wanted}"
    assert second.counters["CNT_UP_STALE"] == 0 and second.counters["CNT_UP_MISSING"] == 0, \
        f"stimulus: model counters {[(name, second.counters[name]) for name in UP_COUNTERS]}"

    # the first two frames of the new run, then every frame of both runs
    old_count = len(first.frames)
    for frame in new_frames[:2]:
        packet = next((p for p in packets[old_count:] if p.tick == frame.tick), None)
        if packet is None:
            soft(bench, expect, False, f"frame T_START + {frame.tick - t_restart} of the new run not received")
            continue
        chips, missing = header_fields(packet)
        soft(bench, expect, (chips, missing) == (frame.chips + 1, 0),
             f"frame T_START + {frame.tick - t_restart} of the new run: chips summed {chips}, upstream missing "
             f"{missing}, expected {frame.chips + 1} and 0")
    soft(bench, check_stream, packets[:old_count], first, run.t_start, first.frames[-1].tick)
    soft(bench, check_stream, packets[old_count:], second, t_restart, last - 64)
    await check_link_counters(bench, second)
    soft(bench, check_irq, await bench.check_irq_line(), second)
    side.stop()


@bench_test(cycles=16000)
async def test_quick_restart_adds_upstream(bench):
    """ENABLE cleared just after a readout and set again 30 cycles later: the new run's first
    frames are added to the upstream frames sent for them."""
    await restart_with_upstream(bench, reload=False)


@bench_test(cycles=16000)
async def test_timebase_load_adds_upstream(bench):
    """A timebase load while running, forward: the run it starts adds its first upstream frames."""
    await restart_with_upstream(bench, reload=True)


@bench_test(cycles=12000)
async def test_far_future_burst_after_load(bench):
    """Ten good upstream frames stamped about 10^8 ticks ahead, back to back just after the start, are
    each discarded as they commit, long before the first readout, so none finds the buffer full."""
    rng = bench.rng
    position = 7
    mode = 0
    config = local_config(rng, ROLE_TAIL, position, mode, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, channel=False).start()
    times = LaneTimes(bench, side)
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(1 << 32, 1 << 40)))
    far = run.t_start + 10 ** 8 // 64 * 64
    burst = [upstream_frame(rng, far + 64 * k, mode, position - 1) for k in range(10)]
    for frame in burst:
        side.source.send(pack_frame(frame), tag=frame.tick)
    last = run.t_start + 64 * 4
    send_input(bench, run, last)

    # Every frame is in well before the hold has passed since the load
    while len(side.expected.frames) < len(burst):
        await bench.cycles(16)
    await bench.cycles(CROSSING[-1] + 16)
    early_tb = bench.tb
    early = await read_counters(bench, ["CNT_UP_STALE", "CNT_UP_FULL"])
    first_readout = config.model().readout_tb(run.t_start)
    assert bench.tb < first_readout - 200, f"stimulus: burst read at TB {bench.tb}, first readout at {first_readout}"
    soft(bench, expect, early == {"CNT_UP_STALE": 10, "CNT_UP_FULL": 0},
         f"at TB {early_tb}, {first_readout - early_tb} ticks before the first readout: {early}, expected "
         f"CNT_UP_STALE 10 and CNT_UP_FULL 0")
    await stop_in_readout(bench, run, last)

    # the model's counts hold for any crossing latency into the core
    def model_of(crossing):
        model = config.model()
        model.enable(run.load)
        for arm_tb, tick, bank in run.switches:
            model.arm_switch(arm_tb, tick, bank)
        model.add_beats(bench.model_beats())
        for frame, start, verdict in times.spans:
            unpacked, reason = check_frame(frame.columns, position)
            assert reason is None, f"stimulus: frame {frame.tick} rejected ({reason})"
            model.add_upstream_span(unpacked, start + crossing, verdict + crossing)
        model.run(last + 64)
        return model

    models = [model_of(crossing) for crossing in (CROSSING[0], CROSSING[-1])]
    counts = [{name: model.counters[name] for name in UP_COUNTERS} for model in models]
    assert counts[0] == counts[1], f"stimulus: model counters depend on the crossing latency: {counts}"
    assert counts[0]["CNT_UP_STALE"] == 10 and counts[0]["CNT_UP_FULL"] == 0, f"model: {counts[0]}"
    soft(bench, check_stream, bench.take_packets(), models[0], run.t_start, last - 64)
    await check_link_counters(bench, models[0])
    soft(bench, check_irq, await bench.check_irq_line(), models[0])
    side.stop()
