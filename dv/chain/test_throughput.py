"""Full-rate traffic through the three-chip chain in every mode, bit-exact to the sum of the chips' models."""

from chain_env import FAR, ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_env import REGS, check_stream, random_bank, read_counters

# Frames compared in each run, about 20,000 core cycles from the sync to the last packet
FRAMES = 280


async def full_rate(bench, mode, frames=FRAMES):
    rng = bench.rng
    configs = [chip_settings(bench, index, mode, rng) for index in range(3)]
    banks = [random_bank(rng) for _ in range(3)]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * (frames - 1)
    send_traffic(bench, runs, last + 64 + SLACK, rng)

    await bench.wait_frames(last)
    names = ["CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_RX_CRC",
             "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_TX_DROP", "CNT_CLAMP"]
    counters = [await read_counters(chip, names) for chip in bench.chips]
    statuses = [await chip.read(REGS.STATUS) for chip in bench.chips]

    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)

    # every upstream frame of the window added, nothing dropped anywhere
    for index, values in enumerate(counters):
        bad = {name: value for name, value in values.items()
               if name not in ("CNT_UP_MATCH", "CNT_UP_MISSING") and value}
        if bad:
            bench.finding(f"{ROLE_NAMES[index]}: counters {bad}")
    for index in (1, 2):
        if counters[index]["CNT_UP_MISSING"]:
            bench.finding(f"{ROLE_NAMES[index]}: CNT_UP_MISSING {counters[index]['CNT_UP_MISSING']}")
        if counters[index]["CNT_UP_MATCH"] < frames:
            bench.finding(f"{ROLE_NAMES[index]}: CNT_UP_MATCH {counters[index]['CNT_UP_MATCH']} for {frames} frames")
        if not statuses[index] & REGS.STATUS_RX_ALIGNED:
            bench.finding(f"{ROLE_NAMES[index]}: STATUS {statuses[index]:#x} without RX_ALIGNED")
    bench.log.info("mode %d: %d tail packets, %d link frames from the head and %d from the middle", mode,
                   len(bench.tail.packets), len(bench.checkers[0].frames), len(bench.checkers[1].frames))


@chain_test(cycles=30000)
async def test_full_rate_mode0(bench):
    await full_rate(bench, 0)


@chain_test(cycles=30000)
async def test_full_rate_mode1(bench):
    await full_rate(bench, 1)


@chain_test(cycles=30000)
async def test_full_rate_mode2(bench):
    await full_rate(bench, 2)


@chain_test(cycles=30000)
async def test_full_rate_mode3(bench):
    await full_rate(bench, 3)


@chain_test(cycles=30000, positions=FAR)
async def test_full_rate_far_mode0(bench):
    await full_rate(bench, 0, frames=240)


@chain_test(cycles=30000, positions=FAR)
async def test_full_rate_far_mode3(bench):
    await full_rate(bench, 3, frames=240)
