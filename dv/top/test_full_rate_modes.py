"""Full-rate traffic in the single role for modes 1 to 3, as test_full_rate_bitexact does for mode 0."""

import numpy as np

from ngp_env import ANTENNAS, Config, check_counters, check_stream, random_bank, random_coefs, random_samples, \
    random_scales, read_counters, soft, sparse_flags, stream
from test_top import SLACK, bench_test, bring_up, check_timing, first_stamp, wait_frames

# about 20,000 core cycles from the load to the last packet
FRAMES = 290


async def full_rate(bench, mode):
    rng = bench.rng
    coarse = rng.integers(0, 48, ANTENNAS)
    coarse[rng.choice(ANTENNAS, 2, replace=False)] = rng.integers(200, 256, 2)
    config = Config(mode=mode, coarse=coarse, coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(1 << 32, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n

    lead = int(rng.integers(1, 256)) * n
    last = run.t_start + 64 * (FRAMES - 1)
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size),
                      sparse_flags(rng, stamps.size, 0.003), (1, 200)))
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP"])

    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    packets = bench.take_packets()
    soft(bench, check_stream, packets, model, run.t_start, last)
    soft(bench, check_timing, packets, 0)
    soft(bench, check_counters, counters, model)
    bench.log.info("mode %d: %d packets compared", mode, len(packets))


@bench_test(cycles=30000)
async def test_full_rate_mode1(bench):
    await full_rate(bench, 1)


@bench_test(cycles=30000)
async def test_full_rate_mode2(bench):
    await full_rate(bench, 2)


@bench_test(cycles=30000)
async def test_full_rate_mode3(bench):
    await full_rate(bench, 3)
