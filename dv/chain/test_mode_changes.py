"""Mode changes at epochs under traffic, every one of the twelve, with the tail at position 15."""

import numpy as np

from chain_env import CHIPS, FAR, ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings
from ngp_env import OKAY, REGS, SLVERR, check_stream, model_lags, random_bank, random_samples, stream

# The circuit 0 1 2 3 0 2 1 3 2 0 3 1 0 takes every transition once, three to a test.
PARTS = ((0, 1, 2, 3), (3, 0, 2, 1), (1, 3, 2, 0), (0, 3, 1, 0))


def split_stream(rng, stamps, edges, strides, lead):
    """Frames of random length that never straddle an epoch."""
    bounds = [-np.inf] + list(edges) + [np.inf]
    beats = []
    for index, n in enumerate(strides):
        part = stamps[(stamps >= bounds[index]) & (stamps < bounds[index + 1])]
        beats += stream(rng, part, n, lead, random_samples(rng, part.size), None, (1, 64))
    return beats


async def arm_epoch(chip, tick, mode):
    await chip.write(REGS.MODE, mode)
    await chip.write64(REGS.EPOCH_LO, REGS.EPOCH_HI, tick)
    _, arm_tb = await chip.write(REGS.EPOCH_ARM, REGS.ARM)
    return arm_tb


async def mode_changes(bench, modes):
    import cocotb
    rng = bench.rng
    hold = 256 * bench.positions[-1]
    done_lag = model_lags()["tail_lag"]
    configs = [chip_settings(bench, index, modes[0], rng, coarse_limit=24) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, banks, load, beams=32)
    t_start = runs[0].t_start

    # epochs far enough apart that each can be armed once the last has left the tail
    epochs = [512 * -(-(bench.tb + 2048 + 600) // 512)]
    for _ in modes[2:]:
        epochs.append(512 * -(-(epochs[-1] + hold + done_lag + 2048 + 700) // 512))
    last = epochs[-1] + 64 * 24
    lead = int(rng.integers(0, 256))
    for chip, run in zip(bench.chips, runs):
        start = max(-(-(chip.tb + 40 + lead) // (1 << modes[0])) * (1 << modes[0]), t_start - 512)
        bounds = [start] + epochs + [last + 64 + SLACK + lead]
        stamps = np.concatenate([np.arange(bounds[i], bounds[i + 1], 1 << mode) for i, mode in enumerate(modes)])
        chip.send(split_stream(rng, stamps, epochs, [1 << mode for mode in modes], lead))

    for epoch, mode in zip(epochs, modes[1:]):
        tasks = [cocotb.start_soon(arm_epoch(chip, epoch, mode)) for chip in bench.chips]
        for run, task in zip(runs, tasks):
            run.epochs.append((await task, epoch, dict(mode=mode)))
        bench.log.info("epoch %d to mode %d armed at TB %d", epoch, mode, bench.tb)

        # the tail holds the epoch pending for its whole hold and refuses shadow writes meanwhile
        await bench.until_tb(epoch + hold - 40)
        status = await bench.tail.read(REGS.STATUS)
        if not status & REGS.STATUS_EPOCH_PENDING:
            bench.finding(f"epoch {epoch}: tail STATUS {status:#x} at TB {bench.tail.tb}, expected EPOCH_PENDING "
                          f"until {epoch + hold + done_lag}")
        resp = await bench.tail.write_resp(REGS.MODE, modes[0] ^ 3)
        if resp != SLVERR:
            bench.finding(f"epoch {epoch}: a MODE write at TB {bench.tail.tb} answered {resp}, expected SLVERR")
        await bench.until_tb(epoch + hold + done_lag + 64)
        for index, chip in enumerate(bench.chips):
            status = await chip.read(REGS.STATUS)
            active = await chip.read(REGS.MODE_ACTIVE)
            if status & REGS.STATUS_EPOCH_PENDING or active != mode:
                bench.finding(f"epoch {epoch}: {ROLE_NAMES[index]} STATUS {status:#x} MODE_ACTIVE {active} at TB "
                              f"{chip.tb}, expected mode {mode} and no epoch pending")
        resp = await bench.tail.write_resp(REGS.MODE, mode)
        assert resp == OKAY, f"tail MODE write after epoch {epoch} answered {resp}"

    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    for index, model in enumerate(models):
        for epoch in model.epochs:
            bench.log.info("%s epoch %d pending until TB %d in the model", ROLE_NAMES[index], epoch.tick,
                           epoch.done_tb)
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    modes_seen = sorted({frame.mode for frame in expected.frames})
    assert modes_seen == sorted(set(modes)), f"stimulus: frames in modes {modes_seen}"


@chain_test(cycles=30000, positions=FAR)
async def test_mode_changes_from_0(bench):
    await mode_changes(bench, PARTS[0])


@chain_test(cycles=30000, positions=FAR)
async def test_mode_changes_from_3(bench):
    await mode_changes(bench, PARTS[1])


@chain_test(cycles=30000, positions=FAR)
async def test_mode_changes_from_1(bench):
    await mode_changes(bench, PARTS[2])


@chain_test(cycles=30000, positions=FAR)
async def test_mode_changes_back_to_0(bench):
    await mode_changes(bench, PARTS[3])
