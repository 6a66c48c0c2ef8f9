"""Top-level tests of stopping and restarting the datapath, and of the output FIFO under MAC stalls."""

from dataclasses import replace
from types import SimpleNamespace

import numpy as np

from ngp_ctrl_write import busy_phases, clear_tb, write_ctrl_at
from ngp_env import ANTENNAS, APS, BEAMS, REGS, Config, InBeat, check_stream, random_bank, random_coefs, \
    random_samples, random_scales, stream
from ngp_model.tail import output_fifo
from ngp_runs import ReadyRecord, chip_model, fifo_drops_settled, output_lags, write_ctrl_clear_of
from ngp_model.chip import ROLE_TAIL
from test_top import SLACK, arm_epoch, bench_test, bring_up, check_counters, check_irq, epoch_stamps, first_stamp, \
    log_differing_frames, read_counters, read_until_clear, soft, write_shadows

COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_FRAMES", "CNT_PKT_SENT",
            "CNT_PKT_DROP"]


def check_packets(bench, packets, model, first):
    """Packets bit-exact to the model and exactly the model's frames, in order."""
    soft(bench, check_stream, packets, model, first, model.frames[-1].tick)
    received = [packet.tick for packet in packets]
    expected = [frame.tick for frame in model.frames]
    assert received == expected, f"frames {received[:1]} to {received[-1:]} ({len(received)}) sent, model " \
                                 f"{expected[:1]} to {expected[-1:]} ({len(expected)})"


def insert_late_beats(bench, rng, after_tb, count):
    """Late single-beat frames, placed in the queued stream after the first frame that ends from after_tb."""
    rest = bench.pending[bench.pending_index:]
    index = next(i for i, beat in enumerate(rest) if beat.last and beat.tb >= after_tb) + 1
    tb = rest[index - 1].tb + 1
    late = [InBeat(tb + k - 3, tb + k, random_samples(rng, 1)[0], tb + k - 3) for k in range(count)]
    bench.pending = rest[:index] + late + rest[index:]
    bench.pending_index = 0
    return late


async def read_sat(bench):
    return np.array([await bench.read(REGS.SAT_CNT(i)) for i in range(64)])


def sat_model(bench, values, models):
    """The model of the stop cycle, within the write that cleared ENABLE, whose SAT_CNT was read.

    Rows leave the aligner in every cycle, so SAT_CNT tells the cycle in which the stop took
    effect. When no cycle of the write fits, the first one is reported as a mismatch.
    """
    for stop, model in models.items():
        if np.array_equal(values, model.sat_cnt):
            bench.log.info("SAT_CNT fits a stop at TB %d", stop)
            return model
    stop, model = next(iter(models.items()))
    soft(bench, check_sat, values, model)
    bench.log.error("no stop from TB %d to %d fits SAT_CNT", stop, max(models))
    return model


def check_sat(values, model):
    wrong = [i for i in range(64) if values[i] != model.sat_cnt[i]]
    assert not wrong, f"SAT_CNT[{wrong[0]}]: read {values[wrong[0]]}, model {model.sat_cnt[wrong[0]]} " \
                      f"({len(wrong)} of 64 differ)"


@bench_test(cycles=40000)
async def test_stop_and_restart(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=1, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    n = config.n
    lead = int(rng.integers(0, 400)) & ~1
    horizon = run.t_start + 9000
    stamps = np.arange(first_stamp(bench, lead, n, run), horizon, n)
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 100)))

    # Stop just after the first rows of a frame have left the aligner, with late beats
    # while stopped that no counter takes. The packets after the restart show whether
    # anything of the cut frame stayed in the tail.
    phases = busy_phases(0, False)
    await bench.until_tb(run.t_start + 64 * 20)
    first_row = output_lags()["align_lag"] % 64
    stop_first, stop_last = await write_ctrl_clear_of(bench, 0, phases, phase=first_row + 1)
    bench.log.info("ENABLE cleared by a write from TB %d to %d", stop_first, stop_last)
    stop = stop_first + 1
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_RUNNING, f"STATUS {status:#x} after ENABLE cleared"
    late = insert_late_beats(bench, rng, bench.tb + 20, 10)
    await bench.cycles(600)
    before = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)
    sat = await read_sat(bench)

    models = {tb: chip_model(run, bench.model_beats(), tb, stop=tb) for tb in range(stop, stop_last + 2)}
    model = models[stop]
    assert model.cut_frame is not None, "stimulus: no frame was leaving the aligner at the stop"
    bench.log.info("%d frames out, frame %d cut", len(model.frames), model.cut_frame.tick)
    check_packets(bench, before, model, run.t_start)
    soft(bench, check_counters, counters, model)
    model = sat_model(bench, sat, models)

    # restart away from a 512-tick boundary, so that T_START is the same for any cycle of the write
    while bench.tb % 512 < 64 or bench.tb % 512 > 400:
        await bench.cycles(16)
    again_first, again_last = await write_ctrl_clear_of(bench, regs.CTRL_ENABLE, set(), boundary=512)
    bench.log.info("ENABLE set by a write from TB %d to %d", again_first, again_last)
    taken = {id(beat): tb for _, tb, beat in bench.accepted_raw}
    assert all(stop_last < taken.get(id(beat), -1) < again_first for beat in late), \
        "stimulus: the late beats were not presented while the datapath was stopped"
    t_restart = 512 * (again_last // 512 + 3)
    last = t_restart + 64 * 24
    assert last + 64 + SLACK < horizon
    await bench.until_tb(last + 64 + 110 + 200)
    await bench.cycles(100)
    end_first, end_last = await write_ctrl_clear_of(bench, 0, phases)
    bench.log.info("ENABLE cleared by a write from TB %d to %d", end_first, end_last)
    await bench.cycles(600)
    after = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)
    sat = await read_sat(bench)
    status = await bench.check_irq_line()

    models = {}
    for tb in range(end_first + 1, end_last + 2):
        models[tb] = model.restarted(again_last)
        models[tb].add_beats(bench.model_beats())
        models[tb].stop(tb)
        models[tb].run(tb + 64)
    restarted = models[end_first + 1]
    bench.log.info("second run from T_START %d, %d frames out, frame %d cut", restarted.t_start,
                   len(restarted.frames), restarted.cut_frame.tick)
    check_packets(bench, after, restarted, restarted.t_start)
    soft(bench, check_counters, counters, restarted)
    soft(bench, check_irq, status, restarted)
    sat_model(bench, sat, models)


def late_around(rng, stamps, lead, samples, hole):
    """Full-rate input whose beats due in the hole of TBs give way to late beats, one a cycle.

    The stamps left out of the hole are read only after a stop inside it.
    """
    kept = (stamps - lead < hole[0]) | (stamps - lead >= hole[1])
    beats = stream(rng, stamps[kept], 1, lead, samples[kept], None, (1, 64))
    split = next(index for index, beat in enumerate(beats) if beat.tb >= hole[1])
    late = [InBeat(tb - 4, tb, np.zeros((APS, 2)), tb - 4) for tb in range(*hole)]
    return beats[:split] + late + beats[split:]


def late_count_stop(models, counters, first, last):
    """The stop cycle, of those a CTRL write from TB first to last can give, whose model
    counts the CNT_IN_LATE that was read."""
    fits = [tb for tb in range(first + 1, last + 2) if models[tb].counters["CNT_IN_LATE"] == counters["CNT_IN_LATE"]]
    assert len(fits) == 1, f"CNT_IN_LATE {counters['CNT_IN_LATE']} fits stops at TB {fits}, a write from " \
                           f"TB {first} to {last}"
    return fits[0]


async def stop_among_late_beats(bench, place_write, bank=None, reads=()):
    """Clears ENABLE in mode 0 under a tail gain high enough that nearly every output sample
    saturates, and compares the outcome with the model of the stop cycle.

    place_write gives the TB of the write from T_START. Late beats in every cycle around the
    write make CNT_IN_LATE give the stop cycle, and the samples read around it are missing,
    so that a stage placed a cycle early or late changes both SAT_CNT and CNT_UNDERRUN.
    reads(t_start) lists the TBs, before the write or after it, at which CNT_CLAMP is read.
    Returns the run, the stop, its model and the (first TB, last TB, value) of those reads.
    """
    rng = bench.rng
    scales = random_scales(rng)
    scales[:8] = rng.integers(0x8000, 0x10000, 8) | rng.integers(6, 12, 8) << 16
    config = Config(mode=0, coarse=rng.integers(0, 8, ANTENNAS), coefs=random_coefs(rng), scales=scales)
    bank = random_bank(rng) if bank is None else bank
    run = await bring_up(bench, config, bank, int(rng.integers(0, 1 << 40)))

    write_tb = place_write(run.t_start)
    read_tbs = sorted(reads(run.t_start)) if reads else []
    clamps = []

    async def read_clamps(before):
        for tb in [tb for tb in read_tbs if (tb < write_tb) == before]:
            await bench.until_tb(tb)
            first = bench.tb
            value = await bench.read(REGS.CNT_CLAMP)
            clamps.append((first, bench.tb, value))

    lead = 64
    hole = (write_tb - 16, write_tb + 48)
    stamps = np.arange(first_stamp(bench, lead, 1, run), write_tb + 2000)
    stamps = stamps[(stamps < write_tb - 14) | (stamps >= write_tb + 32)]
    bench.send(late_around(rng, stamps, lead, random_samples(rng, stamps.size), hole))

    await read_clamps(True)
    stop_first, stop_last = await write_ctrl_at(bench, write_tb, config.ctrl)
    bench.log.info("ENABLE cleared by a write from TB %d to %d", stop_first, stop_last)
    assert hole[0] < stop_first and stop_last + 1 < hole[1], f"stimulus: the write is outside the late beats {hole}"
    await read_clamps(False)
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)
    sat = await read_sat(bench)

    # The input checks are made in the cycle that takes the beat, so CNT_IN_LATE gives the stop
    models = {tb: chip_model(run, bench.model_beats(), tb, stop=tb) for tb in range(stop_first, stop_last + 3)}
    stop = late_count_stop(models, counters, stop_first, stop_last)
    model = models[stop]

    near = [models[stop - 1], models[stop + 1]]
    sat_near = [int(other.sat_cnt.sum()) for other in near]
    underrun_near = [other.counters["CNT_UNDERRUN"] for other in near]
    assert int(model.sat_cnt.sum()) not in sat_near, \
        f"stimulus: SAT_CNT of the model sums to {model.sat_cnt.sum()} a cycle either side of the stop"
    assert model.counters["CNT_UNDERRUN"] not in underrun_near, \
        f"stimulus: CNT_UNDERRUN of the model is {model.counters['CNT_UNDERRUN']} a cycle either side of the stop"
    bench.log.info("stopped at TB %d (T_START + %d), %d frames out: SAT_CNT sum %d, model %d (%d and %d a cycle "
                   "before and after), CNT_UNDERRUN %d, model %d (%d and %d)", stop, stop - run.t_start,
                   len(model.frames), sat.sum(), model.sat_cnt.sum(), *sat_near, counters["CNT_UNDERRUN"],
                   model.counters["CNT_UNDERRUN"], *underrun_near)
    soft(bench, check_packets, bench, packets, model, run.t_start)
    soft(bench, check_counters, counters, model)
    soft(bench, check_sat, sat, model)
    return run, stop, model, clamps


@bench_test(cycles=12000)
async def test_stop_cycle_counts(bench):
    rng = bench.rng
    phases = busy_phases(0, False)
    _, _, model, _ = await stop_among_late_beats(
        bench, lambda t_start: clear_tb(t_start + 64 * 6 + int(rng.integers(0, 64)), phases))
    assert model.cut_frame is not None, "stimulus: no frame was leaving the aligner at the stop"


def clamp_ramps(rng):
    """A bank whose beam 0 of antennas 0 to 4 leaves the offset range 300 ticks after T_START,
    and whose beam 2 of antennas 5 to 7 enters it 1300 ticks after, so that CNT_CLAMP
    stands still between the two."""
    bank = random_bank(rng)
    bank.c0[:5, 0] = int(16.5 * 65536)
    bank.c1[:5, 0] = -int(0.5 * 2 ** 40 / 300)
    bank.c0[5:8, 2] = int(14.5 * 65536)
    bank.c1[5:8, 2] = int(1.5 * 2 ** 40 / 1300)
    bank.c2[:8, [0, 2]] = 0
    return bank


@bench_test(cycles=12000)
async def test_clamp_count_across_stop(bench):
    rng = bench.rng
    phases = busy_phases(0, False)
    run, stop, model, reads = await stop_among_late_beats(
        bench, lambda t_start: clear_tb(t_start + 1600 + int(rng.integers(0, 64)), phases), clamp_ramps(rng),
        lambda t_start: [t_start + 700, t_start + 1000, t_start + 1600 + 100, t_start + 1600 + 300])

    # clamps of every tick, as if the datapath ran on
    lane_lag = model.lane_lag
    running = chip_model(run, bench.model_beats(), stop + 64)
    counted = np.concatenate([[0], np.cumsum(running.tick_clamps)])

    def count_at(tb):
        """Clamps of the ticks whose offsets were checked before TB tb."""
        return int(counted[min(max(0, tb - lane_lag - run.t_start), counted.size - 1)])

    # The stop must decide the count. Cut where rows reach the aligner, it would be lower.
    final = model.counters["CNT_CLAMP"]
    assert count_at(stop) == final and count_at(stop - 1) != final and count_at(stop + 1) != final, \
        "stimulus: CNT_CLAMP of the model does not change a cycle either side of the stop"
    assert count_at(stop - model.readout_lag + lane_lag) != final, "stimulus: the lanes' lag does not matter"

    # While running the count must stand still over the read and for long before it, as the
    # specification gives no cycle for a count to show, and while stopped it must be final.
    for first, last, value in reads:
        if first < stop:
            counts = {count_at(tb) for tb in range(first - 200, last + 2)}
            assert len(counts) == 1 and counts.pop() > 0, f"stimulus: CNT_CLAMP moves in the model near TB {first}"
            expected = count_at(first)
        else:
            expected = final
        bench.log.info("CNT_CLAMP read %d from TB %d (stop + %d), model %d", value, first, first - stop, expected)
        if value != expected:
            bench.findings.append(f"CNT_CLAMP read {value} from TB {first} (stop at {stop}), model {expected}")
            bench.log.error("%s", bench.findings[-1])
    assert [first < stop for first, _, _ in reads] == [True, True, False, False]


# A CTRL write started at TB w stops the datapath at TB w + 2 in this bench
CTRL_WRITE_STOP = 2


@bench_test(cycles=12000)
async def test_stop_cycle_after_frame(bench):
    # stop in the cycle after the last row of frame 6 leaves the aligner
    frame_end = 64 * 6 + 63 + output_lags()["align_lag"]
    run, stop, model, _ = await stop_among_late_beats(bench, lambda t_start: t_start + frame_end + 1 - CTRL_WRITE_STOP)
    assert stop == run.t_start + frame_end + 1, \
        f"stimulus: the stop came at T_START + {stop - run.t_start}, not in the cycle after T_START + {frame_end}"
    assert model.cut_frame is None and model.frames[-1].tick == run.t_start + 64 * 6, \
        "stimulus: the model's last frame is not the one whose last row left just before the stop"


@bench_test(cycles=40000)
async def test_timebase_load_while_running(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=0, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    load = int(rng.integers(1 << 20, 1 << 40))
    run = await bring_up(bench, config, bank, load)
    lead = int(rng.integers(0, 200))
    stamps = np.arange(first_stamp(bench, lead, 1, run), run.t_start + 5000)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 100)))

    # The input ends before the load, because the bench stamps beats by the timebase.
    await bench.until_tb(run.t_start + 64 * 16)
    bench.truncate_input(bench.tb + lead + 300)
    await bench.input_done()
    old_beats = bench.model_beats()
    bench.clear_accepted()
    # armed ahead, with i_sync in a cycle clear of frame completions at the aligner output
    new_load = int(rng.choice([int(rng.integers(0, load // 2)), int(rng.integers(load * 2, 1 << 42))]))
    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, new_load)
    await bench.write(regs.TB_ARM, regs.ARM)
    phases = busy_phases(0, False)
    while any((bench.tb + 2 + k) % 64 in phases for k in range(-6, 7)):
        await bench.cycles(1)
    stop = await bench.pulse_sync(new_load)
    t_start = 512 * (new_load // 512 + 3)
    bench.log.info("timebase loaded with %d in the cycle after old TB %d", new_load, stop - 1)
    await bench.cycles(3)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_TB_RUNNING and not status & regs.STATUS_TB_ARMED, f"STATUS {status:#x} after the load"

    # new input by the new timebase
    last = t_start + 64 * 20
    new_stamps = np.arange(first_stamp(bench, lead, 1), last + 64 + SLACK + lead)
    new_stamps = new_stamps[new_stamps >= t_start - 64 * 2]
    bench.send(stream(rng, new_stamps, 1, lead, random_samples(rng, new_stamps.size), None, (1, 100)))
    await bench.until_tb(last + 64 + 110 + 200)
    end_first, _ = await write_ctrl_clear_of(bench, 0, phases)
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)

    model = chip_model(run, old_beats, stop, stop=stop, load=True)
    bench.log.info("old run: %d frames out, frame %s cut", len(model.frames),
                   None if model.cut_frame is None else model.cut_frame.tick)
    restarted = model.restarted(new_load)
    assert restarted.t_start == t_start
    restarted.add_beats(bench.model_beats())
    restarted.stop(end_first + 1)
    restarted.run(end_first + 65)

    old_count = len(model.frames)
    check_packets(bench, packets[:old_count], model, run.t_start)
    check_packets(bench, packets[old_count:], restarted, t_start)
    soft(bench, check_counters, counters, restarted)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_TB_RUNNING and not status & regs.STATUS_RUNNING, f"STATUS {status:#x} at the end"


def stall_pattern(rng, t_start, frames, lags):
    """Stall windows of the MAC whose drops hold for every place of the fit check."""
    while True:
        windows = []
        tb = t_start + 256
        while tb < t_start + 64 * frames - 400:
            start = tb + int(rng.integers(20, 300))
            length = int(rng.integers(40, 500))
            windows.append((start, start + length))
            tb = start + length
        ready = stall_ready(windows)
        outcomes = set()
        for lag in range(lags["align_lag"], lags["out_lag"] - 64 + 1):
            arrivals = [(t_start + 64 * k, t_start + 64 * k + lag) for k in range(frames)]
            times = output_fifo(arrivals, ready, lags["out_lag"])
            outcomes.add(tuple(tick for tick, value in times.items() if value is None))
        if len(outcomes) == 1 and len(next(iter(outcomes))) >= 4:
            return windows


def stall_ready(windows):
    return lambda tb: not any(start <= tb < end for start, end in windows)


@bench_test(cycles=30000)
async def test_mac_stalls_drop_whole_packets(bench):
    rng = bench.rng
    config = Config(mode=2, coarse=rng.integers(0, 20, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng),
                    irq_enable=REGS.IRQ_PKT_DROP)
    bank = random_bank(rng)
    load = int(rng.integers(0, 1 << 40))
    t_start = 512 * (load // 512 + 3)
    frames = 48
    windows = stall_pattern(rng, t_start, frames, output_lags())
    stalled = stall_ready(windows)
    ready = ReadyRecord(lambda cycle, tb: tb is None or stalled(tb))
    bench.ready_policy = ready
    run = await bring_up(bench, config, bank, load)

    lead = int(rng.integers(0, 1000)) & ~3
    last = t_start + 64 * (frames - 1)
    stamps = np.arange(first_stamp(bench, lead, 4, run), last + 64 + SLACK + lead, 4)
    bench.send(stream(rng, stamps, 4, lead, random_samples(rng, stamps.size), None, (1, 64)))
    await bench.until_tb(last + 64 + 110 + 300)
    status = await bench.check_irq_line()
    stop_first, _ = await write_ctrl_clear_of(bench, 0, busy_phases(0, False))
    await bench.cycles(600)
    read_tb = bench.tb
    packets = bench.take_packets()
    counters = await read_counters(bench, ["CNT_PKT_SENT", "CNT_PKT_DROP", "CNT_FRAMES"])

    model = chip_model(run, bench.model_beats(), stop_first + 1, stop=stop_first + 1, ready=ready.at, until=read_tb)
    assert fifo_drops_settled(model), "stimulus: the drops depend on where in the tail the fit check sits"
    bench.log.info("stalls %s, model drops frames %s", [(a - t_start, b - a) for a, b in windows],
                   [(tick - t_start) // 64 for tick in model.dropped])
    soft(bench, check_stream, packets, model, t_start, model.frames[-1].tick, drops=True)
    received = [packet.tick for packet in packets]
    kept = [frame.tick for frame in model.packet_frames]
    assert received == kept, f"frames {[(t - t_start) // 64 for t in sorted(set(kept) - set(received))]} missing " \
                             f"and {[(t - t_start) // 64 for t in sorted(set(received) - set(kept))]} extra against " \
                             f"the model's FIFO (frame numbers from T_START)"
    soft(bench, check_counters, counters, model)
    soft(bench, check_irq, status, model)


@bench_test(cycles=12000)
async def test_timebase_load_stop_cycle(bench):
    rng = bench.rng
    regs = REGS
    scales = random_scales(rng)
    scales[:8] = rng.integers(0x8000, 0x10000, 8) | rng.integers(6, 12, 8) << 16
    config = Config(mode=0, coarse=rng.integers(0, 8, ANTENNAS), coefs=random_coefs(rng), scales=scales)
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(1 << 20, 1 << 40)))
    old_value, old_cycle = bench.load_value, bench.load_cycle
    new_load = int(rng.integers(1 << 20, 1 << 40))

    def cycle_of(tb):
        return tb - old_value + old_cycle + 1

    def old_tb(cycle):
        return old_value + cycle - old_cycle - 1

    # Plan the load clear of frame completions at the aligner output, with a few cycles
    # either side for the place of the sync among the falling edges.
    phases = busy_phases(0, False)
    planned = clear_tb(run.t_start + 64 * 6 + int(rng.integers(0, 64)) - 4, phases) + 4
    sync_planned = cycle_of(planned - 1)

    # Input up to a gap of missing stamps, then a late beat in every cycle around the
    # load. The stamps are late under either timebase, whichever cycle the sync falls in.
    lead = 64
    stamps = np.arange(first_stamp(bench, lead, 1, run), planned - 17)
    beats = stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 64))
    hole = range(cycle_of(planned - 16), cycle_of(planned + 48))
    for cycle in hole:
        stamp = min(old_tb(cycle), new_load + cycle - sync_planned - 4) - 4
        beats.append(InBeat(stamp, None, np.zeros((APS, 2)), stamp, cycle=cycle))
    bench.send(beats)

    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, new_load)
    await bench.write(regs.TB_ARM, regs.ARM)
    await bench.until_tb(planned - 3)
    stop = await bench.pulse_sync(new_load)
    assert abs(stop - planned) <= 3 and hole[0] + 8 < bench.sync_cycle < hole[-1] - 8, \
        f"stimulus: sync in cycle {bench.sync_cycle}, late beats from cycle {hole[0]} to {hole[-1]}"
    bench.log.info("timebase loaded with %d, i_sync in the cycle of old TB %d (T_START + %d)", new_load, stop - 1,
                   stop - 1 - run.t_start)
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)
    sat = await read_sat(bench)
    assert bench.tb < 512 * (new_load // 512 + 3), "stimulus: counters read after the new T_START"

    # The old run sees every beat on its own timebase, the new run those after the load
    raw = bench.accepted_raw
    assert len(raw) == len(bench.accepted)
    old_beats = [replace(beat, tb=old_tb(cycle)) for (cycle, _, _), beat in zip(raw, bench.accepted)]
    new_beats = [beat for (cycle, _, _), beat in zip(raw, bench.accepted) if cycle > bench.sync_cycle]
    models = {tb: chip_model(run, old_beats, tb, stop=tb, load=True) for tb in range(stop - 2, stop + 4)}
    model = models[stop]
    restarted = model.restarted(new_load)
    restarted.add_beats(new_beats)
    restarted.run(restarted.t_start + 64)
    expected = dict(model.counters)
    for name in ("CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"):
        expected[name] = restarted.counters[name]

    underrun = {tb: other.counters["CNT_UNDERRUN"] for tb, other in models.items()}
    assert underrun[stop] not in (underrun[stop - 1], underrun[stop + 1]), \
        f"stimulus: CNT_UNDERRUN of the model is {underrun[stop]} a cycle either side of the stop, {underrun}"
    assert model.cut_frame is None or model.cut_frame.tick + 63 + output_lags()["align_lag"] > stop + 3, \
        "stimulus: a frame completes at the aligner output next to the stop"
    fits = [tb - stop for tb, value in underrun.items() if value == counters["CNT_UNDERRUN"]]
    sat_sums = {tb: int(other.sat_cnt.sum()) for tb, other in models.items()}
    sat_fits = [tb - stop for tb, other in models.items() if np.array_equal(sat, other.sat_cnt)]
    assert sat_sums[stop] not in (sat_sums[stop - 1], sat_sums[stop + 1]), \
        f"stimulus: SAT_CNT of the model sums to {sat_sums[stop]} a cycle either side of the stop, {sat_sums}"
    bench.log.info("SAT_CNT sums to %d, model %s by stop from TB %d, fits stops %s cycles from TB %d", sat.sum(),
                   list(sat_sums.values()), stop - 2, sat_fits, stop)
    bench.log.info("old run stopped at TB %d by the load, %d frames out: CNT_UNDERRUN %d, model %s by stop from "
                   "TB %d, fits stops %s cycles from it", stop, len(model.frames), counters["CNT_UNDERRUN"],
                   list(underrun.values()), stop - 2, fits)
    soft(bench, check_packets, bench, packets, model, run.t_start)
    soft(bench, check_counters, counters, SimpleNamespace(counters=expected))
    soft(bench, check_sat, sat, model)
    assert fits == [0], f"the load stopped the datapath at old TB {stop} + {fits} (CNT_UNDERRUN " \
                        f"{counters['CNT_UNDERRUN']}, model {underrun}), the cycle after the load is old TB {stop}"


def staged_settings(rng, mode):
    return dict(mode=mode, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng),
                tail_scales=random_scales(rng))


@bench_test(cycles=20000)
async def test_timebase_load_with_staged_ticks_in_flight(bench):
    rng = bench.rng
    regs = REGS
    position = 4
    hold = 256 * position
    config = Config(role=ROLE_TAIL, position=position, mode=0, coarse=rng.integers(0, 24, ANTENNAS),
                    coefs=random_coefs(rng), scales=random_scales(rng))
    load = int(rng.integers(1 << 20, 1 << 40))
    run = await bring_up(bench, config, random_bank(rng), load, beams=BEAMS)

    # first epoch, mode 0 to 1
    first = staged_settings(rng, 1)
    await write_shadows(bench, first["mode"], first["coarse"], first["coefs"], first["tail_scales"])
    epoch = 512 * -(-(bench.tb + 2048 + 200) // 512)
    _, arm_tb = await arm_epoch(bench, epoch)
    run.epochs.append((arm_tb, epoch, first))
    lead = 64
    stamps = epoch_stamps(bench, lead, [(run.t_start - 640, epoch, 1), (epoch, epoch + hold + 4096, 2)])
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 64)))
    new_load = int(rng.integers(load * 2, 1 << 42))
    await bench.write64(regs.TB_LOAD_LO, regs.TB_LOAD_HI, new_load)
    await bench.write(regs.TB_ARM, regs.ARM)

    # Once the first epoch has ended, the rows tagged from E on that left the lanes before
    # its end are still on their way through the hold, and they took the staged values. A
    # second epoch with new shadows is armed and the timebase loaded while they are.
    reads = await read_until_clear(bench, epoch + hold, 0)
    ended = reads[-1][0]
    second = staged_settings(rng, 2)
    shadows_from = bench.tb
    await write_shadows(bench, second["mode"], second["coarse"], second["coefs"], second["tail_scales"])
    bench.log.info("second shadows written from TB %d to %d (E + H + %d to %d)", shadows_from, bench.tb,
                   shadows_from - epoch - hold, bench.tb - epoch - hold)
    following = 512 * -(-(bench.tb + 2048 + 64) // 512)
    _, arm_tb = await arm_epoch(bench, following)
    run.epochs.append((arm_tb, following, second))
    bench.truncate_input(bench.tb + lead + 40)
    await bench.input_done()
    old_beats = bench.model_beats()
    bench.clear_accepted()
    phases = busy_phases(hold, True)
    while any((bench.tb + 2 + k) % 64 in phases for k in range(-6, 7)):
        await bench.cycles(1)
    stop = await bench.pulse_sync(new_load)
    bench.log.info("epoch %d seen ended at TB %d (E + H + %d), epoch %d armed at TB %d, timebase loaded in the "
                   "cycle after old TB %d (E + H + %d)", epoch, ended, ended - epoch - hold, following, arm_tb,
                   stop - 1, stop - 1 - epoch - hold)
    assert stop < ended + hold - 64, "stimulus: the staged rows of the first epoch have left the hold by the load"

    # the load ends the second epoch at once
    status = await bench.read(regs.STATUS)
    mode_active = await bench.read(regs.MODE_ACTIVE)
    if status & regs.STATUS_EPOCH_PENDING or mode_active != second["mode"]:
        bench.findings.append(f"after the load STATUS {status:#x} and MODE_ACTIVE {mode_active}, expected "
                              f"EPOCH_PENDING clear and mode {second['mode']}")
        bench.log.error("%s", bench.findings[-1])

    # the old run's counts, before any input of the new one
    names = COUNTERS + ["CNT_UP_MISSING", "CNT_BF_SAT"]
    await bench.cycles(200)
    at_load = await read_counters(bench, names)
    sat_at_load = await read_sat(bench)
    t_start = 512 * (new_load // 512 + 3)
    assert bench.tb < t_start - 256, "stimulus: the old run's counters read after the new T_START"

    # the new run in mode 2 from its start
    n = 1 << second["mode"]
    last = t_start + 64 * 16
    new_stamps = np.arange(first_stamp(bench, lead, n), last + 64 + SLACK + lead, n)
    bench.send(stream(rng, new_stamps, n, lead, random_samples(rng, new_stamps.size), None, (1, 64)))
    await bench.until_tb(last + 64 + hold + output_lags()["out_lag"] + 200)
    ctrl = await bench.read(regs.CTRL)
    end_first, end_last = await write_ctrl_clear_of(bench, ctrl & ~regs.CTRL_ENABLE, phases)
    await bench.cycles(600)
    packets = bench.take_packets()
    counters = await read_counters(bench, names)
    sat = await read_sat(bench)

    model = chip_model(run, old_beats, stop, stop=stop, load=True)
    for check, values in ((check_counters, (at_load, model, names)), (check_sat, (sat_at_load, model))):
        try:
            check(*values)
        except AssertionError as error:
            bench.findings.append(f"after the load: {error}")
            bench.log.error("%s", bench.findings[-1])
    assert [item.done_tb for item in model.epochs] == [epoch + hold + model.tail_lag, stop], \
        "stimulus: the model does not end the second epoch at the load"
    # Input runs on past the last stop, so the counters tell its cycle within the write
    restarts = {}
    for tb in range(end_first + 1, end_last + 2):
        restarts[tb] = model.restarted(new_load)
        restarts[tb].add_beats(bench.model_beats())
        restarts[tb].stop(tb)
        restarts[tb].run(tb + 64)
    fits = [tb for tb, other in restarts.items() if all(counters[name] == other.counters[name] for name in names)
            and np.array_equal(sat, other.sat_cnt)]
    bench.log.info("counters and SAT_CNT fit a last stop at TB %s of %d to %d", fits, end_first + 1, end_last + 1)
    restarted = restarts[fits[0] if fits else end_first + 1]
    assert restarted.t_start == t_start and restarted.initial.mode == second["mode"]
    old_count = len(model.frames)
    bench.log.info("old run: %d frames out, new run from T_START %d: %d frames", old_count, t_start,
                   len(restarted.frames))
    soft(bench, check_packets, bench, packets[:old_count], model, run.t_start)
    log_differing_frames(bench, packets[:old_count], model)
    soft(bench, check_packets, bench, packets[old_count:], restarted, t_start)
    soft(bench, check_counters, counters, restarted, names)
    soft(bench, check_sat, sat, restarted)
