"""Tests of the link receiver, with frames from the bench's own builder."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from rx_bench import FRAME_PERIOD_LINK, ROLE_HEAD, ROLE_MIDDLE, ROLE_SINGLE, ROLE_TAIL, RxBench

ALIGN_SEQ_BIT = 16
CTRL_BIT = 128


async def fault_run(dut, place, skew=(0, 0, 0, 0), frames=5, hit=2, **bench_options):
    """Sends frames with a fault placed on frame number hit (from 0). Returns the bench."""
    bench = RxBench(dut, skew=skew, **bench_options)
    await bench.start()
    for number in range(frames):
        stamp, columns = bench.new_frame()
        if number == hit:
            place(bench.channel, stamp)
        bench.source.send(columns, tag=stamp)
        await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.drain()
    return bench


# clean links

@cocotb.test()
async def test_clean_link(dut):
    """Frames over lanes with no skew are all committed, with no events. The verdict of
    each frame reaches the core within 40 link cycles of its trailer on the lanes."""
    from cocotb.utils import get_sim_time

    bench = RxBench(dut, direct=True)
    await bench.start()
    trailer_times = {}

    def tap(cycle, entries):
        started = bench.source.starts
        for stamp, start in started.items():
            if bench.source.cycle == start + 50:
                trailer_times[stamp] = get_sim_time("ns")

    bench.driver.tap = tap
    await bench.send_paced(6)
    await bench.drain()
    bench.check(lane_ovf=0)
    assert bench.collector.aligned_cycles > 0
    latency = [(bench.collector.commit_times[s] - trailer_times[s]) * 1000 / 2560
               for s in bench.frames]
    dut._log.info(f"trailer to verdict in the core, link cycles: {[round(x, 1) for x in latency]}")
    assert max(latency) < 40


async def jitter_run(dut, seed, ppm):
    bench = RxBench(dut, seed=seed, skew=None, ppm=ppm, bubble_rate=0.03, idle_rate=0.03)
    await bench.start()
    dut._log.info(f"lane skew {bench.channel.skew}, ppm {ppm}")
    await bench.send_paced(30, burst_chance=0.2)
    await bench.drain()
    bench.check(lane_ovf=0)
    assert max(bench.channel.skew) > 0


@cocotb.test()
async def test_skew_and_jitter_slow_sender(dut):
    """Random skew of 0 to 32 link cycles, idle insertion and deletion, valid bubbles and a
    slow transmitter clock lose nothing, also with two frames back to back."""
    await jitter_run(dut, seed=3, ppm=-300.0)


@cocotb.test()
async def test_skew_and_jitter_fast_sender(dut):
    """The same with a fast transmitter clock and other skews."""
    await jitter_run(dut, seed=4, ppm=300.0)


# a corrupted ALIGN sequence number

@cocotb.test()
async def test_align_seq_corrupt_zero_skew(dut):
    """A corrupted ALIGN sequence number on one lane, no skew, loses only that frame."""
    bench = await fault_run(
        dut, lambda channel, stamp: channel.flip(2, 0, ALIGN_SEQ_BIT + 3, frame=stamp))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_align_seq_corrupt_late_lane(dut):
    """The same with lane 3 32 link cycles late, corrupted on the late lane and on an early
    one in turn. Only the frame it hit is lost."""
    bench = await fault_run(
        dut, lambda channel, stamp: channel.flip(3, 0, ALIGN_SEQ_BIT, frame=stamp),
        skew=(0, 0, 0, 32))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_align_seq_corrupt_early_lane(dut):
    """Lane 3 32 link cycles late and the corrupted ALIGN on lane 0."""
    bench = await fault_run(
        dut, lambda channel, stamp: channel.flip(0, 0, ALIGN_SEQ_BIT + 7, frame=stamp),
        skew=(0, 0, 0, 32))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


# faults on one lane

@cocotb.test()
async def test_align_control_bit(dut):
    """A flipped control bit on one lane's ALIGN word makes it data and costs that frame."""
    bench = await fault_run(
        dut, lambda channel, stamp: channel.flip(1, 0, CTRL_BIT, frame=stamp), skew=(5, 0, 17, 9))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_dropped_data_word(dut):
    """A data word lost mid-frame on one lane: that lane reaches the next ALIGN a column
    early, so the trailer column is an alignment loss and the frame is released."""
    bench = await fault_run(dut, lambda channel, stamp: channel.drop(2, 20, frame=stamp),
                            skew=(3, 30, 0, 12))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_inserted_data_word(dut):
    """An extra data word mid-frame on one lane: the frame fails its CRC, and the next ALIGN
    column is an alignment loss that the search recovers from before the next frame."""
    bench = await fault_run(dut, lambda channel, stamp: channel.insert(1, 20, frame=stamp),
                            skew=(0, 32, 8, 20))
    bench.check(lost=[bench.frames[2]], align=1, crc=1, lane_ovf=0)


@cocotb.test()
async def test_repeated_data_word(dut):
    """A word sent twice on one lane (a slip forward) costs the frame it hit."""
    bench = await fault_run(dut, lambda channel, stamp: channel.repeat(0, 33, frame=stamp))
    bench.check(lost=[bench.frames[2]], align=1, crc=1, lane_ovf=0)


@cocotb.test()
async def test_lane_slip_mid_frame(dut):
    """A lane that loses three words mid-frame loses alignment: the frame is released and
    counted as an alignment loss, not as a CRC error."""
    bench = await fault_run(dut, lambda channel, stamp: channel.drop(1, 25, length=3, frame=stamp),
                            skew=(10, 0, 32, 4))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_lanes_up_at_different_times(dut):
    """Lanes that come up at different times: once all four carry words, the receiver
    aligns and every later frame is committed. It was never aligned, so no loss counts.
    The lane that is up first waits at its ALIGN head and holds about 60 words."""
    bench = RxBench(dut, skew=(0, 4, 9, 2))
    dark = [10, 30, 45, 0]
    for lane, cycles in enumerate(dark):
        bench.channel.darken(lane, cycles)
    await bench.start()
    await bench.send_paced(6)
    await bench.drain()
    up = max(dark) + 2 + max(bench.channel.skew)
    lost = [stamp for stamp in bench.frames if bench.source.starts[stamp] <= up]
    dut._log.info(f"frame starts {sorted(bench.source.starts.values())}, all lanes up by {up}")
    bench.check(lost=lost, align=0, crc=0, lane_ovf=0)


@cocotb.test()
async def test_bit_errors(dut):
    """Random bit errors cost at most the frames whose words they hit, and no frame with a
    hit word is ever committed."""
    bench = RxBench(dut, seed=11, skew=(6, 0, 21, 13))
    bench.channel.ber = 6e-6
    await bench.start()
    await bench.send_paced(40)
    await bench.drain()
    hit_columns = {index for kind, lane, index, *_ in bench.channel.applied}
    hit = set()
    for stamp in bench.frames:
        first = bench.source.starts[stamp] - 1
        if any(first <= index <= first + 50 for index in hit_columns):
            hit.add(stamp)
    collector = bench.collector
    dut._log.info(f"{len(bench.channel.applied)} bit errors, {len(hit)} frames hit, "
                  f"{len(collector.committed)} committed, CRC {collector.crc_events}, "
                  f"align {collector.align_events}")
    assert bench.channel.applied, "no bit error was placed"
    assert not collector.errors, collector.errors
    assert set(collector.committed) >= set(bench.frames) - hit
    assert collector.committed == [s for s in bench.frames if s in set(collector.committed)]
    assert collector.crc_events <= len(hit)
    assert collector.lane_ovf_events == 0


# lane FIFO overflow and a dark lane

@cocotb.test()
async def test_lane_overflow(dut):
    """A lane that goes dark while aligned: the other lanes fill, overflow and all four are
    flushed, which also loses the alignment. When the lane is back, frames are committed
    again."""
    bench = RxBench(dut)
    await bench.start()
    await bench.send_paced(3)
    bench.channel.darken(2, 420)
    dark_start = bench.source.cycle
    await bench.send_paced(6)
    await bench.send_paced(3)
    await bench.drain()
    collector = bench.collector
    # Lane 2 loses the words the channel delivers in its dark cycles, two
    # cycles after the source sent them. Frames with such a word are lost.
    # When the lane is back, the lanes that were flushed last still hold up to
    # 128 older words, which the search pops before it can lock.
    dark_end = dark_start + 420
    starts = bench.source.starts
    hit = [s for s in bench.frames if starts[s] + 50 + 2 > dark_start and starts[s] + 2 <= dark_end]
    relock = [s for s in bench.frames if dark_end < starts[s] + 2 <= dark_end + 2 * 128]
    lost = [s for s in bench.frames if s not in collector.committed]
    dut._log.info(f"lane overflows {collector.lane_ovf_events}, hit {[hex(s) for s in hit]}, "
                  f"lost {[hex(s) for s in lost]}")
    assert set(hit) <= set(lost)
    assert set(lost) <= set(hit) | set(relock)
    # every overflow flushes all four lanes and counts once; the lanes refill
    # in at least 128 cycles
    assert 1 <= collector.lane_ovf_events <= 420 // 128 + 1
    bench.check(lost=lost, align=1, crc=0, relock=420 + 400)


# frame checks

@cocotb.test()
async def test_bad_crc(dut):
    """A frame sent with a wrong CRC and a frame with a flipped payload bit are released and
    counted as CRC errors. The frames around them are committed."""
    bench = RxBench(dut, skew=(0, 7, 0, 3))
    await bench.start()
    bench.send()
    await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    bad = bench.send(crc_error=True)
    await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    stamp, columns = bench.new_frame()
    bench.channel.flip(3, 30, 77, frame=stamp)
    bench.source.send(columns, tag=stamp)
    await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.send_paced(2)
    await bench.drain()
    bench.check(lost=[bad, stamp], crc=2, align=0, lane_ovf=0)


@cocotb.test()
async def test_bad_header(dut):
    """Frames with a good CRC and a reserved bit set, no chips, 16 chips, or a sender that is
    not the chip one position up are released and counted. Chips of 1 and 15 pass, and so
    does the input width bit."""
    bench = RxBench(dut, position=5)
    await bench.start()
    bad = []
    cases = [dict(chips=1), dict(reserved=1), dict(chips=15), dict(chips=0),
             dict(reserved=1 << 433), dict(chips=16), dict(sender=5), dict(sender=3),
             dict(sender=4, chips=7), dict(width=1), dict(width=1, reserved=1)]
    for options in cases:
        stamp = bench.send(**options)
        if options.get("reserved") or options.get("chips") in (0, 16) \
                or options.get("sender", 4) != 4:
            bad.append(stamp)
        await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.drain()
    bench.check(lost=bad, crc=len(bad), align=0, lane_ovf=0)


@cocotb.test()
async def test_width_bit(dut):
    """Frames of either input width are committed with header bit 77 as it was sent, and
    the collector compares every committed column with the frame sent."""
    bench = RxBench(dut, position=3, skew=(2, 0, 5, 1))
    await bench.start()
    widths = [1, 0, 1, 1, 0, 1]
    for width in widths:
        bench.send(width=width)
        await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.drain()
    bench.check(crc=0, align=0, lane_ovf=0)
    headers = [bench.collector.sent[stamp][0] for stamp in bench.collector.committed]
    assert [(header >> 77) & 1 for header in headers] == widths


# backpressure from the core

@cocotb.test()
async def test_crossing_full(dut):
    """With the core side not ready for 120 cycles the crossing FIFO fills, the lanes wait
    and nothing is lost. Afterwards a random ready also loses nothing. The lanes then hold
    about 75 words beside the 32 words of skew."""
    bench = RxBench(dut, skew=(0, 32, 16, 8))
    await bench.start()
    await bench.send_paced(2)
    bench.ready_low = 120
    await bench.send_paced(4)
    bench.ready_rate = 0.95
    await bench.send_paced(8)
    await bench.drain(800)
    bench.check(lane_ovf=0)


# resets of one domain

@cocotb.test()
async def test_rx_reset_mid_frame(dut):
    """A receive reset in the middle of a frame: that frame is never committed, and the
    next frame, whose ALIGN column is on the lanes in the first cycle after the reset, is
    received and committed."""
    bench = RxBench(dut, direct=True)
    await bench.start()
    await bench.send_paced(2)
    cut, columns = bench.new_frame()
    bench.source.send(columns, tag=cut)
    next_stamp, next_columns = bench.new_frame()
    state = {"reset_at": None}

    def tap(cycle, entries):
        source = bench.source
        if source.started == cut:
            state["reset_at"] = cycle + 25
        if cycle == state["reset_at"]:
            bench.set_rx_reset(True)
            source.send(next_columns, tag=next_stamp)
        elif source.started == next_stamp:
            # this column is the ALIGN of the next frame, driven now with the
            # reset released, so the first cycle out of reset carries it
            bench.set_rx_reset(False)

    bench.driver.tap = tap
    await ClockCycles(dut.rx_clk, 200)
    assert state["reset_at"] is not None
    bench.driver.tap = None
    await bench.send_paced(3)
    await bench.drain()
    bench.check(lost=[cut], crc=0, align=0, lane_ovf=0)


@cocotb.test()
async def test_core_reset_mid_frame(dut):
    """A core reset while a frame crosses: no mixed frame reaches the core, up_valid is low
    in the reset, the receiver stays aligned, and frames commit again after the flush. The
    core side is ready from the first cycle after the reset."""
    bench = RxBench(dut, skew=(0, 12, 0, 25))
    await bench.start()
    await bench.send_paced(3)
    stamp, columns = bench.new_frame()
    bench.source.send(columns, tag=stamp)
    while bench.collector.open is None:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    reset_start = bench.source.cycle
    cut = bench.collector.open["columns"][0] & ((1 << 64) - 1)
    bench.core_reset_cycles = 30
    while bench.core_reset_cycles > 0:
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.rst_n.value) == 1 and int(dut.up_ready.value) == 1
    reset_end = bench.source.cycle
    await ClockCycles(dut.clk, 4)
    assert int(dut.aligned.value) == 1, "the receiver lost alignment in a core reset"
    await bench.send_paced(5)
    await bench.drain()
    # Beside the frame cut at the core, a frame whose header reaches the
    # receiver while the flush runs is dropped whole. Every other frame commits.
    flush_cycles = 40
    at_risk = [cut] + [s for s in bench.frames
                       if reset_start - 60 < bench.source.starts[s] < reset_end + flush_cycles]
    lost = [s for s in bench.frames if s not in bench.collector.committed]
    dut._log.info(f"cut {cut:#x}, at risk {[hex(s) for s in at_risk]}, lost {[hex(s) for s in lost]}")
    assert cut in lost, "the frame cut by the core reset was committed"
    assert set(lost) <= set(at_risk), f"lost {lost} outside the reset window {at_risk}"
    bench.check(lost=lost, crc=0, align=0, lane_ovf=0)


SHORT_RESET_LENGTHS = (1, 2, 3)
STOP_WINDOW_LINK_CYCLES = 80

# A frame whose header comes while the crossing restarts after a core reset is
# dropped as well, and the restart ends within 32 cycles of each clock
CORE_RESTART_LINK_CYCLES = 40


async def reset_domain(bench, domain, length):
    """Holds the core or receive reset low for exactly length rising edges of its own clock
    and returns once it is high again."""
    dut = bench.dut
    clock = dut.clk if domain == "core" else dut.rx_clk
    if domain == "core":
        bench.core_reset_cycles = length
    else:
        bench.rx_reset_cycles = length
    while (bench.core_reset_cycles if domain == "core" else bench.rx_reset_cycles) > 0:
        await FallingEdge(clock)
    await FallingEdge(clock)


async def short_resets(dut, domain, seed, stopped, resets):
    """Resets one domain for 1, 2 or 3 edges of its clock, resets times, each at a random
    link cycle of a frame in traffic or, with stopped, up to 80 link cycles after the last
    frame has left the source. The core is not ready for a few cycles around each reset,
    so words wait in the crossing. Only frames in flight at a reset, and after a core reset
    those whose header comes while the crossing restarts, may be lost. Every other frame
    commits unchanged and in order, and no event is counted."""
    bench = RxBench(dut, seed=seed, skew=(0, 5, 0, 12))
    bench.ready_rate = 0.9
    rng = bench.rng
    await bench.start()
    await bench.send_paced(2)
    collector = bench.collector
    windows = []
    for number in range(resets):
        stamp = bench.send()
        while stamp not in bench.source.starts:
            await ClockCycles(dut.rx_clk, 1)
        if stopped:
            while not bench.source.idle:
                await ClockCycles(dut.rx_clk, 1)
            await ClockCycles(dut.rx_clk, rng.randrange(STOP_WINDOW_LINK_CYCLES + 1))
        else:
            # one link cycle of each band of three across the frame and its gap
            offset = 3 * (number % (FRAME_PERIOD_LINK // 3)) + rng.randrange(3)
            await ClockCycles(dut.rx_clk, offset)
        length = SHORT_RESET_LENGTHS[number % len(SHORT_RESET_LENGTHS)]
        flying = [s for s in bench.frames if s not in collector.committed]
        bench.ready_low = rng.randint(4, 12)
        windows.append((bench.source.cycle, length, flying))
        await reset_domain(bench, domain, length)
        await bench.send_paced(3)
    await bench.drain()

    starts = bench.source.starts
    margin = CORE_RESTART_LINK_CYCLES if domain == "core" else 2
    at_risk = set()
    for cycle, length, flying in windows:
        at_risk |= {s for s in flying if starts[s] <= cycle + length + margin}
        at_risk |= {s for s in bench.frames if cycle < starts[s] <= cycle + length + margin}
    lost = [s for s in bench.frames if s not in collector.committed]
    dut._log.info(f"{domain} resets at link cycles {[w[0] for w in windows]}, "
                  f"lost {len(lost)} of {len(bench.frames)} frames")
    assert set(lost) <= at_risk, (
        f"lost {[hex(s) for s in sorted(set(lost) - at_risk)]} outside every reset window")
    assert len(bench.frames) - len(at_risk) >= resets, "too few frames outside the reset windows"
    bench.check(lost=lost, crc=0, align=0, lane_ovf=0)


@cocotb.test()
async def test_short_core_resets_in_traffic(dut):
    """Core resets of one, two and three edges at 23 places across a frame: no alignment
    loss is counted and frames commit again after the flush."""
    await short_resets(dut, "core", seed=31, stopped=False, resets=23)


@cocotb.test()
async def test_short_core_resets_after_stop(dut):
    """Core resets of one to three edges while the last frame of a burst drains."""
    await short_resets(dut, "core", seed=32, stopped=True, resets=15)


@cocotb.test()
async def test_short_rx_resets_in_traffic(dut):
    """Receive resets of one, two and three edges at 23 places across a frame: only the
    frames on the lanes are lost, and the receiver aligns again within the relock bound."""
    await short_resets(dut, "rx", seed=33, stopped=False, resets=23)


@cocotb.test()
async def test_short_rx_resets_after_stop(dut):
    """Receive resets of one to three edges while the last frame of a burst drains."""
    await short_resets(dut, "rx", seed=34, stopped=True, resets=15)


# roles

@cocotb.test()
async def test_roles_ignore_lanes(dut):
    """In the single and head roles the lanes are ignored: nothing crosses, the receiver
    never aligns and no event is raised. In the tail role frames are committed again."""
    bench = RxBench(dut, role=ROLE_SINGLE, skew=(1, 0, 3, 0))
    await bench.start()
    ignored = await bench.send_paced(3)
    dut.role.value = ROLE_HEAD
    ignored += await bench.send_paced(3)
    await bench.drain(100)
    assert bench.collector.words == 0
    assert bench.collector.aligned_cycles == 0
    dut.role.value = ROLE_TAIL
    # the frame whose ALIGN is on the lanes when the role changes may be lost
    await ClockCycles(dut.rx_clk, 8)
    await bench.send_paced(4)
    await bench.drain()
    bench.check(lost=ignored, crc=0, align=0, lane_ovf=0)
    dut.role.value = ROLE_MIDDLE


# cases from the counterexamples and covers of the search model

@cocotb.test()
async def test_model_all_lanes_lose_frame_align(dut):
    """Model cover C1: when every lane loses a frame's ALIGN word, the frame follows an
    idle ALIGN column and is committed with that column's sequence number."""
    bench = RxBench(dut, skew=(0, 9, 3, 20))
    await bench.start()
    await bench.send_paced(2)
    # two idle ALIGN columns go out before the next frame
    await ClockCycles(dut.rx_clk, 150)
    stamp, columns = bench.new_frame()
    for lane in range(4):
        bench.channel.drop(lane, 0, frame=stamp)
    bench.source.send(columns, tag=stamp)
    await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.send_paced(2)
    await bench.drain()
    bench.check(crc=0, align=0, lane_ovf=0)


@cocotb.test()
async def test_model_word_before_align(dut):
    """Model counterexample C2: a data word inserted in front of a frame's ALIGN on one
    lane makes that column a loss. Nothing is popped at the loss, so the search finds the
    same ALIGN column and the frame, which the fault did not touch, is committed."""
    bench = await fault_run(dut, lambda channel, stamp: channel.insert(1, 0, frame=stamp),
                            skew=(4, 0, 11, 32))
    bench.check(lost=[], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_model_late_lane_back_to_back(dut):
    """Model counterexample C3 at full size: lane 3 32 cycles late, its ALIGN corrupted and
    the next frame back to back. The early lanes hold 32 + 51 + 2 words and more for the
    pipeline, under 128, so only the frame hit is lost."""
    bench = RxBench(dut, skew=(0, 0, 0, 32))
    await bench.start()
    await bench.send_paced(2)
    stamp, columns = bench.new_frame()
    bench.channel.flip(3, 0, ALIGN_SEQ_BIT + 2, frame=stamp)
    bench.source.send(columns, tag=stamp)
    bench.send()
    bench.send()
    await ClockCycles(dut.rx_clk, 3 * FRAME_PERIOD_LINK)
    await bench.send_paced(2)
    await bench.drain()
    bench.check(lost=[stamp], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_model_heads_half_range_apart(dut):
    """Model counterexample C5: lane 0 holds 124 ALIGN words from 0 up while the other lanes
    show ALIGN 128, and the link is idle. Neither side is behind, so the search waits while
    the idle ALIGN columns fill lane 0, which overflows at its 129th word. All lanes are
    flushed and the receiver aligns at the next ALIGN column. Popping both sides instead
    would pop one word at every idle ALIGN and never align on an idle link."""
    from ngp_lanes import align_word

    bench = RxBench(dut, direct=True)
    script = bench.scripted.script
    script.extend([[None] * 4] * 24)
    for sequence in range(124):
        script.append([(align_word(0, sequence), 1), None, None, None])
    script.append([None] + [(align_word(lane, 128), 1) for lane in (1, 2, 3)])
    bench.source.sequence = 129
    await bench.start()
    # five idle ALIGN columns fill lane 0 and the sixth is the first after the flush
    await ClockCycles(dut.rx_clk, 124 + 6 * 64 + 40)
    assert int(dut.aligned.value) == 1, "not aligned after the half-range split"
    await bench.send_paced(3)
    await bench.drain()
    bench.check(crc=0, align=0, lane_ovf=1)


@cocotb.test()
async def test_model_dark_lane_busy_link(dut):
    """Model counterexample C6: a lane dark while frames come back to back. Each overflow
    flushes all four lanes, so once the lane is back every lane restarts at the same point
    of the stream and the receiver realigns while frames keep coming."""
    bench = RxBench(dut, skew=(7, 0, 19, 2))
    await bench.start()
    await bench.send_paced(2)
    bench.channel.darken(1, 300)
    dark_start = bench.source.cycle
    for _ in range(10):
        bench.send()
    await ClockCycles(dut.rx_clk, 10 * 51)
    await bench.send_paced(6)
    await bench.drain()
    collector = bench.collector
    starts = bench.source.starts
    dark_end = dark_start + 300
    hit = [s for s in bench.frames if starts[s] + 52 > dark_start and starts[s] + 2 <= dark_end]
    relock = [s for s in bench.frames if dark_end < starts[s] + 2 <= dark_end + 400]
    lost = [s for s in bench.frames if s not in collector.committed]
    dut._log.info(f"overflows {collector.lane_ovf_events}, hit {[hex(s) for s in hit]}, "
                  f"lost {[hex(s) for s in lost]}")
    assert set(hit) <= set(lost) <= set(hit) | set(relock)
    assert collector.lane_ovf_events >= 1
    bench.check(lost=lost, align=1, crc=0, relock=300 + 400)


@cocotb.test()
async def test_model_long_dark_idle_link(dut):
    """Model counterexample C7: a lane dark for 2,000 cycles on an idle link. The other lanes
    keep their ALIGN words, the dark lane flushes itself after 256 quiet cycles, and when
    it is back the receiver realigns and frames are committed."""
    bench = RxBench(dut, skew=(0, 5, 0, 12))
    await bench.start()
    await bench.send_paced(2)
    await bench.drain(100)
    bench.channel.darken(2, 2000)
    await ClockCycles(dut.rx_clk, 2000)
    await bench.send_paced(4)
    await bench.drain()
    bench.check(crc=0, align=1, lane_ovf=0, relock=2000 + 400)


# random faults against the word-level model

FAULT_KINDS = ("flip", "drop", "insert", "repeat")


async def fault_campaign(dut, seed, frames=40, faults=14):
    """Random skew, jitter and single-word faults, anywhere in a frame or the idle gap
    behind it. Frames, CRC and alignment counts must equal those of the word model fed with
    the very words driven on the lanes."""
    from rx_bench import RxModel

    bench = RxBench(dut, seed=seed, skew=None, ppm=-120.0, bubble_rate=0.02, idle_rate=0.02)
    rng = bench.rng
    model = RxModel(bench.position)
    # the first ALIGN column comes after the resets, so the model and the design see the
    # same words from the start
    bench.source.since_align = 0
    await bench.start()
    bench.driver.tap = lambda cycle, entries: model.feed(entries)
    hit = sorted(rng.sample(range(2, frames), faults))
    placed = []
    for number in range(frames):
        stamp, columns = bench.new_frame()
        if number in hit:
            kind = rng.choice(FAULT_KINDS)
            lane = rng.randrange(4)
            index = rng.randrange(FRAME_PERIOD_LINK - 2)
            if kind == "flip":
                bench.channel.flip(lane, index, rng.randrange(129), frame=stamp)
            elif kind == "drop":
                bench.channel.drop(lane, index, frame=stamp)
            elif kind == "insert":
                bench.channel.insert(lane, index, ctrl=rng.getrandbits(1), frame=stamp)
            else:
                bench.channel.repeat(lane, index, frame=stamp)
            placed.append((kind, lane, index, hex(stamp)))
        bench.source.send(columns, tag=stamp)
        await ClockCycles(dut.rx_clk, FRAME_PERIOD_LINK)
    await bench.drain()
    collector = bench.collector
    dut._log.info(f"skew {bench.channel.skew}, faults {placed}")
    dut._log.info(f"model: {len(model.committed)} committed, {model.released} released, "
                  f"CRC {model.crc_events}, align {model.align_events}, "
                  f"most words in a lane {model.most_words}")
    assert len(bench.channel.applied) >= faults
    # the model holds for runs without overflow, with room for the design's pipeline
    assert model.most_words < 100, "the campaign came near an overflow, which the model lacks"
    assert not collector.errors, collector.errors
    assert collector.committed == model.committed, (
        f"design committed {[hex(s) for s in collector.committed]}, "
        f"model {[hex(s) for s in model.committed]}")
    assert len(collector.released) == model.released
    assert collector.crc_events == model.crc_events
    assert collector.align_events == model.align_events
    assert collector.lane_ovf_events == 0
    assert len(model.committed) < frames


@cocotb.test()
async def test_fault_campaign_a(dut):
    """Fourteen random faults on forty frames, first seed."""
    await fault_campaign(dut, seed=21)


@cocotb.test()
async def test_fault_campaign_b(dut):
    """Fourteen random faults on forty frames, second seed."""
    await fault_campaign(dut, seed=22)


@cocotb.test()
async def test_fault_campaign_c(dut):
    """Twenty random faults on forty frames, third seed."""
    await fault_campaign(dut, seed=23, faults=20)


@cocotb.test()
async def test_fault_campaign_d(dut):
    """Twenty random faults on forty frames, fourth seed."""
    await fault_campaign(dut, seed=24, faults=20)


# real-size sequences of the search model's counterexamples, frames back to back

# Occupancy of the model's cycle model in the worst single fault, and the words
# the design holds on top of it between a write and the pop it allows
MODEL_PEAK_WORDS = 85
PIPELINE_WORDS = 6


async def back_to_back_run(dut, place, skew=(0, 0, 0, 0), hit=2, frames=6):
    """Two paced frames, then frames back to back with the fault on frame number hit."""
    bench = RxBench(dut, skew=skew)
    await bench.start()
    cocotb.start_soon(bench.watch_occupancy())
    await bench.send_paced(2)
    for number in range(2, frames):
        stamp, columns = bench.new_frame()
        if number == hit:
            place(bench.channel, stamp)
        bench.source.send(columns, tag=stamp)
    await ClockCycles(dut.rx_clk, (frames - 2) * 51)
    await bench.send_paced(2)
    await bench.drain()
    dut._log.info(f"most words in a lane FIFO {bench.most_words}")
    return bench


@cocotb.test()
async def test_c2a_word_before_align(dut):
    """C2a: an X word on lane 2 between frame 10's trailer and frame 11's ALIGN. The column
    (A, A, X, A) is a loss, and frames 10 and 11 both commit."""
    bench = await back_to_back_run(dut, lambda channel, stamp: channel.insert(2, 0, frame=stamp),
                                   hit=3)
    bench.check(align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_c2b_dropped_payload(dut):
    """C2b: lane 1 drops P19 of frame 10. The loss shows at the trailer column, frame 10 is
    released and frame 11 commits."""
    bench = await back_to_back_run(dut, lambda channel, stamp: channel.drop(1, 21, frame=stamp))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)


@cocotb.test()
async def test_c2c_inserted_before_payload(dut):
    """C2c: a word inserted before P19 on lane 1. The CRC fails, the next ALIGN column is a
    loss, and frame 11 commits."""
    bench = await back_to_back_run(dut, lambda channel, stamp: channel.insert(1, 21, frame=stamp))
    bench.check(lost=[bench.frames[2]], align=1, crc=1, lane_ovf=0)


@cocotb.test()
async def test_c4_repeated_payload(dut):
    """C2d and C4: lane 2 sends P19 twice. Every column is still data, so only the CRC
    catches the frame. It is released, the column (A, A, T, A) is a loss, and frame 11
    commits."""
    bench = await back_to_back_run(dut, lambda channel, stamp: channel.repeat(2, 21, frame=stamp))
    bench.check(lost=[bench.frames[2]], align=1, crc=1, lane_ovf=0)


@cocotb.test()
async def test_c3_late_lane_corrupt_align(dut):
    """C3: lane 2 32 cycles late, its ALIGN of frame 10 with bit 16 flipped, frames back to
    back. Only frame 10 is lost, and the early lanes stay within the model's peak of 85
    words plus the design's pipeline."""
    bench = await back_to_back_run(
        dut, lambda channel, stamp: channel.flip(2, 0, ALIGN_SEQ_BIT, frame=stamp),
        skew=(0, 0, 32, 0))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)
    assert bench.most_words <= MODEL_PEAK_WORDS + PIPELINE_WORDS


@cocotb.test()
async def test_c3_mirror_early_lane_corrupt_align(dut):
    """C3 mirrored: lane 2 on time and corrupted, the others 32 cycles late."""
    bench = await back_to_back_run(
        dut, lambda channel, stamp: channel.flip(2, 0, ALIGN_SEQ_BIT, frame=stamp),
        skew=(32, 32, 0, 32))
    bench.check(lost=[bench.frames[2]], align=1, crc=0, lane_ovf=0)
    assert bench.most_words <= MODEL_PEAK_WORDS + PIPELINE_WORDS


@cocotb.test()
async def test_c8_forged_align_one_ahead(dut):
    """C8, accepted: lane 2's ALIGN of frame 10 replaced by a valid ALIGN one number ahead.
    Two faults in one word make it look like the next frame's ALIGN, and frames 10 and 11
    are lost, as the search model's analysis gives."""
    from ngp_lanes import align_word

    bench = RxBench(dut)
    await bench.start()
    await bench.send_paced(2)
    # frame 10's ALIGN carries the source's next number, so the forged one is that plus one
    stamp, columns = bench.new_frame()
    forged = align_word(2, bench.source.sequence + 1)
    bench.channel.drop(2, 0, frame=stamp)
    bench.channel.insert(2, 1, word=forged, ctrl=1, frame=stamp)
    bench.source.send(columns, tag=stamp)
    for _ in range(3):
        bench.send()
    await ClockCycles(dut.rx_clk, 4 * 51)
    await bench.send_paced(2)
    await bench.drain()
    bench.check(lost=bench.frames[2:4], crc=None, align=None, lane_ovf=None)


@cocotb.test()
async def test_c8_forged_align_looks_behind(dut):
    """C8, accepted: a forged ALIGN whose number looks 56 behind costs only frame 10."""
    from ngp_lanes import align_word

    bench = RxBench(dut)
    await bench.start()
    await bench.send_paced(2)
    stamp, columns = bench.new_frame()
    forged = align_word(2, bench.source.sequence + 200)
    bench.channel.drop(2, 0, frame=stamp)
    bench.channel.insert(2, 1, word=forged, ctrl=1, frame=stamp)
    bench.source.send(columns, tag=stamp)
    for _ in range(3):
        bench.send()
    await ClockCycles(dut.rx_clk, 4 * 51)
    await bench.send_paced(2)
    await bench.drain()
    bench.check(lost=[stamp], crc=None, align=None, lane_ovf=None)


@cocotb.test()
async def test_c7_stale_lane_never_aligns(dut):
    """C7 at real size on an idle link: lanes 0, 2 and 3 go dark at 1,000 cycles while
    lane 1 keeps 127 idle ALIGN words, lane 1 goes dark at 9,128, the others are back at
    9,228 and lane 1 at 29,128. Lane 1 flushes its stale words after 256 quiet cycles, so
    the receiver never locks before lane 1 is back, and it relocks within 400 cycles then.
    Without that flush the numbers wrap and it would lock on lane 1's stale ALIGN."""
    bench = RxBench(dut)
    await bench.start()
    start = bench.source.cycle
    locks = []
    state = {"last": 0}

    async def watch_locks():
        while True:
            await FallingEdge(dut.rx_clk)
            aligned = int(dut.dut.u_search.state_r.value)
            if aligned and not state["last"]:
                locks.append(bench.source.cycle - start)
            state["last"] = aligned

    cocotb.start_soon(watch_locks())

    async def at(cycle):
        await ClockCycles(dut.rx_clk, cycle - (bench.source.cycle - start))

    await at(1000)
    for lane in (0, 2, 3):
        bench.channel.darken(lane, 9228 - 1000)
    await at(9128)
    bench.channel.darken(1, 29128 - 9128)
    await at(29128 + 400)
    dut._log.info(f"locks at link cycles {locks}, overflows {bench.collector.lane_ovf_events}")
    assert not [cycle for cycle in locks if 9128 <= cycle < 29128], locks
    assert [cycle for cycle in locks if 29128 <= cycle <= 29128 + 400], locks
    await bench.send_paced(2)
    await bench.drain()
    bench.check(crc=0, align=1, lane_ovf=None, relock=None)



# delay of the frames after one word fault, with lanes late in the skew window

LATE_SKEW = (29, 21, 3, 0)
INVERTED_SEQ_BIT = 24


async def lag_run(dut, place, skew=LATE_SKEW, frames=6, hit=2):
    """Sends the same pattern of frames twice, first on a clean link and then with one
    fault on frame number hit, which is followed back to back by the next frame. Every
    frame after the hit must reach the core within RX_FAULT_LAG link cycles of its twin of
    the clean pattern. The frames lost and the counts must equal those of the word model
    fed with the words on the lanes, and the model may lose only the frame hit."""
    from rx_bench import RX_FAULT_LAG, RxModel

    bench = RxBench(dut, skew=skew)
    model = RxModel(bench.position)
    bench.source.since_align = 0
    await bench.start()
    bench.driver.tap = lambda cycle, entries: model.feed(entries)
    patterns = []
    for faulty in (False, True):
        stamps = []
        for number in range(frames):
            stamp, columns = bench.new_frame()
            if faulty and number == hit:
                place(bench.channel, stamp)
            bench.source.send(columns, tag=stamp)
            stamps.append(stamp)
            await ClockCycles(dut.rx_clk, 51 if number == hit else FRAME_PERIOD_LINK)
        await bench.drain()
        patterns.append(stamps)

    collector = bench.collector
    assert len(bench.channel.applied) == 1
    assert not collector.errors, collector.errors
    assert collector.committed == model.committed, (
        f"design committed {[hex(s) for s in collector.committed]}, "
        f"model {[hex(s) for s in model.committed]}")
    assert collector.crc_events == model.crc_events
    assert collector.align_events == model.align_events
    assert collector.lane_ovf_events == 0
    lost = [stamp for stamp in bench.frames if stamp not in model.committed]
    assert set(lost) <= {patterns[1][hit]}, "the word model loses a frame the fault did not hit"

    lags = bench.verdict_lags()
    extra = [lags[faulty] - lags[clean]
             for clean, faulty in zip(patterns[0][hit + 1:], patterns[1][hit + 1:])]
    dut._log.info(f"lost {[hex(s) for s in lost]}, extra lag of the frames after the fault, "
                  f"link cycles: {[round(x, 1) for x in extra]}")
    assert max(extra) <= RX_FAULT_LAG, (
        f"a later frame reaches the core {max(extra):.1f} link cycles late, "
        f"limit {RX_FAULT_LAG}")
    return bench


@cocotb.test()
async def test_lag_align_form_middle_lane(dut):
    """Lane delays 29, 21, 3 and 0, and lane 2's ALIGN word of a frame fails the ALIGN form
    (wrong inverted sequence number). Only that frame is lost, and the next one, sent right
    behind it, reaches the core within RX_FAULT_LAG link cycles of its time without the
    fault."""
    await lag_run(dut, lambda channel, stamp: channel.flip(2, 0, INVERTED_SEQ_BIT + 1,
                                                           frame=stamp))


@cocotb.test()
async def test_lag_dropped_align(dut):
    """Lane 2 loses the ALIGN word of a frame."""
    await lag_run(dut, lambda channel, stamp: channel.drop(2, 0, frame=stamp))


@cocotb.test()
async def test_lag_align_form_latest_lane(dut):
    """The ALIGN word fails its form on lane 0, the latest lane."""
    await lag_run(dut, lambda channel, stamp: channel.flip(0, 0, INVERTED_SEQ_BIT + 4,
                                                           frame=stamp))


@cocotb.test()
async def test_lag_align_form_earliest_lane(dut):
    """The ALIGN word fails its form on lane 3, the earliest lane."""
    await lag_run(dut, lambda channel, stamp: channel.flip(3, 0, INVERTED_SEQ_BIT + 6,
                                                           frame=stamp))


@cocotb.test()
async def test_lag_dropped_data_word(dut):
    """Lane 3 loses payload word 19, so it shows the next ALIGN word at the trailer."""
    await lag_run(dut, lambda channel, stamp: channel.drop(3, 20, frame=stamp))


@cocotb.test()
async def test_lag_inserted_word(dut):
    """An extra data word on lane 1 right after the trailer, in front of the next frame's
    ALIGN word."""
    await lag_run(dut, lambda channel, stamp: channel.insert(1, 51, frame=stamp))


@cocotb.test()
async def test_lag_repeated_word(dut):
    """Lane 0, the latest, delivers payload word 30 twice."""
    await lag_run(dut, lambda channel, stamp: channel.repeat(0, 31, frame=stamp))
