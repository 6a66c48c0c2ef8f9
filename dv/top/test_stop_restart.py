"""Top-level tests of what a stop and a start keep: power, buffered beats, a pending epoch or switch, a full upstream buffer, and the discards of that buffer while stopped."""

import cocotb
import numpy as np

from ngp_ctrl_write import WRITE_WINDOW, busy_phases, clear_tb, write_ctrl_at
from ngp_env import (ANTENNAS, APS, OKAY, REGS, SLVERR, Config, check_stream, random_bank, random_coefs,
                     random_samples, random_scales, stream)
from ngp_model.chip import ROLE_TAIL, Upstream, UpstreamBuffer
from ngp_model.link import check_frame, pack_frame
from ngp_runs import chip_model
from test_link import UP_COUNTERS, Link, check_link_counters, expect, local_config, send_input, send_tb, \
    stop_in_readout, upstream_frame
from test_start_stop import check_packets
from test_top import SLACK, arm_epoch, bench_test, bring_up, check_counters, check_irq, first_stamp, read_counters, \
    soft, split_stream, write_shadows

COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_FRAMES", "CNT_PKT_SENT"]


# planned stops and starts

def without_windows(stamps, lead, windows):
    """Stamps whose beats are not presented within a few cycles of a CTRL write window."""
    presented = stamps - lead
    keep = np.ones(stamps.size, dtype=bool)
    for first in windows:
        keep &= (presented < first - 2) | (presented > first + WRITE_WINDOW + 2)
    return stamps[keep]


def plan(stop_from, restart_after, phase=(64, 400)):
    """A stop TB from stop_from, and a start TB at least restart_after later whose phase to the
    512-tick grid lies in phase, so that T_START is the same for any cycle of the write."""
    stop = clear_tb(stop_from, busy_phases(0, False))
    start = stop + restart_after
    while not phase[0] <= start % 512 <= phase[1]:
        start += 1
    return stop, start


def same_outcome(models, names):
    """Whether every model of a write window gives the same frames and counters."""
    first = models[0]
    for other in models[1:]:
        if [f.tick for f in other.frames] != [f.tick for f in first.frames]:
            return False
        if any(other.counters[name] != first.counters[name] for name in names):
            return False
    return True


def window_models(make, window, names):
    """The models of the first and last cycle of a write window, which must agree."""
    models = [make(window[0] + 1), make(window[1] + 1)]
    assert same_outcome(models, names), f"stimulus: the outcome depends on where in TB {window} the write lands"
    return models[0]


async def finish(bench):
    """Clears ENABLE clear of frame completions and returns the write window."""
    phases = busy_phases(0, False)
    tb = clear_tb(bench.tb + 4, phases)
    window = await write_ctrl_at(bench, tb, 0)
    await bench.cycles(600)
    return window


def restarted_model(first_model, start_window, beats, end_window):
    """The run after the restart, stopped again by the write of end_window."""
    def make(stop):
        model = first_model.restarted(start_window[1])
        model.add_beats(beats)
        model.stop(stop)
        model.run(stop + 64)
        return model
    return window_models(make, end_window, COUNTERS)


# power across a stop

async def read_power(bench):
    """All 32 POWER registers, read back to back."""
    tasks = [cocotb.start_soon(bench.read(REGS.POWER(p))) for p in range(APS)]
    return np.array([await task for task in tasks])


def written_count(model):
    return model.power_state[1]


def power_models(first_model, start_window, beats, before, after):
    """Models of the beats accepted before and after a POWER read, from the restart on."""
    models = []
    for count in (before, after):
        model = first_model.restarted(start_window[1])
        model.add_beats(beats[:count])
        model.run(model.t_start + 64)
        models.append(model)
    return models


@bench_test(cycles=10000)
async def test_power_across_stop(bench):
    rng = bench.rng
    period = 96
    config = Config(mode=3, coarse=rng.integers(0, 16, ANTENNAS), pwr_samples=period)
    run = await bring_up(bench, config, None, int(rng.integers(0, 1 << 40)))
    n = config.n
    lead = int(rng.integers(0, 120)) * n
    stop, start = plan(max(bench.tb + 40 + (period * 3 // 2) * n, run.t_start + 128), 300)

    # input up to the stop, a few beats while stopped, and input again after the start
    stamps = np.arange(first_stamp(bench, lead, n), start + lead + 4000, n)
    stamps = without_windows(stamps, lead, [stop, start])
    bench.send(stream(bench.rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 16)))

    stop_window = await write_ctrl_at(bench, stop, 0)
    await bench.cycles(100)
    stopped = await read_power(bench)
    beats = bench.model_beats()
    first_model = chip_model(run, beats, stop_window[0] + 1, stop=stop_window[0] + 1)
    carried = written_count(first_model)
    bench.log.info("stopped at TB %d with %d of %d beats of an integration", stop_window[0], carried, period)
    assert 0 < carried < period, "stimulus: the stop fell on the edge of an integration"
    assert first_model.power.any(), "stimulus: no integration completed before the stop"
    for p in range(APS):
        soft(bench, check_power, p, stopped[p], first_model.power[p], "while stopped")

    start_window = await write_ctrl_at(bench, start, REGS.CTRL_ENABLE)
    status = await bench.read(REGS.STATUS)
    assert status & REGS.STATUS_RUNNING, f"STATUS {status:#x} after ENABLE set"

    # read once the integration across the stop and one eighth of the next are written
    while sum(1 for beat in bench.accepted if beat.tb > start_window[1]) < period - carried + period // 8:
        await bench.cycles(n)
    before = len(bench.model_beats())
    power = await read_power(bench)
    after = len(bench.model_beats())
    beats = bench.model_beats()
    models = power_models(first_model, start_window, beats, before, after)
    bench.log.info("POWER read with %d and %d beats of an integration written, %d beats in all", written_count(models[0]),
                   written_count(models[1]), after)
    assert np.array_equal(models[0].power, models[1].power), "stimulus: the POWER reads spanned an integration"
    model = models[0]

    # an integration that restarted at the start would read otherwise
    fresh = first_model.restarted(start_window[1])
    fresh.previous = None
    fresh.add_beats(beats[:before])
    fresh.run(fresh.t_start + 64)
    assert not np.array_equal(fresh.power, model.power), "stimulus: a restarted integration would read the same"
    for p in range(APS):
        soft(bench, check_power, p, power[p], model.power[p], "after the start")
    await finish(bench)


def check_power(p, value, expected, when):
    assert value == expected, f"POWER[{p}] {when}: read {value}, model {expected}"


# buffered beats across a quick restart

@bench_test(cycles=16000)
async def test_restart_reads_buffered_beats(bench):
    rng = bench.rng
    config = Config(mode=3, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    n = config.n
    lead = int(rng.integers(1900, 2040))

    # Stop once the input covers the delays and start again about 200 ticks later, just
    # before a 512-tick boundary, so that the lead reaches well past T_START. The run
    # after the start goes on past the samples that were presented while stopped.
    stop, start = plan(max(run.t_start + 64 * 8, bench.tb + 40 + lead + n * 24 + 64), 200, phase=(420, 480))
    t_restart = 512 * (start // 512 + 3)
    last = t_restart + 64 * 17
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    stamps = without_windows(stamps, lead, [stop, start])
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 32)))

    stop_window = await write_ctrl_at(bench, stop, 0)
    await bench.cycles(100)
    stopped = await read_counters(bench, COUNTERS)
    before = bench.take_packets()
    start_window = await write_ctrl_at(bench, start, REGS.CTRL_ENABLE)
    bench.log.info("stopped at TB %d, started at TB %d, T_START %d, lead %d ticks", stop_window[0],
                   start_window[0], t_restart, lead)
    await bench.until_tb(last + 64 + 110 + 200)
    end_window = await finish(bench)
    after = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)

    beats = bench.model_beats()
    first_model = window_models(lambda tb: chip_model(run, beats, tb, stop=tb), stop_window, COUNTERS)
    model = restarted_model(first_model, start_window, beats, end_window)
    assert model.t_start == t_restart
    kept = [beat for beat in beats if beat.tb < stop_window[0] and beat.ts >= t_restart]
    assert kept, "stimulus: no beat written before the stop is stamped T_START or later"

    # with the buffers emptied at the start, the first frames of the new run would differ
    bare = first_model.restarted(start_window[1])
    bare.carried_writes = []
    bare.add_beats(beats)
    bare.run(t_restart + 64 * 4)
    differ = [f.tick for f, g in zip(bare.frames, model.frames) if not f.same_content(g)]
    assert differ, "stimulus: the frames after the start do not depend on the buffered beats"
    bench.log.info("%d buffered beats stamped from T_START, frames %s depend on them", len(kept),
                   [(tick - t_restart) // 64 for tick in differ])

    check_packets(bench, before, first_model, run.t_start)
    check_packets(bench, after, model, t_restart)
    soft(bench, check_counters, stopped, first_model)
    soft(bench, check_counters, counters, model)


# missing samples at a stop

@bench_test(cycles=8000)
async def test_stop_counts_no_later_underrun(bench):
    rng = bench.rng
    config = Config(mode=1, coarse=rng.integers(0, 8, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    n = config.n

    # the input ends well before the stop, so that every sample read near it is missing
    stop = clear_tb(run.t_start + 64 * 6, busy_phases(0, False))
    lead = int(rng.integers(0, 100)) * n
    stamps = np.arange(first_stamp(bench, lead, n, run), stop - 256, n)
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 64)))
    stop_window = await write_ctrl_at(bench, stop, 0)
    await bench.cycles(300)
    packets = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)

    # Every sample is missing here, so each cycle of the write gives its own count. The
    # count must fit a stop in one of them.
    beats = bench.model_beats()
    models = {tb: chip_model(run, beats, tb, stop=tb) for tb in range(stop_window[0] + 1, stop_window[1] + 2)}
    model = models[stop_window[0] + 1]
    assert same_outcome(list(models.values()), []), "stimulus: the frames depend on the cycle of the stop"
    check_packets(bench, packets, model, run.t_start)
    expected = {tb: m.counters["CNT_UNDERRUN"] for tb, m in models.items()}
    bench.log.info("stop from TB %d: CNT_UNDERRUN %d, model %s by stop TB", stop_window[0], counters["CNT_UNDERRUN"],
                   expected)
    assert counters["CNT_UNDERRUN"] in expected.values(), \
        f"CNT_UNDERRUN {counters['CNT_UNDERRUN']} after a stop in TB {stop_window[0] + 1} to {stop_window[1] + 1}, " \
        f"model {min(expected.values())} to {max(expected.values())}"
    fits = [m for m in models.values() if m.counters["CNT_UNDERRUN"] == counters["CNT_UNDERRUN"]]
    soft(bench, check_counters, counters, fits[0], [name for name in COUNTERS if name != "CNT_UNDERRUN"])


# a pending epoch at a stop

async def poll_status(bench, until, step):
    """STATUS read every step cycles up to TB until, as (first TB, last TB, value) of each read."""
    reads = []
    while bench.tb < until:
        first = bench.tb
        value = await bench.read(REGS.STATUS)
        reads.append((first, bench.tb, value))
        await bench.cycles(step)
    return reads


@bench_test(cycles=16000)
async def test_stop_with_epoch_pending(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=1, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)), beams=16)
    new = dict(mode=2, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), tail_scales=random_scales(rng))
    await write_shadows(bench, new["mode"], new["coarse"], new["coefs"], new["tail_scales"])
    epoch = 512 * -(-(bench.tb + 2048 + 200) // 512)
    _, arm_tb = await arm_epoch(bench, epoch)
    run.epochs.append((arm_tb, epoch, new))

    # The tags run on while stopped, so the epoch ends by the model's schedule before the
    # start. The specification gives no cycle for the tail, so the end may fall anywhere
    # from the row tagged E reaching the aligner to a frame after the model's end.
    timing = config.model()
    timing.enable(run.load)
    assert timing.arm_epoch(arm_tb, epoch, **new)
    done = timing.epochs[0].done_tb
    earliest = epoch + timing.hold + timing.readout_lag
    latest = done + 64

    # stopped before the epoch tick, started once it has ended, so that T_START is past it
    stop, start = plan(epoch - 300, latest + 150 - (epoch - 300))
    t_restart = 512 * (start // 512 + 3)
    last = t_restart + 64 * 8
    # a lead past the schedule lead keeps the beats dropped around the stop out of its last reads
    lead = int(rng.integers(20, 50)) * 4
    stamps = np.arange(first_stamp(bench, lead, 2, run), last + 64 + SLACK + lead, 2)
    stamps = stamps[(stamps < epoch) | (stamps % 4 == 0)]
    stamps = without_windows(stamps, lead, [stop, start])
    bench.send(split_stream(rng, stamps, epoch, 2, 4, lead))

    stop_window = await write_ctrl_at(bench, stop, 0)
    await bench.cycles(200)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_EPOCH_PENDING, f"STATUS {status:#x}: epoch not pending after the stop"
    await bench.write(regs.MODE, 3, resp=SLVERR)
    await bench.write(regs.COARSE_DELAY(2), 0x5A, resp=SLVERR)
    await bench.expect(regs.MODE, new["mode"])
    await bench.expect(regs.MODE_ACTIVE, config.mode, "MODE_ACTIVE while stopped with the epoch pending")
    before = bench.take_packets()

    # the epoch ends while the chip is still stopped
    await bench.until_tb(epoch - 64)
    reads = await poll_status(bench, latest + 8, 8)
    assert reads[-1][1] < start, "stimulus: the STATUS polls reach the start"
    cleared = next((first for first, _, value in reads if not value & regs.STATUS_EPOCH_PENDING), None)
    early = [first for first, last_tb, value in reads if last_tb < earliest and not value & regs.STATUS_EPOCH_PENDING]
    late = [first for first, _, value in reads if first > latest and value & regs.STATUS_EPOCH_PENDING]
    bench.log.info("epoch %d first seen ended at TB %s while stopped, model ends it at TB %d", epoch, cleared, done)
    soft(bench, expect, not early, f"epoch {epoch} ended by TB {early[:1]}, before its row reached the aligner "
                                   f"at TB {earliest}")
    soft(bench, expect, not late and cleared is not None,
         f"epoch {epoch} still pending while stopped at TB {late[:1] or reads[-1][0]}, model ends it at TB {done}")
    active = await bench.read(regs.MODE_ACTIVE)
    soft(bench, expect, active == new["mode"], f"MODE_ACTIVE {active} while stopped after the epoch, "
                                               f"expected {new['mode']}")
    await bench.write(regs.MODE, new["mode"])

    start_window = await write_ctrl_at(bench, start, regs.CTRL_ENABLE)
    await bench.until_tb(last + 64 + 110 + 200)
    end_window = await finish(bench)
    after = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)

    beats = bench.model_beats()
    first_model = window_models(lambda tb: chip_model(run, beats, tb, stop=tb), stop_window, COUNTERS)
    assert first_model.pending_at(stop_window[1] + 1)[0], "stimulus: the model's epoch is not pending at the stop"
    assert first_model.epochs[0].done_tb == done
    model = restarted_model(first_model, start_window, beats, end_window)
    assert not model.pending_at(start_window[0])[0], "stimulus: the model's epoch is pending at the start"
    bench.log.info("epoch %d, stop at TB %d, start at TB %d, T_START %d", epoch, stop_window[0], start_window[0],
                   t_restart)
    assert {frame.mode for frame in model.frames} == {new["mode"]}
    check_packets(bench, before, first_model, run.t_start)
    check_packets(bench, after, model, t_restart)
    soft(bench, check_counters, counters, model)


# a pending table switch at a stop

@bench_test(cycles=14000)
async def test_stop_with_switch_pending(bench):
    rng = bench.rng
    regs = REGS
    config = Config(mode=1, coarse=rng.integers(0, 24, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng),
                    irq_enable=regs.IRQ_SWITCH_LATE)
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    n = config.n

    # Stopped well before the engine starts on the switch block, and started after that
    # block, so that the switch lands while stopped and T_START is past it.
    tick = run.t_start + 1536
    stop, start = plan(tick - 64 * n - 64 - 400, 64 * n + 64 + 400 + 150)
    t_restart = 512 * (start // 512 + 3)
    assert t_restart > tick
    last = t_restart + 64 * 8
    lead = int(rng.integers(40, 100)) * n
    stamps = np.arange(first_stamp(bench, lead, n, run), last + 64 + SLACK + lead, n)
    stamps = without_windows(stamps, lead, [stop, start])
    bench.send(stream(rng, stamps, n, lead, random_samples(rng, stamps.size), None, (1, 64)))
    await bench.until_tb(run.t_start + 64)
    status = await bench.read(regs.STATUS)
    bank_before = status & regs.STATUS_ACTIVE_BANK

    second = random_bank(rng)
    await bench.write_bank(second, 4 * n)
    _, arm_tb = await bench.arm_switch(tick)
    assert arm_tb < stop, f"stimulus: switch armed at TB {arm_tb}, after the planned stop at {stop}"
    run.switches.append((arm_tb, tick, second))

    stop_window = await write_ctrl_at(bench, stop, 0)
    await bench.cycles(100)
    status = await bench.read(regs.STATUS)
    assert status & regs.STATUS_SWITCH_PENDING, f"STATUS {status:#x}: switch not pending after the stop"
    assert status & regs.STATUS_ACTIVE_BANK == bank_before, f"STATUS {status:#x}: active bank changed while stopped"
    resp = await bench.write_table_raw(0, bytes(8))
    assert resp == SLVERR, f"table write while the switch is pending answered {resp}, expected SLVERR"
    before = bench.take_packets()

    # The engine goes on while stopped and starts on the switch block about one block
    # ahead of it. The specification gives no cycle for that, so the switch may stop
    # being pending anywhere from the arm deadline of the block to the block itself.
    window = (tick - 64 * n - 64, tick)
    reads = await poll_status(bench, window[1] + 40, 1)
    assert reads[0][1] < window[0] - 20, "stimulus: the STATUS reads start inside the window"
    irq_stopped = await bench.read(regs.IRQ_STATUS)
    landed_resp = await bench.write_table_raw(0, bytes(8))
    assert bench.tb + WRITE_WINDOW < start, "stimulus: the reads while stopped reach the start"

    start_window = await write_ctrl_at(bench, start, regs.CTRL_ENABLE)
    await bench.until_tb(t_restart + 64 * 2)
    status = await bench.read(regs.STATUS)
    assert not status & regs.STATUS_SWITCH_PENDING, f"STATUS {status:#x}: switch pending after T_START"
    assert status & regs.STATUS_ACTIVE_BANK != bank_before, f"STATUS {status:#x}: active bank unchanged after T_START"
    await bench.until_tb(last + 64 + 110 + 200)
    end_window = await finish(bench)
    after = bench.take_packets()
    counters = await read_counters(bench, COUNTERS)
    irq = await bench.check_irq_line()

    beats = bench.model_beats()
    first_model = window_models(lambda tb: chip_model(run, beats, tb, stop=tb), stop_window, COUNTERS)
    assert first_model.pending_at(stop_window[1] + 1)[1], "stimulus: the model's switch is not pending at the stop"
    model = restarted_model(first_model, start_window, beats, end_window)
    landed = model.switches[0]
    end = first_model._evaluation_start(landed.landing)
    bench.log.info("switch for tick %d pending at the stop at TB %d, lands at %d while stopped, no longer pending "
                   "from TB %d in the model, T_START %d, late %s", tick, stop_window[0], landed.landing, end,
                   t_restart, landed.late)
    assert landed.landing == tick and not landed.late, "stimulus: the model's switch does not land on time"
    assert window[0] < end <= window[1], "stimulus: the model's end is outside the window"
    assert model._bank_for(t_restart).bank is second, "stimulus: the model runs on without the new bank"

    # STATUS while stopped, by the model outside the window
    cleared = None
    for first, final, value in reads:
        pending = bool(value & regs.STATUS_SWITCH_PENDING)
        changed = value & regs.STATUS_ACTIVE_BANK != bank_before
        where = f"STATUS {value:#x} read while stopped from TB {first} to {final}"
        soft(bench, expect, pending != changed, f"{where}: SWITCH_PENDING {int(pending)} with the active bank "
                                                f"{'changed' if changed else 'unchanged'}")
        if final < window[0] or first >= window[1]:
            expected = [first_model.pending_at(tb)[1] for tb in (first, final)]
            assert expected[0] == expected[1], f"stimulus: the model's switch ends during the read at TB {first}"
            soft(bench, expect, pending == expected[0], f"{where}: SWITCH_PENDING {int(pending)}, "
                                                        f"model {int(expected[0])}")
        if cleared is None and not pending:
            cleared = (first, final)
        soft(bench, expect, cleared is None or not pending, f"{where}: pending again after TB {cleared}")
    previous = [final for first, final, value in reads if cleared is not None and final < cleared[0]]
    bench.log.info("SWITCH_PENDING clear from a read at TB %s, pending at a read ending TB %s; window TB %d to %d, "
                   "model %d", cleared, previous[-1:] or None, window[0], window[1], end)

    soft(bench, expect, bool(irq_stopped & regs.IRQ_SWITCH_LATE) == ("SWITCH_LATE" in first_model.irq_status),
         f"IRQ_STATUS {irq_stopped:#x} while stopped after the switch block, model "
         f"{sorted(first_model.irq_status)}")
    soft(bench, expect, landed_resp == OKAY, f"table write after the switch landed while stopped answered "
                                             f"{landed_resp}, expected OKAY")

    # with the switch lost at the stop, the new run would use the first bank
    lost = first_model.restarted(start_window[1])
    lost.switches = []
    lost.add_beats(beats)
    lost.run(t_restart + 64 * 2)
    assert not lost.frames[0].same_content(model.frames[0]), "stimulus: both banks give the same first frame"

    check_packets(bench, before, first_model, run.t_start)
    check_packets(bench, after, model, t_restart)
    soft(bench, check_counters, counters, model)
    soft(bench, check_irq, irq, model)


# upstream frames faster than the readouts

BURST_LEAD = 434
CROSSING = range(0, 49, 4)


class LaneTimes:
    """Records the TB at which the lane-level receiver takes each frame's ALIGN column and its trailer."""

    def __init__(self, bench, side):
        self.bench = bench
        self.side = side
        self.spans = []
        self.align_tb = None
        tap = side.driver.tap

        def record(cycle, entries):
            expected = side.expected
            aligns, frames = len(expected.align_columns), len(expected.frames)
            tap(cycle, entries)
            if len(expected.align_columns) > aligns:
                self.align_tb = bench.tb
            if len(expected.frames) > frames:
                self.spans.append((expected.frames[-1], self.align_tb, bench.tb))

        side.driver.tap = record


def buffer_outcome(spans, position, locals_, crossing):
    """Matches and counters of the upstream buffer alone, with the spans moved by crossing cycles."""
    counters = dict.fromkeys(UP_COUNTERS, 0)
    upstream = []
    for frame, start, verdict in spans:
        unpacked, reason = check_frame(frame.columns, position)
        upstream.append(Upstream(verdict + crossing, unpacked, start + crossing, reason is None))
    buffer = UpstreamBuffer(upstream, counters)
    matched = []
    for tick, readout, mode in locals_:
        frame = buffer.readout(tick, readout, mode)
        matched.append(None if frame is None else frame.tick)
    return matched, counters


@bench_test(cycles=12000)
async def test_link_upstream_full_after_stall(bench):
    """Four frames on time, a stalled link, then a stale frame and seven frames back to back ahead of
    their readouts. The stale one is discarded and the seventh finds every slot held."""
    rng = bench.rng
    position = 1
    mode = 1
    config = local_config(rng, ROLE_TAIL, position, mode, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, skew=[0] * 4, ppm=0, bubble_rate=0, idle_rate=0).start()
    times = LaneTimes(bench, side)
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    t_start = run.t_start
    model = run.config.model()
    last = t_start + 64 * 24

    # Four frames on time, then the link stalls. A stale frame and seven frames from
    # frame 12 on come back to back, ahead of their readouts, so the seventh finds every
    # slot held. Frames from 19 on are on time again.
    burst_tick = t_start + 64 * 12
    burst_send = model.readout_tb(burst_tick) - BURST_LEAD
    ticks = [t_start + 64 * k for k in range(4)]
    schedule = [(send_tb(config, tick), [upstream_frame(rng, tick, mode, 0)]) for tick in ticks]
    burst = [upstream_frame(rng, t_start + 64, mode, 0)]
    burst += [upstream_frame(rng, burst_tick + 64 * k, mode, 0) for k in range(7)]
    schedule.append((burst_send, burst))
    for tick in range(burst_tick + 64 * 7, last + 1, 64):
        schedule.append((send_tb(config, tick), [upstream_frame(rng, tick, mode, 0)]))

    async def feed():
        for tb, frames in schedule:
            await bench.until_tb(tb)
            for frame in frames:
                side.source.send(pack_frame(frame), tag=frame.tick)

    feeder = cocotb.start_soon(feed())
    send_input(bench, run, last)
    await stop_in_readout(bench, run, last)
    await feeder

    # the outcome must not depend on the crossing latency into the core
    locals_ = [(tick, model.readout_tb(tick), mode) for tick in range(t_start, last + 1, 64)]
    outcomes = {c: buffer_outcome(times.spans, position, locals_, c) for c in CROSSING}
    first = outcomes[CROSSING[0]]
    assert all(outcome == first for outcome in outcomes.values()), \
        "stimulus: the upstream buffer's outcome depends on the crossing latency"
    counts = first[1]
    assert counts["CNT_UP_FULL"] == 1 and counts["CNT_UP_STALE"] == 1, f"stimulus: buffer model counts {counts}"
    bench.log.info("upstream buffer model: %s, frames added %s", counts,
                   [(tick - t_start) // 64 for tick in first[0] if tick is not None])

    model.enable(run.load)
    for arm_tb, tick, bank in run.switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(bench.model_beats())
    crossing = CROSSING[len(CROSSING) // 2]
    for frame, start, verdict in times.spans:
        unpacked, reason = check_frame(frame.columns, position)
        if reason is None:
            model.add_upstream_span(unpacked, start + crossing, verdict + crossing)
        else:
            model.rejected.append((unpacked, reason))
    model.run(last + 64)

    soft(bench, check_stream, bench.take_packets(), model, t_start, last - 64)
    await check_link_counters(bench, model)
    soft(bench, check_irq, await bench.check_irq_line(), model)
    side.stop()


# upstream frames while stopped

def stopped_buffer_model(config, run, spans, crossing, stop, until):
    """Upstream counters of a tail stopped at TB stop, with the buffer followed up to TB until."""
    model = config.model()
    model.enable(run.load)
    for frame, start, verdict in spans:
        unpacked, reason = check_frame(frame.columns, config.position)
        assert reason is None, f"frame {frame.tick} rejected: {reason}"
        model.add_upstream_span(unpacked, start + crossing, verdict + crossing)
    model.stop(stop, idle_until=until)
    model.run(stop + 64)
    return {name: model.counters[name] for name in UP_COUNTERS}


@bench_test(cycles=9000)
async def test_link_upstream_discards_while_stopped(bench):
    rng = bench.rng
    position = 1
    mode = 1
    config = local_config(rng, ROLE_TAIL, position, mode)
    side = Link(bench, position, skew=[0] * 4, ppm=0, bubble_rate=0, idle_rate=0).start()
    times = LaneTimes(bench, side)
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    t_start = run.t_start
    timing = config.model()

    # Frames on time through a stop after the readout of frame 4. While stopped the
    # frames go stale one by one as the schedule passes them, and a far-future frame
    # sent behind frame 9 goes as soon as it reaches the head.
    stop_frame = t_start + 64 * 4
    stop = clear_tb(timing.readout_tb(stop_frame) + 8, busy_phases(config.hold, True))
    reads = [timing.readout_tb(stop_frame + 64 * k) + 32 for k in (4, 8)]
    ticks = range(t_start, stop_frame + 64 * 11, 64)
    far = upstream_frame(rng, stop_frame + 64 * 16, mode, 0)
    schedule = [(send_tb(config, tick), [upstream_frame(rng, tick, mode, 0)]) for tick in ticks]
    schedule[9][1].append(far)

    async def feed():
        for tb, frames in schedule:
            await bench.until_tb(tb)
            for frame in frames:
                side.source.send(pack_frame(frame), tag=frame.tick)

    feeder = cocotb.start_soon(feed())
    ctrl = await bench.read(REGS.CTRL)
    stop_window = await write_ctrl_at(bench, stop, ctrl & ~REGS.CTRL_ENABLE)
    values = []
    for tb in reads:
        await bench.until_tb(tb)
        first = bench.tb
        counters = await read_counters(bench, UP_COUNTERS)
        values.append(((first, bench.tb), counters))
    await feeder
    side.stop()

    # the model's counts must hold for any cycle of the stop write and of the reads
    for window, counters in values:
        outcomes = [stopped_buffer_model(config, run, times.spans, crossing, stop_tb, until)
                    for crossing in CROSSING[::4] for stop_tb in (stop_window[0] + 1, stop_window[1] + 1)
                    for until in (window[0], window[1] + 1)]
        expected = outcomes[0]
        assert all(outcome == expected for outcome in outcomes), \
            f"stimulus: the model's counters at TB {window} depend on the cycle: {outcomes}"
        bench.log.info("stopped at TB %d, upstream counters at TB %d: %s, model %s", stop_window[0], window[0],
                       counters, expected)
        wrong = [f"{name} read {counters[name]}, model {expected[name]}" for name in UP_COUNTERS
                 if counters[name] != expected[name]]
        soft(bench, expect, not wrong, f"stopped, at TB {window[0]}: " + "; ".join(wrong))

        # a buffer that stopped discarding at the stop would read otherwise
        quiet = stopped_buffer_model(config, run, times.spans, CROSSING[0], stop_window[0] + 1, None)
        assert quiet["CNT_UP_STALE"] < expected["CNT_UP_STALE"], "stimulus: no discard while stopped"
