"""Top-level tests of ngp_top against the chip model."""

import functools
import zlib
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, SimTimeoutError, with_timeout

from ngp_ctrl_write import busy_phases
from ngp_env import (register_table, ANTENNAS, APS, BEAMS, CORE_PERIOD_PS, DECERR, FD_BAND, FD_LENGTH, FD_SCALE, MASK32, OKAY, REGS,
                     SLVERR, SNR_BAND, SNR_LENGTH, SNR_SCALE, Bench, Config, InBeat, check_counters, check_stream,
                     fd_error_of_rows, irq_bits, irq_names, out_latency, packet_rows, point_source,
                     random_bank, random_coefs, random_samples, random_scales, read_counters, read_probe, run_model,
                     signed, snr_db, soft, sparse_flags, stream)
from ngp_env import describe_beat, expected_packets
from ngp_model import reference
from ngp_model.chip import ROLE_TAIL
from ngp_model.tables import SHAPES, Bank
from ngp_runs import ReadyRecord, chip_model, fifo_drops_settled, write_ctrl_clear_of

# Input runs this long past the last compared frame, and a frame is awaited at most
# this long past its end. Neither is a latency check.
SLACK = 1200


def bench_test(cycles, bench_class=Bench, **start):
    """A cocotb test on its own fixed seed, with a watchdog of cycles core cycles. A bench class
    of its own gets the start options."""
    def decorate(function):
        @functools.wraps(function)
        async def test(dut):
            bench = bench_class(dut, zlib.crc32(function.__name__.encode()))
            await bench.start(**start)
            try:
                await with_timeout(function(bench), cycles * CORE_PERIOD_PS, "ps")
            except SimTimeoutError:
                raise AssertionError(f"watchdog: {function.__name__} still running after {cycles} core cycles "
                                     f"(cycle {bench.cycle}, TB {bench.tb})") from None
            await bench.quiesce()
            bench.check_errors()
            assert not bench.findings, f"{len(bench.findings)} failed checks: " + " | ".join(bench.findings)
        return cocotb.test(test)
    return decorate


@dataclass
class Run:
    config: Config
    load: int
    t_start: int
    switches: list = field(default_factory=list)
    epochs: list = field(default_factory=list)

    def model(self, bench, end, beats=None):
        model = run_model(self.config, self.load, self.switches, bench.model_beats() if beats is None else beats,
                          end, self.epochs)
        assert model.t_start == self.t_start
        return model


async def bring_up(bench, config, bank, load, switch_tick=None, beams=None, tables_kept=False):
    """Configures the chip, enables it, loads the timebase and arms the first table switch.

    With tables_kept the inactive bank still holds bank from before a core reset,
    so it is read back in part instead of written.
    """
    await bench.configure(config, None if tables_kept else bank, beams)
    if tables_kept:
        words, resp = await bench.read_table(0, 4)
        assert resp == OKAY and words == [bank.words()[8 * i] for i in range(4)], \
            f"pair 0 reads {[hex(w) for w in words]} after a core reset"
    t_start = await bench.start_timebase(load)
    assert t_start == 512 * (load // 512 + 3)
    run = Run(config, load, t_start)
    if bank is not None:
        tick = t_start if switch_tick is None else switch_tick
        _, arm_tb = await bench.arm_switch(tick)
        assert arm_tb <= tick - 64 * config.n - 64, f"first switch armed at TB {arm_tb}, too late for {tick}"
        run.switches.append((arm_tb, tick, bank))
    return run


def first_stamp(bench, lead, n, run=None, delay=40):
    """First input stamp: soon, but not before the history that the first frame of run needs."""
    first = -(-(bench.tb + delay + lead) // n) * n
    if run is not None:
        first = max(first, run.t_start - n * (int(np.max(run.config.coarse)) + 64))
    return first


async def wait_frames(bench, run, last):
    """Waits for the packet of frame last, then a little more for the counters to settle."""
    limit = last + 64 + run.config.hold + SLACK
    while bench.tb < limit and not any(packet.tick >= last for packet in bench.packets):
        await bench.cycles(32)
    await bench.cycles(100)


def check_irq(status, model, extra=(), ignore=()):
    expected = irq_bits(model.irq_status) | irq_bits(extra)
    mask = MASK32 & ~irq_bits(ignore)
    assert status & mask == expected & mask, \
        f"IRQ_STATUS {status:#x} {irq_names(status)}, model {expected:#x} {irq_names(expected)}"


def check_timing(packets, hold):
    """With the MAC ready and the FIFO empty, frame f starts OUT_LATENCY + H cycles after TB reaches f."""
    latency = out_latency()
    for packet in packets:
        assert packet.first_tb == packet.tick + latency + hold, \
            f"frame {packet.tick}: first beat presented at TB {packet.first_tb}, expected " \
            f"{packet.tick + latency + hold} (OUT_LATENCY {latency}, H {hold})"


class RandomReady:
    """TREADY of the MAC, high with probability ready, with stalls of up to stall cycles."""

    def __init__(self, bench, ready, stall=0, stall_rate=0.0):
        self.random = bench.random
        self.ready = ready
        self.stall = stall
        self.stall_rate = stall_rate
        self.left = 0

    def __call__(self, cycle, tb):
        if self.left:
            self.left -= 1
            return False
        if self.stall and self.random.random() < self.stall_rate:
            self.left = self.random.randint(1, self.stall)
            return False
        return self.random.random() < self.ready


# registers

async def check_reset_values(bench, table, addresses=None):
    for address in addresses or sorted(table):
        access, reset, _ = table[address]
        await bench.expect(address, 0 if access == "WO" else reset, f"{REGS.name_of(address)} after reset")


@bench_test(cycles=60000)
async def test_registers(bench):
    regs = REGS
    rng = bench.rng
    table = register_table()
    await check_reset_values(bench, table)

    # unmapped addresses
    unmapped = [a for a in range(0, 0x800, 4) if a not in table]
    unmapped += [int(a) for a in rng.choice([a for a in range(0x800, 0x10000, 4) if a not in table], 16,
                                            replace=False)]
    for address in unmapped:
        await bench.read(address, resp=SLVERR)
    for address in rng.choice(unmapped, 24, replace=False):
        await bench.write(int(address), int(rng.integers(0, 1 << 32)), resp=SLVERR)

    # read-only registers refuse writes, arrays sampled
    arrays = {a for name, count in (("POWER", regs.NUM_AP), ("FLAGCNT", regs.NUM_ANT), ("SAT_CNT", regs.NUM_SCALE),
                                    ("COARSE_DELAY", regs.NUM_ANT), ("FARROW", regs.NUM_COEF),
                                    ("TAIL_SCALE", regs.NUM_SCALE))
              for a in regs.array_addresses(name, count)[1:-1]}
    sampled = {a for a in arrays if rng.random() < 0.25}
    for address, (access, reset, _) in sorted(table.items()):
        if access == "RO" and (address not in arrays or address in sampled):
            await bench.write(address, int(rng.integers(0, 1 << 32)), resp=SLVERR)
            await bench.expect(address, reset, f"{regs.name_of(address)} after a refused write")

    # read-write registers keep their fields, reserved bits read zero
    for address, (access, _, mask) in sorted(table.items()):
        values = (MASK32, 0, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32)))
        if address in arrays:
            values = (MASK32, int(rng.integers(0, 1 << 32))) if address in sampled else (int(rng.integers(0, 1 << 32)),)
        if address == regs.PWR_SAMPLES:
            values = (65536, 1, int(rng.integers(2, 65536)))
        for value in values:
            if access == "RW":
                if address == regs.CTRL:
                    value &= ~regs.CTRL_ENABLE
                await bench.write(address, value)
                await bench.expect(address, value & mask)
            elif access == "FARROW":
                await bench.write(address, value)
                await bench.expect(address, signed(value & 0x3FFFF, 18) & MASK32)
        if address == regs.MODE:
            await bench.expect(regs.MODE_ACTIVE, value & 3, "MODE_ACTIVE with the timebase stopped")
    for address, (access, _, _) in table.items():
        if access == "WO":
            await bench.expect(address, 0)

    # timebase arm
    await bench.write(regs.TB_ARM, regs.ARM)
    await bench.expect(regs.TB_ARM, 1)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_TB_ARMED, f"STATUS {status:#x}: TB_ARMED clear after TB_ARM"
    await bench.write(regs.TB_ARM, 0)
    await bench.expect(regs.TB_ARM, 0)
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_TB_ARMED, f"STATUS {status:#x}: TB_ARMED set after disarming"

    # no epoch without a running timebase
    await bench.write64(regs.EPOCH_LO, regs.EPOCH_HI, 1 << 20)
    await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_EPOCH_PENDING, f"STATUS {status:#x}: epoch pending after a refused arm"

    # probe arm
    await bench.write(regs.PROBE_ARM, regs.ARM)
    state = await bench.read(regs.PROBE_STATE)
    assert state & regs.PROBE_STATE_ARMED and not state & regs.PROBE_STATE_DONE, \
        f"PROBE_STATE {state:#x} after PROBE_ARM, expected armed and not done"

    # role, position and width only while disabled
    await bench.write(regs.CTRL, 0)
    await bench.write(regs.CTRL, regs.CTRL_ENABLE)
    for value in (regs.CTRL_ENABLE | 3 << regs.CTRL_ROLE_SHIFT, regs.CTRL_ENABLE | 5 << regs.CTRL_POSITION_SHIFT,
                  2 << regs.CTRL_ROLE_SHIFT, regs.CTRL_ENABLE | regs.CTRL_WIDTH_MASK, regs.CTRL_WIDTH_MASK):
        await bench.write(regs.CTRL, value, resp=SLVERR)
        await bench.expect(regs.CTRL, regs.CTRL_ENABLE, "CTRL after a refused role, position or width change")
    await bench.write(regs.CTRL, 0)
    await bench.write(regs.CTRL, 3 << regs.CTRL_ROLE_SHIFT | 5 << regs.CTRL_POSITION_SHIFT)
    await bench.expect(regs.CTRL, 3 << regs.CTRL_ROLE_SHIFT | 5 << regs.CTRL_POSITION_SHIFT)

    # a core reset restores every register
    await bench.reset_core()
    await check_reset_values(bench, table)

    # timebase read across a carry into TB_HI while running
    config = Config(irq_enable=regs.IRQ_IN_LATE)
    await bench.configure(config)
    load = (1 << 33) - 700 + int(rng.integers(0, 64))
    t_start = await bench.start_timebase(load)
    for _ in range(2):
        value, first, last = await bench.read_timebase()
        assert first <= value <= last, f"TB read {value:#x}, expected between {first:#x} and {last:#x}"
        await bench.until_tb(1 << 33)

    # staged register while running without an epoch
    await bench.write(regs.MODE, 2)
    await bench.expect(regs.MODE, 2)
    await bench.expect(regs.MODE_ACTIVE, 0, "MODE_ACTIVE after a shadow write while running")
    await bench.write(regs.MODE, 0)
    await bench.until_tb(t_start + 100)
    status = await bench.read(regs.STATUS)
    wanted = regs.STATUS_TB_RUNNING | regs.STATUS_RUNNING
    assert status & wanted == wanted, f"STATUS {status:#x}: expected TB_RUNNING and RUNNING after T_START"

    # a late beat sets IN_LATE
    present = bench.tb + 30
    bench.send([InBeat(present - 5, present, random_samples(rng, 1)[0], present - 5)])
    await bench.input_done()
    await bench.cycles(20)
    model = Run(config, load, t_start).model(bench, t_start + 64)
    assert model.counters["CNT_IN_LATE"] == 1
    soft(bench, check_counters, await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"]), model)
    soft(bench, check_irq, await bench.check_irq_line(), model)

    # W1C
    await bench.write(regs.CNT_IN_LATE, 0, resp=SLVERR)
    await bench.expect(regs.CNT_IN_LATE, 1, "CNT_IN_LATE after a refused write")
    await bench.write(regs.IRQ_STATUS, 0)
    await bench.expect(regs.IRQ_STATUS, regs.IRQ_IN_LATE, "IRQ_STATUS after writing 0")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_ALL & ~regs.IRQ_IN_LATE)
    await bench.expect(regs.IRQ_STATUS, regs.IRQ_IN_LATE, "IRQ_STATUS after writing 1 to the other bits")
    await bench.write(regs.IRQ_STATUS, regs.IRQ_IN_LATE)
    await bench.expect(regs.IRQ_STATUS, 0, "IRQ_STATUS after writing 1 to IN_LATE")
    assert await bench.check_irq_line() == 0
    await bench.expect(regs.CNT_IN_LATE, 1, "CNT_IN_LATE after clearing IN_LATE")


# full-rate traffic

async def check_every_frame_sent(bench, packets):
    """Stops the datapath, then every frame must have been sent and received with the MAC always ready.

    packets are those taken so far, and the rest are taken here.
    """
    await bench.stop_datapath()
    sent, drop, frames = (await read_counters(bench, ["CNT_PKT_SENT", "CNT_PKT_DROP", "CNT_FRAMES"])).values()
    received = len(packets) + len(bench.take_packets())
    assert drop == 0, f"CNT_PKT_DROP {drop} with the MAC always ready"
    assert sent == received, f"CNT_PKT_SENT {sent}, {received} packets received"
    assert frames == sent, f"CNT_FRAMES {frames}, CNT_PKT_SENT {sent}"


@bench_test(cycles=45000)
async def test_full_rate_bitexact(bench):
    rng = bench.rng
    coarse = rng.integers(0, 48, ANTENNAS)
    coarse[rng.choice(ANTENNAS, 2, replace=False)] = rng.integers(200, 256, 2)
    config = Config(mode=0, coarse=coarse, coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(1 << 32, 1 << 40))
    run = await bring_up(bench, config, bank, load)

    lead = int(rng.integers(1, 256))
    last = run.t_start + 64 * 313
    stamps = np.arange(first_stamp(bench, lead, 1, run), last + 64 + SLACK + lead)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size),
                      sparse_flags(rng, stamps.size, 0.003), (1, 200)))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP"])

    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    packets = bench.take_packets()
    soft(bench, check_stream, packets, model, run.t_start, last)
    soft(bench, check_timing, packets, 0)
    soft(bench, check_counters, counters, model)

    await check_every_frame_sent(bench, packets)


@bench_test(cycles=30000)
async def test_flags_and_missing(bench):
    rng = bench.rng
    config = Config(mode=1, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng),
                    scales=random_scales(rng), pwr_samples=500)
    bank = random_bank(rng, c0_samples=8)
    load = int(rng.integers(0, 1 << 48))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    lead = int(rng.integers(20, 400)) & ~1
    quiet = run.t_start + 2500
    last = run.t_start + 64 * 56
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    keep = np.ones(stamps.size, dtype=bool)
    early = np.flatnonzero((stamps > run.t_start - 200) & (stamps < quiet))
    keep[rng.choice(early, 24, replace=False)] = False
    for start in rng.choice(early[:-64], 6, replace=False):
        keep[start:start + int(rng.integers(2, 40))] = False
    flags = np.zeros(stamps.size, dtype=np.int64)
    single = rng.choice(early, 40, replace=False)
    flags[single] = 1 << rng.integers(0, ANTENNAS, single.size)
    flags[rng.choice(early, 6, replace=False)] = rng.integers(1, 1 << 16, 6)
    stamps, flags = stamps[keep], flags[keep]
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), flags, (1, 48)))

    # missing samples and flag counts, once the last gap has been read
    await bench.until_tb(quiet + 600)
    counters = await read_counters(bench, ["CNT_UNDERRUN", "CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"])
    flagcnt = [await bench.read(REGS.FLAGCNT(a)) for a in range(ANTENNAS)]

    # power, read in the middle of an integration
    period = config.pwr_samples
    while len(bench.accepted) % period != period // 8:
        await bench.cycles(1)
    written = len(bench.accepted)
    power = [await bench.read(REGS.POWER(p)) for p in range(APS)]
    assert len(bench.accepted) - written < period // 2, "power reads spanned an integration"
    power_model = run.model(bench, run.t_start + 64, bench.model_beats()[:written])

    await wait_frames(bench, run, last)
    model = run.model(bench, last + 64)
    assert model.counters["CNT_UNDERRUN"] > 0
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
    soft(bench, check_counters, counters, model)
    for a in range(ANTENNAS):
        assert flagcnt[a] == model.flagcnt[a], f"FLAGCNT[{a}]: read {flagcnt[a]}, model {model.flagcnt[a]}"
    for p in range(APS):
        assert power[p] == power_model.power[p], f"POWER[{p}]: read {power[p]}, model {power_model.power[p]}"


def bad_frames(rng, tb, n, lead_limit, kind):
    """One frame of one to three beats presented from TB tb, classified by the model."""
    if kind == "late":
        ts = ((tb - 1) // n) * n - n * int(rng.integers(0, 3))
    elif kind == "on time":
        ts = -(-tb // n) * n
    elif kind == "early":
        ts = -(-(tb + lead_limit) // n) * n + n * int(rng.integers(0, 3))
    elif kind == "last in time":
        ts = ((tb + lead_limit - 1) // n) * n
    else:
        ts = -(-(tb + 100) // n) * n + int(rng.integers(1, n))
    length = int(rng.integers(1, n))
    return [InBeat(ts + k * n, tb + k, random_samples(rng, 1)[0], ts, int(rng.integers(0, 1 << 16)) * (k == 0),
                   last=k == length - 1, first=k == 0, junk=int(rng.integers(0, 1 << 62))) for k in range(length)]


@bench_test(cycles=30000)
async def test_input_checks(bench):
    rng = bench.rng
    config = Config(mode=2, coarse=rng.integers(0, 16, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng),
                    irq_enable=REGS.IRQ_IN_LATE | REGS.IRQ_IN_EARLY | REGS.IRQ_IN_TS)
    bank = random_bank(rng, c0_samples=8)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    lead = int(rng.integers(100, 900))
    last = run.t_start + 64 * 60
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    good = stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 12))
    ends = [i for i, beat in enumerate(good) if beat.last and run.t_start - 500 < beat.tb < last - 500]
    chosen = set(int(i) for i in rng.choice(ends, 40, replace=False))
    kinds = ["late", "on time", "early", "last in time", "bad ts"]
    beats = []
    for index, beat in enumerate(good):
        beats.append(beat)
        if index in chosen:
            beats += bad_frames(rng, beat.tb + 1, n, 256 * n, kinds[len(beats) % len(kinds)])
    bench.send(beats)

    await wait_frames(bench, run, last)
    counters = await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN"])
    status = await bench.check_irq_line()
    model = run.model(bench, last + 64)
    for name in ("CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"):
        assert model.counters[name] > 0, f"stimulus: no beat counted in {name}"
    soft(bench, check_counters, counters, model)
    soft(bench, check_irq, status, model)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)


@bench_test(cycles=25000)
async def test_mac_backpressure(bench):
    rng = bench.rng
    config = Config(mode=1, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    ready = ReadyRecord(RandomReady(bench, 0.5, stall=100, stall_rate=0.002))
    bench.ready_policy = ready

    lead = int(rng.integers(0, 500)) & ~1
    last = run.t_start + 64 * 40
    stamps = np.arange(first_stamp(bench, lead, 2, run), last + 64 + SLACK + 400 + lead, 2)
    bench.send(stream(rng, stamps, 2, lead, random_samples(rng, stamps.size), sparse_flags(rng, stamps.size, 0.002)))
    await wait_frames(bench, run, last)
    first, _ = await write_ctrl_clear_of(bench, config.role << REGS.CTRL_ROLE_SHIFT, busy_phases(0, False))
    await bench.cycles(400)
    read_tb = bench.tb
    counters = await read_counters(bench, ["CNT_PKT_SENT", "CNT_PKT_DROP", "CNT_FRAMES"])
    status = await bench.read(REGS.IRQ_STATUS)

    # the MAC's TREADY, cycle by cycle, decides in the model which packets the FIFO drops
    model = chip_model(run, bench.model_beats(), first + 1, stop=first + 1, ready=ready.at, until=read_tb)
    assert fifo_drops_settled(model), "stimulus: the drops depend on where in the tail the fit check sits"
    packets = bench.take_packets()
    soft(bench, check_stream, packets, model, run.t_start, model.frames[-1].tick, drops=bool(model.dropped))
    received = [packet.tick for packet in packets]
    kept = [frame.tick for frame in model.packet_frames]
    assert received == kept, f"frames {sorted(set(kept) - set(received))} missing and " \
                             f"{sorted(set(received) - set(kept))} extra against the model's FIFO"
    soft(bench, check_counters, counters, model)
    soft(bench, check_irq, status, model)


@bench_test(cycles=25000)
async def test_long_stall_drop(bench):
    rng = bench.rng
    config = Config(mode=0, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng),
                    irq_enable=REGS.IRQ_PKT_DROP)
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    stall_from, stall_to = run.t_start + 512, run.t_start + 512 + 768
    ready = ReadyRecord(lambda cycle, tb: tb is None or not stall_from <= tb < stall_to)
    bench.ready_policy = ready

    lead = int(rng.integers(0, 256))
    last = run.t_start + 64 * 32
    stamps = np.arange(first_stamp(bench, lead, 1, run), last + 64 + SLACK + lead)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 300)))
    await wait_frames(bench, run, last)
    status = await bench.check_irq_line()
    first, _ = await write_ctrl_clear_of(bench, config.role << REGS.CTRL_ROLE_SHIFT, busy_phases(0, False))
    await bench.cycles(400)
    read_tb = bench.tb
    packets = bench.take_packets()
    counters = await read_counters(bench, ["CNT_PKT_SENT", "CNT_PKT_DROP", "CNT_FRAMES"])

    # the model's FIFO drops whole packets from the stall's TREADY, cycle by cycle
    model = chip_model(run, bench.model_beats(), first + 1, stop=first + 1, ready=ready.at, until=read_tb)
    assert model.dropped, f"stimulus: no packet dropped in a stall of {stall_to - stall_from} cycles"
    assert fifo_drops_settled(model), "stimulus: the drops depend on where in the tail the fit check sits"
    bench.log.info("model drops frames %s", [(tick - run.t_start) // 64 for tick in model.dropped])
    soft(bench, check_stream, packets, model, run.t_start, last, drops=True)
    received = [packet.tick for packet in packets]
    kept = [frame.tick for frame in model.packet_frames]
    assert received == kept, f"frames {[(t - run.t_start) // 64 for t in sorted(set(kept) - set(received))]} " \
                             f"missing and {[(t - run.t_start) // 64 for t in sorted(set(received) - set(kept))]} " \
                             f"extra against the model's FIFO (frame numbers from T_START)"
    soft(bench, check_counters, counters, model)
    soft(bench, check_irq, status, model)


@bench_test(cycles=30000)
async def test_core_reset_mid_traffic(bench):
    rng = bench.rng
    config = Config(mode=0, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    lead = int(rng.integers(0, 256))
    stamps = np.arange(first_stamp(bench, lead, 1, run), run.t_start + 2500)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 100)))

    # reset while a packet is on the stream
    await bench.until_tb(run.t_start + 64 * 12)
    while not 3 <= len(bench.partial) <= 12:
        await bench.cycles(1)
    reset_tb = bench.tb
    seen = {}

    async def sample(cycle):
        await ReadOnly()
        dut = bench.dut
        seen[cycle] = (str(dut.s_axil_arvalid.value), str(dut.s_axil_arready.value), str(dut.in_tready.value))

    def watch(cycle):
        if cycle == bench.release_cycle:
            cocotb.start_soon(sample(cycle))

    read = {}

    def first_cycle():
        read["task"] = cocotb.start_soon(bench.axil.read(REGS.ID, 4))
        beat = InBeat(0, None, random_samples(rng, 1)[0], 0, cycle=bench.cycle + 1)
        bench.send([beat])

    bench.watch.append(watch)
    await bench.reset_core(count=10, before_release=first_cycle)
    response = await read["task"]
    release = bench.release_cycle
    assert int(response.resp) == OKAY and int.from_bytes(response.data, "little") == REGS.ID_VALUE, \
        f"ID read in the first cycle after reset: {response}"
    assert seen[release] == ("1", "1", "1"), \
        f"first cycle after reset: (arvalid, arready, in_tready) = {seen[release]}, expected all 1"
    assert bench.accepted_raw[-1][0] == release, "input beat of the first cycle after reset not accepted"
    bench.watch.remove(watch)
    assert bench.cut_packets == 1, f"{bench.cut_packets} packets cut by the reset, expected 1"

    before = bench.take_packets()
    last = before[-1].tick
    assert last >= run.t_start + 64 * 8, f"frames up to {last} out before the reset at TB {reset_tb}"
    model = run.model(bench, last + 64, [b for b in bench.model_beats() if b.tb < reset_tb])
    soft(bench, check_stream, before, model, run.t_start, last)

    # everything back at reset, the beat of the first cycle discarded
    table = register_table()
    await check_reset_values(bench, table, [REGS.CTRL, REGS.STATUS, REGS.IRQ_STATUS, REGS.MODE_ACTIVE,
                                            REGS.CNT_IN_LATE, REGS.CNT_IN_EARLY, REGS.CNT_IN_TS, REGS.CNT_FRAMES,
                                            REGS.COARSE_DELAY(0), REGS.FARROW(11), REGS.TAIL_SCALE(3)])

    # restart
    bench.clear_accepted()
    config = Config(mode=1, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    lead = int(rng.integers(0, 256)) & ~1
    last = run.t_start + 64 * 24
    stamps = np.arange(first_stamp(bench, lead, 2, run), last + 64 + SLACK + lead, 2)
    bench.send(stream(rng, stamps, 2, lead, random_samples(rng, stamps.size), None, (1, 100)))
    await wait_frames(bench, run, last)
    soft(bench, check_stream, bench.take_packets(), run.model(bench, last + 64), run.t_start, last)


# probe

@bench_test(cycles=40000)
async def test_delay_probe(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=2)
    shape = (ANTENNAS, BEAMS)
    rate = rng.choice([-1, 1], shape) * rng.integers(3 << 29, (1 << 31) - 1, shape)
    c0 = rng.integers(-14 * 65536, 14 * 65536, shape)
    c0[:, 12:16] = rng.choice([-1, 1], (ANTENNAS, 4)) * rng.integers(16 * 65536, 22 * 65536, (ANTENNAS, 4))
    rate[:, 12:16] //= 64
    bank = Bank(c0=c0, c1=rate, c2=rng.integers(-(1 << 20), 1 << 20, shape), p0=rng.integers(0, 1 << 32, shape),
                p1=rng.integers(-(1 << 31), 1 << 31, shape), gains=rng.integers(-30000, 30000, (APS, 2)))
    load = (1 << 32) - 3000 + int(rng.integers(0, 512))
    await bench.configure(config, bank)
    t_start = await bench.start_timebase(load)
    switch_tick = t_start + 3 * 64 * config.n
    _, arm_tb = await bench.arm_switch(switch_tick)
    run = Run(config, load, t_start, [(arm_tb, switch_tick, bank)])

    # a pair probed again and again, random ones and beams 12 to 15, whose offsets are beyond 15 samples
    steady = (int(rng.integers(0, ANTENNAS)), int(rng.integers(0, 4)))
    probes = []
    tick = t_start + 40
    for index in range(18):
        antenna, slot = steady if index % 3 == 0 else (int(rng.integers(0, ANTENNAS)), int(rng.integers(0, 4)))
        await bench.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
        await bench.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
        await bench.write(regs.PROBE_ARM, regs.ARM)
        state = await bench.read(regs.PROBE_STATE)
        assert state & regs.PROBE_STATE_ARMED and not state & regs.PROBE_STATE_DONE, \
            f"probe {index}: PROBE_STATE {state:#x} after the arm for tick {tick}, TB {bench.tb}"
        await bench.until_tb(max(tick, bench.tb) + 120)
        state, fields = await read_probe(bench)
        assert state & regs.PROBE_STATE_DONE and not state & regs.PROBE_STATE_ARMED, \
            f"probe {index}: PROBE_STATE {state:#x} at TB {bench.tb} for tick {tick}, expected done"
        probes.append((index, antenna, slot, tick, fields))
        tick = bench.tb + int(rng.integers(60, 300))
        if index % 3 == 0:
            tick += 3 - tick % config.n

    # clamped offsets counted so far, checked once the model reaches this tick
    clamp_tb = bench.tb
    clamp_count = await bench.read(regs.CNT_CLAMP)

    # a tick already passed keeps the probe armed and the last capture
    await bench.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, bench.tb - 50)
    await bench.write(regs.PROBE_ARM, regs.ARM)
    await bench.cycles(200)
    state, fields = await read_probe(bench)
    assert state & regs.PROBE_STATE_ARMED and not state & regs.PROBE_STATE_DONE, \
        f"PROBE_STATE {state:#x} for a tick already passed, expected armed"
    assert fields == probes[-1][4], f"probe registers changed without a capture: {fields} after {probes[-1][4]}"

    await bench.cycles(300)
    model = run.model(bench, bench.tb - 256)

    # The rows of the last ticks before the read may not have reached the lanes
    # yet, so CNT_CLAMP lies between the model's counts of two spans of ticks.
    # 128 ticks is more than any pipeline depth of the core.
    reached = int(model.tick_clamps[:max(0, clamp_tb - 128 - model.t_start)].sum())
    issued = int(model.tick_clamps[:clamp_tb - model.t_start].sum())
    assert issued > 0, "stimulus: no clamped offset before the counter read"
    assert reached <= clamp_count <= issued, \
        f"CNT_CLAMP {clamp_count} at TB {clamp_tb}, model {reached} to {issued} for the ticks the rows can have reached"

    offsets = set()
    for index, antenna, slot, tick, got in probes:
        want = model.probe(antenna, slot, tick)
        names = ["context", "valid", "clamped"] + (["offset", "mu", "wx", "wy"] if want["valid"] else [])
        for name in names:
            assert got[name] == want[name], f"probe {index} (antenna {antenna}, slot {slot}, tick {tick}, beam " \
                                            f"{4 * want['context'] + slot}): {name} read {got[name]}, model {want[name]}"
        if (antenna, slot) == steady and want["valid"]:
            offsets.add(got["offset"])
    covered = [p for p in probes if model.probe(p[1], p[2], p[3])["clamped"]]
    assert len(offsets) > 1, f"stimulus: the offset of pair {steady} did not step ({offsets})"
    assert covered, "stimulus: no clamped probe"
    assert not all(p[4]["valid"] for p in probes), "stimulus: no probe before the first switch"


# table switches

@bench_test(cycles=30000)
async def test_table_switch_under_traffic(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=0, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng),
                    irq_enable=regs.IRQ_SWITCH_LATE)
    shape = (ANTENNAS, BEAMS)
    load = int(rng.integers(0, 1 << 40))
    t_start = 512 * (load // 512 + 3)
    blocks = 16
    switch_b = t_start + 64 * blocks
    switch_c = switch_b + 64 * blocks

    # the first bank drifts so that mu wraps just before the edge of switch_b, the second drifts back
    rate = rng.choice([-1, 1], shape) * (2.0 ** 40 / rng.uniform(600, 2000, shape)).astype(np.int64)
    whole = rng.integers(-8, 8, shape)
    samples = 64 * blocks
    at_edge = (whole * 65536 + np.sign(rate) * 131).astype(np.int64)
    c0_a = at_edge - np.round(rate * samples / 2.0 ** 24).astype(np.int64)
    bank_a = Bank(c0=c0_a, c1=rate, c2=0, p0=rng.integers(0, 1 << 32, shape), p1=rng.integers(-(1 << 31), 1 << 31, shape),
                  gains=rng.integers(-24000, 24000, (APS, 2)))
    tau_edge = (c0_a * 2 ** 24 + rate * samples) // 2 ** 24
    bank_b = Bank(c0=tau_edge, c1=-rate, c2=rng.integers(-(1 << 24), 1 << 24, shape), p0=rng.integers(0, 1 << 32, shape),
                  p1=rng.integers(-(1 << 31), 1 << 31, shape), gains=rng.integers(-24000, 24000, (APS, 2)))
    bank_c = random_bank(rng, c0_samples=6)

    run = await bring_up(bench, config, bank_a, load)
    lead = int(rng.integers(0, 256))
    last = switch_c + 64 * 8
    stamps = np.arange(first_stamp(bench, lead, 1, run), last + 64 + SLACK + lead)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 200)))

    await bench.until_tb(t_start + 20)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_TABLE_VALID and not status & regs.STATUS_SWITCH_PENDING, \
        f"STATUS {status:#x} after the first switch landed"
    bank_first = status & regs.STATUS_ACTIVE_BANK

    # second bank, with reserved fields written and read back as zero
    image = {a: w for a, w in bank_b.words().items() if a >= REGS.TBL_GAIN(0) or (a // 32) % BEAMS < 4}
    noisy = dict(image)
    for address in image:
        if address < 0x4000 and address % 32 == 16:
            noisy[address] |= int(rng.integers(1, 1 << 32)) << 32
        elif address % 32 == 24 or address >= 0x4000:
            noisy[address] |= int(rng.integers(1, 1 << 32)) << 32
    await bench.write_table(noisy)
    for pair in rng.choice(ANTENNAS, 6, replace=False) * BEAMS + rng.integers(0, 4, 6):
        base = 32 * int(pair)
        words, resp = await bench.read_table(base, 4)
        assert resp == OKAY and words == [image[base + 8 * i] for i in range(4)], \
            f"table pair {pair} read back {[hex(w) for w in words]}, written {[hex(image[base + 8 * i]) for i in range(4)]}"
    # refused table accesses change nothing
    base = 32 * (BEAMS * int(rng.integers(0, ANTENNAS)) + int(rng.integers(0, 4)))
    for data, size, what in ((b"\xa5" * 8, 2, "size 2"), (b"\x5a" * 4, 3, "wstrb 0x0f")):
        resp = await bench.write_table_raw(base, data, size)
        assert resp == SLVERR, f"table write with {what} answered {resp}, expected SLVERR"
    words, resp = await bench.read_table(base, 2)
    assert resp == OKAY and words == [image[base], image[base + 8]], \
        f"table pair at {base:#x} reads {[hex(w) for w in words]} after refused writes"
    _, resp = await bench.read_table(REGS.TBL_END, 1)
    assert resp == DECERR, f"table read at {REGS.TBL_END:#x} answered {resp}, expected DECERR"
    _, arm_b = await bench.arm_switch(switch_b)
    assert arm_b <= switch_b - 128 - 200
    run.switches.append((arm_b, switch_b, bank_b))

    # a table write and a second arm are refused while pending
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_SWITCH_PENDING, f"STATUS {status:#x} with a switch armed"
    await bench.write_table({0x0: 0x1234}, resp=SLVERR)
    await bench.write64(regs.SWITCH_LO, regs.SWITCH_HI, switch_b + 64 * 5)
    refused_tb, _ = await bench.write(regs.SWITCH_ARM, regs.ARM, resp=SLVERR)
    run.switches.append((refused_tb, switch_b + 64 * 5, bank_c))
    words, resp = await bench.read_table(0, 1)
    assert resp == OKAY and words[0] == image[0], f"pair 0 reads {words[0]:#x} after a refused write"

    await bench.until_tb(switch_b)
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_SWITCH_PENDING and status & regs.STATUS_ACTIVE_BANK != bank_first, \
        f"STATUS {status:#x} after the second switch landed"

    # third bank armed too late for switch_c, so it lands one block later
    await bench.write_bank(bank_c, 4)
    await bench.write64(regs.SWITCH_LO, regs.SWITCH_HI, switch_c)
    await bench.until_tb(switch_c - 112)
    arm_c = await bench.write(regs.SWITCH_ARM, regs.ARM)
    assert switch_c - 128 < arm_c[0] and arm_c[1] <= switch_c - 64, \
        f"stimulus: late arm written from TB {arm_c[0]} to {arm_c[1]}, outside ({switch_c - 128}, {switch_c - 64}]"
    run.switches.append((arm_c[1], switch_c, bank_c))
    await bench.until_tb(switch_c + 64 + 10)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_ACTIVE_BANK == bank_first and not status & regs.STATUS_SWITCH_PENDING, \
        f"STATUS {status:#x} after the late switch landed"

    await wait_frames(bench, run, last)
    irq = await bench.check_irq_line()
    model = run.model(bench, last + 64)
    assert not model.switches[2].accepted and model.switches[3].late and model.switches[3].landing == switch_c + 64
    soft(bench, check_irq, irq, model)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)


# tail role

async def local_run(bench, config, bank, load, beats_for, frames):
    run = await bring_up(bench, config, bank, load)
    bench.send(beats_for(run))
    last = run.t_start + 64 * (frames - 1)
    await wait_frames(bench, run, last)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    soft(bench, check_stream, packets, model, run.t_start, last)
    return run, model, packets


@bench_test(cycles=30000)
async def test_tail_role_local_only(bench):
    rng = bench.rng
    regs = REGS
    coarse, coefs, scales = rng.integers(0, 40, ANTENNAS), random_coefs(rng), random_scales(rng)
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    lead = int(rng.integers(0, 256))
    t_start = 512 * (load // 512 + 3)
    stamps = np.arange(t_start - 128, t_start + 64 * 16 + 2000)
    beats = stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 100))

    def beats_for(run):
        start = next(i for i, beat in enumerate(beats) if beat.first and beat.tb > bench.tb + 10)
        return beats[start:]

    single = Config(coarse=coarse, coefs=coefs, scales=scales)
    run, _, first = await local_run(bench, single, bank, load, beats_for, 12)
    soft(bench, check_timing, first, 0)

    await bench.reset_core()
    bench.clear_accepted()
    bench.take_packets()
    tail = Config(role=ROLE_TAIL, position=3, coarse=coarse, coefs=coefs, scales=scales, irq_enable=regs.IRQ_UP_MISSING)
    run, model, second = await local_run(bench, tail, bank, load, beats_for, 12)
    assert all(frame.up_missing and frame.chips == 1 for frame in model.frames)
    for one, other in zip(first, second):
        assert other.first_tb - one.first_tb == 256 * 3, \
            f"frame {one.tick}: first beat at TB {other.first_tb} in the tail role, {one.first_tb} in the single " \
            f"role, expected {256 * 3} cycles later"
    soft(bench, check_timing, second, 256 * 3)
    status = await bench.check_irq_line()
    soft(bench, check_irq, status, model)
    soft(bench, check_counters, await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"]), model)

    # a frame cut by the stop is never sent, so CNT_UP_MISSING does not count it
    ctrl = tail.role << REGS.CTRL_ROLE_SHIFT | tail.position << REGS.CTRL_POSITION_SHIFT
    first, _ = await write_ctrl_clear_of(bench, ctrl, busy_phases(tail.hold, True))
    await bench.cycles(1000)
    counters = await read_counters(bench, ["CNT_UP_MISSING", "CNT_FRAMES", "CNT_PKT_SENT", "CNT_PKT_DROP"])
    stopped = chip_model(run, bench.model_beats(), first + 1, stop=first + 1)
    later = bench.take_packets()
    soft(bench, check_stream, second + later, stopped, run.t_start, stopped.frames[-1].tick)
    received = [packet.tick for packet in second + later]
    assert received == [frame.tick for frame in stopped.frames], \
        f"frames {received[0]} to {received[-1]} sent, model {stopped.frames[0].tick} to {stopped.frames[-1].tick}"
    soft(bench, check_counters, counters, stopped)


async def tail_saturation(bench, width, mode):
    """Saturation counts of the tail against the model, on a full-scale tone and extreme scales."""
    rng = bench.rng
    scales = random_scales(rng, 6.0, 12.0)
    scales[0:8] = [0xFFFF | 8 << 16, 0xFFFF, 1 | 11 << 16, 3 | 12 << 16, 0x8000 | 31 << 16, 0x7FFF | 20 << 16,
                   0x4000 | 16 << 16, 2 | 12 << 16]
    antennas, _, aps = SHAPES[width]
    config = Config(mode=mode, width=width, coarse=np.zeros(antennas, dtype=np.int64), scales=scales)
    assert config.beams == 4, f"mode {mode} leaves some of the eight fixed scales unused"
    n = config.n
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, Bank(width=width), load)

    # one full-scale tone on every antenna and polarization
    lead = 64 * n
    stamps = np.arange(first_stamp(bench, lead, n, run), run.t_start + 64 * 24, n)
    phase = 2 * np.pi * 0.0371 * stamps
    full_scale = (1 << (width - 1)) - 1
    tone = np.stack([np.round(full_scale * np.cos(phase)), np.round(full_scale * np.sin(phase))], axis=-1)
    samples = np.broadcast_to(tone[:, None, :], (stamps.size, aps, 2))
    bench.send(stream(rng, stamps, n, lead, samples, None, (1, 300), width=width))

    last = run.t_start + 64 * 30
    await wait_frames(bench, run, last)
    sat = [await bench.read(REGS.SAT_CNT(i)) for i in range(64)]
    model = run.model(bench, last + 64)
    assert model.sat_cnt[:8].max() > 0 and (model.sat_cnt[:8] == 0).any(), \
        f"stimulus: saturation counts {model.sat_cnt[:8]}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
    for i in range(64):
        assert sat[i] == model.sat_cnt[i], f"SAT_CNT[{i}] (beam {i // 2} pol {'XY'[i % 2]}): read {sat[i]}, " \
                                           f"model {model.sat_cnt[i]}"


@bench_test(cycles=20000)
async def test_tail_saturation(bench):
    await tail_saturation(bench, 8, 0)


# epochs

def epoch_stamps(bench, lead, segments):
    """Stamps of consecutive segments [(start, end, n)], the first one from start or as soon as possible."""
    parts = []
    for index, (start, end, n) in enumerate(segments):
        if index == 0:
            start = max(start, first_stamp(bench, lead, n))
        parts.append(np.arange(start, end, n))
    return np.concatenate(parts)


async def write_shadows(bench, mode, coarse, coefs, scales, resp=OKAY):
    writes = [(REGS.MODE, mode)]
    writes += [(REGS.COARSE_DELAY(a), int(coarse[a])) for a in range(ANTENNAS)]
    writes += [(REGS.FARROW(i), int(value) & 0x3FFFF) for i, value in enumerate(np.ravel(coefs))]
    writes += [(REGS.TAIL_SCALE(i), int(value)) for i, value in enumerate(scales)]
    await bench.write_many(writes, resp)


async def arm_epoch(bench, tick, resp=OKAY):
    await bench.write64(REGS.EPOCH_LO, REGS.EPOCH_HI, tick)
    written = await bench.write(REGS.EPOCH_ARM, REGS.ARM, resp=resp)
    bench.log.info("epoch %d armed at TB %d, answered %s", tick, written[1], "OKAY" if resp == OKAY else "SLVERR")
    return written


async def wait_epoch_done(bench, tick, hold):
    """Polls EPOCH_PENDING and returns the TB at which it was first seen clear."""
    limit = tick + hold + SLACK
    await bench.until_tb(tick)
    while True:
        status = await bench.read(REGS.STATUS)
        if not status & REGS.STATUS_EPOCH_PENDING:
            bench.log.info("epoch %d no longer pending at TB %d", tick, bench.tb)
            return bench.tb
        assert bench.tb < limit, f"epoch {tick} still pending at TB {bench.tb}"


@bench_test(cycles=30000)
async def test_epoch_shadow_refused(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=0, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load, beams=8)

    new = dict(mode=1, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng), tail_scales=random_scales(rng))
    lead = int(rng.integers(0, 256)) & ~1
    stamps = np.arange(first_stamp(bench, lead, 1, run), run.t_start + 8000)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 64)))

    # arms refused for a tick off the 512 grid or too close
    epoch = 512 * -(-(bench.tb + 4096) // 512)
    await arm_epoch(bench, epoch + 64, resp=SLVERR)
    await arm_epoch(bench, 512 * -(-(bench.tb + 1024) // 512), resp=SLVERR)
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_EPOCH_PENDING, f"STATUS {status:#x} after refused arms"

    # mode 1 input from the epoch on
    await write_shadows(bench, new["mode"], new["coarse"], new["coefs"], new["tail_scales"])
    epoch = 512 * -(-(bench.tb + 2048 + 300) // 512)
    last = epoch + 64 * 12
    bench.truncate_input(epoch)
    later = np.arange(epoch, last + 64 + SLACK + lead, 2)
    bench.send(stream(rng, later, 2, lead, random_samples(rng, later.size), None, (1, 64)))
    _, arm_tb = await arm_epoch(bench, epoch)
    run.epochs.append((arm_tb, epoch, new))
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_EPOCH_PENDING, f"STATUS {status:#x} after the epoch arm"

    # while pending nothing staged can change
    await bench.write(regs.MODE, 3, resp=SLVERR)
    await bench.write(regs.COARSE_DELAY(3), int(new["coarse"][3]) ^ 0x55, resp=SLVERR)
    await bench.write(regs.FARROW(5), (int(new["coefs"].ravel()[5]) + 77) & 0x3FFFF, resp=SLVERR)
    await bench.write(regs.TAIL_SCALE(7), int(new["tail_scales"][7]) ^ 0x10001, resp=SLVERR)
    await bench.write(regs.EPOCH_LO, (epoch + 512) & MASK32, resp=SLVERR)
    await bench.write(regs.EPOCH_HI, 0x5A, resp=SLVERR)
    await bench.write(regs.EPOCH_ARM, regs.ARM, resp=SLVERR)
    await bench.expect(regs.MODE, 1)
    await bench.expect(regs.COARSE_DELAY(3), int(new["coarse"][3]))
    await bench.expect(regs.FARROW(5), signed(int(new["coefs"].ravel()[5]), 18) & MASK32)
    await bench.expect(regs.TAIL_SCALE(7), int(new["tail_scales"][7]))
    await bench.expect(regs.EPOCH_LO, epoch & MASK32)
    await bench.expect(regs.EPOCH_HI, epoch >> 32)
    await bench.expect(regs.MODE_ACTIVE, 0, "MODE_ACTIVE while the epoch is pending")

    await bench.until_tb(epoch)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_EPOCH_PENDING, f"STATUS {status:#x} at the epoch tick, before the tail reached it"
    done = await wait_epoch_done(bench, epoch, 0)
    await bench.expect(regs.MODE_ACTIVE, 1, "MODE_ACTIVE after the epoch")

    await wait_frames(bench, run, last)
    model = run.model(bench, last + 64)
    bench.log.info("epoch %d pending until TB %d, model %d", epoch, done, model.epochs[0].done_tb)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)


def pending_misreads(reads, model):
    """STATUS reads whose EPOCH_PENDING differs from the model in every TB the read can have sampled."""
    wrong = []
    for first, last, value in reads:
        expected = {model.pending_at(tb)[0] for tb in range(first, last + 1)}
        if len(expected) == 1 and bool(value & REGS.STATUS_EPOCH_PENDING) not in expected:
            wrong.append((first, last, bool(value & REGS.STATUS_EPOCH_PENDING)))
    return wrong


@bench_test(cycles=12000)
async def test_epoch_end_status(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=0, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)), beams=8)
    new = dict(mode=1, coarse=rng.integers(0, 32, ANTENNAS), coefs=random_coefs(rng), tail_scales=random_scales(rng))
    await write_shadows(bench, new["mode"], new["coarse"], new["coefs"], new["tail_scales"])
    epoch = 512 * -(-(bench.tb + 2048 + 200) // 512)
    _, arm_tb = await arm_epoch(bench, epoch)
    run.epochs.append((arm_tb, epoch, new))
    model = chip_model(run, bench.model_beats(), epoch + 128)
    done = model.epochs[0].done_tb

    # STATUS read back to back across the model's end
    await bench.until_tb(done - 24)
    reads = []
    while bench.tb < done + 24:
        first = bench.tb
        value = await bench.read(regs.STATUS)
        reads.append((first, bench.tb, value))
    spans = {last - first for first, last, _ in reads}
    assert reads[0][1] < done <= reads[-1][0], "stimulus: the reads do not reach both sides of the model's end"
    pending = [last for _, last, value in reads if value & regs.STATUS_EPOCH_PENDING]
    cleared = [first for first, _, value in reads if not value & regs.STATUS_EPOCH_PENDING]
    bench.log.info("epoch %d: EPOCH_PENDING last read set by TB %s, first read clear from TB %s, model ends it at "
                   "TB %d (E + %d), reads of %s cycles", epoch, max(pending, default=None),
                   min(cleared, default=None), done, done - epoch, sorted(spans))
    wrong = pending_misreads(reads, model)
    soft(bench, expect_none, wrong, f"EPOCH_PENDING against the model's end at TB {done}, (first TB, last TB, read) "
                                    f"of the reads that differ")
    await bench.expect(regs.MODE_ACTIVE, new["mode"], "MODE_ACTIVE after the epoch")


def expect_none(items, what):
    assert not items, f"{what}: {items[:4]}{' ...' if len(items) > 4 else ''} ({len(items)})"


def split_stream(rng, stamps, edges, *args):
    """Frames of random length that never straddle the epochs; args are the strides of each part, then the lead."""
    *strides, lead = args
    edges = [edges] if np.isscalar(edges) else list(edges)
    bounds = [-np.inf] + edges + [np.inf]
    beats = []
    for index, n in enumerate(strides):
        part = stamps[(stamps >= bounds[index]) & (stamps < bounds[index + 1])]
        beats += stream(rng, part, n, lead, random_samples(rng, part.size), None, (1, 64))
    return beats


@bench_test(cycles=60000)
async def test_mode_change_epoch(bench):
    rng = bench.rng
    regs = REGS
    bank = random_bank(rng)
    scales = random_scales(rng)
    for phase, lead in enumerate((0, 64, 255)):
        if phase:
            await bench.reset_core()
            bench.clear_accepted()
            bench.take_packets()
        config = Config(mode=0, coarse=rng.integers(0, 24, ANTENNAS), scales=scales)
        load = int(rng.integers(0, 1 << 40))
        # the tables keep their contents through a core reset
        run = await bring_up(bench, config, bank, load, beams=BEAMS, tables_kept=phase > 0)

        first = 512 * -(-(bench.tb + 2048 + 200) // 512)
        await bench.write(regs.MODE, 3)
        _, arm_tb = await arm_epoch(bench, first)
        run.epochs.append((arm_tb, first, dict(mode=3)))
        horizon = first + 8 * 4096
        stamps = epoch_stamps(bench, lead, [(first - 640, first, 1), (first, horizon, 8)])
        bench.send(split_stream(rng, stamps, first, 1, 8, lead))

        # back to mode 0 at the next epoch that can be armed
        await wait_epoch_done(bench, first, 0)
        await bench.expect(regs.MODE_ACTIVE, 3, f"MODE_ACTIVE after the epoch at {first}")
        # Arm the next epoch once row E has left the whole tail. An arm in the cycles
        # between the epoch end and that point is a case of its own.
        await bench.until_tb(first + out_latency() + 10)
        second = 512 * -(-(bench.tb + 2048 + 100) // 512)
        await bench.write(regs.MODE, 0)
        _, arm_tb = await arm_epoch(bench, second)
        run.epochs.append((arm_tb, second, dict(mode=0)))
        last = second + 64 * 10
        tail = np.arange(second, last + 64 + SLACK + lead)
        bench.truncate_input(second)
        bench.send(stream(rng, tail, 1, lead, random_samples(rng, tail.size), None, (1, 64)))
        await wait_epoch_done(bench, second, 0)
        await bench.expect(regs.MODE_ACTIVE, 0, f"MODE_ACTIVE after the epoch at {second}")

        await wait_frames(bench, run, last)
        model = run.model(bench, last + 64)
        soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
        counters = await read_counters(bench, ["CNT_IN_TS", "CNT_IN_LATE", "CNT_IN_EARLY"])
        soft(bench, check_counters, counters, model)


async def read_until_clear(bench, tick, hold):
    """Reads STATUS back to back from TB tick until EPOCH_PENDING reads clear.

    Returns the reads as (first TB, last TB, value).
    """
    limit = tick + hold + SLACK
    await bench.until_tb(tick)
    reads = []
    while True:
        first = bench.tb
        value = await bench.read(REGS.STATUS)
        reads.append((first, bench.tb, value))
        if not value & REGS.STATUS_EPOCH_PENDING:
            return reads
        assert bench.tb < limit, f"epoch {tick} still pending at TB {bench.tb}"


def log_differing_frames(bench, packets, model):
    """Logs, for every frame that differs from the model, each beat's differing fields."""
    expected = expected_packets(model)
    for packet in packets:
        if packet.tick not in expected:
            continue
        beats, n = expected[packet.tick]
        notes = [describe_beat(packet.tick, index, int(want), int(got), n, packet.width)
                 for index, (want, got) in enumerate(zip(beats, packet.beats)) if int(want) != int(got)]
        if notes:
            bench.log.info("frame %d (E + %d): %d beats differ: %s", packet.tick, packet.tick - model.epochs[0].tick,
                           len(notes), " | ".join(note[:600] for note in notes[:3]))


async def epoch_at_previous_end(bench, config, bank, beams, modes, make_stream, lead):
    """Two mode changes, the second epoch armed as soon as STATUS shows the first has ended.

    make_stream(rng, stamps, n, lead) gives the input beats of one mode.
    """
    rng = bench.rng
    regs = REGS
    old, new = modes
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load, beams=beams)

    first = 512 * -(-(bench.tb + 2048 + 200) // 512)
    await bench.write(regs.MODE, new)
    _, arm_tb = await arm_epoch(bench, first)
    run.epochs.append((arm_tb, first, dict(mode=new)))
    stamps = epoch_stamps(bench, lead, [(first - 640, first, 1 << old), (first, first + 4096 * 8, 1 << new)])
    bench.send(make_stream(rng, stamps[stamps < first], 1 << old, lead)
               + make_stream(rng, stamps[stamps >= first], 1 << new, lead))

    # Every write below is refused while the first epoch is pending, so they are
    # issued back to back from the first read that shows it clear.
    reads = await read_until_clear(bench, first, 0)
    ended = reads[-1][0]
    second = 512 * -(-(bench.tb + 2048 + 64) // 512)
    await bench.write(regs.MODE, old)
    _, arm_tb = await arm_epoch(bench, second)
    run.epochs.append((arm_tb, second, dict(mode=old)))
    bench.log.info("epoch %d seen clear from TB %d (E + %d), epoch %d armed by TB %d (E + %d)",
                   first, ended, ended - first, second, arm_tb, arm_tb - first)

    last = second + 64 * 10
    tail = np.arange(second, last + 64 + SLACK + lead, 1 << old)
    bench.truncate_input(second)
    bench.send(make_stream(rng, tail, 1 << old, lead))
    await wait_epoch_done(bench, second, 0)
    await bench.expect(regs.MODE_ACTIVE, old, f"MODE_ACTIVE after the epoch at {second}")

    await wait_frames(bench, run, last)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    bench.log.info("model: epoch %d ends at TB %d, epoch %d at TB %d", first, model.epochs[0].done_tb, second,
                   model.epochs[1].done_tb)
    soft(bench, expect_none, pending_misreads(reads, model), "EPOCH_PENDING against the model, (first TB, last TB, "
                                                             "read) of the reads that differ")
    soft(bench, check_stream, packets, model, run.t_start, last)
    log_differing_frames(bench, packets, model)

    # Counters and SAT_CNT move with every row while running, so they are compared after a
    # stop once the input has run out. The rows around the stop then have no input and
    # cannot saturate, and the stop cycle is the one within the write that fits.
    await bench.until_tb(int(tail[-1]) + 300)
    ctrl = await bench.read(regs.CTRL)
    stop_first, stop_last = await write_ctrl_clear_of(bench, ctrl & ~regs.CTRL_ENABLE, busy_phases(0, False))
    await bench.cycles(400)
    names = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_BF_SAT", "CNT_FRAMES",
             "CNT_PKT_SENT", "CNT_PKT_DROP"]
    counters = await read_counters(bench, names)
    sat = np.array([await bench.read(regs.SAT_CNT(i)) for i in range(64)])
    models = {tb: chip_model(run, bench.model_beats(), tb, stop=tb) for tb in range(stop_first, stop_last + 2)}
    fits = [tb for tb, stopped in models.items()
            if all(counters[name] == stopped.counters[name] for name in names)
            and np.array_equal(sat, stopped.sat_cnt)]
    bench.log.info("counters and SAT_CNT fit a stop at TB %s of %d to %d", fits, stop_first, stop_last + 1)
    if not fits:
        stopped = models[stop_first + 1]
        soft(bench, check_counters, counters, stopped)
        wrong = np.flatnonzero(sat != stopped.sat_cnt)
        soft(bench, expect_none, [(int(i), int(sat[i]), int(stopped.sat_cnt[i])) for i in wrong],
             f"SAT_CNT against the model stopped at TB {stop_first + 1}, (index, read, model)")


@bench_test(cycles=30000)
async def test_epoch_armed_at_previous_end(bench):
    rng = bench.rng
    config = Config(mode=0, coarse=rng.integers(0, 24, ANTENNAS), scales=random_scales(rng))

    def make_stream(rng, stamps, n, lead):
        return stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 64))

    await epoch_at_previous_end(bench, config, random_bank(rng), BEAMS, (0, 3), make_stream, 64)


# accuracy

async def fractional_delay_accuracy(bench, width, scale):
    """Fractional-delay error of the beams of mode 2, one mu step each, against float64."""
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(FD_BAND))
    config = Config(mode=2, width=width, coefs=coefs, scales=np.full(64, scale))
    steps = config.beams
    mu = np.array([(s * 65536) // steps + 65536 // (2 * steps) for s in range(steps)])
    _, table_beams, aps = SHAPES[width]
    bank = Bank(width=width, c0=np.tile(mu, table_beams // steps))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    # one period of the multitone repeats on every AP
    x = reference.multitone(FD_BAND, FD_LENGTH, seed=1, width=width)
    lead = 256
    origin = run.t_start
    stamps = np.arange(first_stamp(bench, lead, n, run), origin + n * (FD_LENGTH + 200), n)
    index = ((stamps - origin) // n) % FD_LENGTH
    samples = np.zeros((stamps.size, aps, 2), dtype=np.int64)
    samples[:, :, 0] = x.real[index][:, None]
    samples[:, :, 1] = x.imag[index][:, None]
    bench.send(stream(rng, stamps, n, lead, samples, None, (1, 64), width=width))

    settle = 64
    last = origin + n * (settle + FD_LENGTH) + 64
    await wait_frames(bench, run, last)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    soft(bench, check_stream, packets, model, run.t_start, last)
    assert model.sat_cnt.sum() == 0, "stimulus: output samples saturate"

    chip_db = fd_error_of_rows(packet_rows(packets), x, mu, origin, n, settle, scale=scale, width=width)
    float_db = reference.fd_error_db(coefs, FD_BAND, fixed=False, mu_steps=steps, length=FD_LENGTH, seed=1,
                                     width=width)
    bench.log.info("%d-bit fractional-delay error over %.2f of Nyquist: chip %.2f dB, float64 %.2f dB",
                   width, FD_BAND, chip_db, float_db)
    print(f"{width}-bit fractional-delay error: chip {chip_db:.2f} dB, float64 {float_db:.2f} dB")
    assert abs(chip_db - float_db) <= 1.0, f"chip error {chip_db:.2f} dB, float64 {float_db:.2f} dB, more than 1 dB apart"


async def beam_snr(bench, width, scale):
    """SNR of beam 0 on a noise-like point source, against a float64 delay-and-sum."""
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(SNR_BAND))
    samples, c0, beam, target = point_source(coefs, width=width)
    config = Config(mode=0, width=width, coefs=coefs, scales=np.full(64, scale))
    _, table_beams, aps = SHAPES[width]
    bank = Bank(width=width, c0=np.repeat(c0[:, None], table_beams, axis=1))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)

    origin = run.t_start
    settle = 256
    stamps = np.arange(first_stamp(bench, 8, 1, run), origin + settle + SNR_LENGTH + 600)
    index = (stamps - origin) % SNR_LENGTH
    data = np.zeros((stamps.size, aps, 2), dtype=np.int64)
    data[:, 0::2, 0] = samples.real[:, index].T
    data[:, 0::2, 1] = samples.imag[:, index].T
    bench.send(stream(rng, stamps, 1, 8, data, None, (1, 64), width=width))

    window = np.arange(origin + settle, origin + settle + SNR_LENGTH)
    last = window[-1] // 64 * 64
    await wait_frames(bench, run, last)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    soft(bench, check_stream, packets, model, run.t_start, last)
    rows = packet_rows(packets)
    chip = np.array([rows[t][0] for t in window])
    wrapped = (window - origin) % SNR_LENGTH
    chip_db = snr_db(chip, target[wrapped])
    float_db = snr_db(beam[wrapped], target[wrapped])
    bench.log.info("%d-bit beam SNR over %d antennas: chip %.3f dB, float64 delay-and-sum %.3f dB",
                   width, config.antennas, chip_db, float_db)
    print(f"{width}-bit beam SNR: chip {chip_db:.3f} dB, float64 {float_db:.3f} dB")
    assert abs(chip_db - float_db) <= 0.1, f"beam SNR of the chip {chip_db:.3f} dB, float64 {float_db:.3f} dB"


@bench_test(cycles=30000)
async def test_fractional_delay_accuracy(bench):
    await fractional_delay_accuracy(bench, 8, FD_SCALE)


@bench_test(cycles=20000)
async def test_beam_snr(bench):
    await beam_snr(bench, 8, SNR_SCALE)
