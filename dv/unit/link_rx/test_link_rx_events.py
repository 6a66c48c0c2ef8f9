"""Receive resets of one link cycle against the event counters."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from rx_bench import CORE_PERIOD_PS, ROLE_TAIL, RX_PERIOD_PS, RxBench

ALIGN_SEQ_BIT = 16
PAYLOAD_BIT = 77
RESETS = 16
PHASE_STEP = CORE_PERIOD_PS / RESETS
SETTLE_LINK_CYCLES = 100
PHASE_SEARCH_CYCLES = 400


def event_counts(collector):
    return (collector.crc_events, collector.align_events, collector.lane_ovf_events)


async def track_core_edges(clock, edges):
    while True:
        await RisingEdge(clock)
        edges["last"] = get_sim_time("ps")


async def reset_one_link_cycle(bench, edges, low, high):
    """Holds the receive reset low for exactly one rising edge of the link clock, chosen so
    that the edge falls between low and high ps after a rising edge of the core clock."""
    dut = bench.dut
    for _ in range(PHASE_SEARCH_CYCLES):
        await FallingEdge(dut.rx_clk)
        edge = get_sim_time("ps") + RX_PERIOD_PS // 2
        phase = (edge - edges["last"]) % CORE_PERIOD_PS
        if low <= phase < high:
            bench.set_rx_reset(True)
            await FallingEdge(dut.rx_clk)
            bench.set_rx_reset(False)
            return phase
    raise AssertionError(f"no link edge between {low:.0f} and {high:.0f} ps after a core edge")


async def resets_after_events(dut, fault, counted):
    """Sends one faulty frame, waits until its event is counted, then resets the receive
    domain for one link cycle, RESETS times with the reset's phase stepped across the core
    period. Each frame must add exactly counted (CRC, alignment, overflow), and each reset
    nothing."""
    bench = RxBench(dut, role=ROLE_TAIL, position=3)
    await bench.start()
    edges = {"last": None}
    cocotb.start_soon(track_core_edges(dut.clk, edges))
    await ClockCycles(dut.rx_clk, SETTLE_LINK_CYCLES)

    wrong = []
    for number in range(RESETS):
        before = event_counts(bench.collector)
        stamp, columns = bench.new_frame()
        fault(bench.channel, stamp)
        bench.source.send(columns, tag=stamp)
        await bench.drain()
        after_frame = event_counts(bench.collector)
        frame_added = tuple(a - b for a, b in zip(after_frame, before))
        if frame_added != counted:
            wrong.append(f"frame {number} added {frame_added}")

        low = number * PHASE_STEP
        phase = await reset_one_link_cycle(bench, edges, low, low + PHASE_STEP)
        await ClockCycles(dut.rx_clk, SETTLE_LINK_CYCLES)
        reset_added = tuple(a - b for a, b in zip(event_counts(bench.collector), after_frame))
        dut._log.info(f"reset {number} at {phase} ps after a core edge added {reset_added}")
        if any(reset_added):
            wrong.append(f"reset {number} at {phase} ps added {reset_added}")

    assert not wrong, wrong
    crc, align, lane_ovf = (RESETS * count for count in counted)
    bench.check(lost=bench.frames, crc=crc, align=align, lane_ovf=lane_ovf)


@cocotb.test()
async def test_one_cycle_reset_after_crc_error(dut):
    """A frame with one flipped payload bit is released and counted as a CRC error, then a
    receive reset of one link cycle follows. Over sixteen phases of the reset against the
    core clock the resets add no event to any counter."""
    await resets_after_events(
        dut, lambda channel, stamp: channel.flip(1, 30, PAYLOAD_BIT, frame=stamp), (1, 0, 0))


@cocotb.test()
async def test_one_cycle_reset_after_alignment_loss(dut):
    """The same with a corrupted ALIGN sequence number on one lane, which costs the frame
    and counts one alignment loss before each reset."""
    await resets_after_events(
        dut, lambda channel, stamp: channel.flip(2, 0, ALIGN_SEQ_BIT + 3, frame=stamp),
        (0, 1, 0))
