"""Resets of one to four clock edges in each domain, while rows or frames are in flight."""

from dataclasses import dataclass
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import SimTimeoutError, with_timeout

from ngp_env import (ANTENNAS, CORE_PERIOD_PS, NARROW_ANTENNAS, REGS, TX_RESTART_CYCLES, Config, LowEdges,
                     check_counters, check_stream, chosen_cases, random_bank, random_coefs, random_samples,
                     random_scales, read_counters, register_table, soft, stream, tx_reset_drops)
from ngp_model import link
from ngp_model.chip import COUNTER_NAMES, ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, ROLE_TAIL
from ngp_runs import chip_model
from ngp_sk import Handshakes
from test_link import (ALIGNER_OUT_LAG, LINK_COUNTERS, UP_COUNTERS, Link, check_after_tx_reset, check_columns,
                       check_idle_only, check_link_counters, check_tx_frames, expect, link_model, send_tb,
                       stop_in_readout, upstream_frame)
from test_resets import TxValid
from test_start_stop import check_packets, check_sat, read_sat
from test_top import SLACK, bench_test, bring_up, check_irq, first_stamp, wait_frames

INPUT_COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"]
ROLE_NAMES = {ROLE_SINGLE: "single", ROLE_HEAD: "head", ROLE_MIDDLE: "middle", ROLE_TAIL: "tail"}

# Registers read back after every core reset
RESET_READS = ["CTRL", "STATUS", "IRQ_STATUS", "MODE_ACTIVE"] + COUNTER_NAMES

# A core reset in a run falls on a row of this frame at the aligner output
RESET_FRAME = 6


@dataclass
class Case:
    label: str
    edges: int = 1
    mode: int = 0
    width: int = 8
    offset: int = 0


def random_config(rng, role, position, mode, width=8, **options):
    antennas = NARROW_ANTENNAS if width == 4 else ANTENNAS
    return Config(role=role, position=position, mode=mode, width=width, coarse=rng.integers(0, 40, antennas),
                  coefs=random_coefs(rng), scales=random_scales(rng), **options)


def later_load(rng, tick):
    """A load value whose run starts well after tick, so that the frames of two runs never share a tick."""
    return tick + 64 * 64 + int(rng.integers(0, 512))


# stimulus

async def start_run(bench, config, load, frames):
    """Brings the chip up with a new bank and sends input well past frame T_START + 64 * frames."""
    rng = bench.rng
    run = await bring_up(bench, config, random_bank(rng, width=config.width), load)
    n = config.n
    lead = int(rng.integers(0, 200)) & ~(n - 1)
    last = run.t_start + 64 * frames
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size, config.width), None, (1, 64),
                      width=config.width))
    return run, last


async def core_reset_at(bench, tb, edges):
    """Holds i_rst_n low at exactly edges rising edges of i_clk, the first in the cycle of TB tb.

    The reset is planned at the bench's falling edge of the cycle before. A stop write's
    response can still be in flight then, so the plan skips the idle check of reset_core,
    and the caller waits for that response.
    """
    assert bench.tb is not None and bench.tb < tb - 1, f"stimulus: TB {bench.tb} is too late for a reset at {tb}"
    await bench.until_tb(tb - 3)
    marks = {}
    low = LowEdges(bench.dut.clk, bench.dut.rst_n)

    def hook(cycle):
        if "plan" not in marks and bench.tb_of(cycle) == tb - 1:
            marks["plan"] = cocotb.start_soon(bench._reset_plan(edges, None))
        elif "plan" in marks and "low" not in marks and bench.core_reset:
            marks["low"] = bench.tb_of(cycle)

    bench.watch.append(hook)
    while "plan" not in marks:
        await bench.cycles(1)
    await marks["plan"]
    bench.watch.remove(hook)
    await bench.cycles(4)
    low.stop()
    assert low.count == edges, f"stimulus: {low.count} rising edges of i_clk sampled i_rst_n low, planned {edges}"
    assert marks.get("low") == tb, f"stimulus: core reset from TB {marks.get('low')}, planned {tb}"


async def stop_then_reset(bench, handshakes, config, offset, edges):
    """Clears ENABLE and resets the core for edges edges from offset cycles after the stop cycle.

    Returns the stop cycle's TB, the cycle after the write's aw and w handshake.
    """
    assert offset >= 1, "a reset in the stop cycle cuts the write's response"
    address, data = len(handshakes.address), len(handshakes.data)
    write = cocotb.start_soon(bench.write(REGS.CTRL, config.ctrl))
    while len(handshakes.address) == address or len(handshakes.data) == data:
        await bench.cycles(1)
    stop = handshakes.last_write() + 1
    bench.log.info("stop at TB %d, core reset of %d edges planned from TB %d", stop, edges, stop + offset)
    await core_reset_at(bench, stop + offset, edges)
    try:
        await with_timeout(write, 100 * CORE_PERIOD_PS, "ps")
    except SimTimeoutError:
        raise AssertionError(f"stimulus: the CTRL write's response was cut by the reset at stop + {offset}") from None
    return stop


async def check_reset_state(bench, label):
    """Every register of RESET_READS at its reset value."""
    table = register_table()
    wrong = []
    for name in RESET_READS:
        address = getattr(REGS, name)
        value = await bench.read(address)
        if value != table[address][1]:
            wrong.append(f"{name} {value:#x}")
    soft(bench, expect, not wrong, f"{label}: after the core reset " + ", ".join(wrong))


def forget_run(bench):
    bench.take_packets()
    bench.clear_accepted()


# checks of the single role

def check_packets_before(bench, model, run, label, last_wanted):
    """Packets out before a core reset bit-exact to the model of the beats taken before it."""
    packets = bench.take_packets()
    assert packets and packets[-1].tick >= last_wanted, \
        f"stimulus: {label}: frames up to {packets[-1].tick if packets else None} out before the reset, " \
        f"expected {last_wanted}"
    soft(bench, check_stream, packets, model, run.t_start, packets[-1].tick)


async def check_input_counters(bench, run, last):
    counters = await read_counters(bench, INPUT_COUNTERS)
    soft(bench, check_counters, counters, run.model(bench, last + 64))


async def final_run(bench, handshakes, config, load, frames=4):
    """A run stopped after its frames, with packets, every counter, SAT_CNT and IRQ_STATUS against the model."""
    run, last = await start_run(bench, config, load, frames)
    await wait_frames(bench, run, last)
    await bench.write(REGS.CTRL, config.ctrl)
    stop = handshakes.last_write() + 1
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, COUNTER_NAMES)
    sat = await read_sat(bench)
    irq = await bench.check_irq_line()
    model = chip_model(run, bench.model_beats(), stop + 64, stop=stop)
    check_packets(bench, packets, model, run.t_start)
    soft(bench, check_counters, counters, model)
    soft(bench, check_sat, sat, model)
    soft(bench, check_irq, irq, model)


async def resets_after_stop(bench, cases):
    """Single role, mode 0: each case stops a run with frames leaving and resets the core soon after."""
    rng = bench.rng
    handshakes = Handshakes(bench)
    load = int(rng.integers(0, 1 << 40))
    for case in chosen_cases(cases):
        config = random_config(rng, ROLE_SINGLE, 0, 0)
        run, last = await start_run(bench, config, load, 3)
        await wait_frames(bench, run, last)
        await check_input_counters(bench, run, last)
        status = await bench.read(REGS.STATUS)
        assert status & REGS.STATUS_RUNNING, f"stimulus: {case.label}: STATUS {status:#x} before the stop"
        bench.log.info("%s: run from T_START %d", case.label, run.t_start)
        stop = await stop_then_reset(bench, handshakes, config, case.offset, case.edges)

        # every packet out before the reset is one of the stopped run's
        packets = bench.take_packets()
        model = chip_model(run, bench.model_beats(), stop + 64, stop=stop)
        assert packets and packets[-1].tick >= last, f"stimulus: {case.label}: frame {last} not out before the stop"
        soft(bench, check_stream, packets, model, run.t_start, packets[-1].tick)
        forget_run(bench)
        await check_reset_state(bench, case.label)
        load = int(rng.integers(0, 1 << 40))
    await final_run(bench, handshakes, random_config(rng, ROLE_SINGLE, 0, 1), load)


async def resets_in_run(bench, cases):
    """Single role: each case resets the core on a row of a frame at the aligner output."""
    rng = bench.rng
    handshakes = Handshakes(bench)
    load = int(rng.integers(0, 1 << 40))
    for case in chosen_cases(cases):
        config = random_config(rng, ROLE_SINGLE, 0, case.mode, case.width)
        run, last = await start_run(bench, config, load, RESET_FRAME + 4)
        reset_tb = run.t_start + 64 * RESET_FRAME + ALIGNER_OUT_LAG + int(rng.integers(8, 56))
        await bench.until_tb(reset_tb - 40)
        await check_input_counters(bench, run, last)
        bench.log.info("%s: core reset of %d edges planned from TB %d, row %d of frame %d at the aligner output",
                       case.label, case.edges, reset_tb, reset_tb - run.t_start - ALIGNER_OUT_LAG - 64 * RESET_FRAME,
                       RESET_FRAME)
        await core_reset_at(bench, reset_tb, case.edges)
        model = run.model(bench, reset_tb + 64)
        check_packets_before(bench, model, run, case.label, run.t_start + 64 * (RESET_FRAME - 2))
        forget_run(bench)
        await check_reset_state(bench, case.label)
        load = int(rng.integers(0, 1 << 40))
    await final_run(bench, handshakes, random_config(rng, ROLE_SINGLE, 0, 2), load)


# core resets with the link running

class RunLink(Link):
    """The bench's link, whose chip model takes the received frames of the current run only."""

    first_tick = 0

    def prepare(self, model):
        every = self.expected.frames
        self.expected.frames = [frame for frame in every if frame.tick >= self.first_tick]
        try:
            super().prepare(model)
        finally:
            self.expected.frames = every

    def sent(self, run):
        """The transmitted frames of run, as check_tx_frames takes them."""
        return SimpleNamespace(frames=[frame for frame in self.checker.frames if frame.tick >= run.t_start])


def link_position(role):
    return 0 if role == ROLE_HEAD else 1


async def link_run(bench, side, config, load, frames):
    """start_run, with an upstream frame on the chain's schedule for every frame in the middle and tail roles."""
    run, last = await start_run(bench, config, load, frames)
    side.first_tick = run.t_start
    if config.role in (ROLE_MIDDLE, ROLE_TAIL):
        upstream = [upstream_frame(bench.rng, tick, config.mode, config.position - 1)
                    for tick in range(run.t_start, last + 1, 64)]
        side.feed(upstream, config)
    return run, last


def check_sent_before(bench, side, run, reset_tb, label):
    """Frames on the lanes from a run cut by a core reset: bit-exact, in order from T_START, every frame
    that left the aligner more than a frame before the reset, and not the frame that the reset cut."""
    model = link_model(run, bench, reset_tb + 64, side)
    expected = dict(zip(model.link_ticks, model.link_frames))
    sent = side.sent(run).frames
    numbers = [(frame.tick - run.t_start) // 64 for frame in sent]
    soft(bench, expect, numbers[:RESET_FRAME - 1] == list(range(RESET_FRAME - 1)) and RESET_FRAME not in numbers
         and numbers == list(range(len(numbers))),
         f"{label}: frames {numbers} of the run sent before the reset in frame {RESET_FRAME}")
    differing = [number for number, frame in zip(numbers, sent) if expected.get(frame.tick) != frame.columns]
    soft(bench, expect, not differing, f"{label}: frames {differing[:4]} sent before the reset differ from the model")


async def core_resets_with_link(bench, role, cases):
    """Each case resets the core on a row of a frame at the aligner output, with the link running, and the
    run after the last is checked whole."""
    rng = bench.rng
    position = link_position(role)
    side = RunLink(bench, position, channel=False).start()
    load = int(rng.integers(1 << 32, 1 << 36))
    for case in chosen_cases(cases):
        config = random_config(rng, role, position, case.mode)
        run, last = await link_run(bench, side, config, load, RESET_FRAME + 4)
        reset_tb = run.t_start + 64 * RESET_FRAME + config.hold + ALIGNER_OUT_LAG + int(rng.integers(8, 56))
        await bench.until_tb(reset_tb - 8)
        if side.feeder is not None:
            side.feeder.cancel()
        bench.log.info("%s: core reset of %d edges planned from TB %d, row %d of frame %d at the aligner output",
                       case.label, case.edges, reset_tb,
                       reset_tb - run.t_start - config.hold - ALIGNER_OUT_LAG - 64 * RESET_FRAME, RESET_FRAME)
        await core_reset_at(bench, reset_tb, case.edges)
        if role == ROLE_TAIL:
            model = link_model(run, bench, reset_tb + 64, side)
            check_packets_before(bench, model, run, case.label, run.t_start + 64 * (RESET_FRAME - 2))
        else:
            check_sent_before(bench, side, run, reset_tb, case.label)
        forget_run(bench)
        await bench.cycles(200)
        await check_reset_state(bench, case.label)
        load = later_load(rng, last)

    config = random_config(rng, role, position, 1, irq_enable=REGS.IRQ_UP_MISSING | REGS.IRQ_TX_DROP)
    run, last = await link_run(bench, side, config, load, 12)
    await stop_in_readout(bench, run, last)
    model = link_model(run, bench, last + 64, side)
    if role == ROLE_TAIL:
        soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
        soft(bench, check_idle_only, side.checker)
    else:
        soft(bench, check_tx_frames, side.sent(run), model, run.t_start, last - 64)
        assert not bench.take_packets(), f"beam packets in the {ROLE_NAMES[role]} role"
    soft(bench, check_columns, side.checker)
    await check_link_counters(bench, model, LINK_COUNTERS if role == ROLE_HEAD else LINK_COUNTERS + UP_COUNTERS)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


def role_cases(role, lengths, modes):
    name = ROLE_NAMES[role]
    return [Case(f"{name}-edges{edges}-mode{mode}", edges=edges, mode=mode)
            for edges, mode in zip(lengths, modes)]


# resets of one link domain

async def rx_pulses(bench, role):
    """One-edge receive resets in four places of an upstream stream: inside a frame, on its trailer, in a gap
    left by a frame not sent, and just before a frame's ALIGN column, which the first cycle after the reset
    carries."""
    rng = bench.rng
    position = 1
    config = random_config(rng, role, position, 1, irq_enable=REGS.IRQ_UP_MISSING | REGS.IRQ_RX_CRC)
    side = RunLink(bench, position, channel=False).start()
    run, last = await start_run(bench, config, int(rng.integers(1 << 32, 1 << 40)), 20)
    side.first_tick = run.t_start
    upstream = [upstream_frame(rng, tick, config.mode, position - 1) for tick in range(run.t_start, last + 1, 64)]
    inside, trailer, skipped, following = upstream[4], upstream[8], upstream[11], upstream[14]

    # The gap pulse comes 50 link cycles after the trailer of the frame before the one not sent
    places = [(inside.tick, int(rng.integers(2, 48))), (trailer.tick, 49), (upstream[10].tick, 100)]
    pulses = []
    due = {}

    def action(cycle):
        if pulses and "high" not in pulses[-1]:
            side.set_rx_reset(False)
            pulses[-1]["high"] = cycle
            if pulses[-1]["tick"] == following.tick:
                side.source.send(link.pack_frame(following), tag=following.tick)
            return
        if len(pulses) < len(places):
            tick, column = places[len(pulses)]
            start = side.source.starts.get(tick)
            if start is not None and side.source.cycle - start == column:
                side.set_rx_reset(True)
                pulses.append({"tick": tick, "low": cycle})
        elif len(pulses) == len(places) and due.get("following") and side.source.idle:
            side.set_rx_reset(True)
            pulses.append({"tick": following.tick, "low": cycle})

    edges = LowEdges(bench.dut.rx_clk, bench.dut.rx_rst_n)
    side.rx_action = action
    side.feed(upstream, config, skip=(skipped.tick, following.tick))
    await bench.until_tb(send_tb(config, following.tick))
    due["following"] = True
    while len(pulses) < 4 or "high" not in pulses[-1]:
        assert bench.tb < last, f"stimulus: {len(pulses)} receive resets placed by frame {last}"
        await bench.cycles(8)
    await bench.cycles(40)
    status = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)
    edges.stop()

    assert edges.count == 4, f"stimulus: {edges.count} rising edges of i_rx_clk sampled i_rx_rst_n low"
    assert side.source.starts[following.tick] == pulses[-1]["high"], \
        "stimulus: the ALIGN column of the last frame was not in the first cycle after its reset"
    committed = {frame.tick for frame in side.expected.committed}
    lost = [frame.tick for frame in upstream[:-1] if frame.tick not in committed]
    assert lost == [inside.tick, trailer.tick, skipped.tick], \
        f"stimulus: frames {[(tick - run.t_start) // 64 for tick in lost]} lost on the lanes, expected 4, 8 and 11"
    model = link_model(run, bench, last + 64, side)
    missing = [frame.tick for frame in model.frames if frame.chips == 1]
    assert missing == lost, f"model: local-only frames {[(tick - run.t_start) // 64 for tick in missing]}"
    bench.log.info("receive resets at link cycles %s: frames 4, 8 and 11 local-only",
                   [pulse["low"] for pulse in pulses])

    if role == ROLE_TAIL:
        soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    else:
        soft(bench, check_tx_frames, side.sent(run), model, run.t_start, last - 64)
    soft(bench, check_columns, side.checker)
    soft(bench, expect, status & REGS.STATUS_RX_ALIGNED and not status & REGS.STATUS_RX_IN_RESET,
         f"STATUS {status:#x} after the receive resets, expected RX_ALIGNED and no RX_IN_RESET")
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


async def tx_pulses(bench, role):
    """One-edge transmit resets 16 to 30 rows into three frames at the aligner output. CNT_TX_DROP counts
    the frame that each cuts, by the rule of the specification, and every other frame goes out."""
    rng = bench.rng
    position = link_position(role)
    config = random_config(rng, role, position, 0, irq_enable=REGS.IRQ_TX_DROP)
    side = RunLink(bench, position, channel=False).start()
    run, last = await link_run(bench, side, config, int(rng.integers(1 << 32, 1 << 40)), 24)
    first_row = ALIGNER_OUT_LAG + config.hold
    targets = [run.t_start + 64 * frame + first_row + int(rng.integers(16, 31)) for frame in (5, 10, 15)]
    pulses = []
    after = []

    def action(cycle, entries):
        if pulses and "high" not in pulses[-1]:
            side.set_tx_reset(False)
            pulses[-1].update(high=cycle, high_tb=bench.tb)
            after.append([])
            return
        if after and len(after[-1]) < 8:
            after[-1].append(entries)
        if len(pulses) < len(targets) and bench.tb is not None and bench.tb >= targets[len(pulses)]:
            side.set_tx_reset(True)
            pulses.append({"low": cycle, "low_tb": bench.tb})

    valid = TxValid(bench)
    edges = LowEdges(bench.dut.tx_clk, bench.dut.tx_rst_n)
    side.tx_action = action
    while len(after) < len(targets) or len(after[-1]) < 8:
        assert bench.tb < last, f"stimulus: {len(pulses)} transmit resets placed by frame {last}"
        await bench.cycles(8)
    await stop_in_readout(bench, run, last)
    valid.stop()
    edges.stop()

    assert edges.count == len(targets), f"stimulus: {edges.count} rising edges of i_tx_clk sampled i_tx_rst_n low"
    ticks = list(range(run.t_start, last, 64))
    counted = []
    for pulse in pulses:
        frames, undecided = tx_reset_drops(ticks, first_row, pulse["low_tb"], pulse["high_tb"])
        assert not undecided and len(frames) == 1, \
            f"stimulus: transmit reset at TB {pulse['low_tb']} counts {frames} and leaves {undecided} undecided"
        counted += frames
    model = link_model(run, bench, last + 64, side)
    sent = [frame.tick for frame in side.sent(run).frames]
    gone = [tick for tick in ticks if tick not in sent]
    bench.log.info("transmit resets at TB %s: frames %s not sent, %s counted", [p["low_tb"] for p in pulses],
                   [(tick - run.t_start) // 64 for tick in gone], [(tick - run.t_start) // 64 for tick in counted])

    # A frame that was whole in the crossing FIFO may go without being counted
    def near(tick):
        return any(pulse["low_tb"] - 160 <= tick + first_row + 63 and tick + first_row < pulse["high_tb"]
                   + TX_RESTART_CYCLES for pulse in pulses)

    soft(bench, valid.check)
    for cycles in after:
        soft(bench, check_after_tx_reset, cycles)
    soft(bench, check_columns, side.checker)
    soft(bench, expect, not set(counted) & set(sent), f"frames {sorted(set(counted) & set(sent))} sent, which a "
                                                      f"transmit reset drops")
    far = [tick for tick in gone if not near(tick)]
    soft(bench, expect, not far, f"frames {[(tick - run.t_start) // 64 for tick in far]} not sent, away from "
                                 f"every transmit reset")
    expected = dict(zip(model.link_ticks, model.link_frames))
    differing = [frame.tick for frame in side.sent(run).frames if expected.get(frame.tick) != frame.columns]
    soft(bench, expect, not differing, f"frames {differing[:4]} differ from the model around the transmit resets")
    drops = await bench.read(REGS.CNT_TX_DROP)
    soft(bench, expect, drops == len(counted), f"CNT_TX_DROP {drops}, expected {len(counted)} for frames "
                                               f"{[(tick - run.t_start) // 64 for tick in counted]}")
    others = [name for name in LINK_COUNTERS + UP_COUNTERS if name != "CNT_TX_DROP"]
    await check_link_counters(bench, model, others)
    soft(bench, check_irq, await bench.check_irq_line(), model, extra=("TX_DROP",))
    side.stop()


# case 1: a reset of one edge after a stop

@bench_test(cycles=20000)
async def test_one_edge_core_reset_after_stop(bench):
    """Single role, mode 0, stopped by a CTRL write with frames leaving, and a core reset of one edge
    61 cycles after the stop cycle, while rows of the run are still in the datapath. The next run is
    bit-exact and counts as the model does."""
    await resets_after_stop(bench, [Case("s+61", offset=61)])


STOP_OFFSETS = (1, 8, 30, 61, 80, 120)


@bench_test(cycles=60000)
async def test_one_edge_core_resets_across_stop(bench):
    """Core resets of one edge from 1 to 120 cycles after a stop, one per run."""
    await resets_after_stop(bench, [Case(f"s+{offset}", offset=offset) for offset in STOP_OFFSETS])


@bench_test(cycles=120000)
async def test_short_core_resets_across_stop(bench):
    """Core resets of two, three and four edges at the offsets of the one-edge test."""
    await resets_after_stop(bench, [Case(f"edges{edges}-s+{offset}", edges=edges, offset=offset)
                                    for edges in (2, 3, 4) for offset in STOP_OFFSETS])


# case 2: a reset in the middle of a run

SINGLE_CASES = [(mode, 8) for mode in range(4)] + [(0, 4), (3, 4)]


@bench_test(cycles=60000)
async def test_one_edge_core_resets_in_run(bench):
    """Single role, a core reset of one edge on a row at the aligner output, in modes 0 to 3 with 8-bit
    input and in modes 0 and 3 with 4-bit input."""
    await resets_in_run(bench, [Case(f"mode{mode}-width{width}", mode=mode, width=width)
                                for mode, width in SINGLE_CASES])


@bench_test(cycles=90000)
async def test_short_core_resets_in_run(bench):
    """Single role, core resets of two, three and four edges in modes 0 to 3."""
    await resets_in_run(bench, [Case(f"edges{edges}-mode{mode}", edges=edges, mode=mode)
                                for edges in (2, 3, 4) for mode in range(4)])


@bench_test(cycles=50000)
async def test_one_edge_core_resets_head(bench):
    """Head role, a core reset of one edge in a run of each mode, with the frames on the lanes checked."""
    await core_resets_with_link(bench, ROLE_HEAD, role_cases(ROLE_HEAD, (1,) * 4, range(4)))


@bench_test(cycles=50000)
async def test_one_edge_core_resets_middle(bench):
    """Middle role at position 1, as for the head, with upstream frames on the chain's schedule."""
    await core_resets_with_link(bench, ROLE_MIDDLE, role_cases(ROLE_MIDDLE, (1,) * 4, range(4)))


@bench_test(cycles=50000)
async def test_one_edge_core_resets_tail(bench):
    """Tail role at position 1, as for the middle, with the packets checked."""
    await core_resets_with_link(bench, ROLE_TAIL, role_cases(ROLE_TAIL, (1,) * 4, range(4)))


@bench_test(cycles=40000)
async def test_short_core_resets_head(bench):
    await core_resets_with_link(bench, ROLE_HEAD, role_cases(ROLE_HEAD, (2, 3, 4), (0, 1, 3)))


@bench_test(cycles=40000)
async def test_short_core_resets_middle(bench):
    await core_resets_with_link(bench, ROLE_MIDDLE, role_cases(ROLE_MIDDLE, (2, 3, 4), (1, 2, 0)))


@bench_test(cycles=40000)
async def test_short_core_resets_tail(bench):
    await core_resets_with_link(bench, ROLE_TAIL, role_cases(ROLE_TAIL, (2, 3, 4), (2, 3, 1)))


# link domains alone

@bench_test(cycles=20000)
async def test_one_edge_rx_resets_middle(bench):
    await rx_pulses(bench, ROLE_MIDDLE)


@bench_test(cycles=20000)
async def test_one_edge_rx_resets_tail(bench):
    await rx_pulses(bench, ROLE_TAIL)


@bench_test(cycles=20000)
async def test_one_edge_tx_resets_head(bench):
    await tx_pulses(bench, ROLE_HEAD)


@bench_test(cycles=20000)
async def test_one_edge_tx_resets_middle(bench):
    await tx_pulses(bench, ROLE_MIDDLE)
