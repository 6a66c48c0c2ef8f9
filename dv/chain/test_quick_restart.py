"""Every chip restarted within a few dozen cycles, by ENABLE or by a timebase load, under traffic."""

import cocotb
from types import SimpleNamespace

from chain_env import CHIPS, ROLE_NAMES, SLACK, chain_frames, chain_test, chip_settings, compare_frames, \
    send_traffic, tail_expectation
from ngp_ctrl_write import WRITE_WINDOW, align_lag, busy_phases, clear_tb, window_clear, write_ctrl_at
from ngp_env import REGS, compare_packet, random_bank
from test_long_cable import read_between_readouts, readouts_before

MODE = 1
FRAMES_BEFORE = 8
FRAMES_AFTER = 5
RESTART_GAP = 30
COUNTERS = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL",
            "CNT_UP_MODE", "CNT_UP_MATCH", "CNT_FRAMES"]


def frames_before(t_start, hold, tb):
    """Frames of a run whose last row left the aligner before TB tb."""
    return max(0, (tb - hold - align_lag() - 63 - t_start - 1) // 64 + 1)


async def traffic(bench):
    rng = bench.rng
    bench.probing = False
    configs = [chip_settings(bench, index, MODE, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    horizon = t_start + 64 * (FRAMES_BEFORE + 40)
    send_traffic(bench, runs, horizon + SLACK, rng)
    return runs, t_start


def event_tb(bench, t_start):
    """First TB after FRAMES_BEFORE frames at the tail whose write window, and the one RESTART_GAP later,
    miss every readout start and frame end, with no multiple of 512 inside the second."""
    phases = busy_phases(256 * bench.positions[-1], True)
    tb = t_start + 64 * FRAMES_BEFORE + 256 * bench.positions[-1] + align_lag() + 64
    while not (window_clear(tb, phases) and window_clear(tb + RESTART_GAP, set(), boundary=512)):
        tb += 1
    return tb


async def set_enable(chip, tb, enable):
    ctrl = await chip.read(REGS.CTRL)
    value = ctrl | REGS.CTRL_ENABLE if enable else ctrl & ~REGS.CTRL_ENABLE
    return await write_ctrl_at(chip, tb, value)


async def on_every_chip(bench, action, *args):
    tasks = [cocotb.start_soon(action(chip, *args)) for chip in bench.chips]
    return [await task for task in tasks]


def two_runs(chip, run, stop_tb, restart_tb, end, load=False):
    """Models of a chip's run up to the stop and of the run after it, and the local frames it emitted."""
    first = run.config.model()
    first.enable(run.load)
    for arm_tb, tick, bank in run.switches:
        first.arm_switch(arm_tb, tick, bank)
    first.add_beats(chip.model_beats())
    first.stop(stop_tb, load=load)
    first.run(stop_tb + 65)
    second = first.restarted(restart_tb)
    second.add_beats(chip.model_beats())
    second.run(end)
    emitted = {frame.tick for frame in first.frames}
    local = [frame for frame in first.local_frames if frame.tick in emitted] + second.local_frames
    return first, second, local


async def check_restart(bench, runs, t_start, stop_tb, restart_tb, load):
    """Frames and counters of every chip, from each chip's two model runs alone."""
    second_start = 512 * (restart_tb // 512 + 3)
    last = second_start + 64 * (FRAMES_AFTER - 1)
    await bench.wait_frames(last)
    holds = [256 * position for position in bench.positions]
    counters = {index: await read_between_readouts(bench.chips[index], holds[index], COUNTERS + ["IRQ_STATUS"]) for index in (1, 2)}

    # the chain's invariant, each chip run alone and the frames summed
    end = last + 64
    runs_alone = [two_runs(chip, run, stop_tb, restart_tb, end, load) for chip, run in zip(bench.chips, runs)]
    for index, (_, second, _) in enumerate(runs_alone):
        assert second.t_start == second_start, f"stimulus: {ROLE_NAMES[index]} model starts at {second.t_start}"
    sent = chain_frames([SimpleNamespace(local_frames=local) for _, _, local in runs_alone], bench.roles)
    expected = tail_expectation(runs_alone[-1][0], sent[-1])

    # beam packets of the tail, both runs, bit-exact
    packets = {packet.tick: packet for packet in bench.tail.packets}
    wanted = [(frame, beats) for frame, beats in zip(expected.frames, expected.packets) if frame.tick <= last]
    received = [tick for tick in sorted(packets) if tick <= last]
    if received != [frame.tick for frame, _ in wanted]:
        missing = sorted({frame.tick for frame, _ in wanted} - set(received))
        bench.finding(f"tail sent {len(received)} packets up to frame {last}, the model {len(wanted)}"
                      + (f", first missing {missing[0]}" if missing else ""))
    for frame, beats in wanted:
        if frame.tick in packets:
            message = compare_packet(frame.tick, beats, packets[frame.tick].beats, 1 << frame.mode)
            if message:
                bench.finding(f"tail packet {(frame.tick - second_start) // 64} after the restart: {message}")
    for tick in (second_start, second_start + 64):
        packet = packets.get(tick)
        if packet is not None:
            bench.log.info("tail packet %d: chips summed %d, upstream missing %d", tick,
                           (packet.beats[0] >> 48) & 0x1F, (packet.beats[0] >> 56) & 1)

    # link frames of the head and the middle
    for index in range(CHIPS - 1):
        frames = [frame.to_model() for frame in bench.checkers[index].frames if frame.tick <= last]
        ticks = [frame.tick for frame in frames]
        want = [frame.tick for frame in sent[index] if frame.tick <= last]
        if ticks != want:
            bench.finding(f"{ROLE_NAMES[index]} sent frames {ticks[-8:]}, the model {want[-8:]}")
        message = compare_frames(frames, sent[index], f"{ROLE_NAMES[index]} link")
        if message:
            bench.finding(message)

    # Counters of the middle and the tail. Every upstream frame is added at its readout,
    # and every frame of the old run still queued at the stop is discarded as stale.
    for index in (1, 2):
        link = bench.links[index - 1]
        old = [tick for tick in link.committed if tick < second_start]
        matched = readouts_before(t_start, holds[index], stop_tb)
        expect = dict(link.expected.counters, CNT_UP_MISSING=0, CNT_UP_FULL=0, CNT_UP_MODE=0,
                      CNT_UP_STALE=len(old) - matched)
        wrong = []
        for name in COUNTERS + ["IRQ_STATUS"]:
            value, tb = counters[index][name]
            if name == "CNT_UP_MATCH":
                want = matched + readouts_before(second_start, holds[index], tb)
            elif name == "CNT_FRAMES":
                want = frames_before(t_start, holds[index], stop_tb) + frames_before(second_start, holds[index], tb)
            elif name == "IRQ_STATUS":
                value &= REGS.IRQ_UP_MISSING
                want = 0
            else:
                want = expect[name]
            if value != want:
                wrong.append(f"{name} read {value:#x} at TB {tb}, expected {want:#x}" if name == "IRQ_STATUS"
                             else f"{name} read {value} at TB {tb}, expected {want}")
        if wrong:
            bench.finding(f"{ROLE_NAMES[index]} counters: " + "; ".join(wrong))
        values = {name: value for name, (value, _) in counters[index].items()}
        bench.log.info("%s counters %s", ROLE_NAMES[index], values)


@chain_test(cycles=12000)
async def test_quick_restart_every_chip(bench):
    """Every chip clears ENABLE in one window and sets it RESTART_GAP cycles later, all to one T_START."""
    runs, t_start = await traffic(bench)
    stop = event_tb(bench, t_start)
    stops = await on_every_chip(bench, set_enable, stop, False)
    starts = await on_every_chip(bench, set_enable, stop + RESTART_GAP, True)
    phases = busy_phases(256 * bench.positions[-1], True)
    for index, (stopped, started) in enumerate(zip(stops, starts)):
        assert window_clear(stopped[0], phases) and started[0] - stopped[0] <= RESTART_GAP + 4, \
            f"stimulus: {ROLE_NAMES[index]} stopped at TB {stopped} and started at TB {started}"
    restart = max(started[1] for started in starts)
    assert {512 * (started[1] // 512) for started in starts} == {512 * (restart // 512)}, \
        f"stimulus: the chips start in different blocks of 512, {starts}"
    bench.log.info("every chip stopped at TB %d and started at TB %d, T_START %d", stops[0][0], starts[0][0],
                   512 * (restart // 512 + 3))
    await check_restart(bench, runs, t_start, stops[0][0] + 1, restart, load=False)


@chain_test(cycles=12000)
async def test_timebase_load_while_running(bench):
    """Every chip loads its running timebase on one sync, with the value the timebase would have had."""
    from cocotb.triggers import FallingEdge
    runs, t_start = await traffic(bench)
    value = event_tb(bench, t_start) + WRITE_WINDOW // 2

    async def arm(chip):
        await chip.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
        await chip.write(REGS.TB_ARM, REGS.ARM)

    await on_every_chip(bench, arm)
    head = bench.head
    assert head.tb < value - 8, f"stimulus: TB {head.tb} too late for a load at {value}"

    # The sync is driven in the cycle whose TB is value - 1, so that the loaded
    # timebase goes on without a jump and the bench's own count of TB stays right.
    sync_cycle = head.cycle + (value - 1 - head.tb)

    def pulse(cycle):
        if cycle == sync_cycle - 1:
            head.sync_request = True

    head.watch.append(pulse)
    await bench.until_tb(value + 2)
    head.watch.remove(pulse)
    assert head.sync_cycle == sync_cycle, f"stimulus: sync in cycle {head.sync_cycle}, planned {sync_cycle}"
    for chip in bench.chips:
        chip.load_value = value
        chip.load_cycle = sync_cycle
    await FallingEdge(bench.dut.clk)
    for index, chip in enumerate(bench.chips):
        status = await chip.read(REGS.STATUS)
        assert status & REGS.STATUS_TB_RUNNING and not status & REGS.STATUS_TB_ARMED, \
            f"{ROLE_NAMES[index]}: STATUS {status:#x} after the load"
    bench.log.info("every chip loaded TB %d in cycle %d, T_START %d", value, sync_cycle, 512 * (value // 512 + 3))
    await check_restart(bench, runs, t_start, value, value, load=True)
