"""Unit tests of the reduction aligner: hold, upstream matching, resets."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from aligner_bench import (
    ALIGN_LAT,
    READOUT_LAG,
    ROLE_HEAD,
    ROLE_MIDDLE,
    ROLE_SINGLE,
    ROLE_TAIL,
    AlignerBench,
    read,
    start_clock,
    unpack_row,
)

TIMEOUT_US = 4000
FIRST_TICK = 0x0000_1234_5678_9000


async def started(dut, role=ROLE_MIDDLE, position=1, seed=1, clock=True, width=0):
    if clock:
        await start_clock(dut)
    else:
        await FallingEdge(dut.i_clk)
    bench = AlignerBench(dut, role, position, seed, width)
    await bench.start()
    return bench


def begin(bench, tick=FIRST_TICK + 17, mode=0):
    """Start the local stream and return its start tick, the way control picks it: the
    third 512-tick boundary after the stream starts."""
    start = (tick // 512 + 3) * 512
    bench.enable(start)
    bench.start_stream(tick, mode=mode, run_from=start)
    return start


async def run_frames(bench, start, count):
    """Run until the frame after start + 64 * (count - 1) has left the aligner."""
    last = start + 64 * count
    await bench.run_until(bench.cycle_of(last) + bench.hold + ALIGN_LAT + 2)


def matched(frame):
    """A frame with an upstream frame added has more than one chip."""
    return int(frame.chips > 1)


def check_all(bench):
    """Model comparison of every emitted frame in the current segment."""
    frames, counters = bench.check_against_model()
    bench.check_counters(counters, frames)
    bench.check_readouts()
    return frames, counters


# Hold


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hold_positions(dut):
    """The hold is exactly 256 cycles per position in the middle and tail roles and
    none in the head and single roles. Local-only frames carry upstream missing
    in the middle and tail roles only."""
    cases = [(ROLE_SINGLE, 0), (ROLE_HEAD, 0), (ROLE_MIDDLE, 1), (ROLE_MIDDLE, 2),
             (ROLE_TAIL, 15)]
    for role, position in cases:
        bench = await started(dut, role, position, seed=position + 10 * role,
                              clock=(role, position) == cases[0])
        start = begin(bench)
        await run_frames(bench, start, 3)
        compared = bench.check_hold()
        assert compared >= 3 * 64, f"only {compared} rows compared"
        frames, counters = check_all(bench)
        assert len(frames) == 3
        expected_missing = 3 if role in (ROLE_MIDDLE, ROLE_TAIL) else 0
        assert counters["CNT_UP_MISSING"] == expected_missing
        dut._log.info("role %d position %d: hold %d + %d, %d rows compared", role, position,
                      bench.hold, ALIGN_LAT, compared)


# Matching outcomes


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_match(dut):
    """Upstream frames stamped with the local frame and of the same mode are added:
    rows modulo 2^24, count sums, flags ORed, chips plus one."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=2)
    start = begin(bench)
    for index in range(4):
        tick = start + 64 * index
        bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 120, gaps=0.2)
    await run_frames(bench, start, 4)
    bench.check_hold()
    frames, counters = check_all(bench)
    assert counters["CNT_UP_MATCH"] == 4 and counters["CNT_UP_MISSING"] == 0


async def mixed_run(dut, seed, position, local_mode, frames, clock=True, width=0):
    """Random upstream outcomes on every frame, checked against the model. With 4-bit
    input upstream frames of the other width are mixed in."""
    bench = await started(dut, ROLE_MIDDLE, position, seed=seed, clock=clock, width=width)
    bench.expect_protocol(False)
    rng = bench.rng
    start = begin(bench, mode=local_mode)
    wrong = []
    kinds = ["match"] * 6 + ["none", "bad", "wrong_seq", "mode", "stale", "far", "future",
                             "misaligned", "huge", "zero"]
    if width:
        kinds += ["width", "width_stale"]
    chosen = []
    for index in range(frames):
        tick = start + 64 * index
        kind = rng.choice(kinds)
        chosen.append(kind)
        begin_cycle = bench.readout_cycle(tick) - 51 - rng.randint(2, 40)
        other_mode = (local_mode + rng.randint(1, 3)) % 4
        stamps = {
            "match": tick,
            "bad": tick,
            "wrong_seq": tick,
            "mode": tick,
            "stale": tick - 64 * rng.randint(1, 4),
            "far": tick + 384 + 64 * rng.randint(1, 4),
            "future": tick + 64 * rng.randint(1, 6),
            "misaligned": tick + rng.randint(1, 63),
            "huge": tick + (1 << 40),
            "zero": 0,
        }
        # Drawn only with 4-bit input, so the 8-bit runs keep their random stream
        if width:
            stamps.update(width=tick, width_stale=tick - 64 * rng.randint(1, 4))
        if kind == "none":
            continue
        frame = bench.make_frame(stamps[kind], mode=other_mode if kind == "mode" else local_mode)
        seq = rng.randrange(256)
        item = bench.send(frame, begin_cycle, seq=seq, verdict=kind != "bad",
                          verdict_seq=(seq + 1) % 256 if kind == "wrong_seq" else seq,
                          gaps=0.05, width=1 - width if kind.startswith("width") else width)
        if kind == "wrong_seq":
            wrong.append(item)
    await run_frames(bench, start, frames)
    assert bench.unexpected == [item.commit_cycle for item in wrong]
    bench.check_hold()
    expected, counters = check_all(bench)
    assert len(expected) == frames
    dut._log.info("kinds %s, counters %s", dict((k, chosen.count(k)) for k in set(chosen)),
                  dict(counters))
    return bench, expected, counters


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_outcomes(dut):
    """Random mixes of matching, missing, stale, far-future, mode-mismatched, bad and
    wrongly sequenced upstream frames, in two local modes."""
    _, _, totals = await mixed_run(dut, seed=5, position=1, local_mode=0, frames=40)
    assert totals["CNT_UP_MATCH"] > 5 and totals["CNT_UP_STALE"] > 3
    _, _, totals = await mixed_run(dut, seed=6, position=3, local_mode=2, frames=24, clock=False)
    assert totals["CNT_UP_MATCH"] > 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_outcomes_slot_at_header(dut):
    """A random mix in which frames find the buffer full at their first column although a
    slot is free again by their verdict. They are dropped whole, as the model has it with
    each slot taken at the first column, and a reference that took the slot at the verdict
    would have added one of them."""
    bench, expected, totals = await mixed_run(dut, seed=108, position=1, local_mode=0,
                                              frames=40)
    segment = bench.segments[-1]
    at_verdict, _ = bench.reference(segment, bench.emitted_ticks(segment),
                                    slot_at_verdict=True)
    lost = [frame.tick for frame, other in zip(expected, at_verdict)
            if not matched(frame) and matched(other)]
    assert totals["CNT_UP_FULL"] > 0 and lost, (
        "stimulus: no frame is told apart by where its slot is taken")
    dut._log.info("frames %s go out local-only, dropped on a full buffer at their first column",
                  [(tick - expected[0].tick) // 64 for tick in lost])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_outcomes_directed(dut):
    """One frame of each outcome in turn: stale, far future, missing, mode mismatch, a
    future frame kept for later, then a match behind a stale head."""
    bench = await started(dut, ROLE_TAIL, 1, seed=7)
    start = begin(bench)
    f = [start + 64 * index for index in range(8)]

    def before(index, lead=20):
        return bench.readout_cycle(f[index]) - 51 - lead

    bench.send(bench.make_frame(f[0] - 64), before(0))
    bench.send(bench.make_frame(f[1] + 448), before(1))
    # frame 2 has no upstream frame
    bench.send(bench.make_frame(f[3], mode=2), before(3))
    bench.send(bench.make_frame(f[5]), before(4))
    # frame 6: a stale frame ahead of the match in the queue
    bench.send(bench.make_frame(f[5]), before(6, lead=80))
    bench.send(bench.make_frame(f[6]), before(6, lead=10))
    await run_frames(bench, start, 8)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected[:7]] == [0, 0, 0, 0, 0, 1, 1]
    assert counters["CNT_UP_STALE"] == 3 and counters["CNT_UP_MODE"] == 1
    assert counters["CNT_UP_MATCH"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_full_buffer(dut):
    """Upstream frames that arrive about six frames early fill the buffer. The ones that
    find it full are dropped whole and the others still match."""
    bench = await started(dut, ROLE_MIDDLE, 2, seed=8)
    start = begin(bench)
    frames = 16
    for index in range(frames):
        tick = start + 64 * index
        # Commit 55 cycles after a readout start, so no slot is freed between a header
        # and its verdict
        bench.send_to_commit_at(bench.make_frame(tick), bench.readout_cycle(tick) - 329)
    await run_frames(bench, start, frames)
    expected, counters = check_all(bench)
    assert counters["CNT_UP_FULL"] > 0 and counters["CNT_UP_MATCH"] > frames // 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bad_verdicts(dut):
    """A bad verdict or one for another sequence number releases the slot. Eight bad
    frames in a row leak no slot, and a bad frame costs only its own contribution."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=9)
    bench.expect_protocol(False)
    start = begin(bench)
    frames = 14
    wrong = []
    plan = ["bad"] * 8 + ["good", "wrong_seq", "good", "bad", "good", "good"]
    for index, kind in enumerate(plan):
        tick = start + 64 * index
        seq = (7 * index) % 256
        item = bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 60, seq=seq,
                          verdict=kind != "bad",
                          verdict_seq=seq ^ 0x80 if kind == "wrong_seq" else seq)
        if kind == "wrong_seq":
            wrong.append(item)
    await run_frames(bench, start, frames)
    # The verdict for another frame is the only unexpected word
    assert bench.unexpected == [item.commit_cycle for item in wrong]
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [
        int(kind == "good") for kind in plan]
    assert counters["CNT_UP_FULL"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_commit_edges(dut):
    """A commit in the first cycle of a readout is not seen by it and is stale at the
    next. A commit in the cycle before is seen, even when it is out of the window."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=10)
    start = begin(bench)
    f = [start + 64 * index for index in range(7)]
    r = [bench.readout_cycle(tick) for tick in f]
    bench.send_to_commit_at(bench.make_frame(f[0]), r[0])
    bench.send_to_commit_at(bench.make_frame(f[1]), r[1] - 1)
    bench.send_to_commit_at(bench.make_frame(f[2] - 64), r[2] - 1)
    bench.send_to_commit_at(bench.make_frame(f[3] + 448), r[3] - 1)
    bench.send_to_commit_at(bench.make_frame(f[4]), r[4] + 1)
    bench.send_to_commit_at(bench.make_frame(f[5] + 64), r[5] - 1)
    await run_frames(bench, start, 7)
    for item in bench.sent:
        assert item.commit_cycle is not None
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 1, 0, 0, 0, 0, 1]
    assert counters["CNT_UP_STALE"] == 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_core_reset(dut):
    """A core reset in mid-frame on both sides empties every buffer. An upstream header in
    the first cycle after the reset is taken, and the next stream matches as before."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=11)
    start = begin(bench)
    for index in range(3):
        tick = start + 64 * index
        bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 70)
    bench.send(bench.make_frame(start + 192), bench.readout_cycle(start + 192) - 70)
    # Reset with frame 3's words half sent and a local frame half out
    await bench.run_until(bench.readout_cycle(start + 192) - 40)
    cut = bench.cycle
    bench.upstream.clear()
    await bench.reset(3)
    reset_end = bench.cycle
    assert not any(out.tag.valid for out in bench.outputs if cut < out.cycle <= reset_end + 4)
    bench.send(bench.make_frame(0x40), bench.cycle)
    await bench.run_cycles(60)
    assert read(dut.u_upstream.count_r) == 1, "header in the first cycle after reset not taken"
    second = begin(bench, tick=FIRST_TICK + 0x10000 + 5)
    for index in range(3):
        tick = second + 64 * index
        bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 70)
    await run_frames(bench, second, 3)
    emitted = bench.check_frame_out()
    # Frame 2 was leaving when the reset came
    assert sorted(emitted) == [start, start + 64, second, second + 64, second + 128]
    frames, counters = bench.check_against_model()
    assert [matched(frame) for frame in frames] == [1] * 3
    assert bench.count("o_up_stale") == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_up_flush(dut):
    """A flush from the crossing FIFO in mid-frame drops the frame being written. The
    frame after it is written and matched."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=12)
    start = begin(bench)
    f = [start + 64 * index for index in range(4)]
    cut = bench.send(bench.make_frame(f[1]), bench.readout_cycle(f[1]) - 100,
                     columns=lambda words: words[:21])
    cut.words.pop()
    bench.send(bench.make_frame(f[2]), bench.readout_cycle(f[2]) - 60)
    bench.send(bench.make_frame(f[3]), bench.readout_cycle(f[3]) - 60)
    bench.flush_at.add(bench.readout_cycle(f[1]) - 100 + 22)
    # A flush with nothing open changes nothing
    bench.flush_at.add(bench.readout_cycle(f[0]) - 200)
    await run_frames(bench, start, 4)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 1, 1]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stop_mid_frame(dut):
    """When the datapath stops, a frame that has not fully left the aligner is never
    emitted, nor is any frame of the old run still inside. The next run starts clean."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=13)
    start = begin(bench)
    for index in range(2):
        tick = start + 64 * index
        bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 60)
    # Stop while frame 2 leaves, with frames 3 to 6 in the skew buffer
    stop = bench.cycle_of(start + 128 + 30) + bench.hold + ALIGN_LAT
    await bench.run_until(stop)
    dut.i_running.value = 0
    await bench.step()
    dut.i_running.value = 1
    # Rows tagged before the stop are still on their way in
    await bench.run_cycles(90)
    bench.run = False
    restart = (bench.tick // 512 + 3) * 512
    bench.enable(restart)
    bench.run_from = restart
    bench.run = True
    await bench.run_cycles(200)
    for index in range(2):
        tick = restart + 64 * index
        bench.send(bench.make_frame(tick), bench.readout_cycle(tick) - 60)
    await run_frames(bench, restart, 2)
    emitted = sorted(bench.check_frame_out())
    assert emitted == [start, start + 64, restart, restart + 64], emitted
    late = [out.cycle for out in bench.outputs
            if out.tag.run and stop < out.cycle < bench.cycle_of(restart)]
    assert not late, (f"run rows after the stop at {late[:4]}, stop {stop}, restart input "
                      f"{bench.cycle_of(restart)}, ticks {[bench.output_at(c).tag.tick - start for c in late[:2]]}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stale_status(dut):
    """The stale status is set while at least 8 of the last 16 readouts discarded a
    stale frame."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=14)
    start = begin(bench)
    frames = 30
    stale_readouts = set(range(2, 14))
    for index in range(frames):
        tick = start + 64 * index
        if index in stale_readouts:
            bench.send(bench.make_frame(tick - 64), bench.readout_cycle(tick) - 70)
    await run_frames(bench, start, frames)
    history = []
    for index in range(frames):
        history.append(index in stale_readouts)
        want = int(sum(history[-16:]) >= 8)
        cycle = bench.readout_cycle(start + 64 * index) + 2
        got = bench.stale_status[cycle - bench.outputs[0].cycle]
        assert got == want, f"after readout {index}: status {got}, expected {want}"
    expected, counters = check_all(bench)
    assert counters["CNT_UP_STALE"] == len(stale_readouts)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_window_edges(dut):
    """Stamps on both edges of the window: one tick early is stale, one tick beyond 384
    ahead is discarded, and exactly 384 ahead is kept and matched six frames later."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=15)
    start = begin(bench)
    f = [start + 64 * index for index in range(9)]
    bench.send_to_commit_at(bench.make_frame(f[0] - 1), bench.readout_cycle(f[0]) - 70)
    bench.send_to_commit_at(bench.make_frame(f[1] + 385), bench.readout_cycle(f[1]) - 10)
    bench.send_to_commit_at(bench.make_frame(f[2] + 384), bench.readout_cycle(f[2]) - 5)
    await run_frames(bench, start, 9)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0] * 8 + [1]
    assert counters["CNT_UP_STALE"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_input_width(dut):
    """An upstream frame stamped f of the other input width is discarded like a mode
    mismatch and f goes out local-only, while frames of the chip's own width are added,
    with either width in force."""
    for width in (0, 1):
        bench = await started(dut, ROLE_MIDDLE, 2, seed=30 + width, clock=width == 0,
                              width=width)
        f = frames_from(begin(bench, mode=1), 4)
        for index, tick in enumerate(f):
            other = index == 2
            bench.send(bench.make_frame(tick, mode=1), bench.readout_cycle(tick) - 90,
                       width=1 - width if other else width)
        await run_frames(bench, f[0], 4)
        expected, counters = check_all(bench)
        assert [matched(frame) for frame in expected] == [1, 1, 0, 1], (
            f"width {width}: matched {[matched(frame) for frame in expected]}")
        assert (bench.count("o_up_mode"), bench.count("o_up_missing"),
                bench.count("o_up_match")) == (1, 1, 3), f"width {width}: events"
        assert bench.event_cycles["o_up_mode"][0] > bench.readout_cycle(f[2]), (
            "mismatch counted before its readout")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_outcomes_4bit(dut):
    """Random outcomes with 4-bit input, upstream frames of 8-bit input among them."""
    _, _, totals = await mixed_run(dut, seed=7, position=2, local_mode=1, frames=32, width=1)
    assert totals["CNT_UP_MATCH"] > 3 and totals["CNT_UP_MODE"] > 1


# Cases from the matching protocol document. Stamps in the names are in frames.


def frames_from(start, count):
    return [start + 64 * index for index in range(count)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_wrong_mode_ahead(dut):
    """Frame f in another mode, then f, before readout f: f goes out local-only, one
    mode mismatch, and the second frame is discarded as stale afterwards."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=21)
    f = frames_from(begin(bench), 4)
    r = bench.readout_cycle(f[2])
    bench.send_to_commit_at(bench.make_frame(f[2], mode=1), r - 53)
    bench.send_to_commit_at(bench.make_frame(f[2]), r - 2)
    await run_frames(bench, f[0], 4)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 0, 0]
    assert counters["CNT_UP_MODE"] == 1 and counters["CNT_UP_STALE"] == 1
    assert bench.event_cycles["o_up_stale"][0] > r


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_out_of_order(dut):
    """f + 1 and then f before readout f: f goes out local-only, f + 1 is added at its
    own readout, and f is discarded once it reaches the head."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=22)
    f = frames_from(begin(bench), 5)
    r = bench.readout_cycle(f[2])
    bench.send_to_commit_at(bench.make_frame(f[3]), r - 53)
    bench.send_to_commit_at(bench.make_frame(f[2]), r - 2)
    await run_frames(bench, f[0], 5)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 0, 1, 0]
    assert counters["CNT_UP_STALE"] == 1
    assert bench.event_cycles["o_up_stale"][0] > bench.readout_cycle(f[3])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_far_and_stale_ahead(dut):
    """f + 7, f - 1 and f before readout f: the first two are discarded before the
    readout and f is added."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=23)
    f = frames_from(begin(bench), 4)
    before = bench.readout_cycle(f[1])
    bench.send_to_commit_at(bench.make_frame(f[2] + 7 * 64), before - 52)
    bench.send_to_commit_at(bench.make_frame(f[1]), before + 1)
    bench.send_to_commit_at(bench.make_frame(f[2]), before + 53)
    await run_frames(bench, f[0], 4)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 1, 0]
    stale = bench.event_cycles["o_up_stale"]
    assert len(stale) == 2 and stale[-1] <= bench.readout_cycle(f[2])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_slot_held_through_readout(dut):
    """Frames f to f + 5 fill all six slots and the next one starts during readout f.
    It is dropped as full and every row of f carries the sum with frame f."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=24)
    f = frames_from(begin(bench), 14)
    target = 7
    r = bench.readout_cycle(f[target])
    for index in range(6):
        bench.send_to_commit_at(bench.make_frame(f[target + index]), r - 2 - 51 * (5 - index))
    late = bench.send(bench.make_frame(f[target + 6]), r + 5)
    await run_frames(bench, f[0], 14)
    assert late.commit_cycle is not None
    assert bench.event_cycles["o_up_full"] == [r + 6]
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0] * 7 + [1] * 6 + [0]
    assert counters["CNT_UP_FULL"] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_purge_backlog(dut):
    """f - 1 and, a frame later, f both before readout f: the first is discarded and f
    is added."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=25)
    f = frames_from(begin(bench), 4)
    before = bench.readout_cycle(f[1])
    bench.send_to_commit_at(bench.make_frame(f[1]), before + 2)
    bench.send_to_commit_at(bench.make_frame(f[2]), before + 53)
    await run_frames(bench, f[0], 4)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 1, 0]
    assert counters["CNT_UP_STALE"] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_last_cycle_before_readout(dut):
    """A commit to an empty queue in the last cycle before readout f is seen: f is added,
    f - 1 is discarded with f going out local-only, and so is a frame beyond the
    window. A commit in the readout start cycle is not seen and is stale later."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=26)
    f = frames_from(begin(bench), 7)
    r = [bench.readout_cycle(tick) for tick in f]
    bench.send_to_commit_at(bench.make_frame(f[1]), r[1] - 1)
    bench.send_to_commit_at(bench.make_frame(f[2] - 64), r[2] - 1)
    bench.send_to_commit_at(bench.make_frame(f[3] + 7 * 64), r[3] - 1)
    bench.send_to_commit_at(bench.make_frame(f[4]), r[4])
    await run_frames(bench, f[0], 7)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 1, 0, 0, 0, 0, 0]
    assert counters["CNT_UP_STALE"] == 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_far_future(dut):
    """f + 1000, then f, f + 1 and f + 2: the far frame is discarded before readout f and
    the other three are added."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=27)
    f = frames_from(begin(bench), 6)
    r = bench.readout_cycle(f[2])
    bench.send_to_commit_at(bench.make_frame(f[2] + 1000 * 64), r - 104)
    bench.send_to_commit_at(bench.make_frame(f[2]), r - 53)
    bench.send_to_commit_at(bench.make_frame(f[3]), r - 2)
    bench.send(bench.make_frame(f[4]), r + 10)
    await run_frames(bench, f[0], 6)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 0, 1, 1, 1, 0]
    assert bench.event_cycles["o_up_stale"][0] < r


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_window_edge(dut):
    """f + 7 and then f + 6 before readout f: the first is discarded and the second added
    at readout f + 6. A second f + 7 committed while readout f runs is inside the window
    of the next readout, stays, and is added at readout f + 7."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=28)
    f = frames_from(begin(bench), 11)
    r = bench.readout_cycle(f[2])
    bench.send_to_commit_at(bench.make_frame(f[2] + 7 * 64), r - 53)
    bench.send_to_commit_at(bench.make_frame(f[2] + 6 * 64), r - 2)
    bench.send_to_commit_at(bench.make_frame(f[2] + 7 * 64), r + 52)
    await run_frames(bench, f[0], 11)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0] * 8 + [1, 1, 0]
    assert counters["CNT_UP_STALE"] == 1


async def reset_case(dut, seed, cut):
    """Frame a is cut by a core reset as the given function of its words says, then
    frame b is sent and must commit and be added."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=seed)
    f = frames_from(begin(bench), 2)
    item = bench.send(bench.make_frame(f[0]), bench.readout_cycle(f[0]) - 150)
    words = len(item.words)
    await bench.run_until(item.start + cut(words))
    bench.upstream.clear()
    await bench.reset(3)
    assert bench.outputs and read(dut.u_upstream.count_r) == 0
    for slot in range(6):
        assert read(dut.u_upstream.slot_state_r[slot]) == 0, f"slot {slot} not free"
    second = frames_from(begin(bench, tick=FIRST_TICK + 0x40000), 2)
    bench.send(bench.make_frame(second[1]), bench.readout_cycle(second[1]) - 80)
    await run_frames(bench, second[0], 2)
    expected, counters = bench.check_against_model()
    assert [matched(frame) for frame in expected] == [0, 1]
    assert counters["CNT_UP_MATCH"] == 1 and bench.count("o_up_match") == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_core_reset_header_in_fifo(dut):
    """A core reset after frame a's header and before its trailer: every slot is free
    after it and frame b commits normally."""
    await reset_case(dut, 29, lambda words: 3)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_core_reset_verdict_in_fifo(dut):
    """A core reset with frame a written up to its trailer and its verdict still in the
    FIFO: a is not committed and b commits normally."""
    await reset_case(dut, 30, lambda words: words - 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_core_reset_during_writing(dut):
    """A core reset in the middle of frame a's payload: a never commits and b commits
    normally."""
    await reset_case(dut, 31, lambda words: words // 2)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_alignment_losses(dut):
    """Seven frames cut short by alignment loss, each closed by the receiver's release
    verdict, leave every slot free, and the next frames commit and are added."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=32)
    f = frames_from(begin(bench), 12)
    for index in range(7):
        keep = bench.rng.randint(1, 49)
        bench.send(bench.make_frame(f[index]), bench.readout_cycle(f[index]) - 60,
                   verdict=False, columns=lambda words, keep=keep: words[:keep])
    for index in range(7, 12):
        bench.send(bench.make_frame(f[index]), bench.readout_cycle(f[index]) - 60)
    await run_frames(bench, f[0], 12)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0] * 7 + [1] * 5
    assert counters["CNT_UP_FULL"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_header_during_reset(dut):
    """A whole upstream frame offered while the core is held in reset is not taken, and
    the first frame after the reset commits normally."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=33)
    lost = bench.send(bench.make_frame(0x1000), bench.cycle + 1)
    await bench.hold_reset(60)
    assert lost.done
    for slot in range(6):
        assert read(dut.u_upstream.slot_state_r[slot]) == 0, f"slot {slot} not free"
    f = frames_from(begin(bench), 2)
    bench.send(bench.make_frame(f[1]), bench.readout_cycle(f[1]) - 80)
    await run_frames(bench, f[0], 2)
    expected, counters = check_all(bench)
    assert [matched(frame) for frame in expected] == [0, 1]


async def purge_case(dut, seed, delay):
    """Six slots held at readout f: f, a second f behind it and f + 1 to f + 4. The readout
    takes f, the purge drops the second f in the cycle after, and the next frame's first
    column comes delay cycles after the readout start."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=seed)
    f = frames_from(begin(bench), 12)
    target = 4
    r = bench.readout_cycle(f[target])
    stamps = [f[target], f[target]] + [f[target + k] for k in range(1, 5)]
    for index, tick in enumerate(stamps):
        bench.send_to_commit_at(bench.make_frame(tick), r - 2 - 51 * (5 - index))
    late = bench.send(bench.make_frame(f[target + 5]), r + delay)
    await run_frames(bench, f[0], 12)
    assert late.first_cycle == r + delay
    frames, counters = bench.check_against_model()
    bench.check_counters(counters, frames)
    return frames, counters


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_purge_frees_slot_next_cycle(dut):
    """A frame whose first column comes two cycles after the readout start finds the slot
    that the purge freed in the cycle before, and is added at its own readout."""
    frames, counters = await purge_case(dut, 34, 2)
    assert counters["CNT_UP_FULL"] == 0 and counters["CNT_UP_STALE"] == 1
    assert [matched(frame) for frame in frames] == [0] * 4 + [1] * 6 + [0] * 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_purge_slot_not_yet_free(dut):
    """A first column in the cycle of the purge itself still finds the buffer full."""
    frames, counters = await purge_case(dut, 35, 1)
    assert counters["CNT_UP_FULL"] == 1 and counters["CNT_UP_STALE"] == 1
    assert [matched(frame) for frame in frames] == [0] * 4 + [1] * 5 + [0] * 3


# Whole frames only

# Rows of each frame without the run flag, by frame index from the start tick. An empty
# set is a whole frame. Partial frames lose the flag at the start, at the end, or in the
# middle with the last row still run. Frame 11 gets a random stretch.
PARTIAL_PATTERN = [
    {0},
    set(),
    set(),
    set(range(41, 64)),
    set(range(0, 63)),
    set(range(10, 21)),
    set(),
    {63},
    set(),
    {0},
    set(),
    None,
    set(),
]

# Whole frames that get no upstream frame in the middle and tail roles. Frame 8 goes
# out local-only, because a partial frame right after a matched one is a case of its own.
LOCAL_ONLY = {8}

# Role, position and mode code of each pass, so that every role and mode code is seen
PARTIAL_CASES = [(ROLE_SINGLE, 0, 0), (ROLE_HEAD, 0, 1), (ROLE_MIDDLE, 2, 2), (ROLE_TAIL, 1, 3)]


def partial_pattern(bench):
    pattern = []
    for off in PARTIAL_PATTERN:
        if off is None:
            first = bench.rng.randint(1, 61)
            off = set(range(first, bench.rng.randint(first + 1, 62)))
        pattern.append(off)
    return pattern


def follow_pattern(bench, start, pattern):
    """Run flags of the local stream from the pattern, and no run outside it."""
    def run_at(tick):
        index, row = divmod(tick - start, 64)
        return 0 <= index < len(pattern) and row not in pattern[index]

    bench.run_pattern = run_at


def expect_frames(bench, whole):
    """o_frame_out at the last row of each whole frame and at no other cycle."""
    delay = bench.hold + ALIGN_LAT
    want = {bench.cycle_of(tick + 63) + delay: tick for tick in whole}
    got = bench.event_cycles["o_frame_out"]
    extra = [cycle for cycle in got if cycle not in want]
    missing = [want[cycle] for cycle in sorted(want) if cycle not in got]
    assert not extra and not missing, (
        f"frame_out at cycles {extra} of no whole frame, none for frames {missing}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_partial_run_frames(dut):
    """Frames whose run flag rises, falls, or drops and comes back partway never leave,
    and the next whole frame does, in every role and mode code. The whole frames of the
    middle and tail roles are matched or go out local-only as the model says."""
    for role, position, mode in PARTIAL_CASES:
        bench = await started(dut, role, position, seed=40 + role, clock=role == ROLE_SINGLE)
        start = begin(bench, mode=mode)
        pattern = partial_pattern(bench)
        follow_pattern(bench, start, pattern)
        frames = [start + 64 * index for index in range(len(pattern))]
        whole = [tick for tick, off in zip(frames, pattern) if not off]
        summed = role in (ROLE_MIDDLE, ROLE_TAIL)
        sent = [tick for tick in whole if summed and frames.index(tick) not in LOCAL_ONLY]
        for tick in sent:
            bench.send(bench.make_frame(tick, mode=mode), bench.readout_cycle(tick) - 70)
        await run_frames(bench, start, len(pattern))

        expect_frames(bench, whole)
        expected, counters = check_all(bench)
        assert [frame.tick for frame in expected] == whole
        assert [matched(frame) for frame in expected] == [int(tick in sent) for tick in whole]
        assert bench.count("o_up_missing") == (len(whole) - len(sent) if summed else 0)
        # Rows of frames that never leave have no value in the specification. The add
        # stage runs on into the rows after a matched frame when they lack the run flag.
        bench.check_hold(rows=False)
        dut._log.info("role %d mode %d: frames %s out of %d", role, mode,
                      [(tick - start) // 64 for tick in whole], len(frames))


def log_changed(bench, tick):
    """Logs how many rows of a frame that never left differ from the input rows."""
    delay = bench.hold + ALIGN_LAT
    changed = 0
    for row in range(64):
        cycle = bench.cycle_of(tick + row)
        got = unpack_row(bench.output_at(cycle + delay).row)
        changed += int(not np.array_equal(got, bench.rows[(cycle, tick + row)]))
    bench.dut._log.info("frame %#x never left, %d of its rows changed on the way", tick, changed)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_partial_frame_after_match(dut):
    """A frame whose run flag rises on row 1 right after a matched frame never leaves, and
    the frames around it are matched, in the middle and tail roles. The add stage's
    assertions must hold on the rows of the frame that never leaves."""
    for role, position, mode in [(ROLE_MIDDLE, 1, 0), (ROLE_TAIL, 3, 2)]:
        bench = await started(dut, role, position, seed=60 + role, clock=role == ROLE_MIDDLE)
        start = begin(bench, mode=mode)
        pattern = [set(), set(), {0}, set(), set()]
        follow_pattern(bench, start, pattern)
        whole = [start + 64 * index for index in (0, 1, 3, 4)]
        for tick in whole:
            bench.send(bench.make_frame(tick, mode=mode), bench.readout_cycle(tick) - 70)
        await run_frames(bench, start, len(pattern))

        expect_frames(bench, whole)
        expected, counters = check_all(bench)
        assert [matched(frame) for frame in expected] == [1] * len(whole)
        bench.check_hold(rows=False)
        log_changed(bench, start + 128)


# Restarts and timebase loads

# Rows tagged before a stop or a load still reach the aligner for about this many
# cycles, with run set
OLD_ROWS = 80

FAR_AHEAD = (10**8 // 64) * 64


def events_since(bench, cycle):
    return {name: sum(1 for at in bench.event_cycles[name] if at >= cycle)
            for name in ("o_up_match", "o_up_missing", "o_up_stale", "o_up_full", "o_up_mode")}


async def stop_and_start(bench, stop_cycles):
    """Clear running for stop_cycles and set it again. The rows of the old run keep
    coming with run set for OLD_ROWS cycles after the stop, then come without run
    until the new start tick. Returns the new start tick."""
    old_start = bench.run_from
    old_end = bench.tick + OLD_ROWS
    restart = ((bench.tick + stop_cycles + OLD_ROWS) // 512 + 3) * 512
    bench.dut.i_running.value = 0
    bench.start_stream(bench.tick, mode=bench.mode)
    bench.run_pattern = lambda tick: old_start <= tick < old_end or tick >= restart
    await bench.run_cycles(stop_cycles)
    bench.enable(restart)
    return restart


async def load_timebase(bench, value):
    """Timebase load while running. The datapath stops for the cycle after the load and
    starts again from the loaded value, while rows of the old timebase keep coming
    with run set for OLD_ROWS cycles. Returns the new start tick."""
    restart = (value // 512 + 3) * 512
    bench.dut.i_running.value = 0
    await bench.step()
    bench.enable(restart)
    await bench.run_cycles(OLD_ROWS - 1)
    bench.start_stream(value, mode=bench.mode, run_from=restart)
    return restart


def send_on_schedule(bench, ticks, lead=40, mode=0):
    """Upstream frames that commit a few dozen cycles before their readouts."""
    for tick in ticks:
        bench.send_to_commit_at(bench.make_frame(tick, mode=mode), bench.readout_cycle(tick) - lead)


def check_run(bench, frames, since):
    """The run of the last segment against the model, with every frame added."""
    expected, counters = bench.check_against_model()
    assert [frame.tick for frame in expected] == frames
    assert [matched(frame) for frame in expected] == [1] * len(frames), (
        f"matched {[matched(frame) for frame in expected]}")
    got = events_since(bench, since)
    want = {"o_up_match": counters["CNT_UP_MATCH"], "o_up_missing": counters["CNT_UP_MISSING"],
            "o_up_stale": counters["CNT_UP_STALE"], "o_up_full": counters["CNT_UP_FULL"],
            "o_up_mode": counters["CNT_UP_MODE"]}
    assert got == want, f"events {got}, expected {want}"
    bench.check_readouts()
    return counters


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_quick_restart(dut):
    """A stop shorter than the rows still on their way in, and a start right after it.
    The first frames of the new run are added, because until the run's first readout
    the window starts at T_START and not at the first row with run."""
    cases = [(ROLE_TAIL, 3, 30, 0), (ROLE_MIDDLE, 1, 20, 2), (ROLE_TAIL, 8, 60, 3)]
    for role, position, stop_cycles, mode in cases:
        bench = await started(dut, role, position, seed=70 + position,
                              clock=position == cases[0][1])
        start = begin(bench, mode=mode)
        send_on_schedule(bench, frames_from(start, 2), mode=mode)
        await run_frames(bench, start, 2)
        stop = bench.cycle
        restart = await stop_and_start(bench, stop_cycles)
        frames = frames_from(restart, 4)
        send_on_schedule(bench, frames, mode=mode)
        await run_frames(bench, restart, 4)
        first, _ = bench.check_against_model(bench.segments[0])
        assert [matched(frame) for frame in first] == [1, 1]
        counters = check_run(bench, frames, stop)
        assert counters["CNT_UP_MATCH"] == 4 and counters["CNT_UP_STALE"] == 0
        dut._log.info("position %d, stop of %d cycles: new run's frames all added", position,
                      stop_cycles)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_load_while_running(dut):
    """Timebase loads forward and backward while running. The new run's first frames
    are added although rows of the old timebase reach the aligner after the start
    with run set."""
    cases = [(ROLE_TAIL, 5, 10**8 + 12345, 1), (ROLE_MIDDLE, 2, -(10**6) - 777, 0)]
    for role, position, step, mode in cases:
        bench = await started(dut, role, position, seed=80 + position,
                              clock=position == cases[0][1])
        start = begin(bench, mode=mode)
        send_on_schedule(bench, frames_from(start, 2), mode=mode)
        await run_frames(bench, start, 2)
        load = bench.cycle
        restart = await load_timebase(bench, bench.tick + step)
        frames = frames_from(restart, 4)
        send_on_schedule(bench, frames, mode=mode)
        await run_frames(bench, restart, 4)
        counters = check_run(bench, frames, load)
        assert counters["CNT_UP_MATCH"] == 4 and counters["CNT_UP_STALE"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_future_in_hold(dut):
    """Ten good frames stamped about 10^8 ticks ahead arrive back to back right after a
    start, while the skew buffer gives no valid row yet. Each is discarded as it
    commits, none finds the buffer full, and the run's own frames are added. This is
    checked after a first start and after a load while running."""
    bench = await started(dut, ROLE_TAIL, 7, seed=90)
    start = begin(bench)
    for index in range(10):
        bench.send(bench.make_frame(start + FAR_AHEAD + 64 * index), bench.cycle + 1)
    frames = frames_from(start, 3)
    send_on_schedule(bench, frames)
    await run_frames(bench, start, 3)
    counters = check_run(bench, frames, 0)
    assert counters["CNT_UP_STALE"] == 10 and counters["CNT_UP_FULL"] == 0

    bench = await started(dut, ROLE_TAIL, 6, seed=91, clock=False)
    start = begin(bench)
    send_on_schedule(bench, frames_from(start, 2))
    await run_frames(bench, start, 2)
    restart = await load_timebase(bench, bench.tick + 5 * 10**7)
    load = bench.segments[-1].first_cycle
    for index in range(10):
        bench.send(bench.make_frame(restart + FAR_AHEAD + 64 * index), bench.cycle + 1)
    frames = frames_from(restart, 3)
    send_on_schedule(bench, frames)
    await run_frames(bench, restart, 3)
    counters = check_run(bench, frames, load)
    assert counters["CNT_UP_STALE"] == 10 and counters["CNT_UP_FULL"] == 0


# Upstream frames sent on the chain's schedule commit this many cycles before their
# readouts, so three are queued at every readout start
CHAIN_LEAD = 150


async def stop_near_readout(dut, role, position, shift, seed, clock):
    """Stop shift cycles after the readout start of frame g, the fifth of the run, with
    every frame of the run sent on the chain's schedule, and stay stopped until the last
    frame sent has been discarded. Checks the counters against the model's and returns
    them."""
    bench = await started(dut, role, position, seed=seed, clock=clock)
    start = begin(bench)
    frames = frames_from(start, 12)
    send_on_schedule(bench, frames, lead=CHAIN_LEAD)
    stop = bench.readout_cycle(frames[4]) + shift
    await bench.run_until(stop)
    dut.i_running.value = 0

    # Rows tagged before the stop still come with run set for a while
    old_end = bench.tick + OLD_ROWS
    bench.run_pattern = lambda tick: start <= tick < old_end
    read_at = bench.readout_cycle(frames[-1]) + 32
    await bench.run_until(read_at)

    late = [cycle for cycle in bench.readouts if cycle >= stop]
    assert not late, f"readout starts at {late} on or after the stop cycle {stop}"
    # A frame goes out if its last row left the aligner, 65 cycles after the readout
    # start, before the stop cycle
    emitted, _ = bench.check_against_model()
    assert [frame.tick for frame in emitted] == [
        tick for tick in frames if bench.readout_cycle(tick) + 65 < stop]
    _, counters = bench.reference(bench.segments[-1], frames, stop=stop, idle_until=read_at)
    names = {"o_up_match": "CNT_UP_MATCH", "o_up_stale": "CNT_UP_STALE",
             "o_up_missing": "CNT_UP_MISSING", "o_up_mode": "CNT_UP_MODE",
             "o_up_full": "CNT_UP_FULL"}
    got = {counter: bench.count(event, read_at) for event, counter in names.items()}
    want = {counter: counters[counter] for counter in names.values()}
    assert got == want, f"stop {shift:+d} cycles from readout g: counters {got}, expected {want}"
    return want


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stop_at_readout_start(dut):
    """A stop whose stop cycle is the readout start of frame g, with g and two later frames
    already committed. The readout is not made, and g stays at the head of the queue until
    the stopped schedule passes it and it is discarded as stale, as with a stop one to four
    cycles earlier. A stop one cycle later lets the readout add g."""
    cases = [(ROLE_TAIL, 3, shift) for shift in (-4, -3, -2, -1, 0, 1)] + [(ROLE_MIDDLE, 1, 0)]
    results = {}
    for index, (role, position, shift) in enumerate(cases):
        results[(role, shift)] = await stop_near_readout(dut, role, position, shift,
                                                         seed=110 + index, clock=index == 0)
        dut._log.info("role %d position %d, stop %+d cycles from readout g: %s", role,
                      position, shift, results[(role, shift)])

    # The model's own outcome: g is read only by the later stop
    earlier = [results[(ROLE_TAIL, shift)] for shift in (-4, -3, -2, -1)]
    assert all(counters == results[(ROLE_TAIL, 0)] for counters in earlier)
    assert results[(ROLE_MIDDLE, 0)] == results[(ROLE_TAIL, 0)]
    later = results[(ROLE_TAIL, 1)]
    assert later["CNT_UP_MATCH"] == results[(ROLE_TAIL, 0)]["CNT_UP_MATCH"] + 1
    assert later["CNT_UP_STALE"] == results[(ROLE_TAIL, 0)]["CNT_UP_STALE"] - 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_role_change_after_stop_in_add(dut):
    """A stop while a matched frame is being added, then local rows that come invalid
    with their tick at 0, and a change to the single role while stopped, with no core
    reset. The first run is exact up to the stop, and a new run in the single role
    passes its rows straight through and emits its frames local-only."""
    bench = await started(dut, ROLE_MIDDLE, 1, seed=260)
    start = begin(bench)
    frames = frames_from(start, 3)
    send_on_schedule(bench, frames)

    # Stop on row 30 of the add of frame 1
    stop = bench.readout_cycle(frames[1]) + 2 + 30
    await bench.run_until(stop)
    assert read(dut.add_match_r) == 1, "stimulus: frame 1 is not being added at the stop"
    dut.i_running.value = 0

    # The bench drives invalid rows as an all-zero tag, so their tick stays at 0
    bench.valid = False
    await bench.step()
    bench.end_segment()
    await bench.run_cycles(100)

    # The first run up to the stop
    emitted, _ = bench.check_against_model(bench.segments[0])
    assert [frame.tick for frame in emitted] == frames[:1]
    assert [matched(frame) for frame in emitted] == [1]
    bench.check_hold(last_cycle=stop - 1)
    names = {"o_up_match": "CNT_UP_MATCH", "o_up_missing": "CNT_UP_MISSING",
             "o_up_stale": "CNT_UP_STALE", "o_up_full": "CNT_UP_FULL", "o_up_mode": "CNT_UP_MODE"}
    _, counters = bench.reference(bench.segments[0], frames, stop=stop, idle_until=stop)
    got = {event: bench.count(event, stop) for event in names}
    want = {event: counters[name] for event, name in names.items()}
    assert got == want, f"events up to the stop {got}, expected {want}"
    _, stopped = bench.reference(bench.segments[0], frames, stop=stop, idle_until=bench.cycle)

    # Single role while stopped, as one CTRL write sets it
    change = bench.cycle + 1
    dut._log.info("role change %d cycles after the stop, add_match_r %d", change - stop,
                  read(dut.add_match_r))
    dut.i_role.value = ROLE_SINGLE
    dut.i_position.value = 0
    bench.role, bench.position, bench.hold = ROLE_SINGLE, 0, 0
    await bench.run_cycles(50)

    # The next run, on the timebase that kept running through the stop
    second = begin(bench, tick=bench.tick + bench.cycle - stop)
    frames2 = frames_from(second, 3)
    await run_frames(bench, second, 3)

    # Rows without run have no value in the specification, and the add stage runs on
    # into them up to the next frame boundary, so their values are compared from the
    # start tick on only
    first_run = bench.cycle_of(second) + ALIGN_LAT
    bench.check_hold(first_cycle=bench.segments[-1].first_cycle, rows=False)
    bench.check_hold(first_cycle=first_run)
    changed = sum(1 for out in bench.outputs
                  if change <= out.cycle < first_run and out.tag.valid and not np.array_equal(
                      unpack_row(out.row), bench.rows[(out.cycle - ALIGN_LAT, out.tag.tick)]))
    dut._log.info("%d rows without run changed on the way", changed)
    after, counters = bench.check_against_model()
    assert [frame.tick for frame in after] == frames2
    assert [matched(frame) for frame in after] == [0] * len(frames2)

    # Frame 2 stays queued through the stop. The tick at 0 holds the buffer's schedule
    # as well, so it is discarded once the new run's ticks move on rather than while
    # stopped, and the events are compared over the whole test.
    got = {event: bench.count(event) for event in names}
    want = {event: stopped[name] + counters[name] for event, name in names.items()}
    assert got == want, f"events {got}, expected {want}"
    dut._log.info("stale discards at cycles %s, the role change at %d",
                  bench.event_cycles["o_up_stale"], change)
    late = [cycle for cycle in bench.readouts if cycle >= change]
    assert not late, f"readout starts at {late} in the single role"


# Short core resets


def reset_edge_state(bench):
    """What the next rising edge, the first reset edge, finds in the aligner."""
    dut = bench.dut
    return {
        "adding": read(dut.add_match_r),
        "reading": read(dut.u_upstream.read_active_r),
        "writing": int(read(dut.u_upstream.writer_r) == 1),
        "queued": int(read(dut.u_upstream.count_r) > 0),
        "leaving": read(dut.complete_r),
    }


async def short_reset_case(dut, role, position, mode, edges, seed, clock, offset=None,
                           stop=False):
    """A run with upstream frames on the chain's schedule in the middle and tail roles,
    and a core reset of the given edges in its traffic, offset cycles from the readout
    start of its fourth frame, or a random number of cycles after a stop there. A new
    run starts in the first cycle after the reset, with an upstream header in that
    cycle. Both runs are checked against the model, and nothing of the first may leave
    after the reset. Returns what the reset edge found."""
    bench = await started(dut, role, position, seed=seed, clock=clock)
    rng = bench.rng
    summed = role in (ROLE_MIDDLE, ROLE_TAIL)
    start = begin(bench, mode=mode)
    frames = frames_from(start, 8)
    if summed:
        send_on_schedule(bench, frames, lead=CHAIN_LEAD, mode=mode)
    offset = rng.randint(-50, 130) if offset is None else offset
    await bench.run_until(bench.readout_cycle(frames[3]) + offset)
    stop_cycle = None
    if stop:
        stop_cycle = bench.cycle
        dut.i_running.value = 0
        old_end = bench.tick + OLD_ROWS
        bench.run_pattern = lambda tick: start <= tick < old_end
        await bench.run_cycles(rng.randint(0, OLD_ROWS))
    state = reset_edge_state(bench)
    first, _ = await bench.pulse_reset(edges)

    # The next run, on a timebase loaded anywhere near the old one
    second = begin(bench, tick=bench.tick + rng.randint(-5000, 5000), mode=mode)
    frames2 = frames_from(second, 3)
    if summed:
        bench.send(bench.make_frame(frames2[0], mode=mode), bench.cycle + 1)
        send_on_schedule(bench, frames2[1:], lead=CHAIN_LEAD, mode=mode)
    await run_frames(bench, second, 3)

    # The first run up to the reset or the stop
    before, _ = bench.check_against_model(bench.segments[0])
    assert len(before) >= 2, f"only {len(before)} frames out before the reset"
    if summed:
        assert [matched(frame) for frame in before] == [1] * len(before)
    if not stop:
        bench.check_hold(last_cycle=first - 1)

    # Nothing of the first run leaves after the reset, and the next run is exact
    bench.check_hold(first_cycle=first, emptied_before=first)
    after, counters = bench.check_against_model()
    assert [frame.tick for frame in after] == frames2
    assert [matched(frame) for frame in after] == [int(summed)] * len(frames2)
    got = events_since(bench, first)
    want = {"o_up_match": counters["CNT_UP_MATCH"], "o_up_missing": counters["CNT_UP_MISSING"],
            "o_up_stale": counters["CNT_UP_STALE"], "o_up_full": counters["CNT_UP_FULL"],
            "o_up_mode": counters["CNT_UP_MODE"]}
    assert got == want, f"events after the reset {got}, expected {want}"
    frame_outs = [cycle for cycle in bench.event_cycles["o_frame_out"] if cycle >= first]
    assert len(frame_outs) == len(frames2), f"frames out after the reset at {frame_outs}"

    # Readout starts after the reset are those of the next run's frames, and no other
    readouts = [cycle for cycle in bench.readouts if cycle >= first]
    want_readouts = []
    if summed:
        tick = second
        while bench.readout_cycle(tick) <= bench.cycle - 1:
            want_readouts.append(bench.readout_cycle(tick))
            tick += 64
    assert readouts == want_readouts, (
        f"readout starts after the reset at {readouts}, expected {want_readouts}")

    dut._log.info("role %d mode %d: reset of %d edges at cycle %d (%s), %s, frames %d + %d",
                  role, mode, edges, first,
                  f"{first - 1 - stop_cycle} cycles after a stop" if stop else f"offset {offset}",
                  ", ".join(name for name, on in state.items() if on) or "idle",
                  len(before), len(after))
    return state


# Role, position, mode and reset edges of the random cases. The deepest unreset stages
# that an assertion reads beside reset ones, the window classes behind the base tick,
# are two deep, so resets of up to three edges are enough.
SHORT_RESET_CASES = [(ROLE_SINGLE, 0, 0, 1), (ROLE_HEAD, 0, 1, 1), (ROLE_MIDDLE, 1, 2, 1),
                     (ROLE_TAIL, 2, 3, 1), (ROLE_MIDDLE, 2, 0, 2), (ROLE_TAIL, 1, 1, 3),
                     (ROLE_HEAD, 0, 3, 2), (ROLE_SINGLE, 0, 2, 3)]

# One-edge resets at and after a readout start: the readout itself, the first rows
# of the add, the middle of the frame and its last row
READOUT_OFFSETS = (0, 1, 2, 3, 30, 64, 65, 66)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_reset_in_traffic(dut):
    """Core resets of one to three edges in the middle of traffic, in every role and mode
    code, at random cycles and at and after a readout start. Every assertion must hold
    across them, nothing of the old run leaves afterwards, and the next run is exact."""
    found = []
    for index, (role, position, mode, edges) in enumerate(SHORT_RESET_CASES):
        state = await short_reset_case(dut, role, position, mode, edges, seed=200 + index,
                                       clock=index == 0)
        if edges == 1:
            found.append(state)
    for index, offset in enumerate(READOUT_OFFSETS):
        found.append(await short_reset_case(dut, ROLE_TAIL, 1, index % 4, 1, seed=220 + index,
                                            clock=False, offset=offset))
    missed = [name for name in found[0] if not any(state[name] for state in found)]
    assert not missed, f"stimulus: no one-edge reset found the aligner {missed}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_reset_after_stop(dut):
    """Core resets of one to three edges while the rows of a stopped run are still on
    their way in, in every role."""
    cases = [(ROLE_SINGLE, 0, 0, 1), (ROLE_MIDDLE, 1, 1, 1), (ROLE_TAIL, 2, 2, 1),
             (ROLE_HEAD, 0, 3, 2), (ROLE_TAIL, 1, 0, 3), (ROLE_MIDDLE, 3, 2, 2)]
    for index, (role, position, mode, edges) in enumerate(cases):
        await short_reset_case(dut, role, position, mode, edges, seed=240 + index,
                               clock=index == 0, stop=True)
