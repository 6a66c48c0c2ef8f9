"""The three-chip chain with 4-bit input, and a chip whose upstream sends the other width."""

from chain_env import ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_env import REGS, check_stream, random_bank, random_coefs, read_counters

# about 20,000 core cycles from the sync to the last packet
FRAMES = 280

UPSTREAM_COUNTERS = ["CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_RX_CRC",
                     "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_TX_DROP", "CNT_CLAMP"]


def quiet_coefs(rng):
    """Random coefficients whose 4-bit branch outputs never saturate."""
    coefs = random_coefs(rng)
    while 8 * abs(coefs).sum(axis=1).max() / 65536 >= 64:
        coefs //= 2
    return coefs


async def chain_run(bench, mode, widths, frames):
    rng = bench.rng
    configs = [chip_settings(bench, index, mode, rng, width=width, coefs=quiet_coefs(rng))
               for index, width in enumerate(widths)]
    banks = [random_bank(rng, width=width) for width in widths]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * (frames - 1)
    send_traffic(bench, runs, last + 64 + SLACK, rng)

    await bench.wait_frames(last)
    counters = [await read_counters(chip, UPSTREAM_COUNTERS) for chip in bench.chips]
    statuses = [await chip.read(REGS.STATUS) for chip in bench.chips]

    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    for index in (1, 2):
        if not statuses[index] & REGS.STATUS_RX_ALIGNED:
            bench.finding(f"{ROLE_NAMES[index]}: STATUS {statuses[index]:#x} without RX_ALIGNED")
    return counters


def unexpected(bench, counters, index, allowed):
    bad = {name: value for name, value in counters[index].items() if name not in allowed and value}
    if bad:
        bench.finding(f"{ROLE_NAMES[index]}: counters {bad}")


async def full_rate(bench, mode):
    counters = await chain_run(bench, mode, (4, 4, 4), FRAMES)
    for index in range(3):
        unexpected(bench, counters, index, ("CNT_UP_MATCH", "CNT_UP_MISSING"))
    for index in (1, 2):
        if counters[index]["CNT_UP_MISSING"] or counters[index]["CNT_UP_MATCH"] < FRAMES:
            bench.finding(f"{ROLE_NAMES[index]}: CNT_UP_MATCH {counters[index]['CNT_UP_MATCH']}, CNT_UP_MISSING "
                          f"{counters[index]['CNT_UP_MISSING']} for {FRAMES} frames")
    widths = {packet.width for packet in bench.tail.packets}
    if widths != {4}:
        bench.finding(f"tail packets of widths {sorted(widths)} with 4-bit input")


@chain_test(cycles=30000)
async def test_width4_full_rate_mode0(bench):
    await full_rate(bench, 0)


@chain_test(cycles=30000)
async def test_width4_full_rate_mode3(bench):
    await full_rate(bench, 3)


@chain_test(cycles=15000)
async def test_width4_upstream_of_other_width(bench):
    # The head beams 4-bit input and the middle 8-bit, so the middle drops every head frame as
    # a mode mismatch and sends its own frames alone, which the tail of its width adds.
    frames = 40
    counters = await chain_run(bench, 1, (4, 8, 8), frames)
    middle, tail = counters[1], counters[2]
    if middle["CNT_UP_MATCH"] or middle["CNT_UP_MODE"] < frames or middle["CNT_UP_MISSING"] < frames:
        bench.finding(f"middle: CNT_UP_MATCH {middle['CNT_UP_MATCH']}, CNT_UP_MODE {middle['CNT_UP_MODE']}, "
                      f"CNT_UP_MISSING {middle['CNT_UP_MISSING']} for {frames} frames of the other width")
    unexpected(bench, counters, 1, ("CNT_UP_MATCH", "CNT_UP_MISSING", "CNT_UP_MODE"))
    if tail["CNT_UP_MODE"] or tail["CNT_UP_MATCH"] < frames:
        bench.finding(f"tail: CNT_UP_MODE {tail['CNT_UP_MODE']}, CNT_UP_MATCH {tail['CNT_UP_MATCH']}")
