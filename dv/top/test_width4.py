"""Top-level tests with 4-bit input, where one chip beams 32 antennas."""

import numpy as np

from ngp_ctrl_write import busy_phases
from ngp_env import (APS, NARROW_ANTENNAS, NARROW_APS, NARROW_BEAMS, REGS, SLVERR, Config, InBeat,
                     check_counters, check_stream, out_latency, power_address, random_bank, random_coefs,
                     random_samples, random_scales, read_counters, read_probe, soft, sparse_flags, stream)
from ngp_model import engine, farrow, lane
from ngp_model.tables import Bank
from ngp_runs import chip_model, write_ctrl_clear_of
from test_start_stop import COUNTERS, check_packets, late_count_stop
from test_top import (SLACK, Run, arm_epoch, beam_snr, bench_test, bring_up, check_every_frame_sent, check_timing,
                      epoch_at_previous_end, epoch_stamps, first_stamp, fractional_delay_accuracy, tail_saturation,
                      wait_epoch_done, wait_frames)

WIDTH = 4

# about 20,000 core cycles from the load to the last packet
FRAMES = 290

# Output gains for 32 antennas of 4-bit input, whose step gives 2048 at a lane
FD_SCALE_4BIT = 10 | 16 << 16
SNR_SCALE_4BIT = 20 | 16 << 16

INPUT_COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_BF_SAT"]


def largest_branch_output(coefs):
    """Largest 4-bit branch output any input can give, in input steps."""
    return 8 * np.abs(np.asarray(coefs)).sum(axis=1).max() / 65536


def quiet_coefs(rng):
    """A random coefficient set whose 4-bit outputs stay inside 64 steps for every input.

    The counters are read while input still flows past the last compared frame, so
    CNT_BF_SAT can only be compared when nothing saturates.
    """
    coefs = random_coefs(rng)
    while largest_branch_output(coefs) >= 64:
        coefs //= 2
    return coefs


def can_saturate(coefs):
    """Whether any 4-bit input can clamp a branch output, from the extreme tap sums of each branch."""
    h = np.asarray(coefs, dtype=np.int64)
    extremes = np.stack([np.maximum(7 * h, -8 * h).sum(axis=1), np.minimum(7 * h, -8 * h).sum(axis=1)])
    return bool(farrow.narrow_half(extremes)[1].any())


def narrow_config(rng, mode, coarse_limit=48, **settings):
    coarse = rng.integers(0, coarse_limit, NARROW_ANTENNAS)
    settings.setdefault("coefs", quiet_coefs(rng))
    settings.setdefault("scales", random_scales(rng))
    return Config(mode=mode, width=WIDTH, coarse=coarse, **settings)


def narrow_stream(rng, stamps, n, lead, samples=None, flag_rate=0.0, frame_lengths=(1, 200)):
    samples = random_samples(rng, stamps.size, WIDTH) if samples is None else samples
    return stream(rng, stamps, n, lead, samples, sparse_flags(rng, stamps.size, flag_rate, WIDTH),
                  frame_lengths, width=WIDTH)


# throughput and exactness

async def full_rate(bench, mode):
    rng = bench.rng
    config = narrow_config(rng, mode)
    config.coarse[rng.choice(NARROW_ANTENNAS, 4, replace=False)] = rng.integers(200, 256, 4)
    bank = random_bank(rng, width=WIDTH)
    load = int(rng.integers(1 << 32, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    lead = int(rng.integers(1, 256)) * n
    last = run.t_start + 64 * (FRAMES - 1)
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    bench.send(narrow_stream(rng, stamps, n, lead, flag_rate=0.003))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, INPUT_COUNTERS)

    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    packets = bench.take_packets()
    assert all(packet.width == WIDTH for packet in packets), "packets of 8-bit layout with 4-bit input"
    soft(bench, check_stream, packets, model, run.t_start, last)
    soft(bench, check_timing, packets, 0)
    soft(bench, check_counters, counters, model)

    await check_every_frame_sent(bench, packets)
    saturated = (await read_counters(bench, ["CNT_BF_SAT"]))["CNT_BF_SAT"]

    # The model runs to the last frame only, but no input can saturate this set, so its
    # count holds up to the stop
    assert not can_saturate(config.coefs), "stimulus: the coefficient set can saturate"
    assert saturated == model.counters["CNT_BF_SAT"], \
        f"CNT_BF_SAT {saturated} after the stop, model {model.counters['CNT_BF_SAT']}"
    bench.log.info("4-bit input, mode %d: %d packets compared", mode, len(packets))


@bench_test(cycles=45000)
async def test_width4_full_rate_mode0(bench):
    await full_rate(bench, 0)


@bench_test(cycles=30000)
async def test_width4_full_rate_mode1(bench):
    await full_rate(bench, 1)


@bench_test(cycles=30000)
async def test_width4_full_rate_mode2(bench):
    await full_rate(bench, 2)


@bench_test(cycles=30000)
async def test_width4_full_rate_mode3(bench):
    await full_rate(bench, 3)


# coarse delays of the two halves of a buffer

@bench_test(cycles=20000)
async def test_width4_halves_at_coarse_extremes(bench):
    rng = bench.rng
    coarse = np.zeros(NARROW_ANTENNAS, dtype=np.int64)
    # antennas 0 to 7 at 0 and their partners at 255, antennas 8 to 15 the reverse
    coarse[16:24] = 255
    coarse[8:16] = 255
    config = Config(mode=0, width=WIDTH, coarse=coarse, coefs=quiet_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng, c0_samples=6.0, width=WIDTH)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)

    # input from the first stamp the run can use, so the late halves start from missing samples
    lead = int(rng.integers(1, 256))
    last = run.t_start + 64 * 12
    stamps = np.arange(first_stamp(bench, lead, 1), last + 64 + SLACK + lead)
    bench.send(narrow_stream(rng, stamps, 1, lead, flag_rate=0.01))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, INPUT_COUNTERS)

    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    stats = [model.frame_stats[f]["underrun"] for f in range(run.t_start, last + 64, 64)]
    assert stats[0] > 0 and stats[-1] == 0, f"stimulus: missing samples per frame {stats}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
    soft(bench, check_counters, counters, model)


# saturation of the 4-bit branch outputs

def saturating_config(rng, scales):
    """Mode 1 with a coefficient set whose branch 1 gains nearly 16 over the taps and branch 2
    exactly 8, so that a run of -8 gives -128 steps on branch 1 and exactly -64 steps, which
    fits, on branch 2."""
    coefs = random_coefs(rng, 1 << 12)
    coefs[0] = [0, 0, 0, 65536, 0, 0, 0, 0]
    coefs[1] = (1 << 17) - 1
    coefs[2] = 65536
    return Config(mode=1, width=WIDTH, coarse=rng.integers(0, 8, NARROW_ANTENNAS), coefs=coefs, scales=scales)


async def saturating_bring_up(bench):
    """Brings up the saturating configuration with 4-bit tables and a random timebase load."""
    rng = bench.rng
    config = saturating_config(rng, np.full(64, 1 | 20 << 16))
    bank = random_bank(rng, c0_samples=4.0, width=WIDTH)
    load = int(rng.integers(0, 1 << 40))
    return await bring_up(bench, config, bank, load)


def loud_samples(rng, stamps, window):
    """Small input, with full-scale runs of -8 and 7 on twelve APs inside the window."""
    samples = rng.integers(-1, 1, (stamps.size, NARROW_APS, 2))
    loud = rng.choice(NARROW_APS, 12, replace=False)
    level = np.where(np.arange(stamps.size) // 12 % 2, 7, -8)
    for ap in loud:
        samples[window, ap, 0] = level[window]
        samples[window, ap, 1] = -level[window] - 1
    return samples


@bench_test(cycles=20000)
async def test_width4_filter_saturation(bench):
    rng = bench.rng
    run = await saturating_bring_up(bench)
    config = run.config
    n = config.n

    lead = 64 * n
    last = run.t_start + 64 * 16
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    window = (stamps >= run.t_start + 64 * 4) & (stamps < run.t_start + 64 * 9)
    samples = loud_samples(rng, stamps, window)
    bench.send(narrow_stream(rng, stamps, n, lead, samples, frame_lengths=(1, 64)))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, INPUT_COUNTERS)

    model = run.model(bench, last + 64)
    assert model.counters["CNT_BF_SAT"] > 0, "stimulus: no 4-bit output saturated"
    assert np.abs(config.coefs).sum(axis=1).max() / 65536 < 64, "stimulus: the small input can saturate"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
    soft(bench, check_counters, counters, model)
    bench.log.info("CNT_BF_SAT %d, model %d", counters["CNT_BF_SAT"], model.counters["CNT_BF_SAT"])


def late_in_hole(rng, stamps, n, lead, samples, hole):
    """4-bit input in which the beats due in the hole of TBs give way to late beats, one a cycle.

    CNT_IN_LATE then tells the stop cycle of a write inside the hole to the cycle. The stamps
    left out are read only after the stop.
    """
    kept = (stamps - lead < hole[0]) | (stamps - lead >= hole[1])
    beats = narrow_stream(rng, stamps[kept], n, lead, samples[kept], frame_lengths=(1, 64))
    split = next(index for index, beat in enumerate(beats) if beat.tb >= hole[1])
    late = [InBeat(stamp, tb, np.zeros((NARROW_APS, 2)), stamp, width=WIDTH)
            for tb in range(*hole) for stamp in [(tb - 4) // n * n]]
    return beats[:split] + late + beats[split:]


@bench_test(cycles=30000)
async def test_width4_filter_saturation_stop(bench):
    rng = bench.rng
    run = await saturating_bring_up(bench)
    config = run.config
    n = config.n

    # loud from frame 4 until well after the stop
    lead = 64 * n
    stop_tick = run.t_start + 64 * 12
    hole = (stop_tick - 16, stop_tick + 48)
    stamps = np.arange(first_stamp(bench, lead, n, run), stop_tick + 4000, n)
    samples = loud_samples(rng, stamps, stamps >= run.t_start + 64 * 4)
    bench.send(late_in_hole(rng, stamps, n, lead, samples, hole))

    await bench.until_tb(stop_tick)
    stop_first, stop_last = await write_ctrl_clear_of(bench, config.ctrl, busy_phases(0, False))
    bench.log.info("ENABLE cleared by a write from TB %d to %d", stop_first, stop_last)
    assert hole[0] < stop_first and stop_last + 1 < hole[1], f"stimulus: the write is outside the late beats {hole}"
    names = COUNTERS + ["CNT_BF_SAT"]
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, names)
    await bench.cycles(1500)
    assert bench.pending_index < len(bench.pending), "stimulus: the input ended before the second read"
    again = await read_counters(bench, names)

    # The input checks are made in the cycle that takes the beat, so CNT_IN_LATE gives the stop
    # cycle
    models = {tb: chip_model(run, bench.model_beats(), tb, stop=tb) for tb in range(stop_first - 1, stop_last + 4)}
    stop = late_count_stop(models, counters, stop_first, stop_last)
    model = models[stop]
    near = [models[stop - n].counters["CNT_BF_SAT"], models[stop + n].counters["CNT_BF_SAT"]]
    assert model.counters["CNT_BF_SAT"] not in near, \
        f"stimulus: CNT_BF_SAT of the model is {model.counters['CNT_BF_SAT']} a sample either side of the stop"
    check_packets(bench, packets, model, run.t_start)
    soft(bench, check_counters, counters, model)
    soft(bench, check_counters, again, model)
    bench.log.info("stopped at TB %d: CNT_BF_SAT %d, then %d, model %d (%d and %d a sample before and after)", stop,
                   counters["CNT_BF_SAT"], again["CNT_BF_SAT"], model.counters["CNT_BF_SAT"], *near)


# power and flag counts of 64 APs and 32 antennas

@bench_test(cycles=15000)
async def test_width4_power_and_flags(bench):
    rng = bench.rng
    config = narrow_config(rng, 1, coarse_limit=16, pwr_samples=int(rng.integers(5, 40)))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, random_bank(rng, width=WIDTH), load)
    n = config.n

    lead = 32 * n
    stamps = np.arange(first_stamp(bench, lead, n, run), run.t_start + 64 * 8, n)
    bench.send(narrow_stream(rng, stamps, n, lead, flag_rate=0.2, frame_lengths=(1, 32)))
    await bench.input_done()
    await bench.cycles(200)
    power = [await bench.read(power_address(p)) for p in range(NARROW_APS)]
    flags = [await bench.read(REGS.FLAGCNT(a)) for a in range(NARROW_ANTENNAS)]

    model = run.model(bench, run.t_start + 64 * 8)
    assert model.flagcnt[16:].sum() > 0 and model.power[APS:].sum() > 0, "stimulus: upper APs and antennas idle"
    wrong = [f"POWER[{p}]: read {power[p]}, model {model.power[p]}" for p in range(NARROW_APS)
             if power[p] != model.power[p]]
    wrong += [f"FLAGCNT[{a}]: read {flags[a]}, model {model.flagcnt[a]}" for a in range(NARROW_ANTENNAS)
              if flags[a] != model.flagcnt[a]]
    assert not wrong, "; ".join(wrong[:6]) + (f" and {len(wrong) - 6} more" if len(wrong) > 6 else "")


# accuracy against float64

@bench_test(cycles=30000)
async def test_width4_fractional_delay_accuracy(bench):
    await fractional_delay_accuracy(bench, WIDTH, FD_SCALE_4BIT)


@bench_test(cycles=20000)
async def test_width4_beam_snr(bench):
    await beam_snr(bench, WIDTH, SNR_SCALE_4BIT)


# the width in CTRL

@bench_test(cycles=40000)
async def test_width4_write_while_running(bench):
    rng = bench.rng
    regs = REGS
    config = narrow_config(rng, 1, coarse_limit=16)
    load = int(rng.integers(1 << 20, 1 << 40))
    run = await bring_up(bench, config, random_bank(rng, width=WIDTH), load)
    n = config.n
    lead = 48 * n
    last = run.t_start + 64 * 10
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    bench.send(narrow_stream(rng, stamps, n, lead, flag_rate=0.01))

    # a CTRL write that changes the width is refused while running, with or without other changes
    await bench.until_tb(run.t_start + 64 * 3)
    running = config.ctrl | regs.CTRL_ENABLE
    await bench.expect(regs.CTRL, running)
    for value in (running & ~regs.CTRL_WIDTH_MASK, (running & ~regs.CTRL_WIDTH_MASK) | 1 << regs.CTRL_ROLE_SHIFT,
                  config.ctrl & ~regs.CTRL_WIDTH_MASK):
        await bench.write(regs.CTRL, value, resp=SLVERR)
        await bench.expect(regs.CTRL, running, "CTRL after a refused width change")
    await bench.write(regs.CTRL, running)

    await wait_frames(bench, run, last)
    model = run.model(bench, last + 64)
    packets = bench.take_packets()
    soft(bench, check_stream, packets, model, run.t_start, last)
    await bench.input_done()

    # stopped, the width changes, and the 8-bit run that follows reads none of the 4-bit entries
    await bench.stop_datapath()
    await bench.write(regs.CTRL, config.ctrl & ~regs.CTRL_WIDTH_MASK)
    await bench.expect(regs.CTRL, config.ctrl & ~regs.CTRL_WIDTH_MASK)
    wide = Config(mode=config.mode, coarse=config.coarse[:16], coefs=config.coefs, scales=config.scales)
    bank = random_bank(rng)
    await bench.write_bank(bank, wide.beams)
    bench.take_packets()
    bench.clear_accepted()
    again = bench.tb + 100 + int(rng.integers(0, 512))
    t_start = await bench.start_timebase(again)
    _, arm_tb = await bench.arm_switch(t_start)
    restart = Run(wide, again, t_start, [(arm_tb, t_start, bank)])

    last = t_start + 64 * 6
    stamps = np.arange(first_stamp(bench, lead, n), last + 64 + SLACK + lead, n)
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 100)))
    await wait_frames(bench, restart, last)
    model = restart.model(bench, last + 64)
    assert model.frame_stats[t_start]["underrun"] > 0, "stimulus: no missing sample at the restart"
    packets = bench.take_packets()
    assert all(packet.width == 8 for packet in packets), "packets of 4-bit layout after the change to 8-bit input"
    soft(bench, check_stream, packets, model, t_start, last)


# delay probe

@bench_test(cycles=30000)
async def test_width4_delay_probe(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=2, width=WIDTH)
    shape = (NARROW_ANTENNAS, NARROW_BEAMS)
    bank = Bank(width=WIDTH, c0=rng.integers(-12 * 65536, 12 * 65536, shape),
                c1=rng.choice([-1, 1], shape) * rng.integers(1 << 28, 1 << 31, shape),
                c2=rng.integers(-(1 << 20), 1 << 20, shape), p0=rng.integers(0, 1 << 32, shape),
                p1=rng.integers(-(1 << 31), 1 << 31, shape), gains=rng.integers(-30000, 30000, (NARROW_APS, 2)))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)

    probes = []
    tick = run.t_start + 300
    for index in range(12):
        antenna, slot = int(rng.integers(0, 16)), int(rng.integers(0, 4))
        await bench.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
        await bench.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
        await bench.write(regs.PROBE_ARM, regs.ARM)
        await bench.until_tb(max(tick, bench.tb) + 120)
        state, fields = await read_probe(bench)
        assert state & regs.PROBE_STATE_DONE, f"probe {index}: PROBE_STATE {state:#x} for tick {tick}, expected done"
        probes.append((index, antenna, slot, tick, fields))
        tick = bench.tb + int(rng.integers(60, 300))

    await bench.cycles(400)
    model = run.model(bench, bench.tb - 256)
    upper = 0
    for index, antenna, slot, tick, got in probes:
        want = model.probe(antenna, slot, tick)
        assert want["valid"], f"stimulus: probe {index} at tick {tick} before the first table"
        for name in ("context", "valid", "clamped", "offset", "mu", "wx", "wy"):
            assert got[name] == want[name], f"probe {index} (lane pair {antenna}, {slot}, tick {tick}): {name} " \
                                            f"read {got[name]}, model {want[name]}"

        # The capture belongs to antenna a + 16 (s div 2) and beam 2j + (s mod 2): its offset and mu
        # are the counter of that table pair at the sample within the block.
        source, beam = antenna + 16 * (slot // 2), 2 * got["context"] + slot % 2
        sample = tick - got["context"]
        block = run.t_start + (sample - run.t_start) // (64 * config.n) * 64 * config.n
        fields = [int(getattr(bank, name)[source, beam]) for name in ("c0", "c1", "c2", "p0", "p1")]
        k0, r0, w, _ = engine.lane_values(*engine.state(*fields, (block - run.t_start) // (64 * config.n)))
        offset, mu = lane.counter(k0, r0, w, (sample - block) // config.n)
        assert (got["offset"], got["mu"]) == (offset, mu), \
            f"probe {index}: offset {got['offset']} and mu {got['mu']}, table pair ({source}, {beam}) gives " \
            f"{offset} and {mu}"
        upper += slot >= 2
    assert 0 < upper < len(probes), "stimulus: probes of one half only"


# mu wrapping at a block edge while a table switch reverses the delay rate

def drifting_banks(rng, blocks):
    """Banks whose delay wraps mu just before the first edge, then drifts back, then on again."""
    shape = (NARROW_ANTENNAS, NARROW_BEAMS)
    rate = rng.choice([-1, 1], shape) * (2.0 ** 40 / rng.uniform(600, 2000, shape)).astype(np.int64)
    whole = rng.integers(-8, 8, shape)
    samples = 64 * blocks
    at_edge = (whole * 65536 + np.sign(rate) * 131).astype(np.int64)
    c0_a = at_edge - np.round(rate * samples / 2.0 ** 24).astype(np.int64)
    tau_b = (c0_a * 2 ** 24 + rate * samples) // 2 ** 24
    tau_c = (tau_b * 2 ** 24 - rate * samples) // 2 ** 24

    def bank(c0, c1, c2=0):
        return Bank(width=WIDTH, c0=c0, c1=c1, c2=c2, p0=rng.integers(0, 1 << 32, shape),
                    p1=rng.integers(-(1 << 31), 1 << 31, shape), gains=rng.integers(-24000, 24000, (NARROW_APS, 2)))

    return bank(c0_a, rate), bank(tau_b, -rate, rng.integers(-(1 << 24), 1 << 24, shape)), bank(tau_c, rate)


def wraps_before_edge(bank, antenna, beam, samples, window=8):
    """True when the whole part of the bank's delay changes in the last window samples before sample samples."""
    c0, c1, c2 = (int(getattr(bank, name)[antenna, beam]) for name in ("c0", "c1", "c2"))

    def whole(u):
        return ((c0 << 44) + u * (c1 << 20) + u * u * c2) >> 60

    return whole(samples - window) != whole(samples)


def table_counter(bank, start, n, antenna, slot, tick):
    """Offset and mu of the table pair behind lane pair (antenna, slot) at tick, for a bank live from start."""
    context = tick % n
    source, beam = antenna + 16 * (slot // 2), 2 * context + slot % 2
    sample = tick - context
    block = start + (sample - start) // (64 * n) * 64 * n
    fields = [int(getattr(bank, name)[source, beam]) for name in ("c0", "c1", "c2", "p0", "p1")]
    k0, r0, w, _ = engine.lane_values(*engine.state(*fields, (block - start) // (64 * n)))
    return lane.counter(k0, r0, w, (sample - block) // n)


@bench_test(cycles=30000)
async def test_width4_mu_wrap_switch(bench):
    rng = bench.rng
    regs = REGS
    blocks = 16
    config = narrow_config(rng, 0, coarse_limit=24)
    n = config.n
    banks = drifting_banks(rng, blocks)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, banks[0], load)
    edges = [run.t_start + 64 * n * blocks, run.t_start + 2 * 64 * n * blocks]
    last = edges[1] + 64 * 8

    lead = int(rng.integers(0, 256))
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    bench.send(narrow_stream(rng, stamps, n, lead, flag_rate=0.003))

    # at the first edge a sample just before it, at the second the first samples after it, each
    # half once
    first_half = int(rng.integers(0, 2))
    probes = []
    for turn, edge in enumerate(edges):
        await bench.until_tb(max(bench.tb, edge - 64 * n * blocks + 64 * n + 20))
        await bench.write_bank(banks[turn + 1], config.beams)
        _, arm_tb = await bench.arm_switch(edge)
        assert arm_tb <= edge - 64 * n - 64, f"stimulus: switch armed at TB {arm_tb} for {edge}"
        run.switches.append((arm_tb, edge, banks[turn + 1]))

        antenna = int(rng.integers(0, 16))
        slot = 2 * (first_half ^ turn) + int(rng.integers(0, 2))
        tick = edge + n * (-2, 0)[turn] + int(rng.integers(0, n))
        await bench.write(regs.PROBE_SEL, antenna << regs.PROBE_SEL_ANTENNA_SHIFT | slot << regs.PROBE_SEL_SLOT_SHIFT)
        await bench.write64(regs.PROBE_TICK_LO, regs.PROBE_TICK_HI, tick)
        await bench.write(regs.PROBE_ARM, regs.ARM)
        assert bench.tb < tick, f"stimulus: probe for tick {tick} armed at TB {bench.tb}"
        await bench.until_tb(tick + 120)
        state, fields = await read_probe(bench)
        assert state & regs.PROBE_STATE_DONE, f"PROBE_STATE {state:#x} at TB {bench.tb} for tick {tick}, expected done"
        probes.append((turn, antenna, slot, tick, fields))

    await wait_frames(bench, run, last)
    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)

    starts = [run.t_start] + edges
    for turn, antenna, slot, tick, got in probes:
        want = model.probe(antenna, slot, tick)
        assert want["valid"], f"stimulus: no valid table at tick {tick}"
        for name in ("context", "valid", "clamped", "offset", "mu", "wx", "wy"):
            assert got[name] == want[name], f"probe at edge {turn} (lane pair {antenna}, {slot}, tick {tick}): " \
                                            f"{name} read {got[name]}, model {want[name]}"

        # the bank live at the tick, counted from its own switch
        live = sum(tick >= edge for edge in edges)
        offset, mu = table_counter(banks[live], starts[live], n, antenna, slot, tick)
        assert (got["offset"], got["mu"]) == (offset, mu), \
            f"probe at edge {turn}: offset {got['offset']} and mu {got['mu']}, bank {live} gives {offset} and {mu}"

    # the first probe sits on the wrap and sees the old bank, whose rate the switch reverses
    _, antenna, slot, tick, got = probes[0]
    source, beam = antenna + 16 * (slot // 2), 2 * (tick % n) + slot % 2
    assert wraps_before_edge(banks[0], source, beam, 64 * blocks), f"stimulus: pair ({source}, {beam}) does not wrap"
    assert np.sign(banks[0].c1[source, beam]) != np.sign(banks[1].c1[source, beam])
    assert {slot // 2 for _, _, slot, _, _ in probes} == {0, 1}


# mode change at an epoch under traffic

def narrow_split_stream(rng, stamps, edge, strides, lead):
    """4-bit frames of random length that never straddle the epoch, with stride strides[0] before it."""
    beats = []
    for part, n in ((stamps[stamps < edge], strides[0]), (stamps[stamps >= edge], strides[1])):
        beats += narrow_stream(rng, part, n, lead, frame_lengths=(1, 64))
    return beats


@bench_test(cycles=45000)
async def test_width4_mode_change_epoch(bench):
    rng = bench.rng
    regs = REGS
    bank = random_bank(rng, width=WIDTH)
    scales = random_scales(rng)
    for phase, (lead, modes) in enumerate(((0, (0, 3)), (255, (2, 1)))):
        old, new = modes
        if phase:
            await bench.reset_core()
            bench.clear_accepted()
            bench.take_packets()
        config = narrow_config(rng, old, coarse_limit=24, scales=scales)
        load = int(rng.integers(0, 1 << 40))
        # the tables keep their contents through a core reset
        run = await bring_up(bench, config, bank, load, beams=NARROW_BEAMS, tables_kept=phase > 0)

        first = 512 * -(-(bench.tb + 2048 + 200) // 512)
        await bench.write(regs.MODE, new)
        _, arm_tb = await arm_epoch(bench, first)
        run.epochs.append((arm_tb, first, dict(mode=new)))
        stamps = epoch_stamps(bench, lead, [(first - 640, first, 1 << old), (first, first + 4096 * 8, 1 << new)])
        bench.send(narrow_split_stream(rng, stamps, first, (1 << old, 1 << new), lead))

        # back to the first mode at the next epoch that can be armed
        await wait_epoch_done(bench, first, 0)
        await bench.expect(regs.MODE_ACTIVE, new, f"MODE_ACTIVE after the epoch at {first}")
        # Arm the next epoch once row E has left the whole tail. An arm in the cycles
        # between the epoch end and that point is a case of its own.
        await bench.until_tb(first + out_latency() + 10)
        second = 512 * -(-(bench.tb + 2048 + 100) // 512)
        await bench.write(regs.MODE, old)
        _, arm_tb = await arm_epoch(bench, second)
        run.epochs.append((arm_tb, second, dict(mode=old)))
        last = second + 64 * 10
        tail = np.arange(second, last + 64 + SLACK + lead, 1 << old)
        bench.truncate_input(second)
        bench.send(narrow_stream(rng, tail, 1 << old, lead, frame_lengths=(1, 64)))
        await wait_epoch_done(bench, second, 0)
        await bench.expect(regs.MODE_ACTIVE, old, f"MODE_ACTIVE after the epoch at {second}")

        await wait_frames(bench, run, last)
        model = run.model(bench, last + 64)
        packets = bench.take_packets()
        assert {packet.width for packet in packets} == {WIDTH}, "packets of 8-bit layout with 4-bit input"
        soft(bench, check_stream, packets, model, run.t_start, last)
        counters = await read_counters(bench, ["CNT_IN_TS", "CNT_IN_LATE", "CNT_IN_EARLY"])
        soft(bench, check_counters, counters, model)


@bench_test(cycles=30000)
async def test_width4_epoch_armed_at_previous_end(bench):
    rng = bench.rng
    config = narrow_config(rng, 0, coarse_limit=24)

    def make_stream(rng, stamps, n, lead):
        return narrow_stream(rng, stamps, n, lead, frame_lengths=(1, 64))

    await epoch_at_previous_end(bench, config, random_bank(rng, width=WIDTH), NARROW_BEAMS, (0, 3), make_stream, 64)


# saturation in the tail

@bench_test(cycles=20000)
async def test_width4_tail_saturation(bench):
    await tail_saturation(bench, WIDTH, 1)
