"""Unit tests of the control unit against the register map of the specification."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from ctrl_env import (COUNTERS, EPOCH_ALIGN, EPOCH_MIN_LEAD, EVENTS, IRQ_NAMES, MASK32, OKAY, REGS, RESP_NAMES,
                      SCHED_LEAD, SLVERR, START_BOUNDARIES, STATUS_INPUTS, ctrl_test, field_of, irq_bit, signed)
from ngp_env import register_table
from ngp_model import farrow

# Every staged coarse delay, the 32 antennas of 4-bit input
ANTENNAS = 32
COEFS = 32
SCALES = 64
DELAY_W = 8
COEF_W = 18
SCALE_W = 21
WEIGHT_W = 18
SK_BOUND_W = 18
SK_FLOOR_W = 16
SK_AP_W = 6
SK_S2_W = 47


def farrow_read(value):
    return signed(value & ((1 << COEF_W) - 1), COEF_W) & MASK32


def reset_coefs():
    return [v & ((1 << COEF_W) - 1) for row in farrow.RESET_COEFS for v in row]


def t_start(tb):
    return EPOCH_ALIGN * (tb // EPOCH_ALIGN + START_BOUNDARIES)


def align_up(value):
    return -(-value // EPOCH_ALIGN) * EPOCH_ALIGN


def port(bench, name):
    return int(getattr(bench.dut, name).value)


def staged_ports(bench, copy):
    """Mode, delays, coefficients and scales on the active or shadow ports."""
    return (port(bench, f"mode_{copy}"),
            [field_of(port(bench, f"delay_{copy}"), a, DELAY_W) for a in range(ANTENNAS)],
            [field_of(port(bench, f"coef_{copy}"), i, COEF_W) for i in range(COEFS)],
            [field_of(port(bench, f"scale_{copy}"), i, SCALE_W) for i in range(SCALES)])


def random_staged(rng):
    return (rng.randrange(4), [rng.randrange(256) for _ in range(ANTENNAS)],
            [rng.randrange(1 << COEF_W) for _ in range(COEFS)],
            [rng.randrange(1 << SCALE_W) for _ in range(SCALES)])


async def write_staged(bench, staged, resp=OKAY):
    regs = REGS
    mode, delays, coefs, scales = staged
    await bench.write(regs.MODE, mode, resp)
    for a, value in enumerate(delays):
        await bench.write(regs.COARSE_DELAY(a), value, resp)
    for i, value in enumerate(coefs):
        await bench.write(regs.FARROW(i), value, resp)
    for i, value in enumerate(scales):
        await bench.write(regs.TAIL_SCALE(i), value, resp)


async def read_staged(bench):
    regs = REGS
    mode = await bench.read(regs.MODE)
    delays = [await bench.read(regs.COARSE_DELAY(a)) for a in range(ANTENNAS)]
    coefs = [await bench.read(regs.FARROW(i)) for i in range(COEFS)]
    scales = [await bench.read(regs.TAIL_SCALE(i)) for i in range(SCALES)]
    return mode, delays, coefs, scales


def staged_reads(staged):
    """What the staged registers read back after staged was written."""
    mode, delays, coefs, scales = staged
    return mode, delays, [farrow_read(c) for c in coefs], scales


def compare_staged(what, got, want):
    names = ("mode", "coarse delay", "Farrow coefficient", "tail scale")
    for name, value, expected in zip(names, got, want):
        if isinstance(value, list):
            wrong = [i for i, (v, e) in enumerate(zip(value, expected)) if v != e]
            assert not wrong, f"{what}: {name} {wrong[0]} is {value[wrong[0]]:#x}, expected {expected[wrong[0]]:#x} " \
                              f"({len(wrong)} differ)"
        else:
            assert value == expected, f"{what}: {name} is {value}, expected {expected}"


def full_register_table():
    """The register table with the registers of 4-bit input, which are mapped with either width."""
    regs = REGS
    table = register_table(regs)
    table[regs.CTRL] = ("RW", 0, regs.CTRL_ENABLE | regs.CTRL_ROLE_MASK | regs.CTRL_POSITION_MASK |
                        regs.CTRL_WIDTH_MASK)
    for a in range(regs.NUM_ANT, regs.NUM_ANT_4BIT):
        table[regs.FLAGCNT(a)] = ("RO", 0, MASK32)
        table[regs.COARSE_DELAY(a)] = ("RW", 0, 0xFF)
    for p in range(regs.NUM_AP, regs.NUM_AP_4BIT):
        table[regs.POWER_UPPER(p)] = ("RO", 0, MASK32)
    sk_ctrl_mask = regs.SK_CTRL_ENABLE | regs.SK_CTRL_M_MASK
    table[regs.SK_CTRL] = ("SK_CTRL", regs.SK_CTRL_RESET, sk_ctrl_mask)
    table[regs.SK_CTRL_ACTIVE] = ("RO", regs.SK_CTRL_RESET, sk_ctrl_mask)
    table[regs.SK_R_LOW] = ("RW", regs.SK_R_LOW_RESET, (1 << SK_BOUND_W) - 1)
    table[regs.SK_R_HIGH] = ("RW", regs.SK_R_HIGH_RESET, (1 << SK_BOUND_W) - 1)
    table[regs.SK_FLOOR] = ("RW", regs.SK_FLOOR_RESET, (1 << SK_FLOOR_W) - 1)
    table[regs.SK_CAP_SEL] = ("RW", 0, (1 << SK_AP_W) - 1)
    table[regs.SK_CAP_TICK_LO] = ("RW", 0, MASK32)
    table[regs.SK_CAP_TICK_HI] = ("RW", 0, MASK32)
    table[regs.SK_CAP_ARM] = ("WO", 0, MASK32)
    for name in ("SK_FLAGGED", "SK_CAP_STATE", "SK_CAP_S1", "SK_CAP_S2_LO", "SK_CAP_S2_HI", "SK_CAP_BLOCK_LO",
                 "SK_CAP_BLOCK_HI"):
        table[getattr(regs, name)] = ("RO", 0, MASK32)
    for a in range(regs.NUM_ANT_4BIT):
        table[regs.SK_CNT(a)] = ("RO", 0, MASK32)
    return table


def power_address(p):
    return REGS.POWER(p) if p < REGS.NUM_AP else REGS.POWER_UPPER(p)


async def check_reset_values(bench, table, skip=()):
    for address in sorted(table):
        if address in skip:
            continue
        access, reset, _ = table[address]
        await bench.expect(address, 0 if access == "WO" else reset, f"{REGS.name_of(address)} after reset")


async def wait_epoch_free(bench):
    """Ends any pending epoch from the tail side."""
    if port(bench, "epoch_pending"):
        bench.pulse(bench.cycle + 2, epoch_passed=1)
        await bench.cycles(4)


# register map

@ctrl_test(cycles=60000)
async def test_register_map(bench):
    regs = REGS
    rng = bench.random
    table = full_register_table()
    await check_reset_values(bench, table)

    # unmapped addresses, also above the 4 KB map, where the mapped offsets must not alias
    unmapped = [a for a in range(0, 0x1000, 4) if a not in table]
    unmapped += [rng.randrange(0x1000, 0x10000, 4) for _ in range(16)]
    aliases = [0x1000 | regs.CTRL, 0x8000 | regs.IRQ_ENABLE, 0x1000 | regs.TB_LOAD_LO, 0xF000 | regs.MODE,
               0x2000 | regs.COARSE_DELAY(3), 0x4000 | regs.FARROW(7), 0x1000 | regs.TAIL_SCALE(9),
               0x1000 | regs.PWR_SAMPLES, 0x1000 | regs.PROBE_SEL, 0x1000 | regs.COARSE_DELAY(20),
               0x1000 | regs.FLAGCNT(30), 0x1000 | regs.POWER_UPPER(40), 0x1000 | regs.CNT_BF_SAT,
               0x1000 | regs.SK_CTRL, 0x3000 | regs.SK_R_HIGH, 0x1000 | regs.SK_CAP_ARM, 0x1000 | regs.SK_CNT(31)]
    for address in unmapped + aliases:
        await bench.read(address, resp=SLVERR)
    for address in rng.sample(unmapped, 24) + aliases:
        await bench.write(address, rng.randrange(1 << 32) | 1, resp=SLVERR)
    await check_reset_values(bench, table)

    # read-only registers refuse writes and keep their value
    for address, (access, reset, _) in sorted(table.items()):
        if access == "RO":
            await bench.write(address, rng.randrange(1 << 32), resp=SLVERR)
            await bench.expect(address, reset, f"{regs.name_of(address)} after a refused write")

    # read-write registers keep their fields and read zero in reserved bits
    last = {}
    for address, (access, _, mask) in sorted(table.items()):
        values = (MASK32, 0, rng.randrange(1 << 32), rng.randrange(1 << 32))
        if address == regs.PWR_SAMPLES:
            values = (65536, 1, MASK32, rng.randrange(2, 65536))
        for value in values:
            if access == "RW":
                if address == regs.CTRL:
                    value &= ~regs.CTRL_ENABLE
                await bench.write(address, value)
                last[address] = value & mask
                await bench.expect(address, value & mask)
            elif access == "FARROW":
                await bench.write(address, value)
                last[address] = farrow_read(value)
                await bench.expect(address, farrow_read(value))
        if address == regs.MODE:
            await bench.expect(regs.MODE_ACTIVE, last[address], "MODE_ACTIVE with the timebase stopped")
    for address, (access, _, _) in table.items():
        if access == "WO":
            await bench.expect(address, 0)

    # every value again, after all the other writes
    for address, value in sorted(last.items()):
        await bench.expect(address, value, f"{regs.name_of(address)} after writes to other registers")
    assert port(bench, "pwr_samples") == last[regs.PWR_SAMPLES]
    assert port(bench, "role") == (last[regs.CTRL] & regs.CTRL_ROLE_MASK) >> regs.CTRL_ROLE_SHIFT
    assert port(bench, "position") == (last[regs.CTRL] & regs.CTRL_POSITION_MASK) >> regs.CTRL_POSITION_SHIFT
    assert port(bench, "width") == (last[regs.CTRL] & regs.CTRL_WIDTH_MASK) >> regs.CTRL_WIDTH_SHIFT

    # POWER, FLAGCNT and SAT_CNT are held by the units and read through here
    power = [rng.randrange(1 << 32) for _ in range(regs.NUM_AP_4BIT)]
    flagcnt = [rng.randrange(1 << 32) for _ in range(regs.NUM_ANT_4BIT)]
    sat_cnt = [rng.randrange(1 << 32) for _ in range(regs.NUM_SCALE)]
    bench.dut.power.value = sum(v << (32 * i) for i, v in enumerate(power))
    bench.dut.flagcnt.value = sum(v << (32 * i) for i, v in enumerate(flagcnt))
    bench.dut.sat_cnt.value = sum(v << (32 * i) for i, v in enumerate(sat_cnt))
    await bench.cycles(2)
    for name, values in (("POWER", power), ("FLAGCNT", flagcnt), ("SAT_CNT", sat_cnt)):
        for i, value in enumerate(values):
            address = power_address(i) if name == "POWER" else getattr(regs, name)(i)
            await bench.expect(address, value, f"{name}[{i}]")

    # STATUS shows each unit's status input on its own bit
    for name, bit in STATUS_INPUTS.items():
        getattr(bench.dut, name).value = 1
        await bench.cycles(2)
        await bench.expect(regs.STATUS, getattr(regs, f"STATUS_{bit}"), f"STATUS with only {name} high")
        getattr(bench.dut, name).value = 0
    await bench.cycles(2)
    await bench.expect(regs.STATUS, 0)


@ctrl_test(cycles=20000)
async def test_ctrl_role_position(bench):
    regs = REGS
    shift_role, shift_position = regs.CTRL_ROLE_SHIFT, regs.CTRL_POSITION_SHIFT
    value = regs.ROLE_MIDDLE << shift_role | 6 << shift_position
    await bench.write(regs.CTRL, value)
    await bench.write(regs.CTRL, value | regs.CTRL_ENABLE)
    await bench.expect(regs.CTRL, value | regs.CTRL_ENABLE)

    # role and position change only while ENABLE is 0
    for refused in (regs.ROLE_TAIL << shift_role | 6 << shift_position | regs.CTRL_ENABLE,
                    regs.ROLE_MIDDLE << shift_role | 7 << shift_position | regs.CTRL_ENABLE,
                    regs.ROLE_HEAD << shift_role | 6 << shift_position,
                    regs.ROLE_MIDDLE << shift_role | 2 << shift_position):
        await bench.write(regs.CTRL, refused, resp=SLVERR)
        await bench.expect(regs.CTRL, value | regs.CTRL_ENABLE, "CTRL after a refused role or position change")
        assert port(bench, "role") == regs.ROLE_MIDDLE and port(bench, "position") == 6

    # clearing ENABLE and keeping the rest is accepted
    await bench.write(regs.CTRL, value)
    await bench.expect(regs.CTRL, value)
    await bench.write(regs.CTRL, regs.ROLE_TAIL << shift_role | 15 << shift_position)
    assert port(bench, "role") == regs.ROLE_TAIL and port(bench, "position") == 15
    await bench.write(regs.CTRL, regs.ROLE_SINGLE << shift_role)
    assert port(bench, "role") == regs.ROLE_SINGLE and port(bench, "position") == 0


# interrupts

def irq_inputs(name, rng):
    """Inputs that raise interrupt bit name for one cycle."""
    if name == "SK_FLAG":
        return {"sk_report": 1, "sk_out_of_band": 1 << rng.randrange(REGS.NUM_ANT_4BIT)}
    event = next((e for e in EVENTS if e.irq == name), None)
    return {"switch_late": 1} if event is None else {f"ev_{event.port}": 1}


@ctrl_test(cycles=40000)
async def test_interrupts(bench):
    regs = REGS
    rng = bench.random
    await bench.write(regs.IRQ_ENABLE, 0)

    # each event class on its own bit, or on none
    for event in EVENTS:
        bench.pulse(bench.cycle + 2, **{f"ev_{event.port}": rng.randint(1, event.most)})
        await bench.cycles(4)
        expected = irq_bit(event.irq) if event.irq else 0
        await bench.expect(regs.IRQ_STATUS, expected, f"IRQ_STATUS after one {event.port} event")
        await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)
        await bench.expect(regs.IRQ_STATUS, 0)
    bench.pulse(bench.cycle + 2, switch_late=1)
    await bench.cycles(4)
    await bench.expect(regs.IRQ_STATUS, irq_bit("SWITCH_LATE"), "IRQ_STATUS after a late switch")
    assert port(bench, "irq") == 0, "o_irq high with IRQ_ENABLE zero"

    # W1C: zeros and other bits leave a bit set, a one clears it
    bench.pulse(bench.cycle + 2, ev_in_late=1, ev_tx_drop=1)
    await bench.cycles(4)
    both = irq_bit("IN_LATE") | irq_bit("TX_DROP") | irq_bit("SWITCH_LATE")
    await bench.expect(regs.IRQ_STATUS, both)
    await bench.write(regs.IRQ_STATUS, 0)
    await bench.expect(regs.IRQ_STATUS, both, "IRQ_STATUS after writing 0")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL & ~both)
    await bench.expect(regs.IRQ_STATUS, both, "IRQ_STATUS after writing 1 to the clear bits")
    await bench.write(regs.IRQ_STATUS, irq_bit("TX_DROP"))
    await bench.expect(regs.IRQ_STATUS, both & ~irq_bit("TX_DROP"), "IRQ_STATUS after clearing TX_DROP")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)

    # a new event in the cycle of the clear keeps its bit, and the other cleared bits clear
    for name in IRQ_NAMES:
        bench.pulse(bench.cycle + 2, ev_rx_crc=1, switch_late=1)
        await bench.cycles(4)
        raise_now = irq_inputs(name, rng)
        bench.on_write = lambda address, data, values=raise_now: values if address == regs.IRQ_STATUS else None
        access = await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)
        bench.on_write = None
        value = await bench.read(regs.IRQ_STATUS)
        assert value == irq_bit(name), \
            f"{name} raised in the cycle of a W1C write to every bit (cycle {access.cycle}): IRQ_STATUS {value:#x}, " \
            f"expected {irq_bit(name):#x}"
        await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)

    # o_irq is the OR of the enabled status bits
    for name in IRQ_NAMES:
        others = regs.IRQ_ALL & ~irq_bit(name)
        await bench.write(regs.IRQ_ENABLE, others)
        bench.pulse(bench.cycle + 2, **irq_inputs(name, rng))
        await bench.cycles(5)
        assert port(bench, "irq") == 0, f"o_irq high with only {name} set and not enabled"
        await bench.write(regs.IRQ_ENABLE, irq_bit(name))
        await bench.cycles(3)
        assert port(bench, "irq") == 1, f"o_irq low with {name} set and enabled"
        await bench.write(regs.IRQ_STATUS, irq_bit(name))
        await bench.cycles(3)
        assert port(bench, "irq") == 0, f"o_irq high after {name} was cleared"

    # random traffic, enables and clears, checked in every cycle by the bench
    bench.traffic = 0.01
    for _ in range(150):
        choice = rng.random()
        if choice < 0.3:
            await bench.write(regs.IRQ_ENABLE, rng.randrange(1 << 32))
        elif choice < 0.6:
            await bench.write(regs.IRQ_STATUS, rng.randrange(1 << 32))
        else:
            await bench.read(regs.IRQ_STATUS)
        await bench.cycles(rng.randint(0, 12))
    bench.traffic = 0
    await bench.cycles(10)


# counters

@ctrl_test(cycles=60000)
async def test_counters(bench):
    regs = REGS
    rng = bench.random
    await bench.write(regs.CTRL, regs.CTRL_ENABLE)
    await bench.start_timebase(rng.randrange(1 << 48))

    # bursts of one event class in consecutive cycles, at the largest count too
    for event in EVENTS:
        before = {name: await bench.read(getattr(regs, name)) for name in COUNTERS}
        counts = [rng.randint(1, event.most) for _ in range(rng.randint(2, 6))] + [event.most]
        start = bench.cycle + 2
        for offset, count in enumerate(counts):
            bench.pulse(start + offset, **{f"ev_{event.port}": count})
        await bench.cycles(len(counts) + 4)
        after = {name: await bench.read(getattr(regs, name)) for name in COUNTERS}
        expected = dict(before, **{event.counter: before[event.counter] + sum(counts)})
        wrong = [f"{name} {after[name]} (expected {expected[name]})" for name in COUNTERS
                 if after[name] != expected[name]]
        assert not wrong, f"after {len(counts)} {event.port} events in consecutive cycles: {', '.join(wrong)}"
        for value in (rng.randrange(1 << 32), 0):
            await bench.write(getattr(regs, event.counter), value, resp=SLVERR)
        await bench.expect(getattr(regs, event.counter), expected[event.counter], f"{event.counter} after writes")

    # a read in the cycle of an event returns the count before the event
    for event in EVENTS:
        address = getattr(regs, event.counter)
        before = await bench.read(address)
        bench.on_read = lambda read_address, address=address, event=event: \
            {f"ev_{event.port}": event.most} if read_address == address else None
        value = await bench.read(address)
        bench.on_read = None
        assert value == before, f"{event.counter} read {value} in the cycle of an event, expected {before}"
        await bench.cycles(2)
        await bench.expect(address, before + event.most, f"{event.counter} after the event")

    # random traffic with bursts, every read checked against the events before its cycle
    bench.traffic = 0.05
    for _ in range(400):
        await bench.read(getattr(regs, rng.choice(COUNTERS)))
        await bench.cycles(rng.randint(0, 3))
    bench.traffic = 0
    await bench.cycles(10)
    for name in COUNTERS:
        await bench.read(getattr(regs, name))


# timebase, start tick and schedule tag

@ctrl_test(cycles=60000)
async def test_timebase(bench):
    regs = REGS
    rng = bench.random

    # load value registers and a sync without an arm
    load = (rng.randrange(1, 1 << 20) << 32) + (1 << 32) - 3000 - rng.randrange(512)
    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, load)
    await bench.expect(regs.TB_LOAD_LO, load & MASK32)
    await bench.expect(regs.TB_LOAD_HI, load >> 32)
    bench.pulse(bench.cycle + 2, sync=1)
    await bench.cycles(5)
    await bench.expect(regs.STATUS, 0, "STATUS after a sync without an arm")
    assert port(bench, "tb_running") == 0

    # arm and disarm
    await bench.write(regs.TB_ARM, regs.ARM)
    await bench.expect(regs.TB_ARM, 1)
    await bench.expect(regs.STATUS, regs.STATUS_TB_ARMED)
    await bench.write(regs.TB_ARM, 0)
    await bench.expect(regs.TB_ARM, 0)
    bench.pulse(bench.cycle + 2, sync=1)
    await bench.cycles(5)
    await bench.expect(regs.STATUS, 0, "STATUS after a sync with the load disarmed")

    # a sync in the cycle of a TB_ARM write is ignored, the write holds from the next cycle
    bench.on_write = lambda address, data: {"sync": 1} if address == regs.TB_ARM else None
    for value, armed in ((regs.ARM, True), (regs.ARM, True), (0, False), (regs.ARM, True)):
        await bench.write(regs.TB_ARM, value)
        await bench.cycles(4)
        await bench.expect(regs.STATUS, regs.STATUS_TB_ARMED if armed else 0,
                           f"STATUS after TB_ARM {value} and sync in the same cycle")
        assert port(bench, "tb_running") == 0, f"timebase loaded by a sync in the cycle of TB_ARM {value}"
    bench.on_write = None

    # load by sync, the timebase reads the load value in the next cycle
    sync_cycle = bench.cycle + 2
    bench.pulse(sync_cycle, sync=1)
    await bench.cycles(9)
    for offset in range(5):
        sample = bench.trace[sync_cycle + 1 + offset]
        assert sample["tb_running"] == 1 and sample["tb"] == load + offset, \
            f"TB {sample['tb']:#x} {offset + 1} cycles after the sync, expected {load + offset:#x}"
    assert bench.trace[sync_cycle]["tb_running"] == 0
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING, "STATUS after the load")
    await bench.expect(regs.TB_ARM, 0, "TB_ARM after the load")

    # TB_HI holds the upper half captured by the last TB_LO read
    await bench.expect(regs.TB_HI, 0, "TB_HI before any TB_LO read")
    for _ in range(2):
        low = await bench.read_access(regs.TB_LO)
        high = await bench.read_access(regs.TB_HI)
        value = high.data << 32 | low.data
        assert low.tb <= value <= high.tb, \
            f"TB read as {value:#x} between TB {low.tb:#x} and {high.tb:#x}"
        await bench.read(0x1000 | regs.TB_LO, resp=SLVERR)
        await bench.expect(regs.TB_HI, high.data, "TB_HI after a refused read above the map")
        await bench.until(lambda s: s["tb"] >= ((load >> 32) + 1) << 32, 4000, "carry into TB_HI")
    low = await bench.read_access(regs.TB_LO)
    high = await bench.read_access(regs.TB_HI)
    await bench.cycles(rng.randint(0, 20))
    await bench.expect(regs.TB_HI, high.data, "TB_HI read twice")

    # sched tag leads the timebase by SCHED_LEAD, and a tick with every cycle
    for cycle in range(sync_cycle + 1, bench.cycle):
        sample = bench.trace[cycle]
        assert sample["sched_valid"] == 1 and sample["sched_tick"] == sample["tb"] + SCHED_LEAD, \
            f"cycle {cycle}: tag tick {sample['sched_tick']:#x} valid {sample['sched_valid']} at TB {sample['tb']:#x}"
        assert sample["sched_run"] == 0 and sample["running"] == 0

    # enable: the start tick follows from TB in the first running cycle
    access = await bench.write(regs.CTRL, regs.CTRL_ENABLE)
    await bench.cycles(3)
    first = next(c for c in range(access.cycle, bench.cycle) if bench.trace[c]["running"])
    start = t_start(bench.trace[first]["tb"])
    assert port(bench, "start_tick") == start, \
        f"start tick {port(bench, 'start_tick'):#x} after enable at TB {bench.trace[first]['tb']:#x}, expected {start:#x}"
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING | regs.STATUS_RUNNING)
    await bench.until(lambda s: s["sched_tick"] >= start + 40, 3000, "tag of the start tick")
    check_schedule(bench, first + 2, bench.cycle, start)

    # clearing ENABLE stops at once
    access = await bench.write(regs.CTRL, 0)
    await bench.cycles(4)
    assert bench.trace[access.cycle + 1]["running"] == 0, "RUNNING still high after ENABLE was cleared"
    assert all(bench.trace[c]["sched_run"] == 0 for c in range(access.cycle + 2, bench.cycle))
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING)

    # a load while running restarts from the new value
    await bench.write(regs.CTRL, regs.CTRL_ENABLE)
    reload = rng.randrange(1 << 63)
    first_load = await bench.start_timebase(reload)
    assert bench.trace[first_load]["tb"] == reload, f"TB {bench.trace[first_load]['tb']:#x} after a reload"
    # the old run stops in the cycle after the load, which is also the new run's first cycle
    await bench.cycles(3)
    assert bench.trace[first_load - 1]["running"] == 1, "RUNNING low in the cycle of a reload"
    assert bench.trace[first_load]["running"] == 0, "RUNNING high in the stop cycle after a reload"
    first = next(c for c in range(first_load, bench.cycle) if bench.trace[c]["running"])
    assert first == first_load + 1, f"RUNNING back {first - first_load} cycles after a reload"
    start = t_start(reload)
    assert port(bench, "start_tick") == start, f"start tick {port(bench, 'start_tick'):#x} after a reload"
    await bench.until(lambda s: s["sched_tick"] >= start + 40, 3000, "tag of the new start tick")
    check_schedule(bench, first + 2, bench.cycle, start)


def check_schedule(bench, first, last, start, epoch=None):
    """Tags from first to last: run from the start tick, restart at it and at the epoch, staged from the epoch."""
    for cycle in range(first, last):
        sample = bench.trace[cycle]
        tick = sample["sched_tick"]
        assert sample["sched_valid"] and tick == sample["tb"] + SCHED_LEAD, f"cycle {cycle}: tag tick {tick:#x}"
        assert sample["sched_run"] == (tick >= start), \
            f"tag of tick {tick:#x}: run {sample['sched_run']} with start tick {start:#x}"
        restart = tick == start or (epoch is not None and tick == epoch)
        assert sample["sched_restart"] == restart, f"tag of tick {tick:#x}: restart {sample['sched_restart']}"
        if epoch is not None:
            assert sample["sched_staged"] == (tick >= epoch), \
                f"tag of tick {tick:#x}: staged {sample['sched_staged']} with epoch {epoch:#x}"


# epochs and staged settings

@ctrl_test(cycles=80000)
async def test_epochs(bench):
    regs = REGS
    rng = bench.random

    # with the timebase stopped a shadow write also sets the active value
    before = random_staged(rng)
    await write_staged(bench, before)
    compare_staged("active ports with the timebase stopped", staged_ports(bench, "active"), before)
    await bench.expect(regs.MODE_ACTIVE, before[0])
    compare_staged("staged registers", await read_staged(bench), staged_reads(before))

    # no arm without a running timebase
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, 1 << 20)
    await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
    assert not await bench.read(regs.STATUS) & regs.STATUS_EPOCH_PENDING

    load = rng.randrange(1 << 40)
    await bench.start_timebase(load)

    # arms refused for an unaligned, near or past epoch tick
    for epoch in (align_up(bench.tb + 4 * EPOCH_MIN_LEAD) + rng.randrange(1, EPOCH_ALIGN),
                  align_up(bench.tb + 100), align_up(bench.tb) - EPOCH_ALIGN, 0):
        await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
        await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
        assert port(bench, "epoch_pending") == 0, f"epoch {epoch:#x} pending after a refused arm"

    # arms near the smallest lead, judged by TB in the cycle of the write
    seen = set()
    for attempt in range(12):
        epoch = align_up(bench.tb + EPOCH_MIN_LEAD + 300)
        await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
        target = epoch - EPOCH_MIN_LEAD + (attempt % 7) - 4
        await bench.until(lambda s: s["tb"] >= target, 1000, "arm time")
        got, access = await bench.write_resp(regs.EPOCH_ARM, regs.ARM)
        allowed = epoch >= access.tb + EPOCH_MIN_LEAD
        assert got == (OKAY if allowed else SLVERR), \
            f"EPOCH_ARM for {epoch:#x} at TB {access.tb:#x} (lead {epoch - access.tb}) answered {got}"
        seen.add(allowed)
        await bench.cycles(2)
        assert port(bench, "epoch_pending") == allowed
        await wait_epoch_free(bench)
    assert seen == {True, False}, "the arms near the smallest lead were all judged alike"

    # shadow writes while running leave the active values
    after = ((before[0] + 1 + rng.randrange(3)) % 4,) + tuple(
        [b ^ (1 + rng.randrange(mask)) for b in values]
        for values, mask in zip(before[1:], ((1 << DELAY_W) - 1, (1 << COEF_W) - 1, (1 << SCALE_W) - 1)))
    await write_staged(bench, after)
    compare_staged("staged registers after writes while running", await read_staged(bench), staged_reads(after))
    compare_staged("active ports after writes while running", staged_ports(bench, "active"), before)
    await bench.expect(regs.MODE_ACTIVE, before[0], "MODE_ACTIVE after a shadow write while running")

    # arm, then every staged write refused while pending
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + rng.randrange(1, 3000))
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING | regs.STATUS_EPOCH_PENDING)
    assert port(bench, "epoch_tick") == epoch
    await write_staged(bench, random_staged(rng), resp=SLVERR)
    await bench.write(regs.EPOCH_LO, rng.randrange(1 << 32), resp=SLVERR)
    await bench.write(regs.EPOCH_HI, rng.randrange(1 << 32), resp=SLVERR)
    await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
    compare_staged("staged registers after refused writes", await read_staged(bench), staged_reads(after))
    await bench.expect(regs.EPOCH_LO, epoch & MASK32)
    await bench.expect(regs.EPOCH_HI, epoch >> 32)
    assert port(bench, "epoch_tick") == epoch and port(bench, "epoch_pending") == 1

    # while pending the units see the shadow values for staged rows and the active ones for the rest
    compare_staged("shadow ports while pending", staged_ports(bench, "shadow"), after)
    compare_staged("active ports while pending", staged_ports(bench, "active"), before)
    mark = bench.cycle
    await bench.until(lambda s: s["sched_tick"] >= epoch + 40, 6000, "tag of the epoch tick")
    compare_staged("shadow ports while pending", staged_ports(bench, "shadow"), after)
    for cycle in range(mark, bench.cycle):
        sample = bench.trace[cycle]
        tick = sample["sched_tick"]
        assert sample["sched_staged"] == (tick >= epoch), f"tag of tick {tick:#x}: staged {sample['sched_staged']}"
        assert sample["sched_restart"] == (tick == epoch), f"tag of tick {tick:#x}: restart {sample['sched_restart']}"
        mode = after[0] if tick >= epoch else before[0]
        assert sample["sched_mode"] == mode, f"tag of tick {tick:#x}: mode {sample['sched_mode']}, expected {mode}"

    # the tail reports the epoch passed, and every active value takes its shadow
    await bench.until(lambda s: s["tb"] >= epoch + 300, 2000, "epoch tick")
    bench.pulse(bench.cycle + 2, epoch_passed=1)
    await bench.cycles(4)
    assert port(bench, "epoch_pending") == 0
    compare_staged("active ports after the epoch", staged_ports(bench, "active"), after)
    compare_staged("shadow ports after the epoch", staged_ports(bench, "shadow"), after)
    await bench.expect(regs.MODE_ACTIVE, after[0])
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING)
    assert all(bench.trace[c]["sched_staged"] == 0 for c in range(bench.cycle - 2, bench.cycle))
    assert bench.trace[bench.cycle - 1]["sched_mode"] == after[0]

    # staged writes are taken again
    third = random_staged(rng)
    await write_staged(bench, third)
    compare_staged("staged registers after the epoch", await read_staged(bench), staged_reads(third))
    compare_staged("active ports after the epoch", staged_ports(bench, "active"), after)

    # a timebase load ends a pending epoch in the next cycle, with the shadows taking effect
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + rng.randrange(1, 3000))
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    assert port(bench, "epoch_pending") == 1
    reload = rng.randrange(1 << 63)
    first_load = await bench.start_timebase(reload)
    await bench.cycles(3)
    assert bench.trace[first_load - 1]["epoch_pending"] == 1, "epoch ended before the load"
    assert bench.trace[first_load]["epoch_pending"] == 0, "epoch still pending in the cycle after a load"
    assert all(bench.trace[c]["sched_staged"] == 0 for c in range(first_load, bench.cycle)), \
        "tag staged after a load that ended its epoch"
    compare_staged("active ports after a load ended the epoch", staged_ports(bench, "active"), third)
    compare_staged("shadow ports after a load ended the epoch", staged_ports(bench, "shadow"), third)
    await bench.expect(regs.MODE_ACTIVE, third[0], "MODE_ACTIVE after a load ended the epoch")
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING, "STATUS after a load ended the epoch")

    # an arm in the cycle of a load is refused, and a later one is judged by the new timebase
    reload = rng.randrange(1 << 63)
    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, reload)
    await bench.write(regs.TB_ARM, regs.ARM)
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + rng.randrange(1, 3000))
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    bench.on_write = lambda address, data: {"sync": 1} if address == regs.EPOCH_ARM else None
    access = await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
    bench.on_write = None
    await bench.cycles(3)
    assert bench.trace[access.cycle + 1]["tb"] == reload, "no load in the cycle of the EPOCH_ARM write"
    assert port(bench, "epoch_pending") == 0, "epoch pending after an arm in the cycle of a load"
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + 600)
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    assert port(bench, "epoch_pending") == 1


@ctrl_test(cycles=20000)
async def test_epoch_arm_after_load(bench):
    regs = REGS
    rng = bench.random
    await bench.start_timebase(rng.randrange(1 << 40))

    # a forward and a backward load, each with an epoch tick that the old timebase judges the other way
    for direction in ("forward", "backward"):
        await wait_epoch_free(bench)
        if direction == "forward":
            epoch = align_up(bench.tb + EPOCH_MIN_LEAD + 1000)
            reload = epoch + rng.randrange(1 << 32, 1 << 44)
        else:
            reload = rng.randrange(1 << 31)
            epoch = align_up(reload + EPOCH_MIN_LEAD + rng.randrange(1, 3000))

        # load armed, arm written in the first cycle after the sync
        await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, reload)
        await bench.write(regs.TB_ARM, regs.ARM)
        await bench.write(regs.EPOCH_LO, epoch & MASK32)
        got, access, sync_cycle = await bench.write_after_sync(regs.EPOCH_ARM, regs.ARM,
                                                               (regs.EPOCH_HI, epoch >> 32))
        old = bench.trace[sync_cycle]["tb"] + 1
        accept = epoch % EPOCH_ALIGN == 0 and epoch >= reload + EPOCH_MIN_LEAD
        assert accept != (epoch >= old + EPOCH_MIN_LEAD), \
            f"{direction} load: epoch {epoch:#x} is judged alike by TB {old:#x} and {reload:#x}"
        what = f"EPOCH_ARM in the cycle after a {direction} load"
        where = f"(epoch {epoch:#x}, load {reload:#x} in cycle {sync_cycle}, lead {epoch - reload} on the new TB " \
                f"and {epoch - old} on the old)"
        if access.tb != reload:
            bench.error(f"{what}: TB {access.tb:#x} in the arm cycle {where}")

        # response and pending state from the rule at the new timebase
        expected = OKAY if accept else SLVERR
        if got != expected:
            bench.error(f"{what}: answered {RESP_NAMES[got]}, expected {RESP_NAMES[expected]} {where}")
        await bench.cycles(2)
        if port(bench, "epoch_pending") != accept:
            bench.error(f"{what}: epoch_pending {port(bench, 'epoch_pending')}, expected {int(accept)} {where}")
        status = await bench.read(regs.STATUS)
        if bool(status & regs.STATUS_EPOCH_PENDING) != accept:
            bench.error(f"{what}: STATUS {status:#x}, EPOCH_PENDING expected {int(accept)} {where}")
        if accept and port(bench, "epoch_tick") != epoch:
            bench.error(f"{what}: epoch tick {port(bench, 'epoch_tick'):#x} {where}")
        await bench.expect(regs.EPOCH_LO, epoch & MASK32)
        await bench.expect(regs.EPOCH_HI, epoch >> 32)


# spectral-kurtosis registers

def sk_ctrl_value(enable, m):
    return (enable & 1) | (m << REGS.SK_CTRL_M_SHIFT)


def sk_ctrl_ports(bench, copy):
    return sk_ctrl_value(port(bench, f"sk_ctrl_{copy}_enable"), port(bench, f"sk_ctrl_{copy}_m"))


@ctrl_test(cycles=40000)
async def test_sk_registers(bench):
    regs = REGS
    rng = bench.random
    m_values = range(regs.SK_M_MIN, regs.SK_M_MAX + 1)
    reset = regs.SK_CTRL_RESET
    assert sk_ctrl_ports(bench, "active") == reset and sk_ctrl_ports(bench, "shadow") == reset
    assert (port(bench, "sk_r_low"), port(bench, "sk_r_high"), port(bench, "sk_floor")) == \
        (regs.SK_R_LOW_RESET, regs.SK_R_HIGH_RESET, regs.SK_FLOOR_RESET)

    # SK_CTRL takes m from 8 to 16 only, and with the timebase stopped sets the active value too
    for m in list(range(0, regs.SK_M_MIN)) + list(range(regs.SK_M_MAX + 1, 32)):
        await bench.write(regs.SK_CTRL, sk_ctrl_value(1, m), resp=SLVERR)
    await bench.expect(regs.SK_CTRL, reset, "SK_CTRL after writes with m out of range")
    await bench.expect(regs.SK_CTRL_ACTIVE, reset)
    for m in m_values:
        enable = rng.randrange(2)
        value = sk_ctrl_value(enable, m)
        await bench.write(regs.SK_CTRL, value | (rng.randrange(1 << 32) & ~(regs.SK_CTRL_M_MASK | 1)))
        await bench.expect(regs.SK_CTRL, value)
        await bench.expect(regs.SK_CTRL_ACTIVE, value, "SK_CTRL_ACTIVE with the timebase stopped")
        assert sk_ctrl_ports(bench, "active") == value and sk_ctrl_ports(bench, "shadow") == value
    before = sk_ctrl_value(0, 12)
    await bench.write(regs.SK_CTRL, before)

    # while running a write changes the shadow alone, and an epoch moves it to the active value
    await bench.start_timebase(rng.randrange(1 << 40))
    after = sk_ctrl_value(1, 9)
    await bench.write(regs.SK_CTRL, after)
    await bench.expect(regs.SK_CTRL, after)
    await bench.expect(regs.SK_CTRL_ACTIVE, before, "SK_CTRL_ACTIVE after a write while running")
    assert sk_ctrl_ports(bench, "active") == before and sk_ctrl_ports(bench, "shadow") == before
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + 100)
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    assert sk_ctrl_ports(bench, "shadow") == after, "SK shadow port while the epoch is pending"
    await bench.write(regs.SK_CTRL, sk_ctrl_value(0, 16), resp=SLVERR)
    await bench.write(regs.SK_CTRL, sk_ctrl_value(0, 3), resp=SLVERR)
    await bench.expect(regs.SK_CTRL, after, "SK_CTRL after writes refused while an epoch is pending")

    # the bounds and the floor are not staged
    bounds = (rng.randrange(1 << SK_BOUND_W), rng.randrange(1 << SK_BOUND_W), rng.randrange(1 << SK_FLOOR_W))
    for address, value in zip((regs.SK_R_LOW, regs.SK_R_HIGH, regs.SK_FLOOR), bounds):
        await bench.write(address, value | (rng.randrange(1 << 14) << 18))
    for address, value in zip((regs.SK_R_LOW, regs.SK_R_HIGH, regs.SK_FLOOR), bounds):
        await bench.expect(address, value, f"{regs.name_of(address)} written while an epoch is pending")
    assert (port(bench, "sk_r_low"), port(bench, "sk_r_high"), port(bench, "sk_floor")) == bounds
    await wait_epoch_free(bench)
    await bench.expect(regs.SK_CTRL_ACTIVE, after, "SK_CTRL_ACTIVE after the epoch")
    assert sk_ctrl_ports(bench, "active") == after and sk_ctrl_ports(bench, "shadow") == after

    # a write takes effect in the cycle after its handshake
    value = bounds[2] ^ (1 + rng.randrange((1 << SK_FLOOR_W) - 1))
    access = await bench.write(regs.SK_FLOOR, value)
    await bench.cycles(2)
    assert bench.trace[access.cycle]["sk_floor"] == bounds[2] and bench.trace[access.cycle + 1]["sk_floor"] == value, \
        "SK_FLOOR not taken in the cycle after the write's handshake"

    # SK_FLAGGED shows the flag level of the cycle before the read
    for _ in range(4):
        flagged = rng.randrange(1 << regs.NUM_ANT_4BIT)
        bench.dut.sk_flagged.value = flagged
        await bench.cycles(2)
        await bench.expect(regs.SK_FLAGGED, flagged)
    bench.on_read = lambda address: {"sk_flagged": 0} if address == regs.SK_FLAGGED else None
    await bench.expect(regs.SK_FLAGGED, flagged, "SK_FLAGGED read in the cycle the flags change")
    bench.on_read = None
    bench.dut.sk_flagged.value = 0
    await bench.cycles(2)
    await bench.expect(regs.SK_FLAGGED, 0)

    # SK_CNT counts out-of-band antennas at a report, and SK_FLAG is raised when any was
    await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)
    counts = [0] * regs.NUM_ANT_4BIT
    bench.pulse(bench.cycle + 2, sk_out_of_band=(1 << regs.NUM_ANT_4BIT) - 1)
    bench.pulse(bench.cycle + 4, sk_report=1)
    await bench.cycles(6)
    await bench.expect(regs.IRQ_STATUS, 0, "IRQ_STATUS after out-of-band bits without a report and a bare report")
    for _ in range(12):
        mask = rng.randrange(1 << regs.NUM_ANT_4BIT) if rng.random() < 0.8 else 0
        bench.pulse(bench.cycle + 2, sk_report=1, sk_out_of_band=mask)
        await bench.cycles(4)
        counts = [c + (mask >> a & 1) for a, c in enumerate(counts)]
        await bench.expect(regs.IRQ_STATUS, irq_bit("SK_FLAG") if mask else 0,
                           f"IRQ_STATUS after a report of {mask:#x}")
        await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)
    for a in range(regs.NUM_ANT_4BIT):
        await bench.expect(regs.SK_CNT(a), counts[a], f"SK_CNT[{a}]")

    # a report seen by the read in the next cycle, not by one in its own cycle
    a = rng.randrange(regs.NUM_ANT_4BIT)
    bench.on_read = lambda address: {"sk_report": 1, "sk_out_of_band": 1 << a} if address == regs.SK_CNT(a) else None
    await bench.expect(regs.SK_CNT(a), counts[a], f"SK_CNT[{a}] read in the cycle of its report")
    bench.on_read = None
    await bench.expect(regs.SK_CNT(a), counts[a] + 1, f"SK_CNT[{a}] after its report")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL)

    # capture request: the arm strobe in the cycle after the handshake, with the selection of then
    ap = rng.randrange(1 << SK_AP_W)
    tick = rng.randrange(1 << 64)
    await bench.write(regs.SK_CAP_SEL, ap)
    await bench.write64(regs.SK_CAP_TICK_LO, regs.SK_CAP_TICK_HI, tick)
    await bench.expect(regs.SK_CAP_STATE, 0)
    access = await bench.write(regs.SK_CAP_ARM, regs.ARM)
    await bench.cycles(3)
    strobes = [c for c in range(access.cycle - 2, bench.cycle) if bench.trace[c]["sk_cap_arm"]]
    assert strobes == [access.cycle + 1], f"capture arm strobe in cycles {strobes}, handshake in {access.cycle}"
    assert port(bench, "sk_cap_ap") == ap and port(bench, "sk_cap_tick") == tick
    await bench.expect(regs.SK_CAP_STATE, regs.SK_CAP_ARMED)
    await bench.write(regs.SK_CAP_ARM, 0)
    await bench.cycles(3)
    assert not any(bench.trace[c]["sk_cap_arm"] for c in range(bench.cycle - 4, bench.cycle)), \
        "capture arm strobe after writing 0"

    # a completed capture is taken while armed, and its registers hold until the next one
    def capture_values():
        return {"sk_cap_done": 1, "sk_cap_tested": rng.randrange(2), "sk_cap_low": rng.randrange(2),
                "sk_cap_high": rng.randrange(2), "sk_cap_floor": rng.randrange(2),
                "sk_cap_s1": rng.randrange(1 << 32), "sk_cap_s2": rng.randrange(1 << SK_S2_W),
                "sk_cap_block": rng.randrange(1 << 64)}

    def state_of(values, armed, done=True):
        return ((values["sk_cap_tested"] * regs.SK_CAP_TESTED) | (values["sk_cap_low"] * regs.SK_CAP_LOW) |
                (values["sk_cap_high"] * regs.SK_CAP_HIGH) | (values["sk_cap_floor"] * regs.SK_CAP_FLOOR) |
                (regs.SK_CAP_DONE if done else 0) | (regs.SK_CAP_ARMED if armed else 0))

    async def expect_capture(values, armed, what, done=True):
        await bench.expect(regs.SK_CAP_STATE, state_of(values, armed, done), f"SK_CAP_STATE {what}")
        await bench.expect(regs.SK_CAP_S1, values["sk_cap_s1"], f"SK_CAP_S1 {what}")
        await bench.expect(regs.SK_CAP_S2_LO, values["sk_cap_s2"] & MASK32, f"SK_CAP_S2_LO {what}")
        await bench.expect(regs.SK_CAP_S2_HI, values["sk_cap_s2"] >> 32, f"SK_CAP_S2_HI {what}")
        await bench.expect(regs.SK_CAP_BLOCK_LO, values["sk_cap_block"] & MASK32, f"SK_CAP_BLOCK_LO {what}")
        await bench.expect(regs.SK_CAP_BLOCK_HI, values["sk_cap_block"] >> 32, f"SK_CAP_BLOCK_HI {what}")

    first = capture_values()
    bench.pulse(bench.cycle + 2, **first)
    await bench.cycles(4)
    await expect_capture(first, False, "after a capture")
    stray = capture_values()
    bench.pulse(bench.cycle + 2, **stray)
    await bench.cycles(4)
    await expect_capture(first, False, "after a capture that was not armed")

    # an arm clears done, and an arm in the cycle of a capture takes its values,
    # clears done and stays armed
    await bench.write(regs.SK_CAP_ARM, regs.ARM)
    await bench.expect(regs.SK_CAP_STATE, state_of(first, True) & ~regs.SK_CAP_DONE, "SK_CAP_STATE after an arm")
    second = capture_values()
    bench.on_write = lambda address, data: second if address == regs.SK_CAP_ARM else None
    await bench.write(regs.SK_CAP_ARM, regs.ARM)
    bench.on_write = None
    await bench.cycles(2)
    await expect_capture(second, True, "after an arm in the cycle of a capture", done=False)
    third = capture_values()
    bench.pulse(bench.cycle + 2, **third)
    await bench.cycles(4)
    await expect_capture(third, False, "after the capture of the second arm")
    await bench.expect(regs.SK_CAP_ARM, 0)

    # a core reset returns every SK register to its reset value
    await bench.reset(4)
    table = full_register_table()
    sk_addresses = [address for address in table if 0x800 <= address < 0x900]
    for address in sorted(sk_addresses):
        access, value, _ = table[address]
        await bench.expect(address, 0 if access == "WO" else value, f"{regs.name_of(address)} after a core reset")
    assert sk_ctrl_ports(bench, "active") == reset and sk_ctrl_ports(bench, "shadow") == reset


# table switch arm

@ctrl_test(cycles=20000)
async def test_switch_arm(bench):
    regs = REGS
    rng = bench.random
    await bench.start_timebase(rng.randrange(1 << 50))
    tick = rng.randrange(1 << 64)
    await bench.write64(regs.SWITCH_LO, regs.SWITCH_HI, tick)
    assert port(bench, "switch_tick") == tick
    await bench.expect(regs.SWITCH_ARM, 0)

    # refused while a switch is pending
    bench.dut.switch_pending.value = 1
    await bench.cycles(2)
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING | regs.STATUS_SWITCH_PENDING)
    access = await bench.write(regs.SWITCH_ARM, regs.ARM, resp=SLVERR)
    await bench.cycles(4)
    assert not any(bench.trace[c]["switch_arm"] for c in range(access.cycle, bench.cycle)), \
        "switch armed while one was pending"
    bench.dut.switch_pending.value = 0
    await bench.cycles(2)

    # writing 0 does not arm, writing 1 arms once
    access = await bench.write(regs.SWITCH_ARM, 0)
    await bench.cycles(4)
    assert not any(bench.trace[c]["switch_arm"] for c in range(access.cycle, bench.cycle))
    for _ in range(3):
        access = await bench.write(regs.SWITCH_ARM, regs.ARM)
        await bench.cycles(4)
        arms = [c for c in range(access.cycle, bench.cycle) if bench.trace[c]["switch_arm"]]
        assert len(arms) == 1, f"switch arm high in {len(arms)} cycles after one SWITCH_ARM"
        assert port(bench, "switch_arm_tb") == access.tb, \
            f"arm TB {port(bench, 'switch_arm_tb'):#x}, the write was taken at TB {access.tb:#x}"
        assert port(bench, "switch_tick") == tick
        await bench.cycles(rng.randint(1, 30))
    await bench.expect(regs.SWITCH_ARM, 0)


# delay probe

async def read_probe(bench):
    regs = REGS
    return [await bench.read(a) for a in (regs.PROBE_STATE, regs.PROBE_MU, regs.PROBE_WX_I, regs.PROBE_WX_Q,
                                          regs.PROBE_WY_I, regs.PROBE_WY_Q)]


def random_capture(rng):
    return {"probe_ctx": rng.randrange(8), "probe_table_valid": rng.randrange(2), "probe_clamped": rng.randrange(2),
            "probe_offset": rng.randrange(256), "probe_mu": rng.randrange(1 << 16),
            "probe_wx_re": rng.randrange(1 << WEIGHT_W), "probe_wx_im": rng.randrange(1 << WEIGHT_W),
            "probe_wy_re": rng.randrange(1 << WEIGHT_W), "probe_wy_im": rng.randrange(1 << WEIGHT_W)}


def probe_reads(capture, armed, done):
    regs = REGS
    state = capture["probe_offset"] | capture["probe_ctx"] << regs.PROBE_STATE_CTX_SHIFT
    state |= regs.PROBE_STATE_VALID if capture["probe_table_valid"] else 0
    state |= regs.PROBE_STATE_CLAMPED if capture["probe_clamped"] else 0
    state |= regs.PROBE_STATE_ARMED if armed else 0
    state |= regs.PROBE_STATE_DONE if done else 0
    return [state, capture["probe_mu"]] + [signed(capture[name], WEIGHT_W) & MASK32
                                           for name in ("probe_wx_re", "probe_wx_im", "probe_wy_re", "probe_wy_im")]


@ctrl_test(cycles=20000)
async def test_probe(bench):
    regs = REGS
    rng = bench.random

    # request fields
    antenna, slot, tick = rng.randrange(16), rng.randrange(4), rng.randrange(1 << 64)
    await bench.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
    await bench.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
    assert (port(bench, "probe_antenna"), port(bench, "probe_slot"), port(bench, "probe_tick")) == \
        (antenna, slot, tick), "probe request fields"
    assert port(bench, "probe_armed") == 0

    # a capture while not armed changes nothing
    empty = {name: 0 for name in random_capture(rng)}
    bench.pulse(bench.cycle + 2, probe_done=1, **random_capture(rng))
    await bench.cycles(4)
    assert await read_probe(bench) == probe_reads(empty, False, False), "probe registers changed while not armed"

    # arm, capture, read
    await bench.write(regs.PROBE_ARM, regs.ARM)
    assert port(bench, "probe_armed") == 1
    assert await read_probe(bench) == probe_reads(empty, True, False), "PROBE_STATE after PROBE_ARM"
    capture = random_capture(rng)
    bench.pulse(bench.cycle + 2, probe_done=1, **capture)
    await bench.cycles(4)
    assert port(bench, "probe_armed") == 0
    assert await read_probe(bench) == probe_reads(capture, False, True), "probe registers after a capture"
    bench.pulse(bench.cycle + 2, probe_done=1, **random_capture(rng))
    await bench.cycles(4)
    assert await read_probe(bench) == probe_reads(capture, False, True), "probe registers after a second capture"

    # PROBE_ARM clears done and keeps the captured fields, a write of 0 does not arm
    await bench.write(regs.PROBE_ARM, 0)
    assert port(bench, "probe_armed") == 0
    await bench.write(regs.PROBE_ARM, regs.ARM)
    assert await read_probe(bench) == probe_reads(capture, True, False), "probe registers after a new arm"
    assert (port(bench, "probe_antenna"), port(bench, "probe_slot"), port(bench, "probe_tick")) == \
        (antenna, slot, tick)

    # PROBE_ARM in the cycle of a capture: the capture completes, then the probe is armed again
    capture = random_capture(rng)
    bench.on_write = lambda address, data: dict(probe_done=1, **capture) if address == regs.PROBE_ARM else None
    await bench.write(regs.PROBE_ARM, regs.ARM)
    bench.on_write = None
    values = await read_probe(bench)
    expected = probe_reads(capture, True, False)
    assert port(bench, "probe_armed") == 1 and values[0] & regs.PROBE_STATE_ARMED, "probe not armed again"
    assert values[1:] == expected[1:] and values[0] & 0x3FFFFFFF == expected[0] & 0x3FFFFFFF, \
        "probe registers after a capture in the cycle of PROBE_ARM"


# core reset

@ctrl_test(cycles=20000)
async def test_response_backpressure(bench):
    regs = REGS
    rng = bench.random
    dut = bench.dut

    # BREADY and RREADY low in about half the cycles, so every response may have to wait
    def pauses():
        while True:
            yield rng.random() < 0.5

    bench.axil.write_if.b_channel.set_pause_generator(pauses())
    bench.axil.read_if.r_channel.set_pause_generator(pauses())

    waits = {"b": 0, "r": 0}

    async def watch():
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            await ReadOnly()
            waits["b"] += int(dut.s_axil_bvalid.value) and not int(dut.s_axil_bready.value)
            waits["r"] += int(dut.s_axil_rvalid.value) and not int(dut.s_axil_rready.value)

    watcher = cocotb.start_soon(watch())

    # writes and reads side by side, some of them refused, with counters moving under the reads
    bench.traffic = 0.2
    written = []

    async def writer():
        for _ in range(80):
            if rng.random() < 0.25:
                await bench.write(regs.ID, rng.randrange(1 << 32), resp=SLVERR)
            else:
                value = rng.randrange(1 << 17)
                await bench.write(regs.PWR_SAMPLES, value)
                written.append(value)

    async def reader():
        for _ in range(80):
            if rng.random() < 0.25:
                await bench.read(rng.randrange(0x1000, 0x10000, 4), resp=SLVERR)
            elif rng.random() < 0.5:
                await bench.expect(regs.VERSION, regs.VERSION_VALUE)
            else:
                await bench.read(getattr(regs, rng.choice(COUNTERS)))

    writes = cocotb.start_soon(writer())
    reads = cocotb.start_soon(reader())
    await writes
    await reads
    watcher.cancel()
    bench.traffic = 0

    # Clearing the generators leaves the last pause in force, so lift it too
    for channel in (bench.axil.write_if.b_channel, bench.axil.read_if.r_channel):
        channel.clear_pause_generator()
        channel.pause = False
    await bench.expect(regs.PWR_SAMPLES, written[-1])
    assert waits["b"] > 20 and waits["r"] > 20, f"responses held waiting in only {waits} cycles"


@ctrl_test(cycles=40000)
async def test_core_reset_mid_traffic(bench):
    await core_reset_mid_traffic(bench, None)


@ctrl_test(cycles=40000)
async def test_one_edge_core_reset_mid_traffic(bench):
    await core_reset_mid_traffic(bench, 1)


async def core_reset_mid_traffic(bench, count):
    """A core reset of count cycles, or of 4 to 10 for None, while events and accesses go on."""
    regs = REGS
    rng = bench.random
    table = full_register_table()

    # a running unit with events, a pending epoch, an armed probe and set registers
    await bench.write(regs.CTRL, regs.ROLE_TAIL << regs.CTRL_ROLE_SHIFT | 3 << regs.CTRL_POSITION_SHIFT |
                      regs.CTRL_WIDTH_MASK)
    await write_staged(bench, random_staged(rng))
    await bench.write(regs.CTRL, regs.ROLE_TAIL << regs.CTRL_ROLE_SHIFT | 3 << regs.CTRL_POSITION_SHIFT |
                      regs.CTRL_WIDTH_MASK | regs.CTRL_ENABLE)
    await bench.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    await bench.write(regs.PWR_SAMPLES, 77)
    await bench.write64(regs.SWITCH_LO, regs.SWITCH_HI, rng.randrange(1 << 64))
    await bench.write(regs.PROBE_SEL, 0x3F)
    await bench.write(regs.PROBE_ARM, regs.ARM)
    await bench.start_timebase(rng.randrange(1 << 60))
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + 100)
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    bench.traffic = 0.1
    for _ in range(40):
        await bench.read(getattr(regs, rng.choice(COUNTERS)))
        await bench.read(regs.IRQ_STATUS)
    assert port(bench, "irq") == 1 and port(bench, "epoch_pending") == 1 and port(bench, "running") == 1

    # reset with the events going on, a write presented in reset and a read from its last cycle
    tasks = {}

    def write():
        tasks["write"] = cocotb.start_soon(bench.write(regs.IRQ_ENABLE, irq_bit("RX_CRC") | irq_bit("IN_LATE")))

    def read():
        tasks["read"] = cocotb.start_soon(bench.read_access(regs.ID))

    def both():
        write()
        read()

    count = count or rng.randint(4, 10)
    await bench.reset(count, {3: write, 1: read} if count >= 3 else {1: both})
    read = await tasks["read"]
    write = await tasks["write"]
    release = max(bench.reset_cycles) + 1
    assert read.cycle == release and read.data == regs.ID_VALUE, \
        f"ID read taken in cycle {read.cycle}, reset ended before cycle {release}, read {read.data:#x}"
    assert write.cycle == release, f"write taken in cycle {write.cycle}, reset ended before cycle {release}"
    await bench.expect(regs.IRQ_ENABLE, irq_bit("RX_CRC") | irq_bit("IN_LATE"))

    # counters and interrupts from the events after the reset only, the rest at reset values
    for name in COUNTERS:
        await bench.read(getattr(regs, name))
    await bench.read(regs.IRQ_STATUS)
    bench.traffic = 0
    await bench.cycles(8)
    await check_reset_values(bench, table, skip=[getattr(regs, name) for name in COUNTERS] +
                             [regs.IRQ_STATUS, regs.IRQ_ENABLE])
    for name in ("tb_running", "running", "epoch_pending", "sched_valid", "probe_armed", "role", "position",
                 "width", "switch_arm", "switch_tick", "mode_active"):
        assert port(bench, name) == 0, f"{name} is {port(bench, name):#x} after the reset"
    assert port(bench, "pwr_samples") == regs.PWR_SAMPLES_RESET
    compare_staged("active ports after the reset", staged_ports(bench, "active"),
                   (0, [0] * ANTENNAS, reset_coefs(), [regs.TAIL_SCALE_RESET] * SCALES))


# short core resets

def random_sk_capture(rng):
    return {"sk_cap_done": 1, "sk_cap_tested": rng.randrange(2), "sk_cap_low": rng.randrange(2),
            "sk_cap_high": rng.randrange(2), "sk_cap_floor": rng.randrange(2), "sk_cap_s1": rng.randrange(1 << 32),
            "sk_cap_s2": rng.randrange(1 << SK_S2_W), "sk_cap_block": rng.randrange(1 << 64)}


def random_ctrl(rng):
    regs = REGS
    return rng.randrange(4) << regs.CTRL_ROLE_SHIFT | rng.randrange(16) << regs.CTRL_POSITION_SHIFT | \
        rng.randrange(2) << regs.CTRL_WIDTH_SHIFT


@ctrl_test(cycles=60000)
async def test_one_edge_core_resets_in_run_and_stop(bench):
    for place in ("run", "stop", "run", "stop"):
        await short_core_reset(bench, 1, place)


@ctrl_test(cycles=60000)
async def test_two_edge_core_resets_in_run_and_stop(bench):
    for place in ("stop", "run", "stop", "run"):
        await short_core_reset(bench, 2, place)


async def short_core_reset(bench, count, place):
    """A core reset of count edges at a random cycle of a run or just after its stop, then a checked run."""
    regs = REGS
    rng = bench.random
    table = full_register_table()

    # a run with events, a pending epoch, taken captures and set registers
    if not port(bench, "tb_running"):
        await bench.start_timebase(rng.randrange(1 << 60))
    ctrl = random_ctrl(rng)
    await bench.write(regs.CTRL, ctrl)
    await bench.write(regs.MODE, rng.randrange(4))
    for _ in range(3):
        await bench.write(regs.COARSE_DELAY(rng.randrange(ANTENNAS)), rng.randrange(256))
        await bench.write(regs.FARROW(rng.randrange(COEFS)), rng.randrange(1 << COEF_W))
        await bench.write(regs.TAIL_SCALE(rng.randrange(SCALES)), rng.randrange(1 << SCALE_W))
    await bench.write(regs.SK_CTRL, sk_ctrl_value(1, rng.randint(regs.SK_M_MIN, regs.SK_M_MAX)))
    await bench.write(regs.SK_FLOOR, rng.randrange(1 << SK_FLOOR_W))
    await bench.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    await bench.write(regs.PWR_SAMPLES, rng.randrange(1 << 17))
    await bench.write64(regs.SWITCH_LO, regs.SWITCH_HI, rng.randrange(1 << 64))
    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, rng.randrange(1, 1 << 63))
    await bench.write(regs.PROBE_SEL, rng.randrange(64))
    await bench.write(regs.PROBE_ARM, regs.ARM)
    await bench.write(regs.SK_CAP_ARM, regs.ARM)
    bench.pulse(bench.cycle + 2, probe_done=1, **random_capture(rng), **random_sk_capture(rng))
    await bench.cycles(4)
    assert await bench.read(regs.PROBE_STATE) & regs.PROBE_STATE_DONE, "no probe capture before the reset"
    assert await bench.read(regs.SK_CAP_STATE) & regs.SK_CAP_DONE, "no SK capture before the reset"
    await bench.write(regs.PROBE_ARM, regs.ARM)
    await bench.write(regs.SK_CAP_ARM, regs.ARM)
    await bench.write(regs.CTRL, ctrl | regs.CTRL_ENABLE)
    await bench.until(lambda s: s["sched_run"], 4000, "first run tag")
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + rng.randrange(1, 600))
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    bench.traffic = 0.1
    for _ in range(rng.randint(2, 6)):
        await bench.read(getattr(regs, rng.choice(COUNTERS)))
        await bench.read(regs.IRQ_STATUS)

    # in the run, sometimes with a timebase load in the reset's first cycle or just before it,
    # or a few cycles after the stop cycle
    if place == "run":
        await bench.cycles(rng.randint(0, 200))
        assert port(bench, "running") == 1 and port(bench, "epoch_pending") == 1
        sync = None
        if rng.random() < 0.5:
            await bench.write(regs.TB_ARM, regs.ARM)
            sync = bench.cycle + 1
            bench.pulse(sync, sync=1)
            await bench.cycles(rng.randint(0, 2))
        stop = None
    else:
        access = await bench.write(regs.CTRL, ctrl)
        stop = access.cycle + 1
        await bench.cycles(max(0, stop + rng.randint(1, 80) - bench.cycle - 1))
        assert bench.trace[stop - 1]["running"] == 1 and bench.trace[stop]["running"] == 0, \
            f"RUNNING around the stop cycle {stop}"

    # A TB_ARM write presented in reset and a sync held high from then on load the timebase in the
    # first cycle after the release, so TB reads 0 from the second one
    tasks = {}

    def last_cycle():
        tasks["arm"] = cocotb.start_soon(bench.write(regs.TB_ARM, regs.ARM))
        tasks["read"] = cocotb.start_soon(bench.read_access(regs.IRQ_STATUS))
        for cycle in range(bench.cycle, bench.cycle + 8):
            bench.pulse(cycle, sync=1)
        for cycle in range(bench.cycle, bench.cycle + 4):
            bench.pulse(cycle, probe_done=1, **random_capture(rng), **random_sk_capture(rng))

    await bench.reset(count, {1: last_cycle})
    release = max(bench.reset_cycles) + 1
    if stop is not None:
        where = f"{release - count - stop} cycles after the stop cycle"
    elif sync is not None:
        where = f"in the run, with an armed sync {release - count - sync} cycles before its first cycle"
    else:
        where = "in the run"
    bench.log.info("core reset of %d rising edges from cycle %d, %s", count, release - count, where)
    arm = await tasks["arm"]
    read = await tasks["read"]
    assert arm.cycle == release and read.cycle == release, \
        f"TB_ARM taken in cycle {arm.cycle}, IRQ_STATUS read in {read.cycle}, reset ended before cycle {release}"
    await bench.cycles(6)
    for cycle in range(release, bench.cycle):
        sample = bench.trace[cycle]
        loaded = cycle >= release + 2
        tb = cycle - release - 2 if loaded else 0
        assert sample["tb_running"] == loaded and sample["tb"] == tb, \
            f"cycle {cycle}: TB {sample['tb']:#x} running {sample['tb_running']} after a reset " \
            f"ending before cycle {release}, expected {tb:#x} running {int(loaded)}"
        assert sample["sched_valid"] == loaded and (not loaded or sample["sched_tick"] == tb + SCHED_LEAD), \
            f"cycle {cycle}: tag tick {sample['sched_tick']:#x} valid {sample['sched_valid']} at TB {tb:#x}"
        assert not (sample["running"] or sample["sched_run"] or sample["sched_restart"] or sample["sched_staged"]
                    or sample["epoch_pending"] or sample["switch_arm"] or sample["sk_cap_arm"]), \
            f"cycle {cycle}: run, epoch or arm state left by the reset"

    # registers at their reset values, and counters and interrupts from the events after the reset
    skip = [getattr(regs, name) for name in COUNTERS] + [regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.STATUS, regs.TB_LO]
    await check_reset_values(bench, table, skip)
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING, "STATUS after the reset and a load")
    await bench.expect(regs.IRQ_ENABLE, 0, "IRQ_ENABLE after the reset")
    for name in COUNTERS:
        await bench.read(getattr(regs, name))
    await bench.read(regs.IRQ_STATUS)
    for name in ("probe_armed", "role", "position", "width", "switch_tick", "mode_active"):
        assert port(bench, name) == 0, f"{name} is {port(bench, name):#x} after the reset"
    compare_staged("active ports after the reset", staged_ports(bench, "active"),
                   (0, [0] * ANTENNAS, reset_coefs(), [regs.TAIL_SCALE_RESET] * SCALES))

    # a new run with an epoch, its tags checked against the start tick and the epoch
    ctrl = random_ctrl(rng)
    await bench.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    await bench.write(regs.CTRL, ctrl)
    access = await bench.write(regs.CTRL, ctrl | regs.CTRL_ENABLE)
    await bench.cycles(3)
    first = next(c for c in range(access.cycle, bench.cycle) if bench.trace[c]["running"])
    start = t_start(bench.trace[first]["tb"])
    assert port(bench, "start_tick") == start, \
        f"start tick {port(bench, 'start_tick'):#x} after enable at TB {bench.trace[first]['tb']:#x}, " \
        f"expected {start:#x}"
    epoch = align_up(bench.tb + EPOCH_MIN_LEAD + rng.randrange(1, 600))
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, epoch)
    await bench.write(regs.EPOCH_ARM, regs.ARM)
    await bench.until(lambda s: s["sched_tick"] >= epoch + 40, 6000, "tag of the epoch tick")
    check_schedule(bench, first + 2, bench.cycle, start, epoch)
    await bench.until(lambda s: s["tb"] >= epoch, 2000, "epoch tick")
    await wait_epoch_free(bench)
    await bench.expect(regs.STATUS, regs.STATUS_TB_RUNNING | regs.STATUS_RUNNING, "STATUS after the epoch")
    for name in rng.sample(COUNTERS, 4):
        await bench.read(getattr(regs, name))
    await bench.read(regs.IRQ_STATUS)

    # stopped with the timebase running, for the next reset
    await bench.write(regs.CTRL, ctrl)
    bench.traffic = 0


# registers of 4-bit input

@ctrl_test(cycles=20000)
async def test_ctrl_width(bench):
    regs = REGS
    role = regs.ROLE_HEAD << regs.CTRL_ROLE_SHIFT | 9 << regs.CTRL_POSITION_SHIFT
    wide = regs.WIDTH_4BIT << regs.CTRL_WIDTH_SHIFT
    assert port(bench, "width") == regs.WIDTH_8BIT

    # set while stopped, then kept through a start
    await bench.write(regs.CTRL, role | wide)
    await bench.expect(regs.CTRL, role | wide)
    assert port(bench, "width") == regs.WIDTH_4BIT
    await bench.write(regs.CTRL, role | wide | regs.CTRL_ENABLE)
    await bench.start_timebase(bench.random.randrange(1 << 40))
    assert port(bench, "running") == 1 and port(bench, "width") == regs.WIDTH_4BIT

    # a write that changes the width while ENABLE is 1 is refused, also one that clears ENABLE
    for refused in (role | regs.CTRL_ENABLE, role):
        await bench.write(regs.CTRL, refused, resp=SLVERR)
        await bench.expect(regs.CTRL, role | wide | regs.CTRL_ENABLE, "CTRL after a refused width change")
        assert port(bench, "width") == regs.WIDTH_4BIT and port(bench, "running") == 1

    # clearing ENABLE and keeping the width, role and position is accepted, then the width may change
    await bench.write(regs.CTRL, role | wide)
    await bench.expect(regs.CTRL, role | wide)
    assert port(bench, "width") == regs.WIDTH_4BIT and port(bench, "running") == 0
    await bench.write(regs.CTRL, role)
    assert port(bench, "width") == regs.WIDTH_8BIT
    await bench.write(regs.CTRL, role | regs.CTRL_ENABLE)
    await bench.write(regs.CTRL, role | wide | regs.CTRL_ENABLE, resp=SLVERR)
    assert port(bench, "width") == regs.WIDTH_8BIT
    await bench.write(regs.CTRL, role | regs.CTRL_ENABLE)
    await bench.expect(regs.CTRL, role | regs.CTRL_ENABLE)


@ctrl_test(cycles=40000)
async def test_4bit_registers(bench):
    regs = REGS
    rng = bench.random

    # upper POWER and FLAGCNT each read their own input, and the gaps after them are unmapped
    power = [rng.randrange(1 << 32) for _ in range(regs.NUM_AP_4BIT)]
    flagcnt = [rng.randrange(1 << 32) for _ in range(regs.NUM_ANT_4BIT)]
    bench.dut.power.value = sum(v << (32 * i) for i, v in enumerate(power))
    bench.dut.flagcnt.value = sum(v << (32 * i) for i, v in enumerate(flagcnt))
    await bench.cycles(2)
    for p in range(regs.NUM_AP, regs.NUM_AP_4BIT):
        await bench.expect(regs.POWER_UPPER(p), power[p], f"POWER[{p}]")
    for a in range(regs.NUM_ANT, regs.NUM_ANT_4BIT):
        await bench.expect(regs.FLAGCNT(a), flagcnt[a], f"FLAGCNT[{a}]")
    for address in (regs.POWER_UPPER(63) + 4, regs.COARSE_DELAY(31) + 4, regs.CNT_BF_SAT + 4):
        await bench.read(address, resp=SLVERR)
        await bench.write(address, 1, resp=SLVERR)

    # upper coarse delays: shadow writes while stopped set the active value too
    delays = [rng.randrange(256) for _ in range(regs.NUM_ANT_4BIT)]
    for a, value in enumerate(delays):
        await bench.write(regs.COARSE_DELAY(a), value | rng.randrange(1 << 24) << 8)
    for a, value in enumerate(delays):
        await bench.expect(regs.COARSE_DELAY(a), value)
    for copy in ("active", "shadow"):
        got = [field_of(port(bench, f"delay_{copy}"), a, DELAY_W) for a in range(regs.NUM_ANT_4BIT)]
        assert got == delays, f"delay_{copy} {got}, expected {delays}"

    # CNT_BF_SAT counts up to 64 saturated branch outputs a cycle and refuses writes
    await bench.write(regs.CTRL, regs.CTRL_ENABLE)
    counts = [64, 1, 63, 17, 64]
    start = bench.cycle + 2
    for offset, count in enumerate(counts):
        bench.pulse(start + offset, ev_bf_sat=count)
    await bench.cycles(len(counts) + 4)
    await bench.expect(regs.CNT_BF_SAT, sum(counts))
    await bench.write(regs.CNT_BF_SAT, 0, resp=SLVERR)
    await bench.expect(regs.CNT_BF_SAT, sum(counts))
