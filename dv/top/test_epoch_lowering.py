"""Beats of the new mode presented far ahead while an epoch that lowers N is pending."""

import numpy as np

from ngp_env import ANTENNAS, REGS, Config, check_stream, random_bank, random_coefs, random_samples, random_scales, \
    read_counters, stream
from test_top import SLACK, arm_epoch, bench_test, bring_up, check_counters, first_stamp, soft, wait_frames

COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN"]
NEAR_LEAD = 40


def lead_entries(stamp, tb, epoch, old, new):
    """Lead of a beat stamped at or after a pending epoch, in buffer entries."""
    n_old, n_new = 1 << old, 1 << new
    return -(-(epoch - tb) // n_old) + (stamp - epoch) // n_new


async def far_beats_at_epoch(bench, old, new, far_lead, count):
    """Mode old with mode new staged and armed. Beats stamped from E on, count of them, are presented
    far_lead ticks ahead of their stamps while the epoch is pending, and the rest of the input keeps a
    short lead. Every frame to four past the epoch is compared with the model."""
    rng = bench.rng
    # Coarse delays of 0, so that tick t reads the sample stamped t and no read from E on
    # reaches back before the epoch
    config = Config(mode=old, coarse=np.zeros(ANTENNAS, dtype=np.int64), coefs=random_coefs(rng),
                    scales=random_scales(rng))
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    n_old, n_new = 1 << old, 1 << new
    epoch = 512 * -(-(bench.tb + 2048 + 200) // 512)
    await bench.write(REGS.MODE, new)
    _, arm_tb = await arm_epoch(bench, epoch)
    run.epochs.append((arm_tb, epoch, dict(mode=new)))
    last = epoch + 64 * 4

    # single-beat frames, so that the far beats can sit between the others
    before = np.arange(first_stamp(bench, NEAR_LEAD, n_old, run), epoch, n_old)
    far = epoch + n_new * np.arange(count)
    after = np.arange(epoch + n_new * count, last + 64 + SLACK + NEAR_LEAD, n_new)
    beats = stream(rng, before, n_old, NEAR_LEAD, random_samples(rng, before.size), None, (1, 1))
    beats += stream(rng, far, n_new, far_lead, random_samples(rng, far.size), None, (1, 1))
    beats += stream(rng, after, n_new, NEAR_LEAD, random_samples(rng, after.size), None, (1, 1))
    beats.sort(key=lambda beat: beat.tb)
    assert beats[0].tb > arm_tb, "stimulus: input presented before the epoch was armed"
    bench.send(beats)

    await wait_frames(bench, run, last)
    await bench.stop_datapath()
    model = run.model(bench, last + 64)
    accepted = {beat.ts: beat.tb for beat in bench.model_beats()}
    leads = [lead_entries(int(stamp), accepted[int(stamp)], epoch, old, new) for stamp in far]
    presented = [int(stamp) - accepted[int(stamp)] for stamp in far]
    assert all(accepted[int(stamp)] < epoch for stamp in far) and max(leads) < 256, \
        f"stimulus: far beats lead by {min(leads)} to {max(leads)} entries"
    assert min(presented) // n_new >= 256, "stimulus: a far beat would be early by the new mode alone"
    missing = [tick for tick, stats in model.frame_stats.items() if tick >= epoch and stats["underrun"]]
    assert model.counters["CNT_IN_EARLY"] == 0 and not missing, \
        f"stimulus: model counters {[(name, model.counters[name]) for name in COUNTERS]}, samples missing " \
        f"in frames {missing}"
    bench.log.info("mode %d to %d at %d: %d far beats presented %d to %d ticks ahead, %d to %d entries", old, new,
                   epoch, count, min(presented), max(presented), min(leads), max(leads))

    counters = await read_counters(bench, COUNTERS)
    irq = await bench.read(REGS.IRQ_STATUS)
    soft(bench, expect_early, counters, irq, old, new)
    soft(bench, check_counters, counters, model)
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last)


def expect_early(counters, irq, old, new):
    assert counters["CNT_IN_EARLY"] == 0 and not irq & REGS.IRQ_IN_EARLY, \
        f"mode {old} to {new}: CNT_IN_EARLY {counters['CNT_IN_EARLY']}, IRQ_STATUS {irq:#x}, expected 0 and no IN_EARLY"


@bench_test(cycles=14000)
async def test_far_beats_mode_3_to_0(bench):
    """Beats stamped E to E + 100 presented 800 ticks ahead, 100 to 188 entries by the lead rule."""
    await far_beats_at_epoch(bench, 3, 0, 800, 101)


@bench_test(cycles=30000)
async def test_far_beats_other_lowerings(bench):
    """Twelve far beats at each other change to a smaller N, each with a lead of 256 entries or more
    by the new mode alone and less by the lead rule."""
    for phase, (old, new, far_lead) in enumerate(((3, 1, 800), (3, 2, 1100), (2, 0, 400))):
        if phase:
            await bench.reset_core()
            bench.clear_accepted()
            bench.take_packets()
        await far_beats_at_epoch(bench, old, new, far_lead, 12)
