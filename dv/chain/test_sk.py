"""Spectral-kurtosis flagging in the three-chip chain: each chip flags its own antennas on the same ticks."""

import cocotb
import numpy as np

import ngp_sk as sk
from chain_env import CHIPS, ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, first_stamp
from ngp_env import REGS, check_stream, random_bank, stream
from ngp_sk import Blocks, Handshakes, Noise, SkPlan, SkView, Stuck
from test_width4 import quiet_coefs

QUIET = {8: 10.0, 4: 1.2}


async def chain_flags(bench, width):
    """Every chip with SK on at m = 8 in mode 1, and two antennas of its own stuck from its own block.

    SK_FLAGGED is read on all three chips with the ar handshake one cycle before and in the
    report cycle of each flagging decision, so the flags must land on the same tick in every chip.
    The tail's packets must equal the sum of each chip's model run alone.
    """
    rng = bench.rng
    # Reads aimed at one cycle need an idle register bus, so this test arms no delay probe
    bench.probing = False
    m, mode = 8, 1
    coefs = quiet_coefs(rng) if width == 4 else None
    configs = [chip_settings(bench, index, mode, rng, width=width, coefs=coefs) for index in range(CHIPS)]
    antennas = configs[0].antennas
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plans = [SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1) for _ in range(CHIPS)]
    for chip, plan in zip(bench.chips, plans):
        await chip.write_many([(REGS.SK_CTRL, plan.ctrl), (REGS.SK_R_LOW, plan.r_low),
                               (REGS.SK_R_HIGH, plan.r_high), (REGS.SK_FLOOR, plan.floor)])
    banks = [random_bank(rng, width=width) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    handshakes = [Handshakes(chip) for chip in bench.chips]
    logs = [sk.ReadLog(chip, record) for chip, record in zip(bench.chips, handshakes)]
    leads = [(await sk.calibrate(chip, record))[0] for chip, record in zip(bench.chips, handshakes)]
    t_start = runs[0].t_start
    blocks = Blocks(t_start, m, configs[0].n)

    # chip i has its own two antennas, stuck from blocks 2 and 3
    chosen = rng.permutation(antennas)[:2 * CHIPS].reshape(CHIPS, 2)
    last = (blocks.report(5) // 64 + 1) * 64
    value = (3, -1) if width == 4 else (21, -9)
    for index, (chip, run) in enumerate(zip(bench.chips, runs)):
        n = run.config.n
        stuck = {int(chosen[index][0]): Stuck(value, blocks.start(2)), int(chosen[index][1]): Stuck(value, blocks.start(3))}
        layers = [{a: Noise(QUIET[width]) for a in range(antennas)}, stuck]
        stamps = np.arange(first_stamp(chip, 64 * n, n, run), last + 64 + SLACK + 64 * n, n)
        samples = sk.antenna_samples(rng, stamps, n, width, run.config.coarse, layers)
        chip.send(stream(rng, stamps, n, 64 * n, samples, None, (1, 200), width=width))

    # the same read on every chip at once, one cycle before the report of block 2 and in that of block 3
    seen = {}
    for k, offset in ((2, -1), (3, 0)):
        tasks = [cocotb.start_soon(log.read_at(REGS.SK_FLAGGED, blocks.report(k) + offset, lead))
                 for log, lead in zip(logs, leads)]
        seen[(k, offset)] = [await task for task in tasks]

    await bench.wait_frames(last)
    for log in logs:
        await log.read_report(antennas)
    end = max(last, max(log.entries[-1][0] for log in logs)) + 64
    models = [sk.chip_model(run.config, run.load, run.switches, run.epochs, chip.model_beats(), end, plan)
              for chip, run, plan in zip(bench.chips, runs, plans)]
    bench.last_models = models
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    for index, (log, model) in enumerate(zip(logs, models)):
        view = SkView(model)
        for message in log.check(view):
            bench.finding(f"{ROLE_NAMES[index]}: {message}")
        if not bench.findings:
            sk.sample_cover(view, width)

    # each chip's antennas flagged exactly from the report of its block, on every chip alike
    for (k, offset), values in seen.items():
        for index, (value, tb) in enumerate(values):
            if tb != blocks.report(k) + offset:
                bench.finding(f"stimulus: {ROLE_NAMES[index]} read at TB {tb}, aimed at {blocks.report(k) + offset}")
            first, second = (int(a) for a in chosen[index])
            want = {first: int(k == 3), second: int(k == 3)}
            others = sk.mask_of(int(a) for owner in range(CHIPS) if owner != index for a in chosen[owner])
            wrong = [a for a, bit in want.items() if value >> a & 1 != bit]
            if wrong or value & others:
                bench.finding(f"{ROLE_NAMES[index]}: SK_FLAGGED {value:#010x} at TB {tb} (report of block {k} "
                              f"{offset:+d}), its antennas {first} and {second} expected {want[first]}, "
                              f"the other chips' antennas 0")


@chain_test(cycles=20000)
async def test_sk_chain_flags(bench):
    await chain_flags(bench, 8)


@chain_test(cycles=20000)
async def test_sk_width4_chain_flags(bench):
    await chain_flags(bench, 4)
