"""The three-chip chain with 4-bit input, and chips whose upstream sends the other width."""

from chain_env import ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_ctrl_write import WRITE_WINDOW, busy_phases, clear_tb
from ngp_env import LATENCIES, REGS, check_stream, model_lags, random_bank, random_coefs, read_counters
from test_accuracy import beam_snr, fractional_delay_accuracy
from test_robustness import faulty_run, flip, slip_back
from test_stop_restart import write_enable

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
async def test_width4_full_rate_mode1(bench):
    await full_rate(bench, 1)


@chain_test(cycles=30000)
async def test_width4_full_rate_mode2(bench):
    await full_rate(bench, 2)


@chain_test(cycles=30000)
async def test_width4_full_rate_mode3(bench):
    await full_rate(bench, 3)


# accuracy against float64 on the same 4-bit samples

@chain_test(cycles=15000)
async def test_width4_chain_beam_snr(bench):
    await beam_snr(bench, width=4)


@chain_test(cycles=16000)
async def test_width4_chain_fractional_delay_accuracy(bench):
    await fractional_delay_accuracy(bench, width=4)


# faults on the links

@chain_test(cycles=10000)
async def test_width4_link_faults(bench):
    # A payload bit flipped on the head's link fails the CRC of frame 2, and three words dropped
    # from one lane of the middle's link in frame 5 lose alignment mid-frame. Both sit in one run
    # to save a bring-up.
    rng = bench.rng
    crc = flip(int(rng.integers(0, 4)), int(rng.integers(2, 50)), int(rng.integers(0, 128)))
    slip = slip_back(int(rng.integers(0, 4)), int(rng.integers(5, 40)), 3)
    await faulty_run(bench, 1, [(0, 2, crc, True), (1, 5, slip, True)], frames=8, width=4)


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


# a middle chip of the other width

MISMATCH_COUNTERS = ["CNT_UP_MATCH", "CNT_UP_MODE", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_FRAMES"]
RECEIVE_COUNTERS = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF"]


@chain_test(cycles=12000)
async def test_width4_middle_of_other_width(bench):
    # An 8-bit head and tail around a 4-bit middle, so that a 4-bit chip drops 8-bit frames and an
    # 8-bit tail drops 4-bit ones. The stops would cut a probe capture short, so this test arms none.
    rng = bench.rng
    bench.probing = False
    frames = 10
    widths = (8, 4, 8)
    configs = [chip_settings(bench, index, 2, rng, width=width, coefs=quiet_coefs(rng))
               for index, width in enumerate(widths)]
    banks = [random_bank(rng, width=width) for width in widths]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * (frames - 1)
    send_traffic(bench, runs, last + 64 + SLACK, rng)

    # The head stops once frame last has left its aligner, the middle in its readout of frame
    # last and the tail in its readout of last - 64, the middle's last frame. Each upstream
    # buffer is then empty at its chip's stop, and the counters hold still for the reads.
    readout = model_lags()["readout_lag"]
    align = readout + LATENCIES.get("ALIGN_LAT", 0)
    done = last + align + 64
    stop = clear_tb(done, busy_phases(0, True))
    assert stop + WRITE_WINDOW < done + 63, "stimulus: no stop of the head between frames last and last + 64"
    stops = [await write_enable(bench.head, stop, False)]
    for index, frame in ((1, last), (2, last - 64)):
        chip = bench.chips[index]
        stops.append(await write_enable(chip, frame + 256 * bench.positions[index] + readout + 24, False))
    await bench.cycles(300)
    counters = [await read_counters(chip, MISMATCH_COUNTERS + RECEIVE_COUNTERS) for chip in bench.chips]
    irqs = [await chip.read(REGS.IRQ_STATUS) for chip in bench.chips]

    # every frame reached the next chip whole, so only the width drops it
    for link, end in ((0, last), (1, last - 64)):
        committed = set(bench.links[link].committed)
        lost = [tick for tick in range(t_start, end + 1, 64) if tick not in committed]
        assert not lost, f"stimulus: link {link} did not commit frames {lost}"

    # Frames by the chain rule, and counters both by the mismatch rule and by each chip's model,
    # run with its committed upstream frames up to its stop. The middle reads out frames
    # t_start to last and the tail t_start to last - 64, and each sends all but the one its stop cut.
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    check_sent_frames(bench, sent, t_start, last - 64)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last - 128)
    for index, chip in enumerate(bench.chips):
        got = counters[index]
        upstream = [] if index == 0 else [frame.to_model() for frame in bench.links[index - 1].expected.committed]
        model = runs[index].model(chip, last + 64, upstream=upstream, stop=stops[index][0] + 1)
        wrong = [f"{name} read {got[name]}, model {model.counters[name]}" for name in MISMATCH_COUNTERS
                 if got[name] != model.counters[name]]
        if index:
            read_out = frames + 1 - index
            rule = {"CNT_UP_MATCH": 0, "CNT_UP_MODE": read_out, "CNT_UP_MISSING": read_out - 1,
                    "CNT_FRAMES": read_out - 1}
            wrong += [f"{name} read {got[name]}, {value} by the mismatch rule" for name, value in rule.items()
                      if got[name] != value]
            receiver = bench.links[index - 1].expected.counters
            wrong += [f"{name} read {got[name]}, receiver model {receiver[name]}"
                      for name in RECEIVE_COUNTERS if got[name] != receiver[name]]
            if not irqs[index] & REGS.IRQ_UP_MISSING:
                wrong.append(f"IRQ_STATUS {irqs[index]:#x} without UP_MISSING")
        if wrong:
            bench.finding(f"{ROLE_NAMES[index]} at its stop: " + "; ".join(wrong))
        bench.log.info("%s, %d-bit input, stopped at TB %d: %s", ROLE_NAMES[index], widths[index], stops[index][0],
                       got)
