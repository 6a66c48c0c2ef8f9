"""Receive clock left idle in the single and head roles."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from rx_bench import FRAME_PERIOD_LINK, ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, RxBench

IDLE_CORE_CYCLES = 300
CORE_RESET_CYCLES = 6
OUTPUTS = ("up_valid", "up_flush", "aligned", "event_crc", "event_align", "event_lane_ovf")


def domain_state(dut):
    """The receive domain's state as it stands, for the log."""
    inner = dut.dut
    return (f"search {int(inner.u_search.state_r.value)}, crossing write side "
            f"{int(inner.u_crossing.wr_link_r.value)}, event running "
            f"{int(inner.u_events.rx_running_r.value)}, event counts "
            f"{int(inner.u_events.rx_gray_r.value):#x}")


async def reset_core(bench, cycles=CORE_RESET_CYCLES):
    """Resets the core and returns once the first edge of the reset has passed."""
    bench.core_reset_cycles = cycles
    while bench.core_reset_cycles == cycles:
        await FallingEdge(bench.dut.clk)


async def watch_idle(bench, role, cycles=IDLE_CORE_CYCLES, reset_cycles=CORE_RESET_CYCLES):
    """Resets the core into role and samples every core-side output of the receiver for
    cycles core cycles. Returns the outputs seen away from their idle value, with the
    number of cycles each was."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    bench.ready_low = 0
    bench.ready_rate = 1.0
    dut.role.value = role
    await reset_core(bench, reset_cycles)
    seen = {}
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        await ReadOnly()
        for name in OUTPUTS:
            if int(getattr(dut, name).value):
                seen[f"role {role} {name}"] = seen.get(f"role {role} {name}", 0) + 1
    return seen


async def take_role_again(bench, frames=3):
    """Runs the receive clock and resets its domain, then takes the middle role and sends
    frames, which must all commit."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    bench.set_rx_reset(True)
    await Timer(1, unit="ns")
    bench.start_rx_clock()
    await ClockCycles(dut.rx_clk, 4)
    await FallingEdge(dut.rx_clk)
    bench.set_rx_reset(False)
    dut.role.value = ROLE_MIDDLE
    await ClockCycles(dut.rx_clk, 2 * FRAME_PERIOD_LINK)
    stamps = await bench.send_paced(frames)
    await bench.drain()
    collector = bench.collector
    assert not collector.errors, collector.errors
    assert collector.committed[-frames:] == stamps, (
        f"committed {[hex(s) for s in collector.committed]}, sent {[hex(s) for s in stamps]}")
    assert int(dut.aligned.value) == 1


async def check_idle_roles(bench, reset_cycles=CORE_RESET_CYCLES):
    """The head role, then the single role, each after a core reset, show nothing of the
    stopped receive domain."""
    seen = await watch_idle(bench, ROLE_HEAD, reset_cycles=reset_cycles)
    seen |= await watch_idle(bench, ROLE_SINGLE, reset_cycles=reset_cycles)
    assert not seen, f"core cycles away from the idle value: {seen}"


@cocotb.test()
async def test_idle_rx_clock_from_start(dut):
    """The receive clock never runs: the receive domain keeps the state the simulation
    started in, or the one the last test left. In the head and single roles the receiver
    shows no word, flush, event or alignment, and the middle role works once the clock
    runs and its domain is reset."""
    bench = RxBench(dut, role=ROLE_HEAD)
    await bench.start(rx_clock=False)
    dut._log.info(f"receive domain: {domain_state(dut)}")
    await check_idle_roles(bench)
    await take_role_again(bench)


@cocotb.test()
async def test_idle_rx_clock_after_alignment(dut):
    """The receive clock stops for good while the receiver is aligned on a quiet link,
    with no reset of its domain. After a core reset into the head or single role,
    RX_ALIGNED and every other core-side output stay low."""
    bench = RxBench(dut, direct=True)
    await bench.start()
    await bench.send_paced(3)
    await bench.drain()
    assert int(dut.aligned.value) == 1 and len(bench.collector.committed) == 3
    await FallingEdge(dut.rx_clk)
    bench.stop_rx_clock()
    dut._log.info(f"receive domain stopped: {domain_state(dut)}")
    await check_idle_roles(bench)
    await take_role_again(bench)


async def stop_mid_frame(dut, reset_cycles):
    """Stops the receive clock in the middle of a frame, with words waiting in the
    crossing and a CRC event one link cycle old that the core has not yet counted, then
    resets the core into the head and the single role for reset_cycles edges each."""
    bench = RxBench(dut, direct=True)
    await bench.start()
    await bench.send_paced(2)
    await bench.drain(100)
    bad, bad_columns = bench.new_frame(crc_error=True)
    cut, cut_columns = bench.new_frame()
    bench.source.send(bad_columns, tag=bad)
    bench.source.send(cut_columns, tag=cut)

    # The core stops taking words as the second frame starts, so the end of the
    # first and the start of the second wait in the crossing
    def tap(cycle, entries):
        if bench.source.started == cut:
            bench.ready_low = 1 << 30

    bench.driver.tap = tap
    for _ in range(4 * FRAME_PERIOD_LINK):
        await FallingEdge(dut.rx_clk)
        await ReadOnly()
        if int(dut.dut.event_crc.value):
            break
    else:
        raise AssertionError("no CRC event in the receive domain")
    await FallingEdge(dut.rx_clk)
    bench.stop_rx_clock()
    bench.driver.tap = None
    await FallingEdge(dut.clk)
    bench.core_reset_cycles = reset_cycles
    await ReadOnly()
    dut._log.info(f"receive domain stopped: {domain_state(dut)}")
    assert int(dut.up_valid.value) == 1, "no word waiting in the crossing"
    assert int(dut.dut.u_search.state_r.value) == 1, "the search is not aligned"
    assert bench.collector.crc_events == 0, "the core counted the CRC event before its reset"
    await check_idle_roles(bench, reset_cycles)
    await take_role_again(bench)


@cocotb.test()
async def test_idle_rx_clock_mid_frame(dut):
    """The receive clock stops in the middle of a frame, with words waiting in the
    crossing and a CRC event one link cycle old that the core has not yet counted. After
    a core reset into the head or single role no word, flush, event or alignment shows."""
    await stop_mid_frame(dut, CORE_RESET_CYCLES)


@cocotb.test()
async def test_idle_rx_clock_one_edge_core_reset(dut):
    """The same with core resets of one edge, so the outputs must be idle from the first
    cycle after the reset edge."""
    await stop_mid_frame(dut, 1)
