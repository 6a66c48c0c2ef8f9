"""Upstream frames late by a long cable, with one ALIGN word that fails its form."""

from chain_env import CHIPS, SLACK, FrameWatch, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_ctrl_write import WRITE_WINDOW, align_lag, busy_phases, window_clear
from ngp_env import CORE_PERIOD_PS, LINK_PERIOD_PS, REGS, check_stream, model_lags, random_bank
from ngp_lanes import classify, classify_on_lane

MODE = 2
LANE_DELAYS = (29, 21, 3, 0)
CABLE_TICKS = 58
FAULT_LANE = 2
CONTROL_FRAMES = 12
AFTER_FRAMES = 8
UP_COUNTERS = ["CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL",
               "CNT_UP_MODE", "CNT_UP_MATCH"]


def cable(channel, ticks):
    """Every lane of the channel delayed by ticks of core time on top of its own lane delay.

    The channel holds each lane at a depth of its skew in link cycles, so we add the
    cable there. That keeps the lane-to-lane skew and moves whole frames.
    """
    extra = round(ticks * CORE_PERIOD_PS / LINK_PERIOD_PS)
    channel.bubble_rate = channel.idle_rate = 0.0
    for lane, delay in enumerate(LANE_DELAYS):
        channel.set_skew(lane, delay + extra)
    return extra


def break_align_word(channel, lane):
    """Flips bit 24 of the ALIGN word last pushed on lane, so that its inverted sequence number is wrong.

    A frame is known by its header, which comes a column after its ALIGN column has
    entered the channel, so we change the word in the lane queue instead of placing a
    channel fault by column index.
    """
    word, ctrl = channel.queues[lane][-1]
    kind = classify_on_lane(word, ctrl, lane)
    assert kind[0] == "ALIGN", f"stimulus: last word on lane {lane} is {kind}, not the frame's ALIGN word"
    channel.queues[lane][-1] = (word ^ 1 << 24, ctrl)
    assert classify_on_lane(word ^ 1 << 24, ctrl, lane)[0] == "DATA"
    channel.applied.append(("align form", lane, None, "ALIGN"))


async def read_between_readouts(chip, hold, names):
    """Counters, each read in a TB window that holds no readout start and no frame end, with its first TB."""
    phases = busy_phases(hold, True)
    values = {}
    for name in names:
        while not window_clear(chip.tb, phases):
            await chip.cycles(1)
        first = chip.tb
        values[name] = (await chip.read(getattr(REGS, name)), first)
        assert chip.tb - first < WRITE_WINDOW, f"read of {name} took TB {first} to {chip.tb}"
    return values


def readouts_before(t_start, hold, tb):
    """Readout starts of a chip at hold before TB tb, for a read window clear of them."""
    return max(0, (tb - hold - align_lag() - t_start - 1) // 64 + 1)


@chain_test(cycles=10000)
async def test_long_cable_align_fault(bench):
    """A frame whose ALIGN word fails on one lane costs only that frame, with a cable 58 ticks long.

    The first CONTROL_FRAMES frames have no fault and show that the cable alone keeps
    every frame inside the window.
    """
    from cocotb.triggers import FallingEdge
    from cocotb.utils import get_sim_time
    rng = bench.rng
    link = bench.links[1]
    extra = cable(link.channel, CABLE_TICKS)

    configs = [chip_settings(bench, index, MODE, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    fault = t_start + 64 * CONTROL_FRAMES
    last = fault + 64 * AFTER_FRAMES
    send_traffic(bench, runs, last + 64 + SLACK, rng)
    await FallingEdge(bench.dut.clk)
    reference = (get_sim_time("ps"), bench.tb)

    def tb_at(time):
        return reference[1] + (time - reference[0]) / CORE_PERIOD_PS

    # header times on the middle's transmit lanes
    sent_at = {}
    after_align = [False]

    def header_time(cycle, entries):
        if any(entry is None for entry in entries):
            return
        kinds = {classify(*entry)[0] for entry in entries}
        if after_align[0] and kinds == {"DATA"}:
            sent_at.setdefault(entries[0][0] & ((1 << 64) - 1), get_sim_time("ps"))
        after_align[0] = kinds == {"ALIGN"}

    link.hooks.append(header_time)
    FrameWatch(link, fault, lambda align: break_align_word(link.channel, FAULT_LANE))

    await bench.wait_frames(last)
    tail, middle = bench.tail, bench.middle
    holds = {"middle": 256 * bench.positions[1], "tail": 256 * bench.positions[2]}
    middle_counters = await read_between_readouts(middle, holds["middle"], UP_COUNTERS)
    tail_counters = await read_between_readouts(tail, holds["tail"], UP_COUNTERS)
    assert link.channel.applied == [("align form", FAULT_LANE, None, "ALIGN")], \
        f"stimulus: faults applied {link.channel.applied}"

    # the receiver model, fed the very words the tail received
    lost = set()
    for each in bench.links:
        sent = [frame.tick for frame in bench.checkers[each.index].frames if t_start <= frame.tick <= last]
        committed = set(each.committed)
        lost |= {(each.index, tick) for tick in sent if tick not in committed}
    assert lost == {(1, fault)}, f"stimulus: the receiver model loses {sorted(lost)}, the fault hits frame {fault}"

    # how late the cable makes each frame, from its header on the lanes to its trailer taken
    delays = {tick: (link.completions[tick] - sent_at[tick]) / LINK_PERIOD_PS - 50
              for tick in sent_at if tick in link.completions and t_start <= tick <= last}
    bench.log.info("cable of %d link cycles, lane delays %s: trailer taken %.1f to %.1f link cycles late", extra,
                   LANE_DELAYS, min(delays.values()), max(delays.values()))
    readout = {tick: tick + holds["tail"] + model_lags()["readout_lag"] for tick in delays}
    margin = {tick: readout[tick] - tb_at(link.completions[tick]) for tick in delays}
    others = [margin[tick] for tick in margin if tick != fault + 64]
    bench.log.info("trailer taken by the receiver model %.1f core cycles before the readout of frame %d, "
                   "%.1f to %.1f for the other frames", margin.get(fault + 64, float("nan")), fault + 64,
                   min(others), max(others))

    # chain output against each chip run alone, every frame but the faulty one added
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models, lost)
    bench.soft(check_stream, tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)
    packets = {packet.tick: packet for packet in tail.packets}
    for tick in (fault, fault + 64):
        packet = packets.get(tick)
        if packet is not None:
            header = packet.beats[0]
            bench.log.info("tail packet %d: upstream missing %d", tick, (header >> 56) & 1)

    # counters, each against the readouts made before its read
    want = {"middle": dict.fromkeys(UP_COUNTERS, 0), "tail": dict.fromkeys(UP_COUNTERS, 0)}
    for name in ("CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF"):
        want["middle"][name] = bench.links[0].expected.counters[name]
        want["tail"][name] = link.expected.counters[name]
    for label, counters in (("middle", middle_counters), ("tail", tail_counters)):
        wrong = []
        for name in UP_COUNTERS:
            value, tb = counters[name]
            expect = want[label][name]
            if name in ("CNT_UP_MATCH", "CNT_UP_MISSING"):
                readouts = readouts_before(t_start, holds[label], tb)
                missing = int(label == "tail" and readouts > (fault - t_start) // 64)
                expect = missing if name == "CNT_UP_MISSING" else readouts - missing
            if value != expect:
                wrong.append(f"{name} read {value} at TB {tb}, expected {expect}")
        if wrong:
            bench.finding(f"{label} counters: " + "; ".join(wrong))
        bench.log.info("%s counters %s", label, {name: value for name, (value, _) in counters.items()})
