"""Top-level tests of the spectral-kurtosis flagging against the chip model."""

from dataclasses import dataclass

import numpy as np

import ngp_sk as sk
from ngp_env import (FD_SCALE, REGS, SLVERR, SNR_SCALE, Config, check_counters, check_stream, random_bank, random_coefs,
                     random_scales, read_counters, soft, stream)
from ngp_sk import Blocks, Gated, Handshakes, Noise, Pulses, SkPlan, SkView, Stuck, Tone
from test_top import (SLACK, Run, arm_epoch, beam_snr, bench_test, bring_up, check_every_frame_sent, check_timing,
                      first_stamp, fractional_delay_accuracy, wait_epoch_done, wait_frames)
from test_width4 import FD_SCALE_4BIT, SNR_SCALE_4BIT, quiet_coefs

INPUT_COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP"]

# Background noise levels, in steps RMS, inside the range where Gaussian bounds hold
QUIET = {8: 10.0, 4: 1.2}


@dataclass
class SkRun(Run):
    plan: SkPlan = None

    def model(self, bench, end, beats=None, stop=None):
        return sk.chip_model(self.config, self.load, self.switches, self.epochs,
                             bench.model_beats() if beats is None else beats, end, self.plan, stop=stop)


def sk_config(rng, width, mode, coarse_limit=48):
    antennas = 32 if width == 4 else 16
    coefs = quiet_coefs(rng) if width == 4 else random_coefs(rng)
    return Config(mode=mode, width=width, coarse=rng.integers(0, coarse_limit, antennas), coefs=coefs,
                  scales=random_scales(rng))


async def sk_bring_up(bench, config, plan, load=None, beams=None, bank=None):
    """SK registers first, while the timebase is stopped so that SK_CTRL is in force at once, then the chip.

    A run that changes to a mode with more beams must write the table pairs and scales of all of them.
    """
    rng = bench.rng
    await bench.write_many([(REGS.SK_CTRL, plan.ctrl), (REGS.SK_R_LOW, plan.r_low), (REGS.SK_R_HIGH, plan.r_high),
                            (REGS.SK_FLOOR, plan.floor)])
    await bench.expect(REGS.SK_CTRL_ACTIVE, plan.ctrl)
    load = int(rng.integers(1 << 32, 1 << 40)) if load is None else load
    bank = random_bank(rng, width=config.width) if bank is None else bank
    base = await bring_up(bench, config, bank, load, beams=beams)
    run = SkRun(base.config, base.load, base.t_start, base.switches, base.epochs, plan)
    handshakes = Handshakes(bench)
    return run, handshakes


def send_layers(bench, run, lead, until, layers, flags=None, keep=None, lengths=(1, 200)):
    """Input from the first usable stamp to until, with each antenna's samples from layers by read tick.

    flags maps a stamp to the antenna flags of its beat, and keep, when given, drops the other stamps.
    """
    config = run.config
    n = config.n
    stamps = np.arange(first_stamp(bench, lead, n, run), until + lead, n)
    samples = sk.antenna_samples(bench.rng, stamps, n, config.width, config.coarse, layers)
    beat_flags = np.array([(flags or {}).get(int(s), 0) for s in stamps], dtype=np.int64)
    if keep is not None:
        chosen = keep(stamps)
        stamps, samples, beat_flags = stamps[chosen], samples[chosen], beat_flags[chosen]
    bench.send(stream(bench.rng, stamps, n, lead, samples, beat_flags, lengths, width=config.width))
    return stamps, samples


def everyone(width, behaviour):
    return {a: behaviour for a in range(32 if width == 4 else 16)}


async def finish_and_check(bench, run, handshakes, log, last, stop=True):
    """Packets, input counters, every logged SK read and IRQ_STATUS against the model.

    With stop, the datapath is then stopped, every frame must have been sent, and the SK
    report is read once more. Packets and counters are compared with the model run to frame
    last, the SK reads with the model stopped in the cycle after the handshake of that write.
    Returns the model of the SK reads and its view.
    """
    await wait_frames(bench, run, last)
    counters = await read_counters(bench, INPUT_COUNTERS)
    packets = bench.take_packets()
    model = run.model(bench, last + 64)
    assert model.counters["CNT_CLAMP"] == 0, "stimulus: offsets beyond 15 samples"
    soft(bench, check_stream, packets, model, run.t_start, last)
    soft(bench, check_timing, packets, 0)
    soft(bench, check_counters, counters, model)
    if stop:
        await check_every_frame_sent(bench, packets)
        stopped = handshakes.last_write() + 1
        await log.read_report(run.config.antennas)
        model = run.model(bench, max(log.entries[-1][0], stopped) + 64, stop=stopped)
    elif log.entries and log.entries[-1][0] > last:
        model = run.model(bench, log.entries[-1][0] + 64)
    view = SkView(model)
    for message in log.check(view):
        bench.findings.append(message)
        bench.log.error("%s", message)
    if not bench.findings:
        sk.sample_cover(view, run.config.width)
    return model, view


# registers

@bench_test(cycles=12000)
async def test_sk_registers(bench):
    """SK_CTRL takes m from 8 to 16 and refuses the rest, is staged, and the capture arm sets armed."""
    rng = bench.rng
    for m in range(32):
        value = sk.sk_ctrl(m % 2 == 0, m)
        accepted = sk.M_MIN <= m <= sk.M_MAX
        await bench.write(REGS.SK_CTRL, value, resp=0 if accepted else SLVERR)
        if accepted:
            await bench.expect(REGS.SK_CTRL_ACTIVE, value, f"SK_CTRL_ACTIVE after writing m = {m} while stopped")
    await bench.expect(REGS.SK_CTRL, sk.sk_ctrl(True, 16), "SK_CTRL after the refused writes")

    # while running a write reaches the shadow alone, and none is taken while an epoch is pending
    await bring_up(bench, sk_config(rng, 8, 0), None, int(rng.integers(0, 1 << 40)))
    await bench.write(REGS.SK_CTRL, sk.sk_ctrl(False, 9))
    await bench.expect(REGS.SK_CTRL, sk.sk_ctrl(False, 9))
    await bench.expect(REGS.SK_CTRL_ACTIVE, sk.sk_ctrl(True, 16), "SK_CTRL_ACTIVE after a shadow write")
    tick = 512 * -(-(bench.tb + 2048 + 100) // 512)
    await arm_epoch(bench, tick)
    await bench.write(REGS.SK_CTRL, sk.sk_ctrl(True, 12), resp=SLVERR)
    await bench.expect(REGS.SK_CTRL, sk.sk_ctrl(False, 9), "SK_CTRL after a write refused while pending")
    await wait_epoch_done(bench, tick, 0)
    await bench.expect(REGS.SK_CTRL_ACTIVE, sk.sk_ctrl(False, 9), "SK_CTRL_ACTIVE after the epoch")

    # the capture arm clears done and sets armed, and reads 0
    await sk.arm_capture(bench, 63, (1 << 40) + 5)
    state = await bench.read(REGS.SK_CAP_STATE)
    assert state & REGS.SK_CAP_ARMED and not state & REGS.SK_CAP_DONE, f"SK_CAP_STATE {state:#x} after the arm"
    await bench.expect(REGS.SK_CAP_ARM, 0)
    await bench.expect(REGS.SK_CAP_SEL, 63)
    await bench.expect(REGS.SK_CAP_TICK_HI, 1 << 8)


# false flags of Gaussian noise

RATE_BLOCKS = 72
RATE_DEVIATIONS = 2.0


async def noise_rate(bench, width):
    """Noise on every antenna at m = 8 in mode 0, with bounds two standard deviations out.

    8-bit antennas run at 4, 10 and 24 steps RMS, where Gaussian bounds hold as they are. 4-bit
    ones run at 2.5 steps RMS, where the quantizer moves R well away from 2, so the bounds are
    centred on the R of the quantized input as software must set them. The count of out-of-band
    antenna blocks must fall in the five-sigma band of a float64 Monte Carlo of the same
    quantized noise and bounds, which a correct design leaves with probability under 1e-6.
    """
    rng = bench.rng
    m = 8
    config = sk_config(rng, width, 0)
    antennas = config.antennas
    if width == 8:
        sigmas = np.array([4.0, 10.0, 24.0])[np.arange(antennas) % 3]
        r_low, r_high = sk.gaussian_bounds(m, RATE_DEVIATIONS)
    else:
        sigmas = np.full(antennas, 2.5)
        r_low, r_high = sk.centred_bounds(m, sk.quantized_r(4, 2.5), RATE_DEVIATIONS)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)

    last = (blocks.report(RATE_BLOCKS) // 64 + 1) * 64
    layers = [{a: Noise(float(sigmas[a])) for a in range(antennas)}]
    send_layers(bench, run, 64, last + 64 + SLACK, layers)
    model, view = await finish_and_check(bench, run, handshakes, log, last)

    # the rate from the chip's SK_CNT after the stop, over the tested antenna blocks of the model
    counts = [value for tb, address, value in log.entries[-antennas - 1:-1]]
    out = sum(counts)
    tested = sum(int(np.sum(d.tested[:antennas])) for d in view.decisions if d.landed)
    expected = 0.0
    variance = 0.0
    for sigma in sorted(set(sigmas.tolist())):
        share = int(np.sum(sigmas == sigma)) / antennas
        ap_rate, ap_error = sk.out_of_band_rate(width, sigma, m, r_low, r_high, 1, 40000, seed=int(sigma * 100))
        rate, error = sk.antenna_rate(ap_rate, ap_error)
        expected += share * rate
        variance += (share * error) ** 2
    low, high = sk.rate_band(tested, expected, variance ** 0.5)
    bench.log.info("%d-bit noise at m = %d: %d of %d antenna blocks out of band, float64 expects %.1f, "
                   "band %d to %d", width, m, out, tested, expected * tested, low, high)
    print(f"{width}-bit noise at m = {m}: {out} of {tested} antenna blocks out of band, float64 Monte Carlo "
          f"{expected * tested:.1f}, band {low} to {high}")
    assert tested >= antennas * RATE_BLOCKS, f"stimulus: only {tested} antenna blocks tested"
    assert low <= out <= high, f"{out} of {tested} antenna blocks out of band, float64 Monte Carlo gives " \
                               f"{expected * tested:.1f} (band {low} to {high})"


@bench_test(cycles=40000)
async def test_sk_noise_rate(bench):
    await noise_rate(bench, 8)


@bench_test(cycles=40000)
async def test_sk_noise_rate_width4(bench):
    # also the smallest m at full rate with all 64 APs
    await noise_rate(bench, 4)


# faults from chosen blocks

def fault_layers(width, blocks, antennas):
    """A tone, pulsed noise, a stuck value and zeros on four antennas from blocks 2, 3, 4 and 5.

    The tone stops after block 7, so a tested clean block clears its flag again.
    """
    tone, pulsed, stuck, zero = antennas
    full = 7 if width == 4 else 100
    faults = {tone: Tone(0.9 * full, 0.0371, blocks.start(2), blocks.start(8)),
              pulsed: Pulses(QUIET[width] / 4, full, 64, 8, blocks.start(3)),
              stuck: Stuck((3, -2) if width == 4 else (37, -5), blocks.start(4)),
              zero: Stuck((0, 0), blocks.start(5))}
    return faults


async def faults(bench, width):
    rng = bench.rng
    m, mode = 8, 1
    config = sk_config(rng, width, mode)
    antennas = config.antennas
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    read_lead, _ = await sk.calibrate(bench, handshakes)
    blocks = Blocks(run.t_start, m, config.n)
    chosen = [int(a) for a in rng.choice(antennas, 4, replace=False)]
    tone, pulsed, stuck, zero = chosen

    last = (blocks.report(10) // 64 + 1) * 64
    layers = [everyone(width, Noise(QUIET[width])), fault_layers(width, blocks, chosen)]
    send_layers(bench, run, 64 * config.n, last + 64 + SLACK, layers)

    # SK_FLAGGED one cycle before the report of blocks 2 and 4 and in the report cycle of blocks 3 and 5.
    # One read cannot follow another in the next cycle, so each decision gives one edge of the report.
    reads = {}
    for k, offset, address in ((2, -1, REGS.SK_FLAGGED), (3, 0, REGS.SK_FLAGGED), (4, -1, REGS.SK_FLAGGED),
                               (5, 0, REGS.SK_FLAGGED), (6, -1, REGS.SK_CNT(stuck)), (7, 0, REGS.SK_CNT(stuck)),
                               (8, 0, REGS.SK_FLAGGED)):
        value, tb = await log.read_at(address, blocks.report(k) + offset, read_lead)
        assert tb == blocks.report(k) + offset, f"stimulus: read at TB {tb}, aimed at {blocks.report(k) + offset}"
        reads[k] = value
    model, view = await finish_and_check(bench, run, handshakes, log, last)

    # the spectral outcome of each fault, from the stimulus alone
    want = {2: {tone: 0}, 3: {tone: 1, pulsed: 1}, 4: {stuck: 0, pulsed: 1}, 5: {stuck: 1, zero: 1},
            8: {tone: 0, stuck: 1, zero: 1}}
    wrong = [f"SK_FLAGGED {reads[k]:#010x} near the report of block {k}: antenna {a} expected {bit}"
             for k, bits in want.items() for a, bit in bits.items() if reads[k] >> a & 1 != bit]

    # the stuck antenna counts blocks 4 and 5 before the report of block 6, and 4 to 7 from that of block 7
    for k, count in ((6, 2), (7, 4)):
        if reads[k] != count:
            wrong.append(f"SK_CNT[{stuck}] {reads[k]} near the report of block {k}, expected {count}")
    for k, antenna, outcome in ((2, tone, "low"), (3, pulsed, "high"), (4, stuck, "low"), (5, zero, "floor")):
        decision = view.decision_of(blocks.start(k))
        if decision is None or decision.landing != blocks.decision(k):
            wrong.append(f"block {k}: the model's decision lands at {decision and decision.landing}, "
                         f"the specification at {blocks.decision(k)}")
        elif outcome not in decision.outcomes(antenna):
            wrong.append(f"block {k}: antenna {antenna} {sorted(decision.outcomes(antenna))} in the model, "
                         f"expected {outcome}")
    assert not wrong, "; ".join(wrong)


@bench_test(cycles=25000)
async def test_sk_faults(bench):
    await faults(bench, 8)


@bench_test(cycles=25000)
async def test_sk_width4_faults(bench):
    await faults(bench, 4)


@bench_test(cycles=25000)
async def test_sk_width4_halves_at_coarse_delays(bench):
    """Antenna a clean beside a bad a + 16, and a bad b beside a clean b + 16, each pair at different delays."""
    rng = bench.rng
    m, mode = 8, 0
    config = sk_config(rng, 4, mode)
    pair_a, pair_b = (int(a) for a in rng.choice(16, 2, replace=False))
    config.coarse[pair_a], config.coarse[pair_a + 16] = 3, 211
    config.coarse[pair_b], config.coarse[pair_b + 16] = 187, 0
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    read_lead, _ = await sk.calibrate(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)

    bad = {pair_a + 16: Stuck((5, 2), blocks.start(2)), pair_b: Pulses(0.3, 7, 32, 4, blocks.start(3))}
    last = (blocks.report(8) // 64 + 1) * 64
    send_layers(bench, run, 64, last + 64 + SLACK, [everyone(4, Noise(QUIET[4])), bad])
    values = {}
    for k in (2, 3):
        values[k] = await log.read_at(REGS.SK_FLAGGED, blocks.report(k), read_lead)
    await finish_and_check(bench, run, handshakes, log, last)
    want = {2: 1 << (pair_a + 16), 3: 1 << (pair_a + 16) | 1 << pair_b}
    for k, (value, tb) in values.items():
        assert tb == blocks.report(k), f"stimulus: read at TB {tb}, aimed at {blocks.report(k)}"
        mask = 1 << pair_a | 1 << (pair_a + 16) | 1 << pair_b | 1 << (pair_b + 16)
        assert value & mask == want[k], f"SK_FLAGGED {value:#010x} at TB {tb}, report of block {k}: " \
                                        f"pairs {pair_a} and {pair_b} expected {want[k] & mask:#010x}"


# full scale and block sizes

async def full_scale(bench, width, mode, m):
    """One antenna stuck at the most negative value: S1 = 2^(m+15), S2 = 2^(m+30) with 8-bit input."""
    rng = bench.rng
    config = sk_config(rng, width, mode, coarse_limit=8)
    antenna = int(rng.integers(0, config.antennas))
    r_low, r_high = sk.gaussian_bounds(m, 4.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    # delays that do not drift, so that no offset leaves the window over the long block
    bank = random_bank(rng, c1_limit=0, c2_limit=0, width=width)
    run, handshakes = await sk_bring_up(bench, config, plan, bank=bank)
    log = sk.ReadLog(bench, handshakes)
    blocks = Blocks(run.t_start, m, config.n)
    ap = 2 * antenna + int(rng.integers(0, 2))
    await sk.arm_capture(bench, ap, blocks.start(0))
    plan.captures.append((handshakes.last_write(), ap, blocks.start(0)))

    lowest = -(1 << (width - 1))
    last = (blocks.report(0) // 64 + 1) * 64
    layers = [everyone(width, Noise(QUIET[width])), {antenna: Stuck((lowest, lowest))}]
    send_layers(bench, run, 64 * config.n, last + 64 + SLACK, layers, lengths=(200, 2000))
    await bench.until_tb(blocks.report(0) + 20)
    capture = await log.read_capture()
    await finish_and_check(bench, run, handshakes, log, last)

    power = 2 * lowest * lowest
    want = {"state": REGS.SK_CAP_DONE | REGS.SK_CAP_TESTED | REGS.SK_CAP_LOW, "s1": power << m,
            "s2": power * power << m, "block": blocks.start(0)}
    wrong = [f"{name} {capture[name]:#x}, expected {value:#x}" for name, value in want.items()
             if capture[name] != value]
    assert not wrong, f"capture of AP {ap} stuck at full scale, m = {m}: " + "; ".join(wrong)


@bench_test(cycles=90000)
async def test_sk_full_scale_m16(bench):
    await full_scale(bench, 8, 0, 16)


@bench_test(cycles=600000)
async def test_sk_largest_m_mode3(bench):
    await full_scale(bench, 4, 3, 16)


# untested blocks

async def untested(bench, width):
    """A flagged sample and a missing sample inside blocks, which leave the flags as they are."""
    rng = bench.rng
    m, mode = 8, 1
    config = sk_config(rng, width, mode, coarse_limit=1)
    n = config.n
    antennas = config.antennas
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    read_lead, _ = await sk.calibrate(bench, handshakes)
    blocks = Blocks(run.t_start, m, n)
    stuck, clean = (int(a) for a in rng.choice(antennas, 2, replace=False))

    # stuck in blocks 1 to 4, clean from block 5; a flagged beat of the stuck antenna in block 3,
    # one of the clean antenna in block 2, and a missing beat in block 5
    layers = [everyone(width, Noise(QUIET[width])), {stuck: Stuck((2, 1), blocks.start(1), blocks.start(5))}]
    flags = {blocks.start(3) + 40 * n: 1 << stuck, blocks.start(2) + 100 * n: 1 << clean}
    missing = blocks.start(5) + 77 * n
    last = (blocks.report(7) // 64 + 1) * 64
    send_layers(bench, run, 32 * n, last + 64 + SLACK, layers, flags, keep=lambda s: s != missing)
    reads = {}
    for k in (1, 3, 4, 5, 6):
        reads[k] = await log.read_at(REGS.SK_FLAGGED, blocks.report(k), read_lead)
    model, view = await finish_and_check(bench, run, handshakes, log, last)

    # flagged from block 1, held by the untested blocks 3 and 5, cleared by block 6
    want = {1: 1, 3: 1, 4: 1, 5: 1, 6: 0}
    wrong = [f"report of block {k}: SK_FLAGGED bit {stuck} is {value >> stuck & 1}, expected {want[k]}"
             for k, (value, _) in reads.items() if value >> stuck & 1 != want[k]]
    for k, antenna in ((3, stuck), (2, clean), (5, stuck), (5, clean)):
        decision = view.decision_of(blocks.start(k))
        if decision is None or decision.tested[antenna]:
            wrong.append(f"block {k}: antenna {antenna} tested in the model")
    assert not wrong, "; ".join(wrong)


@bench_test(cycles=25000)
async def test_sk_untested_blocks(bench):
    await untested(bench, 8)


@bench_test(cycles=25000)
async def test_sk_width4_untested_blocks(bench):
    await untested(bench, 4)


# bounds and floor written while running

async def writes_at_copy(bench, width):
    """Bounds and floor written with their handshakes one cycle before and at the copy.

    A stuck antenna has R of exactly 1, a gated one R of exactly 8/3 and a zero one S1 of 0.
    Raising SK_R_LOW above 1 with the handshake at TB = B + SK_COPY_LAG - 1 flags the first in
    the decision of the block ending at B, and lowering it again at TB = B' + SK_COPY_LAG leaves
    block B' flagged and clears from the next. SK_R_HIGH goes down to 2.5 and back for the gated
    antenna, and SK_FLOOR from 0 to 1 and back for the zero one, the same way.
    """
    rng = bench.rng
    m, mode = 8, 0
    config = sk_config(rng, width, mode)
    antennas = config.antennas
    plan = SkPlan(sk.sk_ctrl(True, m), 0, sk.BOUND_MAX, 0)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    read_lead, write_lead = await sk.calibrate(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)
    stuck, gated, zero = (int(a) for a in rng.choice(antennas, 3, replace=False))

    last = (blocks.report(9) // 64 + 1) * 64
    value = (5, -3) if width == 4 else (60, -35)
    layers = [everyone(width, Noise(QUIET[width])),
              {stuck: Stuck((4, -3)), gated: Gated(value, 8, 3), zero: Stuck((0, 0))}]
    send_layers(bench, run, 64, last + 64 + SLACK, layers)
    steps = [(2, -1, REGS.SK_R_LOW, sk.r_register(1.5)), (3, 0, REGS.SK_R_HIGH, sk.r_register(2.5)),
             (4, 0, REGS.SK_R_LOW, 0), (5, -1, REGS.SK_FLOOR, 1), (6, -1, REGS.SK_R_HIGH, sk.BOUND_MAX),
             (7, 0, REGS.SK_FLOOR, 0)]
    for k, offset, address, value in steps:
        tb = await log.write_at(address, value, blocks.copy(k) + offset, write_lead)
        assert tb == blocks.copy(k) + offset, f"stimulus: write handshake at TB {tb}, aimed at " \
                                              f"{blocks.copy(k) + offset}"
        run.plan.writes.append((tb, address, value))
    model, view = await finish_and_check(bench, run, handshakes, log, last)

    # low in blocks 2 to 4, high in blocks 4 and 5, below the floor in blocks 5 to 7
    spans = ((stuck, "low", (2, 4)), (gated, "high", (4, 5)), (zero, "floor", (5, 7)))
    wrong = []
    for k in range(1, 9):
        decision = view.decision_of(blocks.start(k))
        for antenna, outcome, span in spans:
            want = span[0] <= k <= span[1]
            if decision is None or (outcome in decision.outcomes(antenna)) != want:
                wrong.append(f"block {k}: antenna {antenna} {outcome} in the model is not {want}")

    # the chip's SK_CNT after the stop, from the spans alone
    counts = {address: value for _, address, value in log.entries[-antennas - 1:-1]}
    for antenna, outcome, span in spans:
        got = counts[REGS.SK_CNT(antenna)]
        if got != span[1] - span[0] + 1:
            wrong.append(f"SK_CNT[{antenna}] {got} after the stop, {span[1] - span[0] + 1} blocks {outcome}")
    assert not wrong, "; ".join(wrong)


@bench_test(cycles=20000)
async def test_sk_bounds_written_at_copy(bench):
    await writes_at_copy(bench, 8)


@bench_test(cycles=20000)
async def test_sk_width4_bounds_written_at_copy(bench):
    await writes_at_copy(bench, 4)


# epochs, stops and starts

async def epochs_stop_start(bench, width):
    """An epoch on a block end that changes m, an epoch that changes the mode alone, then a stop and a start.

    The first epoch clears every flag and drops the decision of the block that ends on it. At
    the second the stuck antenna stays flagged and out of the beams. The flag is held across
    the stop and the start until the first tested block after the start clears it.
    """
    rng = bench.rng
    m = 8
    config = sk_config(rng, width, 0, coarse_limit=16)
    antennas = config.antennas
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan, beams=32)
    log = sk.ReadLog(bench, handshakes)
    read_lead, _ = await sk.calibrate(bench, handshakes)
    stuck = int(rng.integers(0, antennas))
    first = Blocks(run.t_start, m, 1)

    # m from 8 to 9 on a block end in mode 0, then mode 1 with SK_CTRL kept
    change_m = 512 * -(-(bench.tb + 2048 + 200) // 512)
    change_mode = change_m + 4096
    assert (change_m - first.first) % first.span == 0, "stimulus: the epoch is not on a block end"
    layers = [everyone(width, Noise(QUIET[width])), {stuck: Stuck((3, 3), first.start(1))}]
    horizon = change_mode + 2 * 6000
    beats = []
    for part, n in ((np.arange(first_stamp(bench, 64, 1, run), change_mode), 1),
                    (np.arange(change_mode, horizon, 2), 2)):
        data = sk.antenna_samples(rng, part, n, width, config.coarse, layers)
        beats += stream(rng, part, n, 64, data, None, (1, 200), width=width)
    bench.send(beats)

    await bench.write(REGS.SK_CTRL, sk.sk_ctrl(True, m + 1))
    _, arm_tb = await arm_epoch(bench, change_m)
    run.epochs.append((arm_tb, change_m, {"sk_ctrl": sk.sk_ctrl(True, m + 1)}))
    flagged_before, _ = await log.read_at(REGS.SK_FLAGGED, change_m - 100, read_lead)
    cleared, tb = await log.read_at(REGS.SK_FLAGGED, change_m + sk.REPORT_LAG, read_lead)
    await wait_epoch_done(bench, change_m, 0)
    await log.read(REGS.SK_CTRL_ACTIVE)

    await bench.write(REGS.MODE, 1)
    _, arm_tb = await arm_epoch(bench, change_mode)
    run.epochs.append((arm_tb, change_mode, {"mode": 1}))
    held, _ = await log.read_at(REGS.SK_FLAGGED, change_mode + 300, read_lead)
    third = Blocks(change_mode, m + 1, 2)
    last = (third.report(1) // 64 + 1) * 64
    model, view = await finish_and_check(bench, run, handshakes, log, last, stop=False)
    assert flagged_before >> stuck & 1, f"stimulus: antenna {stuck} not flagged before the first epoch"
    assert not cleared, f"SK_FLAGGED {cleared:#010x} at TB {tb} = E + SK_REPORT_LAG of the clearing epoch"
    assert held >> stuck & 1, f"antenna {stuck} not flagged after the epoch that kept SK_CTRL"
    ending = view.decision_of(change_m - first.span)
    assert ending is not None and not ending.landed, "the decision of the block ending on the epoch landed"
    kept = view.decision_of(third.start(0))
    assert kept is not None and kept.out_of_band[stuck], f"stimulus: antenna {stuck} not low after the mode change"

    # stop, then start again with the antenna clean
    await bench.write(REGS.CTRL, run.config.ctrl)
    stop = handshakes.last_write() + 1
    await bench.cycles(600)
    still, _ = await log.read_at(REGS.SK_FLAGGED, bench.tb + 40, read_lead)
    await bench.write(REGS.CTRL, run.config.ctrl | REGS.CTRL_ENABLE)
    start = handshakes.last_write() + 1
    t_start = 512 * (start // 512 + 3)
    restart = Blocks(t_start, m + 1, 2)
    stamps = np.arange(-(-(bench.tb + 100) // 2) * 2, restart.report(1) + SLACK, 2)
    clean = sk.antenna_samples(rng, stamps, 2, width, config.coarse, [everyone(width, Noise(QUIET[width]))])
    bench.truncate_input(int(stamps[0]))
    bench.send(stream(rng, stamps, 2, 64, clean, None, (1, 200), width=width))
    before, _ = await log.read_at(REGS.SK_FLAGGED, restart.report(0) - 1, read_lead)
    after, _ = await log.read_at(REGS.SK_FLAGGED, restart.report(1), read_lead)
    second_last = (restart.report(1) // 64 + 1) * 64
    await wait_frames(bench, run, second_last)

    stopped = run.model(bench, stop + 64, stop=stop)
    second = sk.restarted_model(stopped, start, bench.model_beats(), second_last + 64)
    assert second.t_start == t_start
    packets = [packet for packet in bench.take_packets() if packet.tick >= t_start]
    soft(bench, check_stream, packets, second, t_start, second_last)
    for message in log.check(SkView(stopped), before_tb=start) + log.check(SkView(second), after_tb=start):
        bench.findings.append(message)
    assert still >> stuck & 1, f"SK_FLAGGED {still:#010x} while stopped, antenna {stuck} no longer flagged"
    assert before >> stuck & 1, f"antenna {stuck} no longer flagged after the start, before its first tested block"
    assert not after >> stuck & 1, f"antenna {stuck} still flagged after clean tested blocks"


@bench_test(cycles=70000)
async def test_sk_epochs_stop_and_start(bench):
    await epochs_stop_start(bench, 8)


@bench_test(cycles=70000)
async def test_sk_width4_epochs_stop_and_start(bench):
    await epochs_stop_start(bench, 4)


# capture

async def capture(bench, width):
    """Captures of random APs of all 64 and random ticks, against the model and numpy sums of the samples sent.

    With 8-bit input an AP of 32 or more captures zero sums.
    """
    rng = bench.rng
    m, mode = 8, 0
    config = sk_config(rng, width, mode)
    r_low, r_high = sk.gaussian_bounds(m, 2.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)
    last = (blocks.report(14) // 64 + 1) * 64
    levels = (0.5, 3.0) if width == 4 else (2.0, 30.0)
    layers = [{a: Noise(float(rng.uniform(*levels))) for a in range(config.antennas)}]
    stamps, samples = send_layers(bench, run, 64, last + 64 + SLACK, layers)

    captures = []
    for index in range(5):
        ap = int(rng.integers(0, 64))
        tick = blocks.start(2 * index) + int(rng.integers(-100, 100))
        await sk.arm_capture(bench, ap, tick)
        run.plan.captures.append((handshakes.last_write(), ap, tick))
        while True:
            state = await bench.read(REGS.SK_CAP_STATE)
            if state & REGS.SK_CAP_DONE:
                break
            assert bench.tb < tick + 4 * blocks.span, f"capture of AP {ap} from tick {tick} not done"
        captures.append(await log.read_capture())
    await finish_and_check(bench, run, handshakes, log, last)

    # the sums from the samples sent, for the blocks the chip says it captured
    for index, taken in enumerate(captures):
        ap = run.plan.captures[index][1]
        antenna = ap // 2
        if antenna >= config.antennas:
            assert taken["s1"] == 0 and taken["s2"] == 0, f"AP {ap} of 8-bit input captured nonzero sums"
            continue
        ticks = np.arange(taken["block"], taken["block"] + blocks.span)
        rows = np.searchsorted(stamps, ticks - int(config.coarse[antenna]))
        power = (samples[rows, ap] ** 2).sum(axis=1)
        want = (int(power.sum()), int((power ** 2).sum()))
        assert (taken["s1"], taken["s2"]) == want, \
            f"capture of AP {ap} at block {taken['block']}: S1 {taken['s1']}, S2 {taken['s2']}, " \
            f"numpy sums of the samples sent {want}"


@bench_test(cycles=30000)
async def test_sk_capture(bench):
    await capture(bench, 8)


@bench_test(cycles=30000)
async def test_sk_width4_capture(bench):
    await capture(bench, 4)


@bench_test(cycles=20000)
async def test_sk_capture_arm_at_report(bench):
    """SK_CAP_ARM written again around the report of the block a pending arm waits for.

    With the handshake at TB = B + 137 the arm takes effect in the report cycle, so the capture
    completes and is armed again, which clears done. At B + 136 and B + 135 the arm comes first,
    and the block, whose bounds were copied before it, is not captured.
    """
    rng = bench.rng
    m = 8
    config = sk_config(rng, 8, 0)
    r_low, r_high = sk.gaussian_bounds(m, 2.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    read_lead, write_lead = await sk.calibrate(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)
    ap = int(rng.integers(0, 32))
    last = (blocks.report(7) // 64 + 1) * 64
    send_layers(bench, run, 64, last + 64 + SLACK, [everyone(8, Noise(QUIET[8]))])

    async def arm(tb):
        seen = await log.write_at(REGS.SK_CAP_ARM, REGS.ARM, tb, write_lead)
        assert seen == tb, f"stimulus: SK_CAP_ARM handshake at TB {seen}, aimed at {tb}"
        run.plan.captures.append((seen, ap, blocks.start(1)))

    # an arm pending for blocks 1, 3 and 5 in turn, and a second arm near each one's report
    await sk.arm_capture(bench, ap, blocks.start(1))
    run.plan.captures.append((handshakes.last_write(), ap, blocks.start(1)))
    states = {}
    for k, offset in ((1, 137), (3, 136), (5, 135)):
        if k > 1:
            await arm(blocks.report(k - 1) + 20)
        await arm(blocks.end(k) + offset)
        await bench.until_tb(blocks.report(k) + 10)
        states[k] = await log.read_capture()
        bench.log.info("SK_CAP_ARM at B + %d of block %d: SK_CAP_STATE %#x, block %+d from block %d's first tick",
                       offset, k, states[k]["state"], states[k]["block"] - blocks.start(k), k)
    await finish_and_check(bench, run, handshakes, log, last)

    # from the specification alone
    armed, done = REGS.SK_CAP_ARMED, REGS.SK_CAP_DONE
    wrong = []
    if states[1]["block"] != blocks.start(1) or states[1]["state"] & (armed | done) != armed:
        wrong.append(f"arm in the report cycle of block 1: SK_CAP_STATE {states[1]['state']:#x}, block "
                     f"{states[1]['block']}, expected block {blocks.start(1)} captured and armed again")
    for k in (3, 5):
        if states[k]["block"] == blocks.start(k) or states[k]["state"] & (armed | done) != armed:
            wrong.append(f"arm before the report cycle of block {k}: SK_CAP_STATE {states[k]['state']:#x}, "
                         f"block {states[k]['block']}, expected block {blocks.start(k)} not captured and armed")
    assert not wrong, "; ".join(wrong)


# core reset

@bench_test(cycles=30000)
async def test_sk_core_reset_mid_traffic(bench):
    """A core reset with SK flagging under traffic, and an SK_FLAGGED read in the first cycle after it."""
    rng = bench.rng
    m = 8
    config = sk_config(rng, 8, 0)
    r_low, r_high = sk.gaussian_bounds(m, 6.0)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    blocks = Blocks(run.t_start, m, 1)
    stuck = int(rng.integers(0, 16))
    layers = [everyone(8, Noise(QUIET[8])), {stuck: Stuck((9, 9))}]
    send_layers(bench, run, 64, blocks.report(6) + 2000, layers)
    await bench.until_tb(blocks.report(3) + 30)
    flagged = await bench.read(REGS.SK_FLAGGED)
    assert flagged >> stuck & 1, f"stimulus: antenna {stuck} not flagged before the reset"

    import cocotb
    read = {}

    def first_cycle():
        read["task"] = cocotb.start_soon(bench.axil.read(REGS.SK_FLAGGED, 4))

    handshakes.remove()
    await bench.reset_core(count=10, before_release=first_cycle)
    response = await read["task"]
    value = int.from_bytes(response.data, "little")
    assert int(response.resp) == 0 and value == 0, f"SK_FLAGGED {value:#x} ({response.resp}) in the first cycle"
    for address, reset in ((REGS.SK_CTRL, REGS.SK_CTRL_RESET), (REGS.SK_CTRL_ACTIVE, REGS.SK_CTRL_RESET),
                           (REGS.SK_R_LOW, REGS.SK_R_LOW_RESET), (REGS.SK_R_HIGH, REGS.SK_R_HIGH_RESET),
                           (REGS.SK_FLOOR, REGS.SK_FLOOR_RESET), (REGS.SK_FLAGGED, 0), (REGS.SK_CAP_STATE, 0),
                           (REGS.SK_CNT(stuck), 0), (REGS.IRQ_STATUS, 0)):
        await bench.expect(address, reset, f"{REGS.name_of(address)} after a core reset")

    # a new run flags from a clear state
    bench.clear_accepted()
    bench.take_packets()
    run, handshakes = await sk_bring_up(bench, sk_config(rng, 8, 0), plan)
    log = sk.ReadLog(bench, handshakes)
    blocks = Blocks(run.t_start, m, 1)
    last = (blocks.report(4) // 64 + 1) * 64
    send_layers(bench, run, 64, last + 64 + SLACK, layers)
    await finish_and_check(bench, run, handshakes, log, last)


# throughput and exactness with flags changing

def changing_layers(rng, width, blocks, count):
    """Noise, with faults that start and end on random blocks of random antennas."""
    antennas = 32 if width == 4 else 16
    layers = [everyone(width, Noise(QUIET[width]))]
    full = 7 if width == 4 else 100
    for index in range(count):
        antenna = int(rng.integers(0, antennas))
        begin = int(rng.integers(0, blocks[1]))
        end = begin + int(rng.integers(1, 4))
        kind = index % 4
        start, stop = blocks[0].start(begin), blocks[0].start(end)
        behaviour = (Tone(0.8 * full, float(rng.uniform(0.01, 0.4)), start, stop),
                     Pulses(QUIET[width] / 4, full, 64, 8, start, stop), Stuck((1, -1), start, stop),
                     Stuck((0, 0), start, stop))[kind]
        layers.append({antenna: behaviour})
    return layers


SK_BLOCKS = 10


async def full_rate(bench, width, mode):
    rng = bench.rng
    m = 8
    config = sk_config(rng, width, mode)
    config.coarse[rng.choice(config.antennas, 2, replace=False)] = rng.integers(200, 256, 2)
    r_low, r_high = sk.gaussian_bounds(m, 2.5)
    plan = SkPlan(sk.sk_ctrl(True, m), r_low, r_high, 1)
    run, handshakes = await sk_bring_up(bench, config, plan)
    log = sk.ReadLog(bench, handshakes)
    n = config.n
    blocks = Blocks(run.t_start, m, n)
    last = (blocks.report(SK_BLOCKS) // 64 + 1) * 64
    layers = changing_layers(rng, width, (blocks, SK_BLOCKS), 12)
    lead = int(rng.integers(1, 256)) * n
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    samples = sk.antenna_samples(rng, stamps, n, width, config.coarse, layers)
    flags = np.where(rng.random(stamps.size) < 0.002, 1 << rng.integers(0, config.antennas, stamps.size), 0)
    bench.send(stream(rng, stamps, n, lead, samples, flags, (1, 200), width=width))
    model, view = await finish_and_check(bench, run, handshakes, log, last)
    changes = view.flag_changes()
    assert changes >= 4, f"stimulus: only {changes} flag changes"
    bench.log.info("%d-bit input, mode %d with SK: %d flag changes", width, mode, changes)


@bench_test(cycles=15000)
async def test_sk_full_rate_mode0(bench):
    await full_rate(bench, 8, 0)


@bench_test(cycles=15000)
async def test_sk_full_rate_mode1(bench):
    await full_rate(bench, 8, 1)


@bench_test(cycles=25000)
async def test_sk_full_rate_mode2(bench):
    await full_rate(bench, 8, 2)


@bench_test(cycles=40000)
async def test_sk_full_rate_mode3(bench):
    await full_rate(bench, 8, 3)


@bench_test(cycles=15000)
async def test_sk_width4_full_rate_mode0(bench):
    await full_rate(bench, 4, 0)


@bench_test(cycles=15000)
async def test_sk_width4_full_rate_mode1(bench):
    await full_rate(bench, 4, 1)


@bench_test(cycles=25000)
async def test_sk_width4_full_rate_mode2(bench):
    await full_rate(bench, 4, 2)


@bench_test(cycles=40000)
async def test_sk_width4_full_rate_mode3(bench):
    await full_rate(bench, 4, 3)


# accuracy with SK on and nothing flagged

async def enable_passive(bench, m=8):
    """SK on with bounds and floor that no block leaves here, and a capture armed for the first block.

    R of these inputs stays far below the top of SK_R_HIGH (4 - 2^-16), and S1 is never below 0.
    """
    await bench.write_many([(REGS.SK_CTRL, sk.sk_ctrl(True, m)), (REGS.SK_R_LOW, 0),
                            (REGS.SK_R_HIGH, sk.BOUND_MAX), (REGS.SK_FLOOR, 0)])
    await sk.arm_capture(bench, 0, 0)


async def passive_checked(bench, m=8):
    """SK was in force and tested the first block, and nothing was flagged or counted."""
    await bench.expect(REGS.SK_CTRL_ACTIVE, sk.sk_ctrl(True, m))
    state = await bench.read(REGS.SK_CAP_STATE)
    assert state & REGS.SK_CAP_DONE and state & REGS.SK_CAP_TESTED, \
        f"SK_CAP_STATE {state:#x}: the first block was not captured as tested"
    flagged, counts, irq = await sk.read_report(bench)
    assert not flagged and not any(counts) and not irq & REGS.IRQ_SK_FLAG, \
        f"SK_FLAGGED {flagged:#x}, SK_CNT {counts}, IRQ_STATUS {irq:#x} with bounds that flag nothing"


@bench_test(cycles=30000)
async def test_sk_fractional_delay_accuracy(bench):
    await enable_passive(bench)
    await fractional_delay_accuracy(bench, 8, FD_SCALE)
    await passive_checked(bench)


@bench_test(cycles=20000)
async def test_sk_beam_snr(bench):
    await enable_passive(bench)
    await beam_snr(bench, 8, SNR_SCALE)
    await passive_checked(bench)


@bench_test(cycles=30000)
async def test_sk_width4_fractional_delay_accuracy(bench):
    await enable_passive(bench)
    await fractional_delay_accuracy(bench, 4, FD_SCALE_4BIT)
    await passive_checked(bench)


@bench_test(cycles=20000)
async def test_sk_width4_beam_snr(bench):
    await enable_passive(bench)
    await beam_snr(bench, 4, SNR_SCALE_4BIT)
    await passive_checked(bench)
