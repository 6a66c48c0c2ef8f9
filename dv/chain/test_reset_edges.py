"""Core and link resets of one to three clock edges of one chip of the chain."""

from types import SimpleNamespace

import cocotb
from cocotb.triggers import Event, RisingEdge

from chain_env import (CHIPS, ROLE_NAMES, SLACK, FrameWatch, chain_test, check_sent_frames, chip_settings,
                       compare_frames, match_options, rejoin, send_traffic)
from ngp_ctrl_write import busy_phases, clear_tb, write_ctrl_at
from ngp_env import (REGS, LowEdges, aligner_out_lag, check_counters, check_stream, chosen_cases, random_bank,
                     read_counters, tx_reset_drops)
from ngp_sk import Handshakes
from test_idle_clocks import COUNTERS, together
from test_resets import link_losses, order_check, pulse

INPUT_COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"]
RX_COUNTERS = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF"]


def case_name(case):
    return case.name


def case(name, **fields):
    return SimpleNamespace(name=name, **fields)


async def reset_core_when(chip, due, edges):
    """Core reset of chip for edges rising edges of i_clk, from the cycle after the first in which
    due(cycle) holds. Returns the TB of the first reset cycle on the chip's timebase before the reset."""
    started = []
    load_value, load_cycle = chip.load_value, chip.load_cycle

    def hook(cycle):
        if not started and due(cycle):
            started.append(cycle + 1)
            chip.log.info("core reset of %d edges from TB %d", edges, chip.tb_of(cycle + 1))
            started.append(cocotb.start_soon(chip.reset_core(count=edges)))

    low = LowEdges(chip.dut.clk, chip.dut.rst_n)
    chip.watch.append(hook)
    while len(started) < 2:
        await chip.cycles(1)
    chip.watch.remove(hook)
    await started[1]
    await chip.cycles(2)
    low.stop()
    first = started[0]
    assert low.count == edges, f"stimulus: {low.count} rising edges of i_clk sampled i_rst_n low, planned {edges}"
    assert chip.release_cycle - edges == first, \
        f"stimulus: reset from cycle {chip.release_cycle - edges}, planned from cycle {first}"
    return load_value + first - load_cycle - 1


async def check_reset_values(bench, index, names):
    """STATUS, IRQ_STATUS and the counters of names at their reset values just after a core reset."""
    chip = bench.chips[index]
    wrong = []
    for name in ["STATUS", "IRQ_STATUS"] + names:
        value = await chip.read(getattr(REGS, name))
        if value:
            wrong.append(f"{name} {value:#x}")
    if wrong:
        bench.finding(f"{ROLE_NAMES[index]} after its core reset, expected 0: " + ", ".join(wrong))


def options(bench, models, lost=()):
    """Frames sent by each chip and tail packets, with lost, and with every frame of one link lost."""
    ticks = {frame.tick for model in models for frame in model.local_frames}
    named = {"full": set(lost)}
    for link in range(CHIPS - 1):
        named[f"lost on link {link}"] = set(lost) | {(link, tick) for tick in ticks}
    return {name: bench.expectation(models, lost_set) for name, lost_set in named.items()}


def check_links(bench, expected, allowed, required, first, last):
    """Each frame sent on a link from first to last sent once and equal to one of the expectations
    allowed(link, tick), and every frame sent for which required(link, tick) holds."""
    for link in range(CHIPS - 1):
        name = f"{ROLE_NAMES[link]} link"
        frames = [frame.to_model() for frame in bench.checkers[link].frames if first <= frame.tick <= last]
        ticks = [frame.tick for frame in frames]
        if len(ticks) != len(set(ticks)) or ticks != sorted(ticks):
            bench.finding(f"{name}: frames repeated or out of order from {ticks[:3]}")
        for frame in frames:
            messages = []
            for option in allowed(link, frame.tick):
                wanted = [want for want in expected[option][0][link] if want.tick == frame.tick]
                message = compare_frames([frame], wanted, name) if wanted else f"no frame {frame.tick}"
                if message is None:
                    break
                messages.append(f"{option}: {message}")
            else:
                bench.finding(f"{name} frame {frame.tick} matches none of {allowed(link, frame.tick)}; "
                              + "; ".join(messages))
        full = {want.tick for want in expected["full"][0][link]}
        missing = [tick for tick in range(first, last + 1, 64)
                   if tick in full and required(link, tick) and tick not in ticks]
        if missing:
            bench.finding(f"{name}: {len(missing)} frames not sent, from {missing[0]}")


def inside(windows, tick):
    return any(low <= tick <= high for low, high in windows)


# core resets in a run

async def core_resets_in_run(bench, mode, edges=1):
    """Resets the core of the head, the middle and the tail in turn in one run, each chip brought back
    after its reset while the others go on. Every tail packet and link frame outside the reach of
    the resets equals the sum of the chips' models, and inside it the sum without a link's part."""
    rng = bench.rng
    bench.probing = False
    configs = [chip_settings(bench, index, mode, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    cases = chosen_cases([case(ROLE_NAMES[index], index=index) for index in range(CHIPS)], case_name)
    horizon = t_start + 5500 * len(cases) + 64 * 16
    send_traffic(bench, runs, horizon + SLACK, rng)

    resets = []
    due = t_start + 64 * 6
    for chosen in cases:
        index = chosen.index
        chip = bench.chips[index]
        reference = bench.chips[1 if index == 0 else 0]
        await reference.until_tb(due)
        target = chip.tb + int(rng.integers(8, 72))
        before = chip.model_beats()
        reset_tb = await reset_core_when(chip, lambda cycle, c=chip, t=target: c.tb_of(cycle) >= t - 1, edges)
        assert reset_tb == target, f"stimulus: reset at TB {reset_tb}, planned {target}"
        chip.clear_accepted()
        await check_reset_values(bench, index, ["CNT_FRAMES", "CNT_UP_MATCH", "CNT_TX_DROP", "CNT_PKT_SENT"]
                                 + INPUT_COUNTERS)
        restart = await rejoin(bench, chip, runs[index].config, banks[index], reference, horizon + SLACK)
        bench.log.info("%s core reset of %d edges at TB %d in mode %d, T_START %d after its bring-up",
                       ROLE_NAMES[index], edges, reset_tb, mode, restart.t_start)
        resets.append(SimpleNamespace(index=index, tb=reset_tb, before=before, restart=restart))
        due = restart.t_start + 64 * 6
    last = due + 64 * 2
    assert last + 64 * 4 < horizon, f"stimulus: input ends at {horizon}, frames run to {last}"
    await bench.wait_frames(last)
    reads = {reset.index: await read_counters(bench.chips[reset.index], INPUT_COUNTERS) for reset in resets}

    # each chip's frames up to its reset and from its new start
    end = last + 64
    beats = [None] * CHIPS
    for reset in resets:
        beats[reset.index] = reset.before
    models = bench.models(runs, end, beats)
    restarted = {}
    for reset in resets:
        again = reset.restart.model(bench.chips[reset.index], end)
        restarted[reset.index] = again
        frames = [frame for frame in models[reset.index].local_frames if frame.tick < reset.tb] + again.local_frames
        models[reset.index] = SimpleNamespace(local_frames=frames, t_start=models[reset.index].t_start,
                                              _tail=again._tail)
    bench.last_models = None
    expected = options(bench, models)

    windows = [(reset.tb - 256 * bench.positions[reset.index] - 448, reset.restart.t_start + 64 * 3)
               for reset in resets]
    tail_windows = [window for window, reset in zip(windows, resets) if reset.index == CHIPS - 1]
    names = ["full", "lost on link 1", "lost on link 0"]
    chosen = match_options(bench, {name: value[1] for name, value in expected.items()},
                           lambda tick: names if inside(windows, tick) else ["full"], t_start, last,
                           lambda tick: inside(tail_windows, tick))
    order_check(bench, t_start)
    check_links(bench, expected,
                lambda link, tick: ["full", "lost on link 0"] if link and inside(windows, tick) else ["full"],
                lambda link, tick: not inside(windows, tick), t_start, last)
    for reset in resets:
        bench.soft(check_counters, reads[reset.index], restarted[reset.index], INPUT_COUNTERS)
    outage = sorted(tick for tick, name in chosen.items() if name != "full")
    bench.log.info("tail frames without the full sum %s", [(tick - t_start) // 64 for tick in outage])


@chain_test(cycles=60000)
async def test_one_edge_core_reset_in_run_mode0(bench):
    await core_resets_in_run(bench, 0)


@chain_test(cycles=60000)
async def test_one_edge_core_reset_in_run_mode3(bench):
    await core_resets_in_run(bench, 3)


# core resets after a stop

FRAMES = 6


async def chain_run(bench, mode):
    """A run of every chip from a common start, compared bit-exact with the models."""
    rng = bench.rng
    for chip in bench.chips:
        chip.clear_accepted()
        chip.take_packets()
    configs = [chip_settings(bench, index, mode, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    last = t_start + 64 * (FRAMES - 1)

    # Input ends before the stop, so that none of it is left for the next run
    send_traffic(bench, runs, last + 64 + 64 * 8, rng)
    await bench.wait_frames(last)
    await together(*(chip.input_done() for chip in bench.chips))
    reads = [await read_counters(chip, INPUT_COUNTERS) for chip in bench.chips]

    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    return SimpleNamespace(configs=configs, models=models, reads=reads)


async def stop_and_reset(bench, run, index, offset, edges):
    """Stops every chip, then resets the core of chip index for edges rising edges from offset cycles
    after its stop cycle, the cycle after the handshake of its CTRL write. The other chips are then
    reset in the usual way."""
    chip = bench.chips[index]
    seen = Handshakes(chip)
    count = len(seen.address), len(seen.data)

    def due(cycle):
        if len(seen.address) == count[0] or len(seen.data) == count[1]:
            return False
        return chip.tb_of(cycle) >= seen.last_write() + 1 + offset - 1

    resetting = cocotb.start_soon(reset_core_when(chip, due, edges))
    stop = clear_tb(bench.tb + 8, busy_phases(run.configs[-1].hold, True))
    await together(*(write_ctrl_at(each, stop, config.ctrl) for each, config in zip(bench.chips, run.configs)))
    reset_tb = await resetting
    seen.remove()
    stop_tb = seen.last_write() + 1
    assert reset_tb == stop_tb + offset, \
        f"stimulus: reset at TB {reset_tb}, {reset_tb - stop_tb} cycles after the stop cycle, planned {offset}"
    bench.log.info("%s core reset of %d edges at TB %d, %d cycles after its stop cycle", ROLE_NAMES[index], edges,
                   reset_tb, offset)
    await check_reset_values(bench, index, COUNTERS)
    await bench.cycles(200)

    # The other chips are reset for many cycles before the next run, because a chip stopped
    # and started again on a new timebase keeps its buffer entries, which a model run from
    # the start cannot follow.
    await together(*(other.reset_core(count=12) for other in bench.chips if other is not chip))
    await bench.cycles(8)


async def resets_after_stop(bench, cases):
    bench.probing = False
    cases = chosen_cases(cases, case_name)
    run = await chain_run(bench, cases[0].mode)
    for step, chosen in enumerate(cases):
        await stop_and_reset(bench, run, chosen.index, chosen.offset, chosen.edges)
        mode = cases[step + 1].mode if step + 1 < len(cases) else chosen.mode
        run = await chain_run(bench, mode)
        bench.soft(check_counters, run.reads[chosen.index], run.models[chosen.index], INPUT_COUNTERS)


AFTER_STOP = [case("head+4", index=0, offset=4, edges=1, mode=0),
              case("middle+61", index=1, offset=61, edges=1, mode=3),
              case("tail+30", index=2, offset=30, edges=1, mode=0),
              case("head+80", index=0, offset=80, edges=1, mode=3)]


@chain_test(cycles=60000)
async def test_one_edge_core_reset_after_stop(bench):
    await resets_after_stop(bench, AFTER_STOP)


@chain_test(cycles=30000)
async def test_short_core_resets_after_stop(bench):
    await resets_after_stop(bench, [case("middle+61x2", index=1, offset=61, edges=2, mode=0),
                                    case("middle+61x3", index=1, offset=61, edges=3, mode=0)])


# link resets

LINK_SPACING = 12


async def pulse_link(bench, index, domain, edges=1):
    """Drives the reset of one link domain of chip index low for edges rising edges of its clock.
    Returns the core TB just before and just after."""
    chip = bench.chips[index]
    clock, reset = getattr(chip.dut, f"{domain}_clk"), getattr(chip.dut, f"{domain}_rst_n")
    low = LowEdges(clock, reset)
    before = bench.tb
    await pulse(clock, reset, edges)
    await RisingEdge(clock)
    after = bench.tb
    low.stop()
    assert low.count == edges, f"stimulus: {low.count} rising edges of i_{domain}_clk sampled the reset low"
    return before, after


@chain_test(cycles=20000)
async def test_one_edge_link_resets(bench):
    """One-edge resets of the receive domain of the middle and the tail and of the transmit domain of
    the head and the middle, in turn under traffic in mode 0."""
    rng = bench.rng
    bench.probing = False
    configs = [chip_settings(bench, index, 0, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    cases = chosen_cases([case("middle-rx", index=1, domain="rx"), case("tail-rx", index=2, domain="rx"),
                          case("head-tx", index=0, domain="tx"), case("middle-tx", index=1, domain="tx")], case_name)
    last = t_start + 64 * (LINK_SPACING * len(cases) + 8)
    send_traffic(bench, runs, last + 64 + SLACK, rng)
    drops_before = [await bench.chips[index].read(REGS.CNT_TX_DROP) for index in (0, 1)]

    resets = []
    for step, chosen in enumerate(cases):
        index = chosen.index
        cut = t_start + 64 * (LINK_SPACING * step + 6)
        if chosen.domain == "tx":
            # from row 17 to 30 of frame cut at the aligner output, so the rule of the
            # specification decides the count
            first_row_lag = 256 * bench.positions[index] + aligner_out_lag()
            await bench.until_tb(cut + first_row_lag + int(rng.integers(17, 31)))
            checker = bench.checkers[index]
            errors = len(checker.errors)
            low, high = await pulse_link(bench, index, "tx")

            # the lanes are quiet at the reset edge, so the column rules start again
            del checker.errors[errors:]
            checker.restart()
            counted, undecided = tx_reset_drops(range(t_start, last + 1, 64), first_row_lag, low, high)
            assert not undecided, f"stimulus: frames {undecided} start or end within the restart bound of the reset"
            assert counted, "stimulus: the transmit reset cuts no frame"
            resets.append(SimpleNamespace(case=chosen, low=low, high=high, counted=counted))
        else:
            # a few columns into the frame cut on the wire to this chip
            landed = Event()
            marks = {}

            async def later(chip=bench.chips[index], index=index):
                for _ in range(int(rng.integers(8, 40))):
                    await RisingEdge(chip.dut.rx_clk)
                marks["edges"] = await pulse_link(bench, index, "rx")
                landed.set()

            FrameWatch(bench.links[index - 1], cut, lambda column: cocotb.start_soon(later()))
            await landed.wait()
            low, high = marks["edges"]
            resets.append(SimpleNamespace(case=chosen, low=low, high=high, counted=[]))
        bench.log.info("%s one-edge reset at TB %d to %d", chosen.name, low, high)

    await bench.wait_frames(last)
    drops = [await bench.chips[index].read(REGS.CNT_TX_DROP) for index in (0, 1)]
    rx_counts = [await read_counters(bench.chips[index], RX_COUNTERS) for index in (1, 2)]
    models = bench.models(runs, last + 64)

    # the frames each receiver model lost, and the frames each transmitter left unsent
    lost = set()
    for link in range(CHIPS - 1):
        lost |= link_losses(bench, link, t_start, last)
        sent = {frame.tick for frame in bench.checkers[link].frames}
        lost |= {(link, tick) for tick in range(t_start, last + 1, 64) if tick not in sent}
    expected = options(bench, models, lost)
    tx_windows = {reset.case.index: (reset.low - 256 * bench.positions[reset.case.index] - 448, reset.high + 192)
                  for reset in resets if reset.case.domain == "tx"}
    rx_windows = {reset.case.index - 1: (reset.low - 448, reset.high + 192) for reset in resets
                  if reset.case.domain == "rx"}

    def allowed(tick):
        return ["full"] + [f"lost on link {link}" for link, window in rx_windows.items() if inside([window], tick)]

    chosen = match_options(bench, {name: value[1] for name, value in expected.items()}, allowed, t_start, last)
    order_check(bench, t_start)
    check_links(bench, expected,
                lambda link, tick: ["full"] + (["lost on link 0"] if link == 1 and 0 in rx_windows
                                               and inside([rx_windows[0]], tick) else []),
                lambda link, tick: link not in tx_windows or not inside([tx_windows[link]], tick), t_start, last)

    # the design may lose one frame more than the receiver model at a receive reset, the one in its
    # crossing FIFO, and no frame the specification sends
    for link, window in rx_windows.items():
        extra = [tick for tick, name in chosen.items() if name == f"lost on link {link}" and inside([window], tick)]
        if len(extra) > 1:
            bench.finding(f"receive reset on link {link}: frames {extra} lost beyond the receiver model's")
    for reset in resets:
        if reset.case.domain != "tx":
            continue
        link = reset.case.index
        sent = {frame.tick for frame in bench.checkers[link].frames}
        if set(reset.counted) & sent:
            bench.finding(f"{reset.case.name}: frames {sorted(set(reset.counted) & sent)} sent, which the reset drops")
    for position, index in enumerate((0, 1)):
        counted = sum(len(reset.counted) for reset in resets if reset.case.domain == "tx" and reset.case.index == index)
        if drops[position] - drops_before[position] != counted:
            bench.finding(f"{ROLE_NAMES[index]} CNT_TX_DROP rose by {drops[position] - drops_before[position]}, "
                          f"expected {counted}")
    for position, index in enumerate((1, 2)):
        wanted = bench.links[index - 1].expected.counters
        wrong = [f"{name} {rx_counts[position][name]}, receiver model {wanted[name]}" for name in RX_COUNTERS
                 if rx_counts[position][name] != wanted[name]]
        if wrong:
            bench.finding(f"{ROLE_NAMES[index]} after the link resets: " + "; ".join(wrong))
    bench.log.info("link losses of the receiver models %s, tail frames without the full sum %s", sorted(lost),
                   sorted(tick for tick, name in chosen.items() if name != "full"))
