"""Drivers, monitor and checks for the reduction aligner bench."""

import os
import random
import re
from collections import Counter, deque
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from ngp_model import chip, link
from ngp_model.arith import wrap
from ngp_model.frame import BEAMS, ROWS, Frame

ROOT = Path(__file__).resolve().parents[3]
CORE_PERIOD_PS = 2780

ROLE_SINGLE, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL = 0, 1, 2, 3
UP_HEADER, UP_PAYLOAD, UP_TRAILER, UP_VERDICT = 0, 1, 2, 3

# The readout stage holds the first row of a frame this many cycles after it
# entered, on top of the hold. Every readout start is checked against it.
READOUT_LAG = 7

TICK_MASK = (1 << 64) - 1
NEVER = 1 << 62
LINK_WIDTH_BIT = 77
COUNT_SUM_BITS = 15

# A netlist keeps its ports only, so at gate level the bench leaves out the
# readout record and the protocol switch, which look inside the aligner
GATE_LEVEL = os.environ.get("NGP_GATE_UNIT") == "ngp_aligner"


def package_constant(name):
    text = (ROOT / "rtl" / "ngp_pkg.sv").read_text()
    match = re.search(rf"localparam int {name} = (\d+);", text)
    assert match, f"{name} not found in the package"
    return int(match.group(1))


ALIGN_LAT = package_constant("ALIGN_LAT")


async def start_clock(dut):
    """Start the core clock with reset already asserted at its first edge."""
    dut.i_rst_n.value = 0
    await Timer(1, unit="ns")
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()


def read(signal):
    """Integer value of a signal. A bit that is not 0 or 1 fails the test."""
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


# Packed layouts of the port structs

def pack_tag(valid, run, tick, mode=0, restart=0, staged=0):
    return ((valid << 69) | (run << 68) | (restart << 67) | (staged << 66) | (mode << 64)
            | (tick & TICK_MASK))


@dataclass
class Tag:
    valid: int
    run: int
    restart: int
    staged: int
    mode: int
    tick: int


def unpack_tag(value):
    return Tag((value >> 69) & 1, (value >> 68) & 1, (value >> 67) & 1, (value >> 66) & 1,
               (value >> 64) & 3, value & TICK_MASK)


def pack_frame_info(count_sums, input_missing, chips=1, upstream_missing=0):
    value = 0
    for beam, count in enumerate(count_sums):
        value |= (int(count) & 0x7FFF) << (COUNT_SUM_BITS * beam)
    return value | (chips << 480) | (upstream_missing << 485) | (input_missing << 486)


def unpack_frame_info(value):
    counts = [(value >> (COUNT_SUM_BITS * beam)) & 0x7FFF for beam in range(BEAMS)]
    return {
        "count_sums": counts,
        "chips": (value >> 480) & 0x1F,
        "up_missing": (value >> 485) & 1,
        "in_missing": (value >> 486) & 1,
    }


def pack_word(kind, seq, data, commit=0):
    return (kind << 521) | ((seq & 0xFF) << 513) | (commit << 512) | data


def pack_row(row):
    return link.pack_rows(np.asarray(row)[None], 24, 384)


def unpack_row(value):
    return link.unpack_rows(value, 1, 24, 384)[0]


@dataclass
class Upstream:
    """One upstream frame as words, and what the writer should make of it."""

    frame: Frame
    words: list
    commits: bool
    start: int
    gaps: float = 0.0
    width: int = 0
    commit_cycle: int = None
    first_cycle: int = None
    last_kind: int = None
    done: bool = False


@dataclass
class Output:
    cycle: int
    tag: Tag
    row: int
    frame: int
    events: dict


@dataclass
class Segment:
    """A stretch of local input with one tick-to-cycle offset."""

    offset: int
    first_cycle: int
    last_cycle: int = None
    frames: list = field(default_factory=list)


class AlignerBench:
    EVENTS = ("o_up_missing", "o_up_stale", "o_up_full", "o_up_mode", "o_up_match",
              "o_frame_out")

    def __init__(self, dut, role, position, seed, width=0):
        self.dut = dut
        self.width = width
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.role = role
        self.position = position
        self.hold = 256 * position if role in (ROLE_MIDDLE, ROLE_TAIL) else 0
        self.cycle = 0
        self.limit = 20000

        # Local stream
        self.valid = False
        self.run = False
        self.run_from = 0
        self.mode = 0
        self.tick = 0
        self.run_pattern = None
        self.running = 1
        self.inputs = {}
        self.rows = {}
        self.fields = {}
        self.segments = []

        # Upstream words
        self.upstream = deque()
        self.sent = []
        self.flush_at = set()

        # Monitor
        self.outputs = []
        self.readouts = []
        self.events = Counter()
        self.event_cycles = {name: [] for name in self.EVENTS}
        self.stale_status = []
        self.unexpected = []
        self.record_unexpected = False
        self.in_reset = False

    # Setup

    async def start(self, reset_cycles=4):
        dut = self.dut
        dut.i_role.value = self.role
        dut.i_position.value = self.position
        dut.i_width.value = self.width
        dut.i_running.value = 0
        dut.i_start_tick.value = 0
        dut.i_row_tag.value = 0
        dut.i_row.value = 0
        dut.i_frame.value = 0
        dut.i_up_valid.value = 0
        dut.i_up_word.value = 0
        dut.i_up_flush.value = 0
        if not GATE_LEVEL:
            self.expect_protocol(True)
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """Core reset for a few cycles, then check the upstream side accepts at once. The
        reset stops the datapath until the next start."""
        self.dut.i_rst_n.value = 0
        self.dut.i_running.value = 0
        self.dut.i_up_valid.value = 0
        self.end_segment()
        self.valid = False
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            assert read(self.dut.o_up_ready) == 0 or self.cycle == 1, "o_up_ready high in reset"
        self.dut.i_rst_n.value = 1
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert read(self.dut.o_up_ready) == 1, "o_up_ready low after reset"

    def expect_protocol(self, on):
        """Turn the assertion on unexpected upstream words on or off. With it off, the
        bench records the cycles of such words instead."""
        assert not GATE_LEVEL, "the protocol switch is inside the upstream buffer"
        self.dut.u_upstream.expect_protocol.value = int(on)
        self.record_unexpected = not on

    async def hold_reset(self, cycles):
        """Hold the core in reset while the cycle loop goes on driving the inputs."""
        self.dut.i_rst_n.value = 0
        self.in_reset = True
        await self.run_cycles(cycles)
        self.in_reset = False
        await self.reset(2)

    async def pulse_reset(self, edges):
        """Core reset at exactly the given number of rising edges, with every output
        sampled. The first reset edge still sees the inputs driven before it. From then
        on the rest of the core is in reset as well, so no local rows come, running is
        low and the crossing FIFO is empty, and the upstream frame in progress is lost.
        Returns the first and last cycle sampled in reset."""
        dut = self.dut
        dut.i_rst_n.value = 0
        self.in_reset = True
        self.end_segment()
        self.valid = False
        self.run_pattern = None
        self.upstream.clear()
        await self.step()
        first = self.cycle
        dut.i_running.value = 0
        await self.run_cycles(edges - 1)
        dut.i_rst_n.value = 1
        self.in_reset = False
        return first, self.cycle

    # Local stream control

    def start_stream(self, tick, run=True, mode=0, run_from=None):
        """Valid rows from tick on, with run set from run_from (a start tick) on."""
        self.end_segment()
        self.valid = True
        self.run = run
        self.run_from = tick if run_from is None else run_from
        self.mode = mode
        self.tick = tick
        self.segments.append(Segment(offset=self.cycle + 1 - tick, first_cycle=self.cycle + 1))

    def enable(self, start_tick):
        """Run the datapath from now, with the start tick that control gives it."""
        self.dut.i_running.value = 1
        self.dut.i_start_tick.value = start_tick & TICK_MASK

    def end_segment(self):
        if self.segments and self.segments[-1].last_cycle is None:
            self.segments[-1].last_cycle = self.cycle - 1

    def cycle_of(self, tick):
        """Input cycle of a tick in the current segment."""
        return self.segments[-1].offset + tick

    def readout_cycle(self, frame_tick):
        return self.cycle_of(frame_tick) + self.hold + READOUT_LAG

    # Upstream frames

    def make_frame(self, tick, mode=0, chips=None, in_missing=None, up_missing=None):
        chips = self.rng.randint(1, 15) if chips is None else chips
        rows = self.np_rng.integers(-(1 << 23), 1 << 23, size=(ROWS, 8, 2))
        counts = self.np_rng.integers(0, 64 * 16 * chips + 1, size=BEAMS)
        return Frame(tick=tick & TICK_MASK, mode=mode, chips=chips,
                     up_missing=self.rng.random() < 0.3 if up_missing is None else up_missing,
                     in_missing=self.rng.random() < 0.3 if in_missing is None else in_missing,
                     position=max(self.position - 1, 0), rows=rows, count_sums=counts)

    def send(self, frame, start, seq=None, verdict=True, verdict_seq=None, gaps=0.0,
             columns=None, width=None):
        """Queue a frame's words from cycle start. It commits only with a good verdict
        for its own sequence number after all its columns. The header carries the input
        width in bit 77, the chip's own unless width is given."""
        seq = self.rng.randrange(256) if seq is None else seq
        verdict_seq = seq if verdict_seq is None else verdict_seq
        width = self.width if width is None else width
        data = link.pack_frame(frame)
        data[0] |= width << LINK_WIDTH_BIT
        kinds = [UP_HEADER] + [UP_PAYLOAD] * 48 + [UP_TRAILER]
        words = [pack_word(kind, seq, column) for kind, column in zip(kinds, data)]
        if columns is not None:
            words = columns(words)
        words.append(pack_word(UP_VERDICT, verdict_seq, 0, commit=int(verdict)))
        complete = len(words) == 51 and [w >> 521 for w in words[:50]] == kinds
        item = Upstream(frame, words, verdict and verdict_seq == seq and complete, start, gaps,
                        width)
        self.upstream.append(item)
        return item

    def send_to_commit_at(self, frame, cycle, **kwargs):
        """Queue a frame back to back so that its verdict is in the given cycle."""
        return self.send(frame, cycle - 50, **kwargs)

    # Cycle loop

    def drive_local(self):
        dut = self.dut
        if not self.valid:
            dut.i_row_tag.value = 0
            dut.i_row.value = 0
            dut.i_frame.value = 0
            self.inputs[self.cycle] = None
            return
        tick = self.tick
        if self.run_pattern is not None:
            # A run of the pattern restarts wherever its flag rises
            run = int(self.run_pattern(tick))
            restart = int(run and not self.run_pattern(tick - 1))
        else:
            run = int(self.run and tick >= self.run_from)
            restart = int(tick == self.run_from and run)
        dut.i_row_tag.value = pack_tag(1, run, tick, self.mode, restart)
        row = self.np_rng.integers(-(1 << 23), 1 << 23, size=(8, 2))
        dut.i_row.value = pack_row(row)
        frame_value = 0
        if tick % 64 == 63:
            counts = self.np_rng.integers(0, 64 * 16 + 1, size=BEAMS)
            missing = int(self.rng.random() < 0.3)
            self.fields[(self.cycle - 63, tick - 63)] = (counts, missing)
            frame_value = pack_frame_info(counts, missing)
        else:
            # Frame fields are read on the last row only
            frame_value = self.rng.getrandbits(487)
        dut.i_frame.value = frame_value
        self.inputs[self.cycle] = (tick, run, self.mode)
        self.rows[(self.cycle, tick)] = row
        self.tick = (self.tick + 1) & TICK_MASK

    def drive_upstream(self):
        dut = self.dut
        dut.i_up_flush.value = int(self.cycle in self.flush_at)
        dut.i_up_valid.value = 0
        if not self.upstream:
            return
        item = self.upstream[0]
        if self.cycle < item.start or (item.gaps and self.rng.random() < item.gaps):
            return
        word = item.words.pop(0)
        if item.first_cycle is None:
            item.first_cycle = self.cycle
        dut.i_up_valid.value = 1
        dut.i_up_word.value = word
        if not item.words:
            item.commit_cycle = self.cycle
            item.last_kind = word >> 521
            item.done = True
            self.sent.append(self.upstream.popleft())

    def sample(self):
        dut = self.dut
        events = {name: read(getattr(dut, name)) for name in self.EVENTS}
        for name, value in events.items():
            if value:
                self.events[name] += 1
                self.event_cycles[name].append(self.cycle)
        self.stale_status.append(read(dut.o_up_stale_status))
        # The readout start depends on i_running, which the bench drives after this
        # sample, so it is taken from its register a cycle later
        if not GATE_LEVEL and read(dut.readout_r):
            self.readouts.append(self.cycle - 1)
        ready = read(dut.o_up_ready)
        assert ready == int(not self.in_reset), f"o_up_ready {ready} at cycle {self.cycle}"
        tag = unpack_tag(read(dut.o_row_tag))
        row = read(dut.o_row) if tag.valid else 0
        frame = read(dut.o_frame) if tag.valid and tag.tick % 64 == 63 else 0
        self.outputs.append(Output(self.cycle, tag, row, frame, events))

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        if self.limit is not None:
            assert self.cycle < self.limit, f"watchdog: cycle {self.cycle}"
        self.sample()
        self.drive_local()
        self.drive_upstream()
        if self.record_unexpected:
            # The check depends on this cycle's word, so it is read once the inputs settle
            await ReadOnly()
            if read(self.dut.u_upstream.unexpected_word):
                self.unexpected.append(self.cycle)

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await self.step()

    async def drain_upstream(self, extra=0):
        while self.upstream:
            await self.step()
        await self.run_cycles(extra)

    # Checks

    def output_at(self, cycle):
        index = cycle - self.outputs[0].cycle
        return self.outputs[index] if 0 <= index < len(self.outputs) else None

    def check_hold(self, first_cycle=None, last_cycle=None, rows=True, emptied_before=None):
        """Every valid output row is the input row of exactly hold + ALIGN_LAT cycles before,
        with the same tick and run bit. A core reset empties the aligner, so no input row
        from before the cycle emptied_before leaves. Returns how many rows were compared."""
        delay = self.hold + ALIGN_LAT
        compared = 0
        for out in self.outputs:
            if first_cycle is not None and out.cycle < first_cycle:
                continue
            if last_cycle is not None and out.cycle > last_cycle:
                continue
            source = self.inputs.get(out.cycle - delay)
            if emptied_before is not None and out.cycle - delay < emptied_before:
                assert not out.tag.valid, (
                    f"valid output at cycle {out.cycle} from input cycle {out.cycle - delay}, "
                    f"before the reset at {emptied_before}")
                continue
            if source is None:
                assert not out.tag.valid, f"valid output at cycle {out.cycle} from no input"
                continue
            tick, run, mode = source
            if not out.tag.valid:
                near = [(o.cycle, o.tag.valid, o.tag.tick) for o in self.outputs
                        if abs(o.cycle - out.cycle) < 4]
                ins = [(c, self.inputs.get(c)) for c in range(out.cycle - delay - 3,
                                                               out.cycle - delay + 4)]
                raise AssertionError(f"output at cycle {out.cycle} not valid, input tick {tick}"
                                     f" {near} {ins}")
            assert out.tag.tick == tick, (
                f"cycle {out.cycle}: tick {out.tag.tick}, expected {tick} from {delay} cycles before")
            assert out.tag.run == run, f"cycle {out.cycle}: run {out.tag.run}, expected {run}"
            assert out.tag.mode == mode, f"cycle {out.cycle}: mode {out.tag.mode}"
            # Rows of emitted frames are checked against the model, the others here
            if rows and (self.hold == 0 or not run):
                want = self.rows[(out.cycle - delay, tick)]
                got = unpack_row(out.row)
                assert np.array_equal(got, want), f"cycle {out.cycle}: row of tick {tick}"
            compared += 1
        return compared

    def emitted_frames(self):
        """Frames whose 64 rows all left with run set, as {tick: [outputs]}."""
        frames = {}
        current = []
        for out in self.outputs:
            if not (out.tag.valid and out.tag.run):
                current = []
                continue
            if out.tag.tick % 64 == 0:
                current = [out]
            elif current and out.tag.tick == current[-1].tag.tick + 1:
                current.append(out)
            else:
                current = []
            if len(current) == 64:
                frames[current[0].tag.tick] = current
                current = []
        return frames

    def check_frame_out(self):
        """o_frame_out marks the last row of each emitted frame and nothing else."""
        frames = self.emitted_frames()
        expected = sorted(rows[-1].cycle for rows in frames.values())
        assert self.event_cycles["o_frame_out"] == expected, (
            f"frame_out at {self.event_cycles['o_frame_out'][:8]}, "
            f"expected {expected[:8]}")
        return frames

    def local_frame(self, tick, segment):
        rows = np.zeros((ROWS, 8, 2), dtype=np.int64)
        for index in range(ROWS):
            rows[index] = self.rows[(segment.offset + tick + index, tick + index)]
        counts, missing = self.fields[(segment.offset + tick, tick)]
        return Frame(tick=tick, mode=self.inputs[segment.offset + tick][2], chips=1,
                     in_missing=bool(missing), position=self.position, rows=rows,
                     count_sums=np.asarray(counts, dtype=np.int64))

    def check_readouts(self):
        """Readouts start exactly when the first row of an emitted frame is in the readout
        stage, in the middle and tail roles only."""
        expected = []
        if self.role in (ROLE_MIDDLE, ROLE_TAIL):
            for rows in self.emitted_frames().values():
                expected.append(rows[0].cycle - (ALIGN_LAT - READOUT_LAG))
        if GATE_LEVEL:
            self.dut._log.warning("readout starts not checked, %d expected: no internal "
                                  "signals in a netlist", len(expected))
            return expected
        missing = sorted(set(expected) - set(self.readouts))
        assert not missing, f"no readout start at cycles {missing[:8]}"
        return expected

    def verdict_cycle(self, item):
        """Cycle in which a frame's slot is committed or released. A frame cut short without
        its verdict word is released by the next flush, and one still being written holds its
        slot past the end of the run."""
        if item.done and item.last_kind == UP_VERDICT:
            return item.commit_cycle
        after = item.commit_cycle if item.done else self.cycle
        return min((cycle for cycle in self.flush_at if cycle > after), default=NEVER)

    def reference(self, segment, frames, slot_at_verdict=False, stop=None, idle_until=None):
        """Expected frames and counters from the chip model's aligner, for one segment.

        Each frame takes its slot at its first column and holds it to its verdict, and a
        frame that never commits holds one too. With slot_at_verdict, a frame instead takes
        its slot at its commit and a frame that never commits takes none. That is not the
        specification, and serves only to show that a random draw tells the two apart.

        A frame of the other input width is handled as one of another mode, so the model
        is given the pair of mode and width where it compares modes.

        With stop, the datapath stops in that cycle and no readout starts from then on,
        and the upstream buffer goes on discarding by the schedule up to idle_until. The
        model counts CNT_UP_MISSING at the readout, so there a frame that the stop cuts
        counts too if nothing was added to it."""
        model = chip.ChipModel(role=self.role, position=self.position,
                               readout_lag=segment.offset + READOUT_LAG)
        model.local_frames = [replace(frame, mode=(frame.mode, self.width))
                              for frame in (self.local_frame(tick, segment) for tick in frames)]
        if stop is not None:
            model.stop(stop, idle_until=idle_until)
        last = segment.last_cycle if segment.last_cycle is not None else NEVER
        items = [item for item in self.sent + list(self.upstream) if item.first_cycle is not None]
        if slot_at_verdict:
            model.upstream = [(item.commit_cycle,
                               replace(item.frame, mode=(item.frame.mode, item.width)))
                              for item in items if item.done and item.commits
                              and segment.first_cycle <= item.commit_cycle <= last]
        else:
            model.upstream = [chip.Upstream(self.verdict_cycle(item),
                                            replace(item.frame, mode=(item.frame.mode,
                                                                      item.width)),
                                            item.first_cycle, item.done and item.commits)
                              for item in items
                              if segment.first_cycle <= item.first_cycle <= last]
        model.irq_status = set()
        counters = Counter()
        out = model._align(counters)
        return out, counters

    def first_cycle_of(self, frame):
        return next(item.first_cycle for item in self.sent if item.frame is frame)

    def emitted_ticks(self, segment):
        emitted = self.emitted_frames()
        last = segment.last_cycle if segment.last_cycle is not None else self.cycle
        return sorted(tick for tick, rows in emitted.items()
                      if segment.first_cycle <= rows[0].cycle - self.hold - ALIGN_LAT <= last)

    def check_against_model(self, segment=None):
        """Rows, frame fields and counters of every emitted frame against the model."""
        segment = segment or self.segments[-1]
        emitted = self.check_frame_out()
        ticks = self.emitted_ticks(segment)
        expected, counters = self.reference(segment, ticks)
        assert [frame.tick for frame in expected] == ticks
        for frame in expected:
            outs = emitted[frame.tick]
            for index, out in enumerate(outs):
                got = unpack_row(out.row)
                if not np.array_equal(got, frame.rows[index]):
                    raise AssertionError(
                        f"frame {frame.tick} row {index}: {got.tolist()}, "
                        f"expected {frame.rows[index].tolist()}")
            fields = unpack_frame_info(outs[-1].frame)
            want = {
                "count_sums": [int(c) & 0x7FFF for c in frame.count_sums],
                "chips": frame.chips,
                "up_missing": int(bool(frame.up_missing)),
                "in_missing": int(bool(frame.in_missing)),
            }
            assert fields == want, f"frame {frame.tick}: fields {fields}, expected {want}"
        return expected, counters

    def count(self, name, last_cycle=None):
        cycles = self.event_cycles[name]
        if last_cycle is None:
            return len(cycles)
        return sum(1 for cycle in cycles if cycle <= last_cycle)

    def check_counters(self, counters, frames):
        """Event strobes against the model's counters. A discard is counted by the model at
        the readout that examines it, so purges after the last readout are left out."""
        last_readout = self.readout_cycle(frames[-1].tick) if frames else self.cycle
        got = {
            "CNT_UP_MATCH": self.count("o_up_match"),
            "CNT_UP_MODE": self.count("o_up_mode"),
            "CNT_UP_MISSING": self.count("o_up_missing"),
            "CNT_UP_STALE": self.count("o_up_stale", last_readout + 1),
            "CNT_UP_FULL": self.count("o_up_full"),
        }
        want = {name: counters[name] for name in got}
        assert got == want, f"counters {got}, expected {want}"
        assert self.count("o_frame_out") == len(frames)
