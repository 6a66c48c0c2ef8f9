"""Top-level tests with 4-bit input, where one chip beams 32 antennas."""

import numpy as np

from ngp_env import (APS, FD_BAND, FD_LENGTH, NARROW_ANTENNAS, NARROW_APS, NARROW_BEAMS, OKAY, REGS, SLVERR,
                     SNR_BAND, SNR_LENGTH, Config, check_counters, check_stream, fd_error_of_rows, packet_rows,
                     point_source, power_address, random_bank, random_coefs, random_samples, random_scales,
                     read_counters, read_probe, snr_db, soft, sparse_flags, stream)
from ngp_model import engine, lane, reference
from ngp_model.tables import Bank
from test_top import SLACK, Run, bench_test, bring_up, check_timing, first_stamp, wait_frames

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

    await bench.stop_datapath()
    sent, drop, frames = (await read_counters(bench, ["CNT_PKT_SENT", "CNT_PKT_DROP", "CNT_FRAMES"])).values()
    received = len(packets) + len(bench.take_packets())
    assert drop == 0, f"CNT_PKT_DROP {drop} with the MAC always ready"
    assert sent == received == frames, f"CNT_PKT_SENT {sent}, CNT_FRAMES {frames}, {received} packets received"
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

@bench_test(cycles=20000)
async def test_width4_filter_saturation(bench):
    rng = bench.rng
    # branch 1 gains nearly 16 over the taps, branch 2 exactly 8, so a run of -8 gives
    # -128 steps on branch 1 and exactly -64 steps, which fits, on branch 2
    coefs = random_coefs(rng, 1 << 12)
    coefs[0] = [0, 0, 0, 65536, 0, 0, 0, 0]
    coefs[1] = (1 << 17) - 1
    coefs[2] = 65536
    scales = np.full(64, 1 | 20 << 16)
    config = Config(mode=1, width=WIDTH, coarse=rng.integers(0, 8, NARROW_ANTENNAS), coefs=coefs, scales=scales)
    bank = random_bank(rng, c0_samples=4.0, width=WIDTH)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    # small input, then a window of full-scale runs on a few APs, then small input again
    lead = 64 * n
    last = run.t_start + 64 * 16
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    samples = rng.integers(-1, 1, (stamps.size, NARROW_APS, 2))
    window = (stamps >= run.t_start + 64 * 4) & (stamps < run.t_start + 64 * 9)
    loud = rng.choice(NARROW_APS, 12, replace=False)
    level = np.where(np.arange(stamps.size) // 12 % 2, 7, -8)
    for ap in loud:
        samples[window, ap, 0] = level[window]
        samples[window, ap, 1] = -level[window] - 1
    bench.send(narrow_stream(rng, stamps, n, lead, samples, frame_lengths=(1, 64)))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, INPUT_COUNTERS)

    model = run.model(bench, last + 64)
    assert model.counters["CNT_BF_SAT"] > 0, "stimulus: no 4-bit output saturated"
    assert np.abs(coefs).sum(axis=1).max() / 65536 < 64, "stimulus: the small input can saturate"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)
    soft(bench, check_counters, counters, model)
    bench.log.info("CNT_BF_SAT %d, model %d", counters["CNT_BF_SAT"], model.counters["CNT_BF_SAT"])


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
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(FD_BAND))
    config = Config(mode=2, width=WIDTH, coefs=coefs, scales=np.full(64, FD_SCALE_4BIT))
    steps = config.beams
    mu = np.array([(s * 65536) // steps + 65536 // (2 * steps) for s in range(steps)])
    bank = Bank(width=WIDTH, c0=np.tile(mu, NARROW_BEAMS // steps))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    # one period of the 4-bit multitone repeats on every AP
    x = reference.multitone(FD_BAND, FD_LENGTH, seed=1, width=WIDTH)
    lead = 256
    origin = run.t_start
    stamps = np.arange(first_stamp(bench, lead, n, run), origin + n * (FD_LENGTH + 200), n)
    index = ((stamps - origin) // n) % FD_LENGTH
    samples = np.zeros((stamps.size, NARROW_APS, 2), dtype=np.int64)
    samples[:, :, 0] = x.real[index][:, None]
    samples[:, :, 1] = x.imag[index][:, None]
    bench.send(narrow_stream(rng, stamps, n, lead, samples, frame_lengths=(1, 64)))

    settle = 64
    last = origin + n * (settle + FD_LENGTH) + 64
    await wait_frames(bench, run, last)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    soft(bench, check_stream, packets, model, run.t_start, last)
    assert model.sat_cnt.sum() == 0, "stimulus: output samples saturate"

    chip_db = fd_error_of_rows(packet_rows(packets), x, mu, origin, n, settle, scale=FD_SCALE_4BIT, width=WIDTH)
    float_db = reference.fd_error_db(coefs, FD_BAND, fixed=False, mu_steps=steps, length=FD_LENGTH, seed=1,
                                     width=WIDTH)
    bench.log.info("4-bit fractional-delay error over %.2f of Nyquist: chip %.2f dB, float64 %.2f dB",
                   FD_BAND, chip_db, float_db)
    print(f"4-bit fractional-delay error: chip {chip_db:.2f} dB, float64 {float_db:.2f} dB")
    assert abs(chip_db - float_db) <= 1.0, f"chip error {chip_db:.2f} dB, float64 {float_db:.2f} dB, more than 1 dB apart"


@bench_test(cycles=20000)
async def test_width4_beam_snr(bench):
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(SNR_BAND))
    samples, c0, beam, target = point_source(coefs, width=WIDTH)
    config = Config(mode=0, width=WIDTH, coefs=coefs, scales=np.full(64, SNR_SCALE_4BIT))
    bank = Bank(width=WIDTH, c0=np.repeat(c0[:, None], NARROW_BEAMS, axis=1))
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)

    origin = run.t_start
    settle = 256
    stamps = np.arange(first_stamp(bench, 8, 1, run), origin + settle + SNR_LENGTH + 600)
    index = (stamps - origin) % SNR_LENGTH
    data = np.zeros((stamps.size, NARROW_APS, 2), dtype=np.int64)
    data[:, 0::2, 0] = samples.real[:, index].T
    data[:, 0::2, 1] = samples.imag[:, index].T
    bench.send(narrow_stream(rng, stamps, 1, 8, data, frame_lengths=(1, 64)))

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
    bench.log.info("4-bit beam SNR over 32 antennas: chip %.3f dB, float64 delay-and-sum %.3f dB", chip_db, float_db)
    print(f"4-bit beam SNR: chip {chip_db:.3f} dB, float64 {float_db:.3f} dB")
    assert abs(chip_db - float_db) <= 0.1, f"beam SNR of the chip {chip_db:.3f} dB, float64 {float_db:.3f} dB"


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
