"""Tests of the link receiver."""

import cocotb

from rx_bench import RxBench


@cocotb.test()
async def test_clean_link(dut):
    """Frames over lanes with no skew are all committed, with no events."""
    bench = RxBench(dut)
    await bench.start()
    await bench.send_paced(6)
    await bench.drain()
    bench.check(lane_ovf=0)
    assert bench.collector.aligned_cycles > 0
