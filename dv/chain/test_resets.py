"""A reset of one clock domain of the middle chip under traffic."""

from types import SimpleNamespace

from chain_env import CHIPS, SLACK, chain_test, chip_settings, match_options, rejoin, send_traffic
from ngp_env import REGS, aligner_out_lag, random_bank, read_counters, tx_reset_drops

MODE = 1
FRAMES = 64


async def pulse(clock, reset, cycles):
    from cocotb.triggers import FallingEdge
    await FallingEdge(clock)
    reset.value = 0
    for _ in range(cycles):
        await FallingEdge(clock)
    reset.value = 1


async def hold_reset(bench, clock, reset, low_tb, high_tb, marks):
    """Drives reset low at the first falling edge of clock from TB low_tb, and
    high again at the first from TB high_tb."""
    from cocotb.triggers import FallingEdge
    for target, level, name in ((low_tb, 0, "low_tb"), (high_tb, 1, "high_tb")):
        await bench.until_tb(target - 4)
        while bench.tb < target:
            await FallingEdge(clock)
        reset.value = level
        marks[name] = bench.tb


async def traffic(bench):
    rng = bench.rng
    configs = [chip_settings(bench, index, MODE, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * (FRAMES - 1)
    send_traffic(bench, runs, last + 64 + SLACK, rng)
    return runs, banks, t_start, last


def order_check(bench, first):
    ticks = [packet.tick for packet in bench.tail.packets]
    if ticks != sorted(set(ticks)) or (ticks and ticks[0] != first):
        bench.finding(f"tail packets out of order or repeated: {ticks[:4]} ... from {first}")


def options_for(bench, models, base_lost, links):
    """The expectation with base_lost, and one more per link with every frame of that link lost."""
    sent_ticks = {link: [frame.tick for frame in bench.checkers[link].frames] for link in range(CHIPS - 1)}
    options = {"full": bench.expectation(models, base_lost)[1]}
    for link in links:
        lost = set(base_lost) | {(link, tick) for model in models for tick in
                                 [frame.tick for frame in model.local_frames]}
        options[f"lost on link {link}"] = bench.expectation(models, lost)[1]
    return options, sent_ticks


def link_losses(bench, link, first, last):
    """Frames sent on a link that the receiver model did not commit."""
    committed = set(bench.links[link].committed)
    return {(link, frame.tick) for frame in bench.checkers[link].frames
            if first <= frame.tick <= last and frame.tick not in committed}


@chain_test(cycles=14000)
async def test_middle_rx_reset(bench):
    import cocotb
    rng = bench.rng
    middle = bench.middle
    runs, _, t_start, last = await traffic(bench)
    reset_tick = t_start + 64 * 20 + int(rng.integers(0, 64))
    await bench.until_tb(reset_tick)
    task = cocotb.start_soon(pulse(middle.dut.rx_clk, middle.dut.rx_rst_n, 200))
    await bench.cycles(60)
    status = await middle.read(REGS.STATUS)
    if not status & REGS.STATUS_RX_IN_RESET:
        bench.finding(f"middle STATUS {status:#x} without RX_IN_RESET during a receive reset")
    await task
    release_tick = bench.tb
    await bench.cycles(60)
    status = await middle.read(REGS.STATUS)
    if status & REGS.STATUS_RX_IN_RESET:
        bench.finding(f"middle STATUS {status:#x} with RX_IN_RESET after the receive reset ended")

    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    lost = link_losses(bench, 0, t_start, last)
    assert lost, "stimulus: the receive reset cost the receiver model no frame"
    options, _ = options_for(bench, models, lost, [0])
    window = (reset_tick - 192, release_tick + 192)
    chosen = match_options(bench, options, lambda tick: ["full", "lost on link 0"]
                           if window[0] <= tick <= window[1] else ["full"], t_start, last)
    order_check(bench, t_start)
    extra = sorted(tick for tick, name in chosen.items() if name != "full")
    bench.log.info("receive reset from TB %d to %d: receiver model loses %s, the design %d more: %s",
                   reset_tick, release_tick, sorted(t for _, t in lost), len(extra), extra)
    if len(extra) > 1:
        bench.finding(f"frames {extra} lost beyond the {len(lost)} the receiver model loses, at most one expected "
                      f"(the frame in the crossing FIFO)")


@chain_test(cycles=14000)
async def test_middle_tx_reset(bench):
    import cocotb
    rng = bench.rng
    middle = bench.middle
    runs, _, t_start, last = await traffic(bench)

    # The reset starts at a row of the middle's frame cut and ends at a row of a
    # frame three or four later, each far enough from a frame edge that the
    # specification's rule gives one CNT_TX_DROP
    first_row_lag = 256 * bench.positions[1] + aligner_out_lag()
    cut = t_start + 64 * 20
    spans = int(rng.integers(3, 5))
    checker = bench.checkers[1]
    errors = len(checker.errors)
    marks = {}
    task = cocotb.start_soon(hold_reset(
        bench, middle.dut.tx_clk, middle.dut.tx_rst_n, cut + first_row_lag + int(rng.integers(16, 31)),
        cut + 64 * spans + first_row_lag + int(rng.integers(4, 28)), marks))
    while "low_tb" not in marks:
        await bench.cycles(4)
    reset_tick = marks["low_tb"]
    await bench.cycles(60)
    status = await middle.read(REGS.STATUS)
    if not status & REGS.STATUS_TX_IN_RESET:
        bench.finding(f"middle STATUS {status:#x} without TX_IN_RESET during a transmit reset")
    await task
    release_tick = marks["high_tb"]

    # The lanes are quiet in reset, so the column rules start again at the release. The frame on the
    # wire is cut and the sequence numbers restart from 0.
    del checker.errors[errors:]
    checker.restart()
    await bench.cycles(60)
    status = await middle.read(REGS.STATUS)
    if status & REGS.STATUS_TX_IN_RESET:
        bench.finding(f"middle STATUS {status:#x} with TX_IN_RESET after the transmit reset ended")

    await bench.wait_frames(last)
    drops = (await read_counters(middle, ["CNT_TX_DROP"]))["CNT_TX_DROP"]
    models = bench.models(runs, last + 64)
    options, _ = options_for(bench, models, link_losses(bench, 1, t_start, last), [1])

    # The middle sends frame f about H + 200 cycles after its tick, so the reset reaches back that far.
    window = (reset_tick - 256 * bench.positions[1] - 448, release_tick + 192)
    chosen = match_options(bench, options, lambda tick: ["full", "lost on link 1"]
                           if window[0] <= tick <= window[1] else ["full"], t_start, last)
    order_check(bench, t_start)
    lost = sorted(tick for tick, name in chosen.items() if name != "full")
    sent = {frame.tick for frame in bench.checkers[1].frames}
    unsent = [tick for tick in range(window[0] // 64 * 64, window[1], 64) if tick >= t_start and tick not in sent]
    bench.log.info("transmit reset from TB %d to %d: tail lost %s, middle sent none of %s, CNT_TX_DROP %d",
                   reset_tick, release_tick, lost, unsent, drops)
    bench.log.info("middle frames sent around the reset %s, committed by the tail's receiver model %s",
                   sorted(t for t in sent if window[0] - 256 <= t <= window[1] + 256),
                   sorted(t for t in bench.links[1].committed if window[0] - 256 <= t <= window[1] + 256))
    counted, undecided = tx_reset_drops(range(t_start, last + 1, 64), first_row_lag, reset_tick, release_tick)
    assert not undecided, f"stimulus: frames {undecided} start or end within the restart bound of a reset edge"
    if not lost:
        bench.finding("a transmit reset of three or four frames cost the tail no upstream frame")
    sent_counted = sorted(set(counted) & sent)
    if sent_counted:
        bench.finding(f"middle sent frames {sent_counted}, which the transmit reset drops")
    if drops != len(counted):
        bench.finding(f"middle CNT_TX_DROP {drops}, expected {len(counted)} for frames {counted}")


@chain_test(cycles=20000)
async def test_middle_core_reset(bench):
    rng = bench.rng
    middle, head = bench.middle, bench.head
    runs, banks, t_start, last = await traffic(bench)
    reset_tick = t_start + 64 * 16 + int(rng.integers(0, 64))
    await bench.probes[1].stop()
    await bench.until_tb(reset_tick)
    before = [beat for beat in middle.model_beats()]
    bench.log.info("middle core reset at TB %d", bench.tb)
    await middle.reset_core(count=12)
    middle.clear_accepted()
    middle.take_packets()

    restart = await rejoin(bench, middle, runs[1].config, banks[1], head, last + 64 + SLACK)
    for index, chip in enumerate(bench.chips):
        status = await chip.read(REGS.STATUS)
        if index != 1 and not status & REGS.STATUS_RUNNING:
            bench.finding(f"chip {index} STATUS {status:#x}: not running after the middle's timebase load")

    await bench.wait_frames(last)
    models = bench.models(runs, last + 64, beats=[None, before, None])
    again = restart.model(middle, last + 64)
    middle_frames = [frame for frame in models[1].local_frames if frame.tick < reset_tick] + again.local_frames
    models[1] = SimpleNamespace(local_frames=middle_frames, t_start=models[1].t_start)
    options, _ = options_for(bench, models, set(), [0, 1])
    window = (reset_tick - 256 * bench.positions[1] - 448, restart.t_start + 64 * 3)
    chosen = match_options(bench, options, lambda tick: ["full", "lost on link 1", "lost on link 0"]
                           if window[0] <= tick <= window[1] else ["full"], t_start, last)
    order_check(bench, t_start)
    outage = sorted(tick for tick, name in chosen.items() if name != "full")
    bench.log.info("middle core reset at TB %d, restart at %d: tail frames without the full sum %s",
                   reset_tick, restart.t_start, outage)
