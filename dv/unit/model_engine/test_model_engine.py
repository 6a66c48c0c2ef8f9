"""Unit tests of the model engine: AXI4 table slave, switches and pair evaluation."""

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Combine, FallingEdge, ReadOnly, Timer
from cocotbext.axi import AxiBurstType

from engine_env import (CORE_PERIOD_PS, GAIN_BASE, MAP_END, MASK32, NUM_PAIR, RESP_DECERR,
                        RESP_OKAY, RESP_SLVERR, WIDTH_4BIT, WIDTH_8BIT, EngineBench, Reference,
                        gain_parts, random_table, read)
from ngp_model import engine, phasor

TIMEOUT_US = 3000


def quiet(bench):
    for interface in (bench.axi.write_if, bench.axi.read_if):
        interface.log.setLevel(logging.WARNING)


async def new_bench(dut, seed, base_mode=0, **kwargs):
    bench = EngineBench(dut, seed, base_mode=base_mode, **kwargs)
    await bench.start()
    quiet(bench)
    return bench


async def settle(bench, limit=100000):
    """Wait until no switch is pending in the design or the reference."""
    waited = 0
    while read(bench.dut.switch_pending) or bench.ref.arms or bench.arms_scheduled:
        await FallingEdge(bench.dut.clk)
        waited += 1
        assert waited < limit, "watchdog: switch never landed"
    await bench.cycles(64)


def block_after(tick, length):
    return (tick // length + 1) * length


# AXI4 slave


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """A write and a read offered in the first cycle after reset are taken in that cycle."""
    bench = EngineBench(dut, 11)
    bench.idle_inputs()
    Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start()
    await bench.reset(cycles=5)

    address = 0x0008 + 32 * 17
    data = 0x0123_4567_89AB_CDEF
    dut.rst_n.value = 1
    dut.tbl_awvalid.value = 1
    dut.tbl_awaddr.value = address
    dut.tbl_awlen.value = 0
    dut.tbl_awsize.value = 3
    dut.tbl_awburst.value = 1
    dut.tbl_awid.value = 5
    dut.tbl_wvalid.value = 1
    dut.tbl_wdata.value = data
    dut.tbl_wstrb.value = 0xFF
    dut.tbl_wlast.value = 1
    dut.tbl_arvalid.value = 1
    dut.tbl_araddr.value = 0x0018
    dut.tbl_arlen.value = 0
    dut.tbl_arsize.value = 3
    dut.tbl_arburst.value = 1
    dut.tbl_arid.value = 9
    dut.tbl_bready.value = 1
    dut.tbl_rready.value = 1
    await ReadOnly()
    assert read(dut.tbl_awready) == 1, "AW not ready in the first cycle after reset"
    assert read(dut.tbl_arready) == 1, "AR not ready in the first cycle after reset"
    await FallingEdge(dut.clk)
    dut.tbl_awvalid.value = 0
    dut.tbl_arvalid.value = 0

    responses = {}
    w_valid = True
    w_taken = False
    for _ in range(40):
        if w_taken:
            dut.tbl_wvalid.value = 0
            w_valid = False
            w_taken = False
        if w_valid and read(dut.tbl_wready):
            w_taken = True
        if read(dut.tbl_bvalid):
            responses.setdefault("b", []).append((read(dut.tbl_bid), read(dut.tbl_bresp)))
        if read(dut.tbl_rvalid):
            responses.setdefault("r", []).append((read(dut.tbl_rid), read(dut.tbl_rresp),
                                                  read(dut.tbl_rdata), read(dut.tbl_rlast)))
        await FallingEdge(dut.clk)
    assert not w_valid, "write data never taken"
    responses = {key: value[0] if len(value) == 1 else value for key, value in responses.items()}
    assert responses.get("b") == (5, RESP_OKAY), f"write response {responses.get('b')}"
    assert responses.get("r") == (9, RESP_OKAY, 0, 1), f"read response {responses.get('r')}"

    cocotb.start_soon(bench.cycle_loop())
    bench.start_axi()
    quiet(bench)
    result = await bench.axi.read(address, 8)
    assert result.resp == RESP_OKAY
    assert int.from_bytes(result.data, "little") == data, "first-cycle write not stored"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bursts(dut):
    """INCR and FIXED bursts of many lengths and IDs, reads and writes at once."""
    bench = await new_bench(dut, 21)
    rng = bench.rng
    pairs, gains = random_table(rng)
    await bench.write_table(pairs, gains)
    bank = bench.ref.active ^ 1
    await bench.check_words(bank, [0, 8, 16, 24, 32 * 511 + 16, GAIN_BASE, GAIN_BASE + 8 * 31])

    async def worker(axi_id, region, count):
        base, size = region
        for _ in range(count):
            burst = rng.choice([AxiBurstType.INCR, AxiBurstType.INCR, AxiBurstType.FIXED])
            length = rng.choice([1, 2, 3, 4, 7, 16, 33, 64])
            if burst == AxiBurstType.INCR:
                length = min(length, size)
            start = base + 8 * rng.randrange(size - length + 1 if burst == AxiBurstType.INCR
                                             else size)
            if rng.random() < 0.5:
                words = [rng.getrandbits(64) for _ in range(length)]
                data = b"".join(w.to_bytes(8, "little") for w in words)
                result = await bench.axi.write(start, data, awid=axi_id, burst=burst, size=3)
                assert result.resp == RESP_OKAY, f"write {start:#x} answered {result.resp}"
                for index, word in enumerate(words):
                    offset = 0 if burst == AxiBurstType.FIXED else 8 * index
                    bench.banks.write(bank, start + offset, word)
            else:
                result = await bench.axi.read(start, 8 * length, arid=axi_id, burst=burst, size=3)
                assert result.resp == RESP_OKAY, f"read {start:#x} answered {result.resp}"
                for index in range(length):
                    offset = 0 if burst == AxiBurstType.FIXED else 8 * index
                    got = int.from_bytes(result.data[8 * index:8 * index + 8], "little")
                    want = bench.banks.read(bank, start + offset)
                    assert got == want, (
                        f"ID {axi_id} burst {burst.name} at {start:#x} beat {index}: "
                        f"{got:#x}, expected {want:#x}")

    # Disjoint regions, so every ID sees its own order
    regions = [(0x0000, 256), (0x0800, 256), (0x1000, 512), (0x2000, 256), (0x3000, 512),
               (GAIN_BASE, 32)]
    tasks = [cocotb.start_soon(worker(axi_id, region, 14))
             for axi_id, region in zip([0, 3, 7, 9, 12, 15], regions)]
    await Combine(*tasks)

    # Longest bursts both ways
    words = [rng.getrandbits(64) for _ in range(256)]
    result = await bench.axi.write(0x1800, b"".join(w.to_bytes(8, "little") for w in words),
                                   awid=2)
    assert result.resp == RESP_OKAY
    for index, word in enumerate(words):
        bench.banks.write(bank, 0x1800 + 8 * index, word)
    await bench.check_words(bank, [0x1800 + 8 * i for i in range(0, 256, 17)])
    result = await bench.axi.read(0x1800, 8 * 256, arid=4)
    for index in range(256):
        got = int.from_bytes(result.data[8 * index:8 * index + 8], "little")
        assert got == bench.banks.read(bank, 0x1800 + 8 * index), f"long burst beat {index}"

    # A read burst over a write burst in flight sees all of it or none of it
    for attempt in range(6):
        start = 0x2800 + 0x200 * attempt
        before = [bench.banks.read(bank, start + 8 * i) for i in range(32)]
        words = [rng.getrandbits(64) for _ in range(32)]
        write = cocotb.start_soon(bench.axi.write(
            start, b"".join(w.to_bytes(8, "little") for w in words), awid=1))
        await bench.cycles(attempt)
        read_task = cocotb.start_soon(bench.axi.read(start, 8 * 32, arid=6))
        await Combine(write, read_task)
        for index, word in enumerate(words):
            bench.banks.write(bank, start + 8 * index, word)
        got = [int.from_bytes(read_task.result().data[8 * i:8 * i + 8], "little")
               for i in range(32)]
        expected_new = [bench.banks.read(bank, start + 8 * i) for i in range(32)]
        assert got in (before, expected_new), f"read mixed an in-flight write, attempt {attempt}"
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_errors(dut):
    """Partial strobes, wrong size, DECERR above the map and writes while a switch is pending."""
    bench = await new_bench(dut, 31)
    rng = bench.rng
    pairs, gains = random_table(rng)
    await bench.write_table(pairs, gains)
    bank = bench.ref.active ^ 1

    # Partial strobes: SLVERR, nothing written
    for address, length in ((0x0100, 4), (0x0204, 4), (0x0304, 8), (GAIN_BASE + 16, 2)):
        result = await bench.axi.write(address, bytes(rng.getrandbits(8) for _ in range(length)))
        assert result.resp == RESP_SLVERR, f"partial write at {address:#x} answered {result.resp}"
    await bench.check_words(bank, [0x0100, 0x0200, 0x0300, 0x0308, GAIN_BASE + 16])

    # Size other than 8 bytes: SLVERR both ways, nothing written
    result = await bench.axi.write(0x0400, bytes(16), size=2)
    assert result.resp == RESP_SLVERR, f"size 2 write answered {result.resp}"
    result = await bench.axi.read(0x0400, 16, size=2)
    assert result.resp == RESP_SLVERR, f"size 2 read answered {result.resp}"
    await bench.check_words(bank, [0x0400, 0x0408])

    # Above the map: DECERR, also for the second beat of a burst that runs past it
    for address in (MAP_END, MAP_END + 8, 0x8000, 0xFFF8):
        result = await bench.axi.write(address, bytes(8))
        assert result.resp == RESP_DECERR, f"write {address:#x} answered {result.resp}"
        result = await bench.axi.read(address, 8)
        assert result.resp == RESP_DECERR, f"read {address:#x} answered {result.resp}"
    word = rng.getrandbits(64)
    result = await bench.axi.write(MAP_END - 8, word.to_bytes(8, "little") + bytes(8))
    assert result.resp == RESP_DECERR, f"burst past the map answered {result.resp}"
    bench.banks.write(bank, MAP_END - 8, word)
    await bench.check_words(bank, [MAP_END - 8])

    beats = []

    async def r_monitor():
        while True:
            await FallingEdge(dut.clk)
            if read(dut.tbl_rvalid) and read(dut.tbl_rready):
                beats.append((read(dut.tbl_rresp), read(dut.tbl_rdata)))
    monitor = cocotb.start_soon(r_monitor())
    result = await bench.axi.read(MAP_END - 8, 16)
    await bench.cycles(2)
    monitor.cancel()
    want = [(RESP_OKAY, bench.banks.read(bank, MAP_END - 8)), (RESP_DECERR, 0)]
    assert beats == want, f"beats across the map end {beats}, expected {want}"

    # Reserved fields read as zero and ignore writes
    result = await bench.axi.write(0x0018, (2**64 - 1).to_bytes(8, "little"))
    assert result.resp == RESP_OKAY
    await bench.check_words(bank, [0x0018, 0x0010, GAIN_BASE + 8])
    result = await bench.axi.read(0x0010, 8)
    assert int.from_bytes(result.data, "little") >> 32 == 0, "reserved half of p1 not zero"

    # While a switch is pending: writes SLVERR and not written, reads OKAY from the armed bank
    bench.arm_now(1 << 40, 0)
    await bench.cycles(3)
    assert read(dut.switch_pending) == 1, "arm did not set pending"
    for address, length in ((0x0040, 8), (0x0080, 64), (GAIN_BASE, 16)):
        result = await bench.axi.write(address, bytes(rng.getrandbits(8) for _ in range(length)))
        assert result.resp == RESP_SLVERR, f"write while pending answered {result.resp}"
    result = await bench.axi.write(MAP_END, bytes(8))
    assert result.resp == RESP_DECERR, "decode error takes precedence over the pending switch"
    await bench.check_words(bank, [0x0040, 0x0080, 0x00B8, GAIN_BASE, GAIN_BASE + 8])
    assert read(dut.active_bank) == 0 and read(dut.table_valid) == 0


# Switches and evaluation


async def run_blocks(bench, blocks, length):
    await bench.until_tick(bench.current_tick() + blocks * length)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_on_time_and_late(dut):
    """Arms exactly at the rule's edge land at B0, one tick later they land a block late."""
    mode = 1
    length = 64 << mode
    bench = await new_bench(dut, 41, base_mode=mode)
    rng = bench.rng
    origin = 0x0000_1234_5678_0000
    bench.start_tag(origin - 3 * length + 17)

    # No bank active: loads go out without a valid table
    await bench.until_tick(origin)
    assert bench.checked > 0 and bench.checked_valid == 0

    for late in (False, True, False):
        pairs, gains = random_table(rng, "physical")
        await bench.write_table(pairs, gains)
        now = bench.current_tick()
        switch_tick = block_after(now + 3 * length, length) - rng.randrange(1, length)
        first_boundary = block_after(switch_tick - 1, length)
        # Tag tick at which control's captured timebase is exactly B0 - 64N' - 64
        arm_tick = first_boundary - length - 64 + 1 + bench.lead
        bench.arm_switch(arm_tick + int(late), switch_tick)
        landing = first_boundary + length * int(late)
        await bench.until_tick(landing + 2 * length)
        cycle, block, was_late = bench.ref.landings[-1]
        assert (block, was_late) == (landing, late), (
            f"reference landed at {block:#x} late={was_late}, expected {landing:#x} {late}")
        assert read(dut.switch_pending) == 0
        await settle(bench)
        inactive = bench.ref.active ^ 1
        addresses = [8 * rng.randrange(0x800) for _ in range(12)] + [GAIN_BASE + 8 * 3]
        addresses = [a for a in addresses if bench.banks.known(inactive, a)]
        await bench.check_words(inactive, addresses)
    assert read(dut.table_valid) == 1
    assert bench.checked_valid > 1000
    bench.finish()


async def random_run(dut, seed, mode, switches, kind, width=WIDTH_8BIT):
    """Random tables and switch times, with the start tick rebasing the first table."""
    length = 64 << mode
    bench = await new_bench(dut, seed, base_mode=mode, lead=14, width=width)
    rng = bench.rng
    bench.start_tag(rng.getrandbits(52) << 9 | rng.randrange(512))
    pairs, gains = random_table(rng, kind)
    await bench.write_table(pairs, gains)
    now = bench.current_tick()
    bench.arm_switch(now + 8, now + 64)
    await settle(bench)
    start_tick = block_after(bench.current_tick() + 1024, 512)
    bench.set_start(start_tick)
    await bench.until_tick(start_tick + 2 * length)
    assert bench.ref.t_ref == start_tick
    for _ in range(switches):
        pairs, gains = random_table(rng, kind)
        await bench.write_table(pairs, gains)
        now = bench.current_tick()
        switch_tick = now + rng.randrange(64, 4 * length)
        arm_tick = now + rng.randrange(8, 3 * length)
        bench.arm_switch(arm_tick, switch_tick)
        await settle(bench)
        await run_blocks(bench, rng.randrange(1, 4), length)
    await run_blocks(bench, 2, length)
    bench.finish()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_mode0(dut):
    """Mode 0 over hundreds of blocks: forward differences against the closed form."""
    bench = await random_run(dut, 50, 0, 2, "wild")
    await run_blocks(bench, 100, 64)
    assert bench.ref.block.k >= 100, f"only reached k = {bench.ref.block.k}"
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_context0_table(dut):
    """Mode 0 from a table of context 0 alone, through the closed forms and the state RAM."""
    bench = await new_bench(dut, 56, base_mode=0)
    rng = bench.rng
    bench.start_tag(rng.getrandbits(52) << 9 | rng.randrange(512))
    pairs, gains = random_table(rng, "wild")

    # Mode 0 reads only the pairs of context 0, 32a + s
    context0 = [32 * antenna + slot for antenna in range(16) for slot in range(4)]
    await bench.write_table(pairs, gains, indices=context0)
    now = bench.current_tick()
    bench.arm_switch(now + 8, now + 64)
    await settle(bench)
    await run_blocks(bench, 6, 64)
    bench.finish()
    assert bench.ref.block.k >= 4, f"only reached k = {bench.ref.block.k}"
    assert bench.checked_valid >= 6 * 64, f"{bench.checked_valid} loads checked"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_mode1(dut):
    """Mode 1, random tables and switch times."""
    bench = await random_run(dut, 51, 1, 3, "wild")
    assert bench.checked_valid > 2000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_mode2(dut):
    """Mode 2, random tables and switch times."""
    bench = await random_run(dut, 52, 2, 2, "physical")
    assert bench.checked_valid > 2000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_mode3(dut):
    """Mode 3, random tables and switch times."""
    bench = await random_run(dut, 53, 3, 2, "wild")
    assert bench.checked_valid > 2000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_rate_sign_change(dut):
    """A switch at a block edge where the delay rate changes sign and mu wraps."""
    mode = 0
    length = 64
    bench = await new_bench(dut, 61, base_mode=mode)
    rng = bench.rng
    origin = 0x0000_0040_0000_0000

    # Rising delay, then falling, both close to a whole sample so mu passes 0
    rising = [[(5 << 16) - 40, 0x0100_0000, 0, rng.getrandbits(32), rng.getrandbits(32)]
              for _ in range(NUM_PAIR)]
    falling = [[(5 << 16) + 40, (-0x0100_0000) & MASK32, 0, rng.getrandbits(32),
                rng.getrandbits(32)] for _ in range(NUM_PAIR)]
    gains = [16384 for _ in range(32)]
    await bench.write_table(rising, gains)
    bench.start_tag(origin - 4 * length)
    bench.keep_loads = True
    bench.arm_switch(origin - 3 * length, origin)
    await bench.until_tick(origin + 4 * length)
    await settle(bench)
    await bench.write_table(falling, gains)
    edge = block_after(bench.current_tick() + 2 * length, length)
    bench.arm_switch(edge - 2 * length, edge)
    await bench.until_tick(edge + 4 * length)

    steps = {load.step > 0 for load in bench.loads if load.table_valid}
    assert steps == {True, False}, f"the delay rate never changed sign: {steps}"
    residues = [load.residue for load in bench.loads
                if load.table_valid and load.antenna == 0 and load.slot == 0]
    assert any(r < 1 << 24 for r in residues) and any(r > MASK32 - (1 << 24) for r in residues), (
        "the residue never passed through zero")
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_epoch_raises_mode(dut):
    """Mode 0 to mode 3: only context 0 is valid in the first block, the rest starts at k = 1."""
    bench = await new_bench(dut, 71, base_mode=0)
    rng = bench.rng
    origin = 0x0000_0002_0000_0000
    epoch = origin + 0x1000
    pairs, gains = random_table(rng, "wild")
    await bench.write_table(pairs, gains)
    bench.start_tag(origin - 256)
    bench.arm_switch(origin - 128, origin)
    bench.plan_epoch(epoch, 3, epoch - 2048, epoch + 2048)
    bench.keep_loads = True
    await bench.until_tick(epoch + 3 * 512)

    first = [load for load in bench.loads if epoch - 64 <= load.tick < epoch]
    assert len(first) == 64 and all(load.ctx == 0 for load in first), (
        "block at the epoch must get exactly the 64 pairs of context 0")
    second = [load for load in bench.loads if epoch <= load.tick < epoch + 512]
    assert len(second) == 512 and all(load.table_valid for load in second)
    assert bench.skipped == 0, "no tag of mode 0 falls outside its block"
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_epoch_lowers_mode(dut):
    """Mode 3 to mode 0 with a table switch landing at the same tick as the epoch."""
    bench = await new_bench(dut, 72, base_mode=3)
    rng = bench.rng
    origin = 0x0000_0003_0000_0000
    epoch = origin + 0x2000
    pairs, gains = random_table(rng, "wild")
    await bench.write_table(pairs, gains)
    bench.start_tag(origin - 1024)
    bench.arm_switch(origin - 700, origin)
    bench.plan_epoch(epoch, 0, epoch - 3000, epoch + 4096)
    await bench.until_tick(origin + 512)
    await settle(bench)
    pairs, gains = random_table(rng, "physical")
    await bench.write_table(pairs, gains)
    bench.arm_switch(epoch - 1500, epoch)
    bench.keep_loads = True
    await bench.until_tick(epoch + 40 * 64)

    before = [load for load in bench.loads if epoch - 512 <= load.tick < epoch]
    assert len(before) == 64, f"{len(before)} pairs issued for the first block of mode 0"
    assert bench.ref.landings[-1][1] == epoch
    assert bench.skipped >= 448
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_one_cycle_reset_after_landing(dut):
    """A core reset of one clock edge with bank 1 active and valid, then a new table and switch.

    The reset returns the bank to 0 and the table to not valid, keeps the
    table contents, and the next switch lands as in any other run."""
    mode = 0
    length = 64 << mode
    bench = await new_bench(dut, 90, base_mode=mode)
    rng = bench.rng

    # Bank 1 landed, datapath running, then stopped
    bench.start_tag(0x0000_0040_0000_0000)
    pairs, gains = random_table(rng, "physical")
    await bench.write_table(pairs, gains)
    now = bench.current_tick()
    bench.arm_switch(now + 8, now + 64)
    await settle(bench)
    start_tick = block_after(bench.current_tick() + 1024, 512)
    bench.set_start(start_tick)
    await bench.until_tick(start_tick + 4 * length)
    assert read(dut.active_bank) == 1 and read(dut.table_valid) == 1
    assert bench.checked_valid > 0
    dut.running.value = 0
    await run_blocks(bench, 2, length)
    bench.next_tick = None
    await bench.cycles(32)
    bench.finish()

    # Reset low for exactly one rising edge
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.cycles(16)
    assert read(dut.active_bank) == 0, "active bank not returned to 0 by the reset"
    assert read(dut.table_valid) == 0, "table still valid after the reset"
    assert read(dut.switch_pending) == 0 and read(dut.switch_late) == 0

    # The kept contents read back from bank 1, now inactive
    await bench.check_words(1, [0, 8, 32 * 100 + 16, GAIN_BASE, GAIN_BASE + 8 * 31])

    # A following run from a new reference
    bench.ref = Reference(bench.banks, mode)
    bench.bank_seen = 0
    bench.flips.clear()
    bench.lates.clear()
    bench.start_tag(0x0000_0041_0000_0000)
    await bench.until_tick(0x0000_0041_0000_0000 + 2 * length)
    assert bench.checked > 0 and read(dut.table_valid) == 0
    pairs, gains = random_table(rng, "physical")
    await bench.write_table(pairs, gains)
    now = bench.current_tick()
    bench.arm_switch(now + 8, now + 2 * length)
    await settle(bench)
    before = bench.checked_valid
    await run_blocks(bench, 4, length)
    assert read(dut.active_bank) == 1 and read(dut.table_valid) == 1
    assert bench.ref.landings and bench.checked_valid - before > 3 * length
    bench.finish()


async def reset_in_traffic(bench, edges):
    """Reset low for the given number of rising edges while tags run on.

    The tags driven up to the last edge in reset are lost with the loads in
    flight, and the schedule from the next tag on starts from a reference in
    its reset state, with bank 0 active and no table valid."""
    dut = bench.dut
    mode = bench.ref.base_mode
    for edge in range(edges + 1):
        await FallingEdge(dut.clk)
        await Timer(1, "ns")
        if edge == edges:
            dut.rst_n.value = 1
            break
        dut.rst_n.value = 0
        bench.tags = type(bench.tags)((cycle, False, 0, 0) for cycle, *_ in bench.tags)
    bench.ref = Reference(bench.banks, mode)
    await bench.cycles(4)
    assert read(dut.active_bank) == 0 and read(dut.table_valid) == 0
    assert read(dut.switch_pending) == 0 and read(dut.switch_late) == 0
    bench.bank_seen = 0
    bench.flips.clear()
    bench.lates.clear()


async def switch_in(bench, rng, length):
    """Write a new table into the inactive bank and land a switch to it."""
    pairs, gains = random_table(rng, "physical")
    await bench.write_table(pairs, gains)
    now = bench.current_tick()
    bench.arm_switch(now + 8, now + rng.randrange(64, 2 * length))
    await settle(bench)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_resets_in_traffic(dut):
    """Core resets of one and two edges at random cycles of a running schedule with a valid
    table, each followed by a new table switch. Every load after a reset is checked against
    a reference that starts from reset."""
    mode = 1
    length = 64 << mode
    bench = await new_bench(dut, 97, base_mode=mode)
    rng = bench.rng
    bench.start_tag(0x0000_0050_0000_0000)
    await switch_in(bench, rng, length)
    for edges in (1, 2, 1):
        await run_blocks(bench, 2, length)
        assert read(dut.table_valid) == 1, "stimulus: no valid table before the reset"
        before = bench.checked_valid
        await bench.cycles(rng.randrange(1, length))
        assert bench.checked_valid > before, "stimulus: no valid loads before the reset"
        await reset_in_traffic(bench, edges)
        checked = bench.checked
        await run_blocks(bench, 1, length)
        assert bench.checked - checked >= length and read(dut.table_valid) == 0
        await switch_in(bench, rng, length)
    before = bench.checked_valid
    await run_blocks(bench, 3, length)
    assert bench.checked_valid - before >= 2 * length
    bench.finish()


# 4-bit input


def table_pair_4bit(antenna, slot, ctx):
    """Table pair 16a + beta that lane pair (antenna, slot) serves in context ctx."""
    return 16 * (antenna + 16 * (slot // 2)) + 2 * ctx + slot % 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_table_map(dut):
    """4-bit input in mode 3: pair (a, beta) reaches lane pair (a mod 16, beta mod 2 + 2*(a div 16))
    in context beta div 2, and slots 2 and 3 take the gains of APs 32 to 63."""
    mode = 3
    length = 64 << mode
    bench = await new_bench(dut, 81, base_mode=mode, width=WIDTH_4BIT)
    rng = bench.rng
    bench.start_tag(rng.getrandbits(52) << 9 | rng.randrange(512))
    pairs, gains = random_table(rng, "wild")
    await bench.write_table(pairs, gains)
    bank = bench.ref.active ^ 1
    addresses = [8 * rng.randrange(0x800) for _ in range(32)]
    addresses += [GAIN_BASE + 8 * ap for ap in (0, 1, 31, 32, 33, 62, 63)]
    await bench.check_words(bank, addresses)

    now = bench.current_tick()
    bench.arm_switch(now + 8, now + 64)
    await settle(bench)
    landing = bench.ref.landings[-1][1]
    bench.keep_loads = True
    await run_blocks(bench, 3, length)
    bench.finish()

    # Loads against the table as written, mapped back by the test's own rule
    checked = {0: 0, 1: 0}
    for load in bench.loads:
        block = (load.tick // length + 1) * length
        if not load.table_valid or block < landing:
            continue
        k = (block - landing) // length
        antenna = load.antenna + 16 * (load.slot // 2)
        c0, c1, c2, p0, p1 = pairs[table_pair_4bit(load.antenna, load.slot, load.ctx)]
        tau, delta, phi = engine.state(c0, c1, c2, p0, p1, k)
        k0, r0, w, theta = engine.lane_values(tau, delta, phi)
        cos, sin = phasor.cordic(theta)
        want = (k0, r0, w, tuple(phasor.weight(cos, sin, *gain_parts(gains[2 * antenna]))),
                tuple(phasor.weight(cos, sin, *gain_parts(gains[2 * antenna + 1]))))
        got = (load.offset, load.residue, load.step, load.weight_x, load.weight_y)
        assert got == want, (f"tick {load.tick:#x} lane pair ({load.antenna}, {load.slot}) "
                             f"context {load.ctx}: {got}, expected {want}")
        checked[load.slot // 2] += 1
    assert min(checked.values()) >= 2 * 256, f"loads checked by slot half {checked}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_rewrite_and_map_end(dut):
    """A table written with 8-bit input reads back by lane pair under 4-bit input, and the map
    ends at 0x4200 with the gains of 64 APs under either width."""
    bench = await new_bench(dut, 82)
    rng = bench.rng
    pairs, gains = random_table(rng, "wild")
    await bench.write_table(pairs, gains)
    bank = bench.ref.active ^ 1

    # 8-bit pair (3, 6) is lane pair (3, 2) in context 1, which is 4-bit pair (19, 2)
    bench.set_width(WIDTH_4BIT)
    for kind in range(3):
        result = await bench.axi.read(32 * (16 * 19 + 2) + 8 * kind, 8)
        got = int.from_bytes(result.data, "little")
        c0, c1, c2, p0, p1 = pairs[32 * 3 + 6]
        want = [c0 | c1 << 32, c2 | p0 << 32, p1][kind]
        assert result.resp == RESP_OKAY and got == want, (
            f"word {kind} of 4-bit pair (19, 2): {got:#x}, expected {want:#x}")
    await bench.check_words(bank, [8 * rng.randrange(0x800) for _ in range(32)])

    for width in (WIDTH_4BIT, WIDTH_8BIT):
        bench.set_width(width)
        for address in (0x4100, 0x41F8):
            word = rng.getrandbits(64)
            result = await bench.axi.write(address, word.to_bytes(8, "little"))
            assert result.resp == RESP_OKAY, f"write {address:#x} answered {result.resp}"
            bench.banks.write(bank, address, word)
        await bench.check_words(bank, [0x4100, 0x41F8, GAIN_BASE + 8 * 40])
        for address in (0x4200, 0x4208, 0x4FF8):
            result = await bench.axi.write(address, bytes(8))
            assert result.resp == RESP_DECERR, f"write {address:#x} answered {result.resp}"
            result = await bench.axi.read(address, 8)
            assert result.resp == RESP_DECERR, f"read {address:#x} answered {result.resp}"
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_4bit_mode1(dut):
    """4-bit input in mode 1, random tables and switch times."""
    bench = await random_run(dut, 83, 1, 2, "physical", width=WIDTH_4BIT)
    assert bench.checked_valid > 2000
