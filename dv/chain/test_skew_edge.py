"""Upstream frames at the edge of the skew window: the last arrival that still matches, and one a cycle later."""

import ngp_cover
from chain_env import CHIPS, SLACK, chain_test, chip_settings, match_options, send_traffic
from ngp_env import CORE_PERIOD_PS, LINK_PERIOD_PS, REGS, random_bank, read_counters

COARSE_STEP = 8
FINE_FRAMES = 32
SETTLE_FRAMES = 6
RECOVERY_FRAMES = 10


def up_missing(packet):
    return bool((packet.beats[0] >> 56) & 1)


@chain_test(cycles=20000)
async def test_skew_window_edge(bench):
    """The middle-to-tail link is delayed a little more on each frame, first coarsely and then by one link cycle.

    The link delay is set on all four lanes at once, so it moves whole frames and
    leaves the lanes aligned. Every frame must either be added or go out local-only
    with the flag, and the margin between a frame's arrival and its readout must
    divide the two: no frame that arrived later than one that was refused was added.
    """
    from cocotb.triggers import FallingEdge
    from cocotb.utils import get_sim_time
    rng = bench.rng
    link = bench.links[1]
    channel = link.channel
    channel.bubble_rate = channel.idle_rate = 0.0
    for lane in range(4):
        channel.set_skew(lane, 0)

    configs = [chip_settings(bench, index, 0, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    load = int(rng.integers(1 << 32, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    t_start = runs[0].t_start
    last = t_start + 64 * 120
    send_traffic(bench, runs, last + 64 + SLACK, rng)
    await FallingEdge(bench.dut.clk)
    reference = (get_sim_time("ps"), bench.tb)

    def tb_at(time):
        return reference[1] + (time - reference[0]) / CORE_PERIOD_PS

    def delay(extra):
        for lane in range(4):
            channel.set_skew(lane, extra)

    # coarse ramp until the tail shows a frame that came too late
    extra = 0
    extra_at = {}
    ramp_from = t_start + 64 * 6
    await bench.until_tb(ramp_from + 256)
    missed = None
    while missed is None:
        assert extra < 230, f"stimulus: no frame came too late with {extra} link cycles of delay"
        extra += COARSE_STEP
        delay(extra)
        await bench.cycles(64)
        for tick in link.completions:
            extra_at.setdefault(tick, extra)
        late = [packet.tick for packet in bench.tail.packets if packet.tick >= ramp_from and up_missing(packet)]
        missed = late[0] if late else None
    coarse_edge = extra_at.get(missed, extra)
    bench.log.info("first late frame %d with %d link cycles of delay", missed, coarse_edge)

    # back below the edge, then one link cycle more on each frame
    extra = max(coarse_edge - COARSE_STEP - 4, 0)
    delay(extra)
    await bench.cycles(64 * SETTLE_FRAMES)
    fine_from = bench.tb
    for _ in range(FINE_FRAMES):
        extra += 1
        delay(extra)
        await bench.cycles(64)
    fine_to = bench.tb
    delay(0)
    await bench.cycles(64 * RECOVERY_FRAMES)
    assert bench.tb < last - 64 * RECOVERY_FRAMES, "stimulus: the ramp ran past the compared frames"

    await bench.wait_frames(last)
    counters = await read_counters(bench.tail, ["CNT_UP_STALE", "CNT_UP_MISSING", "CNT_UP_MATCH", "CNT_UP_FULL"])
    models = bench.models(runs, last + 64)
    lost_in_model = {(1, frame.tick) for frame in bench.checkers[1].frames if frame.tick not in set(link.committed)}
    options = {"matched": bench.expectation(models, lost_in_model)[1],
               "late": bench.expectation(models, lost_in_model | {(1, f.tick) for f in models[1].local_frames})[1]}
    chosen = match_options(bench, options, lambda tick: ["matched", "late"], t_start, last)

    # arrival of each frame's trailer at the receiver, in ticks after the frame's own tick
    arrivals = {tick: tb_at(time) - tick for tick, time in link.completions.items() if t_start <= tick <= last}
    matched = [arrivals[t] for t, name in chosen.items() if name == "matched" and t in arrivals]
    late = [arrivals[t] for t, name in chosen.items() if name == "late" and t in arrivals]
    assert late and matched, f"stimulus: {len(late)} late and {len(matched)} matched frames"
    latest_added, earliest_refused = max(matched), min(late)
    fine = [t for t in chosen if fine_from - 600 <= t <= fine_to]
    fine_late = sum(1 for t in fine if chosen[t] == "late")
    bench.log.info("latest added arrival %.2f ticks after the frame's tick, earliest refused %.2f, fine ramp %d "
                   "frames of which %d late; tail counters %s", latest_added, earliest_refused, len(fine), fine_late,
                   counters)
    print(f"skew window edge: added up to {latest_added:.2f} ticks after the frame's tick, refused from "
          f"{earliest_refused:.2f}")

    # Slack of one core cycle for the phase of the crossing into the core clock,
    # and one link cycle for the receiver's own clock, in which the trailer's
    # arrival is measured
    slack = 1.0 + LINK_PERIOD_PS / CORE_PERIOD_PS
    if latest_added > earliest_refused + slack:
        bench.finding(f"a frame arriving {earliest_refused:.2f} ticks after its tick was refused while one arriving "
                      f"{latest_added:.2f} ticks after its tick was added")
    if not 0 < fine_late < len(fine):
        bench.finding(f"the fine ramp did not cross the edge: {fine_late} of {len(fine)} frames late")
    if earliest_refused - latest_added > 2.5:
        bench.finding(f"the closest arrivals on either side of the edge are {earliest_refused - latest_added:.2f} "
                      f"ticks apart, the ramp did not resolve the edge to about a cycle")
    elif latest_added <= earliest_refused + slack:
        ngp_cover.skew_window("just inside")
        ngp_cover.skew_window("just outside")
    recovered = [t for t in chosen if t > fine_to + 64 * 4 and chosen[t] != "matched"]
    if recovered:
        bench.finding(f"frames {recovered[:4]} still late once the delay was removed")
    stale_expected = sum(1 for name in chosen.values() if name == "late")
    if counters["CNT_UP_STALE"] < stale_expected:
        bench.finding(f"tail CNT_UP_STALE {counters['CNT_UP_STALE']} for {stale_expected} late frames")
    status = await bench.tail.read(REGS.STATUS)
    bench.log.info("tail STATUS %#x", status)
