"""A stop and start of the head, then of the middle chip, under traffic."""

import cocotb
from types import SimpleNamespace

from chain_env import CHIPS, ROLE_NAMES, SLACK, chain_test, chip_settings, compare_frames, match_options, \
    send_traffic
from ngp_ctrl_write import WRITE_WINDOW, busy_phases, clear_tb, window_clear, write_ctrl_at
from ngp_env import LATENCIES, REGS, model_lags, random_bank, read_counters

MODE = 1
UP_COUNTERS = ["CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH"]
COUNTERS = ["CNT_UNDERRUN", "CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_FRAMES"] + UP_COUNTERS


async def write_enable(chip, tb, enable):
    """Sets or clears ENABLE from TB tb and returns the TB window of the write."""
    ctrl = await chip.read(REGS.CTRL)
    value = ctrl | REGS.CTRL_ENABLE if enable else ctrl & ~REGS.CTRL_ENABLE
    return await write_ctrl_at(chip, tb, value)


async def read_settled(chip, phases, names=COUNTERS):
    """Counters of a stopped chip, each read in a window clear of the phases, with its TB window.

    While stopped the upstream buffer discards only as the schedule passes a readout, so
    no count moves inside such a window.
    """
    values = {}
    for name in names:
        while not window_clear(chip.tb, phases):
            await chip.cycles(1)
        first = chip.tb
        value = await chip.read(getattr(REGS, name))
        assert chip.tb - first < WRITE_WINDOW, f"read of {name} took TB {first} to {chip.tb}"
        values[name] = (value, (first, chip.tb))
    return values


async def stop_and_start(bench, index, stop_from):
    """Stops chip index clear of its busy phases and starts it again about 300 ticks later."""
    chip = bench.chips[index]
    stop = clear_tb(stop_from, busy_phases(256 * bench.positions[index], True))
    stop_window = await write_enable(chip, stop, False)
    start = clear_tb(stop + 300, set(), boundary=512)
    await bench.cycles(60)
    status = await chip.read(REGS.STATUS)
    if status & REGS.STATUS_RUNNING:
        bench.finding(f"{ROLE_NAMES[index]} STATUS {status:#x} after ENABLE cleared")
    stopped = await read_settled(chip, busy_phases(256 * bench.positions[index], True))
    start_window = await write_enable(chip, start, True)
    t_start = 512 * (start_window[1] // 512 + 3)
    bench.log.info("%s stopped at TB %d, started at TB %d, T_START %d", ROLE_NAMES[index], stop_window[0],
                   start_window[0], t_start)
    return SimpleNamespace(stop=stop_window, start=start_window, t_start=t_start, counters=stopped)


def split_run(chip, run, window, end, upstream=(), final_stop=None):
    """Models of a chip's run up to its stop and from its start, and the local frames it emitted.

    The upstream frames reach the first run's buffer, which the start carries into the
    second. With final_stop the second run ends there.
    """
    first = run.config.model()
    first.enable(run.load)
    for arm_tb, tick, bank in run.switches:
        first.arm_switch(arm_tb, tick, bank)
    first.add_beats(chip.model_beats())
    for frame in upstream:
        first.add_upstream(frame)
    first.stop(window.stop[0] + 1)
    first.run(window.stop[0] + 65)
    second = first.restarted(window.start[1])
    assert second.t_start == window.t_start
    second.add_beats(chip.model_beats())
    if final_stop is not None:
        second.stop(final_stop)
    second.run(end if final_stop is None else max(end, final_stop + 64))
    emitted = {frame.tick for frame in first.frames}
    local = [frame for frame in first.local_frames if frame.tick in emitted] + second.local_frames
    return first, second, local


def check_stopped_counters(bench, name, values, model):
    """Counters read while stopped against the model's at both ends of each read."""
    wrong = []
    for counter in COUNTERS:
        value, (first, last) = values[counter]
        expected = {model.counters_at(tb)[counter] for tb in (first, last + 1)}
        assert len(expected) == 1, f"stimulus: {name} {counter} moves in the model during its read {first}..{last}"
        expected = expected.pop()
        if value != expected:
            wrong.append(f"{counter} read {value} at TB {first}, model {expected}")
    if wrong:
        bench.finding(f"{name} counters while stopped: " + "; ".join(wrong))


@chain_test(cycles=14000)
async def test_head_then_middle_stop_and_start(bench):
    rng = bench.rng
    configs = [chip_settings(bench, index, MODE, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    halting = [cocotb.start_soon(bench.probes[index].stop()) for index in (0, 1)]

    # The whole test is planned from the first stop on, so the input runs to the end.
    horizon = t_start + 64 * 80
    send_traffic(bench, runs, horizon + SLACK, rng)
    for task in halting:
        await task

    head = await stop_and_start(bench, 0, t_start + 64 * 6)
    middle = await stop_and_start(bench, 1, head.t_start + 64 * 3)
    last = middle.t_start + 64 * 4
    assert last + 64 * 4 < horizon

    # The middle stops once frame last has left its aligner, and the tail in the readout of
    # frame last, so that the tail's counters hold every frame up to it. A stopped tail
    # would otherwise go on receiving frames and discard them as stale.
    align = model_lags()["readout_lag"] + LATENCIES.get("ALIGN_LAT", 0)
    done = last + 256 * bench.positions[1] + align + 64
    stop = clear_tb(done, busy_phases(256 * bench.positions[1], True))
    assert stop + WRITE_WINDOW < done + 63, "stimulus: no stop of the middle between frames last and last + 64"
    middle_end = await write_enable(bench.middle, stop, False)
    tail = bench.tail
    await tail.until_tb(last + 256 * bench.positions[2] + model_lags()["readout_lag"] + 24)
    await write_enable(tail, tail.tb, False)
    await bench.cycles(600)
    tail_counters = await read_counters(tail, COUNTERS)
    middle_counters = await read_settled(bench.middle, busy_phases(256 * bench.positions[1], True))

    # expectation
    end = last + 64
    committed = {frame.tick: frame.to_model() for frame in bench.links[0].expected.committed}
    head_first, head_second, head_local = split_run(bench.head, runs[0], head, end)
    middle_first, middle_second, middle_local = split_run(
        bench.middle, runs[1], middle, end, [frame for _, frame in sorted(committed.items())], middle_end[0] + 1)
    tail_model = runs[2].model(tail, end)
    models = [SimpleNamespace(local_frames=head_local), SimpleNamespace(local_frames=middle_local), tail_model]
    bench.last_models = [None, None, tail_model]

    lost = set()
    for link in range(CHIPS - 1):
        received = set(bench.links[link].committed)
        lost |= {(link, frame.tick) for frame in bench.checkers[link].frames
                 if t_start <= frame.tick <= last and frame.tick not in received}
    sent, full = bench.expectation(models, lost)
    match_options(bench, {"full": full}, lambda tick: ["full"], t_start, last - 64)
    bench.log.info("link losses %s", sorted(lost))

    # the middle's frames from its start as its own model adds the head's frames
    after = [frame.to_model() for frame in bench.checkers[1].frames if middle.t_start <= frame.tick <= last]
    message = compare_frames(after, middle_second.frames, "middle link after its start")
    if message:
        bench.finding(message)
    ticks = {frame.tick for frame in after}
    unsent = [frame.tick for frame in middle_second.frames if frame.tick <= last and frame.tick not in ticks]
    if unsent or not after:
        bench.finding(f"middle sent {len(after)} frames from its start, none for {unsent[:3]} of its model")

    # frames on the links equal to the sums wherever they were sent, and no other frame
    for index in range(CHIPS - 1):
        frames = [frame.to_model() for frame in bench.checkers[index].frames if t_start <= frame.tick <= last - 64]
        message = compare_frames(frames, sent[index], f"{ROLE_NAMES[index]} link")
        if message:
            bench.finding(message)
        ticks = [frame.tick for frame in bench.checkers[index].frames]
        wanted = {frame.tick for frame in sent[index]}
        others = [tick for tick in ticks if tick < last and tick not in wanted]
        if others or len(ticks) != len(set(ticks)):
            bench.finding(f"{ROLE_NAMES[index]} sent frames {[(t - t_start) // 64 for t in others]} that the model "
                          f"does not send, and {len(ticks) - len(set(ticks))} twice (frame numbers from T_START)")
    head_ticks = {frame.tick for frame in bench.checkers[0].frames}
    gap = [tick for tick in range(t_start, last - 63, 64) if tick not in head_ticks]
    expected_gap = [tick for tick in range(t_start, last - 63, 64) if tick not in {f.tick for f in head_local}]
    if gap != expected_gap:
        bench.finding(f"head sent no frame for {gap[:3]}..., the model for {expected_gap[:3]}...")

    # each chip's counters just after its stop, the middle's with the head stopped before,
    # and the middle's after its last stop
    check_stopped_counters(bench, "head", head.counters, head_first)
    check_stopped_counters(bench, "middle", middle.counters, middle_first)
    check_stopped_counters(bench, "middle at the end", middle_counters, middle_second)
    bench.log.info("middle counters at its stop %s, at the end %s", {k: v[0] for k, v in middle.counters.items()},
                   {k: v[0] for k, v in middle_counters.items()})

    # The tail never stopped. It adds every frame the middle sent, with or without the
    # head's part.
    tail_expected = dict(tail_model.counters)
    matched = [frame.tick for frame in full.frames if frame.tick <= last and frame.chips > 1]
    tail_expected["CNT_UP_MATCH"] = len(matched)
    tail_expected["CNT_UP_MISSING"] = (last - t_start) // 64 - len([tick for tick in matched if tick < last])
    tail_expected["CNT_UP_STALE"] = tail_expected["CNT_UP_FULL"] = tail_expected["CNT_UP_MODE"] = 0
    tail_expected["CNT_FRAMES"] = (last - t_start) // 64
    wrong = [f"{name} read {tail_counters[name]}, expected {tail_expected[name]}" for name in COUNTERS
             if tail_counters[name] != tail_expected[name]]
    if wrong:
        bench.finding("tail counters: " + "; ".join(wrong))
    bench.log.info("tail counters %s", tail_counters)
