"""Core and receive resets of one or a few clock edges."""

import cocotb
import numpy as np

from ngp_env import ANTENNAS, REGS, Config, LowEdges, check_stream, random_bank, random_coefs, random_samples, \
    random_scales, read_counters, stream
from ngp_lanes import LANES
from ngp_model.chip import ROLE_TAIL
from ngp_model.link import pack_frame
from test_link import LINK_COUNTERS, Link, expect, upstream_frame
from test_resets import CoreHandshakes
from test_top import SLACK, bench_test, bring_up, check_counters, first_stamp, soft, wait_frames


async def run_frames(bench, config, bank, frames):
    """A run of the given number of frames, compared with the model, with its counters."""
    rng = bench.rng
    run = await bring_up(bench, config, bank, int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * frames
    lead = int(rng.integers(0, 200)) & ~(config.n - 1)
    stamps = np.arange(first_stamp(bench, lead, config.n, run), last + 64 + SLACK + lead, config.n)
    bench.send(stream(rng, stamps, config.n, lead, random_samples(rng, stamps.size), None, (1, 64)))
    await wait_frames(bench, run, last)
    model = run.model(bench, last + 64)
    packets = [packet for packet in bench.take_packets() if packet.tick <= last]
    return run, model, packets, last


@bench_test(cycles=16000)
async def test_one_edge_core_reset_after_switch(bench):
    """A core reset of one clock edge with bank 1 active, after a run and a stop. The next run, with a
    new bank switched in, is bit-exact and counts as the model does."""
    rng = bench.rng
    config = Config(mode=1, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    await run_frames(bench, config, random_bank(rng), 3)
    status = await bench.read(REGS.STATUS)
    assert status & REGS.STATUS_ACTIVE_BANK and status & REGS.STATUS_TABLE_VALID, \
        f"stimulus: STATUS {status:#x}, the switch to bank 1 has not landed"
    await bench.stop_datapath()
    bench.take_packets()

    edges = LowEdges(bench.dut.clk, bench.dut.rst_n)
    await bench.reset_core(count=1)
    await bench.cycles(4)
    edges.stop()
    assert edges.count == 1, f"stimulus: {edges.count} rising edges of i_clk sampled i_rst_n low"
    after = await bench.read(REGS.STATUS)
    soft(bench, expect, after == 0, f"STATUS {after:#x} after the core reset, expected 0")
    bench.clear_accepted()

    config = Config(mode=2, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    run, model, packets, last = await run_frames(bench, config, random_bank(rng), 5)
    soft(bench, check_stream, packets, model, run.t_start, last)
    counters = await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"])
    soft(bench, check_counters, counters, model)
    status = await bench.read(REGS.STATUS)
    soft(bench, expect, status & REGS.STATUS_ACTIVE_BANK and status & REGS.STATUS_TABLE_VALID,
         f"STATUS {status:#x} in the run after the reset, expected bank 1 active and valid")


@bench_test(cycles=12000)
async def test_status_after_short_core_resets(bench):
    """STATUS read with its handshake in the first cycle after core resets of 2 to 20 cycles, with both
    link domains long out of reset, reads 0."""
    await bench.cycles(2000)
    for count in (2, 3, 4, 7, 12, 20):
        marks = {}

        def watch(cycle):
            if bench.core_reset and "read" not in marks:
                marks["read"] = cocotb.start_soon(bench.read_resp(REGS.STATUS))

        handshakes = CoreHandshakes(bench)
        bench.watch.append(watch)
        await bench.reset_core(count=count)
        bench.watch.remove(watch)
        value, _ = await marks["read"]
        release = bench.release_cycle
        await bench.cycles(4)
        handshakes.stop()
        taken = handshakes.taken("s_axil_arvalid", "s_axil_arready", release - 2)
        assert taken == release, f"stimulus: STATUS read taken in cycle {taken}, first cycle after the reset {release}"
        later = await bench.read(REGS.STATUS)
        bench.log.info("core reset of %d cycles: STATUS %#x in the first cycle after it, %#x later", count, value,
                       later)
        soft(bench, expect, value == 0, f"STATUS {value:#x} in the first cycle after a core reset of {count} cycles, "
                                        f"expected 0")
        soft(bench, expect, later == 0, f"STATUS {later:#x} after a core reset of {count} cycles, expected 0")
        await bench.cycles(int(bench.rng.integers(50, 200)))


@bench_test(cycles=14000)
async def test_one_edge_rx_resets_count_nothing(bench):
    """Ten frames with a corrupted data word on an idle link, each followed by a receive reset of one
    link clock edge at a drifting phase: CNT_RX_CRC counts the ten frames and nothing else is counted."""
    rng = bench.rng
    position = 1
    side = Link(bench, position, channel=False).start()
    await bench.write(REGS.CTRL, Config(role=ROLE_TAIL, position=position).ctrl)
    await bench.cycles(300)
    status = await bench.read(REGS.STATUS)
    assert status & REGS.STATUS_RX_ALIGNED and side.expected.aligned, \
        f"stimulus: STATUS {status:#x}, receiver not aligned on the idle link"

    pulse = {}
    edges = LowEdges(bench.dut.rx_clk, bench.dut.rx_rst_n)

    def action(cycle):
        if pulse.get("at") == cycle:
            side.set_rx_reset(True)
        elif pulse.get("at") == cycle - 1:
            side.set_rx_reset(False)
            pulse["done"] = cycle

    side.rx_action = action
    tick = 64 * int(rng.integers(1 << 20, 1 << 30))
    for index in range(10):
        frame = upstream_frame(rng, tick + 64 * index, 0, position - 1)
        columns = pack_frame(frame)
        word = int(rng.integers(1, 49))
        columns[word] ^= 1 << int(rng.integers(0, 128 * LANES))
        side.source.send(columns, tag=index)
        while len(side.expected.frames) <= index:
            await bench.cycles(8)
        pulse["at"] = side.driver.cycle + 40 + 7 * index
        while pulse.get("done") is None:
            await bench.cycles(4)
        pulse.clear()
        await bench.cycles(150)

    await bench.cycles(100)
    edges.stop()
    assert edges.count == 10, f"stimulus: {edges.count} rising edges of i_rx_clk sampled i_rx_rst_n low"
    assert len(side.expected.rejected) == 10 and not side.expected.committed, \
        f"stimulus: {len(side.expected.rejected)} frames rejected by the lane-level receiver"
    wanted = side.expected.counters
    assert wanted == {"CNT_RX_CRC": 10, "CNT_RX_ALIGN": 0, "CNT_RX_LANE_OVF": 0}, f"stimulus: receiver model {wanted}"

    counters = await read_counters(bench, LINK_COUNTERS)
    status = await bench.read(REGS.STATUS)
    irq = await bench.read(REGS.IRQ_STATUS)
    wrong = [f"{name} {counters[name]}, expected {wanted.get(name, 0)}" for name in LINK_COUNTERS
             if counters[name] != wanted.get(name, 0)]
    soft(bench, expect, not wrong, "; ".join(wrong))
    soft(bench, expect, status == REGS.STATUS_RX_ALIGNED, f"STATUS {status:#x}, expected RX_ALIGNED alone")
    soft(bench, expect, irq == REGS.IRQ_RX_CRC, f"IRQ_STATUS {irq:#x}, expected RX_CRC alone")
    side.stop()
