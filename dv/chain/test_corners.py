"""Corner cases of the chain: table switches at mu wraps, saturation, wrong settings that leave frames unmatched."""

import numpy as np

import ngp_cover
from chain_env import CHIPS, ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_env import (APS, ANTENNAS, BEAMS, REGS, check_stream, random_bank, random_samples, read_counters, read_probe,
                     stream)
from ngp_model.tables import Bank


# mu wrapping at a block edge while a table switch reverses the delay rate

def drifting_banks(rng, blocks):
    """Banks whose delay drifts so that mu wraps just before the block edge, then drifts back, then on again."""
    shape = (ANTENNAS, BEAMS)
    rate = rng.choice([-1, 1], shape) * (2.0 ** 40 / rng.uniform(600, 2000, shape)).astype(np.int64)
    whole = rng.integers(-8, 8, shape)
    samples = 64 * blocks
    at_edge = (whole * 65536 + np.sign(rate) * 131).astype(np.int64)
    c0_a = at_edge - np.round(rate * samples / 2.0 ** 24).astype(np.int64)
    tau_b = (c0_a * 2 ** 24 + rate * samples) // 2 ** 24
    tau_c = (tau_b * 2 ** 24 - rate * samples) // 2 ** 24

    def bank(c0, c1, c2=0):
        return Bank(c0=c0, c1=c1, c2=c2, p0=rng.integers(0, 1 << 32, shape), p1=rng.integers(-(1 << 31), 1 << 31, shape),
                    gains=rng.integers(-24000, 24000, (APS, 2)))

    return bank(c0_a, rate), bank(tau_b, -rate, rng.integers(-(1 << 24), 1 << 24, shape)), bank(tau_c, rate)


def wraps_before_edge(bank, antenna, beam, samples, window=8):
    """True when the whole part of the bank's delay changes in the last window samples before sample samples."""
    c0, c1, c2 = (int(getattr(bank, name)[antenna, beam]) for name in ("c0", "c1", "c2"))

    def whole(u):
        return ((c0 << 44) + u * (c1 << 20) + u * u * c2) >> 60

    return whole(samples - window) != whole(samples)


async def probe_once(chip, antenna, slot, tick):
    regs = REGS
    await chip.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
    await chip.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
    await chip.write(regs.PROBE_ARM, regs.ARM)
    assert chip.tb < tick, f"stimulus: probe for tick {tick} armed at TB {chip.tb}"
    await chip.until_tb(tick + 120)
    state, fields = await read_probe(chip)
    assert state & regs.PROBE_STATE_DONE, f"PROBE_STATE {state:#x} at TB {chip.tb} for tick {tick}, expected done"
    return antenna, slot, tick, fields


async def mu_wrap_switch(bench, mode, blocks):
    import cocotb
    rng = bench.rng
    n = 1 << mode
    bench.probing = False
    configs = [chip_settings(bench, index, mode, rng, coarse_limit=24) for index in range(CHIPS)]
    banks = [drifting_banks(rng, blocks) for _ in range(CHIPS)]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, [b[0] for b in banks], load)
    t_start = runs[0].t_start
    edges = [t_start + 64 * n * blocks, t_start + 2 * 64 * n * blocks]
    last = edges[1] + 64 * max(8, 2 * n)
    send_traffic(bench, runs, last + 64 + SLACK, rng)

    # at each edge one chip probes a sample just before it, the others the first samples after it
    captures = [[] for _ in range(CHIPS)]

    async def edge_probe(index, turn, edge, bank):
        chip = bench.chips[index]
        await chip.write_bank(bank, 4 * n)
        _, arm_tb = await chip.arm_switch(edge)
        assert arm_tb <= edge - 64 * n - 64, f"stimulus: switch armed at TB {arm_tb} for {edge}"
        runs[index].switches.append((arm_tb, edge, bank))
        antenna, slot = int(rng.integers(0, ANTENNAS)), int(rng.integers(0, 4))
        tick = edge + n * (-2, 0, 1)[(index + turn) % 3] + int(rng.integers(0, n))
        captures[index].append(await probe_once(chip, antenna, slot, tick))

    for turn, edge in enumerate(edges):
        await bench.until_tb(max(bench.tb, edge - 64 * n * blocks + 64 * n + 20))
        tasks = [cocotb.start_soon(edge_probe(index, turn, edge, banks[index][turn + 1])) for index in range(CHIPS)]
        for task in tasks:
            await task
    bench.probing = True
    bench.start_probes(edges[1])

    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)

    for index, model in enumerate(models):
        for turn, (antenna, slot, tick, got) in enumerate(captures[index]):
            want = model.probe(antenna, slot, tick)
            assert want["valid"], f"stimulus: no valid table at tick {tick}"
            wrong = [name for name in ("context", "offset", "mu", "wx", "wy") if got[name] != want[name]]
            for name in wrong[:1]:
                bench.finding(f"{ROLE_NAMES[index]} probe (antenna {antenna}, slot {slot}, tick {tick}): "
                              f"{name} read {got[name]}, model {want[name]}")
            old, new = banks[index][turn], banks[index][turn + 1]
            beam = 4 * got["context"] + slot
            if not wrong and np.sign(old.c1[antenna, beam]) != np.sign(new.c1[antenna, beam]) \
                    and wraps_before_edge(old, antenna, beam, 64 * blocks):
                ngp_cover.mu_wrap_switch(mode)


@chain_test(cycles=14000)
async def test_mu_wrap_switch_mode0(bench):
    await mu_wrap_switch(bench, 0, 24)


@chain_test(cycles=20000)
async def test_mu_wrap_switch_mode3(bench):
    # eight blocks leave time to write a whole bank of 32 beams before each edge
    await mu_wrap_switch(bench, 3, 8)


# saturation

@chain_test(cycles=10000)
async def test_tail_saturation(bench):
    rng = bench.rng
    configs = [bench.config(index, mode=0) for index in range(CHIPS)]
    scales = configs[2].scales
    scales[0:8] = [0xFFFF | 10 << 16, 0xFFFF, 1 | 13 << 16, 3 | 14 << 16, 0x8000 | 31 << 16, 0x7FFF | 22 << 16,
                   0x4000 | 18 << 16, 2 | 14 << 16]
    configs[2].scales = scales
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, [Bank() for _ in range(CHIPS)], load)
    t_start = runs[0].t_start

    # one full-scale tone on every antenna of every chip, in phase
    def tone(index, stamps):
        phase = 2 * np.pi * 0.0371 * stamps
        values = np.stack([np.round(127 * np.cos(phase)), np.round(127 * np.sin(phase))], axis=-1)
        return np.broadcast_to(values[:, None, :], (stamps.size, APS, 2))

    send_traffic(bench, runs, t_start + 64 * 24, rng, flag_rate=0.0, lengths=(1, 300), samples=tone)
    last = t_start + 64 * 30
    await bench.wait_frames(last)
    sat = [await bench.tail.read(REGS.SAT_CNT(i)) for i in range(64)]
    quiet = [[await chip.read(REGS.SAT_CNT(i)) for i in range(0, 64, 9)] for chip in bench.chips[:2]]
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    counts = sum((frame_saturation(models[2], frame) for frame in sent[2]), np.zeros(64, dtype=np.int64))
    assert counts[:8].max() > 0 and (counts[:8] == 0).any(), f"stimulus: saturation counts {counts[:8]}"
    assert all(frame.chips == 3 for frame in expected.frames), "stimulus: not every frame summed"
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    for i in range(64):
        if sat[i] != counts[i]:
            bench.finding(f"tail SAT_CNT[{i}] (beam {i // 2} pol {'XY'[i % 2]}): read {sat[i]}, model {counts[i]}")
    for index, values in enumerate(quiet):
        if any(values):
            bench.finding(f"{ROLE_NAMES[index]}: SAT_CNT {values}, expected none outside the tail")


def frame_saturation(tail_model, frame):
    _, saturated = tail_model._tail(frame)
    return saturated


# settings that leave upstream frames unmatched

async def local_run(bench, mode, frames, loads=None):
    """Full traffic with each chip's timebase loaded from loads (all the same by default)."""
    import cocotb
    from cocotb.triggers import FallingEdge
    rng = bench.rng
    configs = [chip_settings(bench, index, mode, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    load = int(rng.integers(1 << 20, 1 << 40))
    offsets = loads or [0] * CHIPS
    await bench.configure(configs, banks)

    async def arm(chip, value):
        ctrl = await chip.read(REGS.CTRL)
        await chip.write(REGS.CTRL, ctrl | REGS.CTRL_ENABLE)
        await chip.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
        await chip.write(REGS.TB_ARM, REGS.ARM)

    tasks = [cocotb.start_soon(arm(chip, load + offset)) for chip, offset in zip(bench.chips, offsets)]
    for task in tasks:
        await task
    head = bench.head
    head.load_value = load + offsets[0]
    head.sync_request = True
    while head.sync_request:
        await FallingEdge(bench.dut.clk)
    for chip, offset in zip(bench.chips, offsets):
        chip.load_value = load + offset
        chip.load_cycle = head.sync_cycle
    await bench.cycles(3)
    from chain_env import ChipRun
    runs = [ChipRun(config, load + offset, 512 * ((load + offset) // 512 + 3)) for config, offset in
            zip(configs, offsets)]
    for chip, run, bank in zip(bench.chips, runs, banks):
        _, arm_tb = await chip.arm_switch(run.t_start)
        run.switches.append((arm_tb, run.t_start, bank))
    first = runs[-1].t_start
    last = first + 64 * (frames - 1)
    bench.start_probes(first)
    for chip, run in zip(bench.chips, runs):
        n = run.config.n
        lead = int(rng.integers(0, 200)) * n
        stamps = np.arange(max(-(-(chip.tb + 40 + lead) // n) * n, run.t_start - n * 100),
                           last + 64 + SLACK + lead + 512, n)
        chip.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 200)))
    return runs, first, last


@chain_test(cycles=12000, positions=(0, 1, 1))
async def test_wrong_position(bench):
    """The tail set to the middle's position rejects every middle frame by its header."""
    runs, first, last = await local_run(bench, 1, 32)
    await bench.wait_frames(last)
    names = ["CNT_RX_CRC", "CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_STALE"]
    # The counter may lag the lane-level model by the receiver's verdict and the
    # event crossing, so it must hold at least what the model had rejected a
    # frame period before the read
    receiver = bench.links[1].expected
    rejected_earlier = len(receiver.rejected)
    await bench.cycles(64)
    rejected_before = len(receiver.rejected)
    counters = await read_counters(bench.tail, names)
    rejected_after = len(receiver.rejected)
    status = await bench.tail.read(REGS.STATUS)
    models = bench.models(runs, last + 64)
    sent_ticks = [frame.tick for frame in bench.checkers[1].frames]
    lost = {(1, tick) for tick in sent_ticks}
    sent, expected = bench.expectation(models, lost)
    bench.soft(check_stream, bench.tail.packets, expected, first, last)
    check_sent_frames(bench, sent, first, last)
    assert rejected_before >= 32 and not receiver.committed, \
        f"stimulus: the receiver model rejected {rejected_before} frames and committed {len(receiver.committed)}"
    if not rejected_earlier <= counters["CNT_RX_CRC"] <= rejected_after or counters["CNT_UP_MATCH"]:
        bench.finding(f"tail at the middle's position: counters {counters}, receiver model rejected "
                      f"{rejected_earlier} to {rejected_after}")
    bench.log.info("wrong position: tail STATUS %#x, counters %s", status, counters)


@chain_test(cycles=12000)
async def test_stale_status(bench):
    """The head's timebase loaded 256 ticks behind: every frame reaches the middle stale, and UP_STALE is set."""
    runs, first, last = await local_run(bench, 0, 32, loads=[-256, 0, 0])
    await bench.wait_frames(last)
    names = ["CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_RX_CRC"]
    counters = [await read_counters(chip, names) for chip in bench.chips[1:]]
    statuses = [await chip.read(REGS.STATUS) for chip in bench.chips[1:]]
    models = bench.models(runs, last + 64)
    lost = {(0, frame.tick) for frame in bench.checkers[0].frames}
    sent, expected = bench.expectation(models, lost)
    bench.soft(check_stream, bench.tail.packets, expected, first, last)
    if not statuses[0] & REGS.STATUS_UP_STALE:
        bench.finding(f"middle: STATUS {statuses[0]:#x} without UP_STALE, counters {counters[0]}")
    if counters[0]["CNT_UP_STALE"] < 16 or counters[0]["CNT_UP_MATCH"]:
        bench.finding(f"middle: counters {counters[0]}, expected every head frame stale")
    if statuses[1] & REGS.STATUS_UP_STALE or counters[1]["CNT_UP_STALE"]:
        bench.finding(f"tail: STATUS {statuses[1]:#x}, counters {counters[1]}, expected no stale frame")
