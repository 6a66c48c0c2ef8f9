"""Bad upstream frames in the chain: each costs only its own upstream contribution."""

from chain_env import ROLE_NAMES, SLACK, FrameWatch, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_env import check_stream, random_bank, read_counters


async def faulty_run(bench, mode, faults, frames=48, width=8):
    """Full traffic with faults [(link, frame number, place, costly)], every chip of one input width.

    place(channel, align_index) adds the fault, and costly says whether the frame
    it hits is lost. A harmless fault is a control bit flipped on a data word.
    """
    rng = bench.rng
    configs = [chip_settings(bench, index, mode, rng, width=width) for index in range(3)]
    banks = [random_bank(rng, width=width) for _ in range(3)]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * (frames - 1)
    send_traffic(bench, runs, last + 64 + SLACK, rng)

    hit = set()
    for link, number, place, costly in faults:
        tick = t_start + 64 * number
        if costly:
            hit.add((link, tick))
        channel = bench.links[link].channel
        FrameWatch(bench.links[link], tick, lambda align, place=place, channel=channel: place(channel, align))

    await bench.wait_frames(last)
    names = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_MATCH", "CNT_UP_STALE",
             "CNT_UP_FULL"]
    counters = [await read_counters(chip, names) for chip in bench.chips]

    # what the specified receiver loses, from the very words the design received
    lost = set()
    for link in bench.links:
        sent = [frame.tick for frame in bench.checkers[link.index].frames if t_start <= frame.tick <= last]
        committed = set(link.committed)
        lost |= {(link.index, tick) for tick in sent if tick not in committed}
        for name in ("CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF"):
            got, want = counters[link.index + 1][name], link.expected.counters[name]
            if got != want:
                bench.finding(f"{ROLE_NAMES[link.index + 1]}: {name} read {got}, receiver model {want}")
    assert lost == hit, f"stimulus: the receiver model loses {sorted(lost)}, the faults hit {sorted(hit)}"

    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models, lost)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    for index in (1, 2):
        missing = sum(1 for frame in sent[index] if frame.up_missing and frame.chips < index + 1)
        bench.log.info("%s: %d local-only frames expected, counters %s", ROLE_NAMES[index], missing,
                       counters[index])
    return lost


def flip(lane, offset, bit):
    return lambda channel, align: channel.flip(lane, align + offset, bit)


def slip_forward(lane, offset):
    return lambda channel, align: channel.repeat(lane, align + offset)


def slip_back(lane, offset, length=1):
    return lambda channel, align: channel.drop(lane, align + offset, length)


def extra_word(lane, offset):
    return lambda channel, align: channel.insert(lane, align + offset)


@chain_test(cycles=12000)
async def test_crc_error(bench):
    rng = bench.rng
    lane = int(rng.integers(0, 4))
    await faulty_run(bench, 0, [(1, 12, flip(lane, int(rng.integers(2, 50)), int(rng.integers(0, 128))), True),
                                (0, 20, flip(3 - lane, 50, int(rng.integers(0, 128))), True)])


@chain_test(cycles=12000)
async def test_slipped_word(bench):
    rng = bench.rng
    await faulty_run(bench, 1, [(0, 12, slip_forward(int(rng.integers(0, 4)), int(rng.integers(2, 49))), True),
                                (1, 21, slip_back(int(rng.integers(0, 4)), int(rng.integers(2, 49))), True)])


@chain_test(cycles=12000)
async def test_lane_alignment_loss(bench):
    rng = bench.rng
    await faulty_run(bench, 2, [(1, 12, slip_back(int(rng.integers(0, 4)), int(rng.integers(5, 40)), 3), True),
                                (0, 18, extra_word(int(rng.integers(0, 4)), int(rng.integers(5, 40))), True),
                                (1, 26, flip(int(rng.integers(0, 4)), int(rng.integers(2, 49)), 128), False)])
