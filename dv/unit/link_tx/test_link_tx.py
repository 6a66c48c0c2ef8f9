"""Unit tests of the link transmitter: frames on the lanes, IDLE and ALIGN, drops and resets."""

import random
import zlib
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from ngp_lanes import ColumnChecker
from ngp_model import link
from ngp_model.frame import Frame

CORE_PERIOD_PS = 2778
LINK_PERIOD_PS = 2560
TIMEOUT_US = 3000

LANES = 4
LANE_BITS = 128
LANE_MASK = (1 << LANE_BITS) - 1
COLUMN_BITS = 512
COLUMN_MASK = (1 << COLUMN_BITS) - 1
ROWS = 64
ELEMENTS = 8
SUM_BITS = 24
SUM_MASK = (1 << SUM_BITS) - 1
ROW_BITS = 384
BEAMS = 32
PAYLOAD_COLUMNS = 48
DATA_COLUMNS = 50
ALIGN_INTERVAL = 64
IDLE_CODE = 0x07
ALIGN_CODE = 0x78
TICK_MASK = (1 << 64) - 1
FRAME_INFO_BITS = 487
FIRST_TICK = 0x0000_1234_5678_0000

ROLE_SINGLE, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL = range(4)

# A drop is reported a few core cycles after the frame's last row. The window
# only serves to tell frames apart, which are 64 cycles apart.
DROP_WINDOW = 16

# Core cycles after a reset of either side by which the crossing FIFOs have
# certainly restarted, so that every later frame must be sent, and core cycles
# from a frame's last row by which it has certainly left on the lanes.
SETTLE_CYCLES = 128
SEND_CYCLES = 160


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


# Expected frames, written from the specification


def pack_row(row):
    value = 0
    for element in range(ELEMENTS):
        i_sum, q_sum = row[element]
        value |= (int(i_sum) & SUM_MASK) << (48 * element)
        value |= (int(q_sum) & SUM_MASK) << (48 * element + 24)
    return value


@dataclass
class TxFrame:
    tick: int
    mode: int
    chips: int
    up_missing: bool
    in_missing: bool
    position: int
    rows: np.ndarray
    count_sums: list
    width: int = 0
    columns: list = field(default_factory=list)

    def __post_init__(self):
        self.columns = self.expected_columns()

    def header(self):
        return (self.tick & TICK_MASK | self.mode << 64 | self.chips << 66
                | int(self.up_missing) << 71 | int(self.in_missing) << 72 | self.position << 73
                | self.width << 77)

    def expected_columns(self):
        columns = [self.header()]
        for group in range(ROWS // 4):
            bits = 0
            for index in range(4):
                bits |= pack_row(self.rows[4 * group + index]) << (ROW_BITS * index)
            columns += [(bits >> (COLUMN_BITS * c)) & COLUMN_MASK for c in range(3)]
        trailer = 0
        for beam, count in enumerate(self.count_sums):
            trailer |= count << (15 * beam)
        data = b"".join(c.to_bytes(64, "little") for c in columns)
        data += trailer.to_bytes(64, "little")[:60]
        trailer |= zlib.crc32(data) << 480
        columns.append(trailer)
        return columns

    def model_columns(self):
        frame = Frame(tick=self.tick, mode=self.mode, chips=self.chips,
                      up_missing=self.up_missing, in_missing=self.in_missing,
                      position=self.position, rows=self.rows,
                      count_sums=np.array(self.count_sums, dtype=np.int64))
        return link.pack_frame(frame)

    def frame_info(self):
        value = 0
        for beam, count in enumerate(self.count_sums):
            value |= count << (15 * beam)
        return (value | self.chips << 480 | int(self.up_missing) << 485
                | int(self.in_missing) << 486)


def pack_tag(valid, run, tick, mode):
    return valid << 69 | run << 68 | (mode & 3) << 64 | (tick & TICK_MASK)


# Lane monitor


def classify(word, ctrl):
    if not ctrl:
        return ("DATA",)
    if word == IDLE_CODE:
        return ("IDLE",)
    sequence = (word >> 16) & 0xFF
    if word >> 32 == 0 and word & 0xFF == ALIGN_CODE and (word >> 24) == (~sequence & 0xFF):
        return ("ALIGN", (word >> 8) & 0xFF, sequence)
    return ("BAD",)


class LinkMonitor:
    """Checks the columns of one transmitter, one link cycle at a time, and collects
    its frames. A transmit reset restarts the checks, and a frame it cuts is noted."""

    def __init__(self):
        self.cycle = 0
        self.errors = []
        self.frames = []
        self.frame = None
        self.frame_start = None
        self.sequence = None
        self.last_align = None
        self.longest_gap = 0
        self.align_columns = 0
        self.idle_columns = 0
        self.data_columns = 0
        self.cut_by_reset = 0
        self.first_after_reset = []
        self.in_reset = True

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"link cycle {self.cycle}: {text}")

    def feed(self, rst_n, valid, ctrl, data):
        self.cycle += 1
        if not rst_n:
            if valid:
                self.error(f"valid {valid:#x} in transmit reset")
            if not self.in_reset:
                if self.frame:
                    self.cut_by_reset += 1
                self.frame = None
                self.sequence = None
                self.last_align = None
            self.in_reset = True
            return
        if valid != (1 << LANES) - 1:
            self.error(f"valid {valid:#x} outside reset")
            return
        words = [(data >> (LANE_BITS * lane)) & LANE_MASK for lane in range(LANES)]
        ctrls = [(ctrl >> lane) & 1 for lane in range(LANES)]
        kinds = [classify(word, bit) for word, bit in zip(words, ctrls)]
        names = {kind[0] for kind in kinds}
        if self.in_reset:
            self.first_after_reset.append(names)
            self.in_reset = False

        if names == {"ALIGN"}:
            lanes = [kind[1] for kind in kinds]
            sequences = {kind[2] for kind in kinds}
            if lanes != list(range(LANES)):
                self.error(f"ALIGN lane indices {lanes}")
            if len(sequences) != 1:
                self.error(f"ALIGN sequence numbers {sorted(sequences)}")
            sequence = kinds[0][2]
            if self.sequence is not None and sequence != (self.sequence + 1) % 256:
                self.error(f"ALIGN sequence {sequence} after {self.sequence}")
            self.sequence = sequence
            if self.last_align is not None:
                self.longest_gap = max(self.longest_gap, self.cycle - self.last_align)
            self.last_align = self.cycle
            if self.frame:
                self.error(f"frame from link cycle {self.frame_start} cut after "
                           f"{len(self.frame)} data columns")
            self.frame = []
            self.frame_start = self.cycle
            self.align_columns += 1
        elif names == {"IDLE"}:
            self.idle_columns += 1
            if self.frame:
                self.error(f"IDLE after {len(self.frame)} data columns of a frame")
            self.frame = None
        elif names == {"DATA"}:
            self.data_columns += 1
            if self.frame is None:
                self.error("data column outside a frame")
            else:
                self.frame.append(data)
                if len(self.frame) == DATA_COLUMNS:
                    self.frames.append((self.frame_start, self.frame))
                    self.frame = None
        else:
            self.error(f"column of {[kind[0] for kind in kinds]}, ctrl {ctrls}")
            self.frame = None
        if self.last_align is not None and self.cycle - self.last_align > ALIGN_INTERVAL:
            self.error(f"no ALIGN column since link cycle {self.last_align}")


# Bench


@dataclass
class Slot:
    """One frame period of 64 ticks: a frame, a frame stopped at row `stop`, or idle."""

    frame: TxFrame = None
    stop: int = ROWS


class LinkTxBench:
    def __init__(self, dut, seed, role=ROLE_HEAD, position=3, link_period=LINK_PERIOD_PS,
                 core_period=CORE_PERIOD_PS, width=0):
        self.dut = dut
        self.width = width
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.role = role
        self.position = position
        self.link_period = link_period
        self.core_period = core_period
        # The crossing FIFOs start after the first reset, so the schedule
        # begins with two idle frame periods
        self.slots = [Slot(), Slot()]
        self.core_cycle = 0
        self.rst_n = 0
        self.tx_rst_n = 0
        self.driven_tx_rst_n = 0
        self.tx_reset_edges = 0
        self.core_reset_cycles = []
        self.tx_reset_cycles = []
        self.drops = []
        self.row_cycles = {}
        self.monitor = LinkMonitor()
        self.checker = ColumnChecker()
        self.checker_in_reset = True
        self.last_row_ns = {}
        self.align_ns = {}

    # frames

    def make_frame(self, tick, mode=None):
        choices = np.array([-(1 << 23), (1 << 23) - 1, 0, -1, 1])
        if self.rng.random() < 0.2:
            rows = self.np_rng.choice(choices, size=(ROWS, ELEMENTS, 2))
        else:
            rows = self.np_rng.integers(-(1 << 23), 1 << 23, size=(ROWS, ELEMENTS, 2))
        return TxFrame(tick=tick, mode=self.rng.randrange(4) if mode is None else mode,
                       chips=self.rng.randint(1, 16), up_missing=self.rng.random() < 0.5,
                       in_missing=self.rng.random() < 0.5, position=self.position, rows=rows,
                       count_sums=[self.rng.getrandbits(15) for _ in range(BEAMS)],
                       width=self.width)

    def add_frames(self, count, mode=None, idle_every=0):
        for index in range(count):
            tick = FIRST_TICK + ROWS * len(self.slots)
            if idle_every and index % idle_every == idle_every - 1:
                self.slots.append(Slot())
            else:
                self.slots.append(Slot(self.make_frame(tick, mode)))

    def add_idle(self, count):
        self.slots.extend(Slot() for _ in range(count))

    def add_stopped_frame(self, stop):
        tick = FIRST_TICK + ROWS * len(self.slots)
        self.slots.append(Slot(self.make_frame(tick), stop))

    @property
    def total_cycles(self):
        return ROWS * len(self.slots)

    # clocks and threads

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tx_rst_n.value = 0
        dut.role.value = self.role
        dut.position.value = self.position
        dut.width.value = self.width
        dut.row_tag.value = 0
        dut.row.value = 0
        dut.frame.value = 0
        await Timer(1, unit="ns")
        self.clocks = [Clock(dut.clk, self.core_period, unit="ps",
                              period_high=self.core_period // 2)]
        self.clocks[0].start()
        await Timer(self.rng.randrange(1, 2000), unit="ps")
        self.clocks.append(Clock(dut.tx_clk, self.link_period, unit="ps",
                                  period_high=self.link_period // 2))
        self.clocks[1].start()
        for _ in range(8):
            await FallingEdge(dut.clk)
        self.tx_thread = cocotb.start_soon(self.tx_loop())

    async def stop(self):
        """Stops the clocks and the monitor, so that another bench can start."""
        self.tx_thread.cancel()
        for clock in self.clocks:
            clock.stop()
        await Timer(10, unit="ns")

    async def tx_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.tx_clk)
            # The lanes are registers, so they answer the reset that the last
            # rising edge sampled, not the one driven now
            sampled_rst_n = self.driven_tx_rst_n
            rst_n = self.tx_rst_n
            if self.tx_reset_edges:
                self.tx_reset_edges -= 1
                rst_n = 0
            dut.tx_rst_n.value = rst_n
            self.driven_tx_rst_n = rst_n
            await Timer(1, unit="ps")
            valid, ctrl, data = read(dut.tx_valid), read(dut.tx_ctrl), read(dut.tx_data)
            frames = len(self.monitor.frames)
            self.monitor.feed(sampled_rst_n, valid, ctrl, data)
            if len(self.monitor.frames) > frames:
                header = self.monitor.frames[-1][1][0]
                span = (DATA_COLUMNS + 1) * self.link_period / 1000
                self.align_ns[header & TICK_MASK] = get_sim_time("ns") - span
            self.feed_checker(sampled_rst_n, valid, ctrl, data)

    def feed_checker(self, rst_n, valid, ctrl, data):
        """Feeds the shared column checker too, restarted after each transmit reset."""
        if not rst_n:
            self.checker_in_reset = True
            return
        if self.checker_in_reset:
            self.checker.restart()
            self.checker_in_reset = False
        entries = []
        for lane in range(LANES):
            if (valid >> lane) & 1:
                entries.append(((data >> (LANE_BITS * lane)) & LANE_MASK, (ctrl >> lane) & 1))
            else:
                entries.append(None)
        self.checker.feed(entries)

    async def core_step(self):
        """One core cycle: inputs for the next rising edge, then the drop output."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = self.rst_n
        cycle = self.core_cycle
        slot_index, index = divmod(cycle, ROWS)
        tick = FIRST_TICK + cycle
        slot = self.slots[slot_index] if slot_index < len(self.slots) else Slot()
        frame = slot.frame
        live = frame is not None and index < slot.stop
        mode = frame.mode if frame is not None else 0
        dut.row_tag.value = pack_tag(1, int(live), tick, mode)
        if frame is not None:
            dut.row.value = pack_row(frame.rows[index])
            if live:
                self.row_cycles.setdefault(frame.tick, []).append((cycle, self.rst_n))
                if index == ROWS - 1:
                    self.last_row_ns[frame.tick] = get_sim_time("ns")
        else:
            dut.row.value = self.rng.getrandbits(ROW_BITS)
        if frame is not None and index == ROWS - 1:
            dut.frame.value = frame.frame_info()
        else:
            dut.frame.value = self.rng.getrandbits(FRAME_INFO_BITS)
        if not self.rst_n:
            self.core_reset_cycles.append(cycle)
        await Timer(1, unit="ps")
        if read(dut.tx_drop):
            self.drops.append(cycle)
        self.core_cycle += 1

    async def run(self, cycles=None, core_resets=(), tx_resets=(), tx_edge_resets=()):
        """Runs the schedule. Resets are (first core cycle, length in core cycles), and
        tx_edge_resets (core cycle, length in transmit clock edges) from that cycle on."""
        cycles = self.total_cycles + 256 if cycles is None else cycles
        self.rst_n = 1
        self.tx_rst_n = 1
        core_resets = list(core_resets)
        tx_resets = list(tx_resets)
        edge_resets = dict(tx_edge_resets)
        for _ in range(cycles):
            cycle = self.core_cycle
            self.rst_n = int(not any(s <= cycle < s + n for s, n in core_resets))
            self.tx_rst_n = int(not any(s <= cycle < s + n for s, n in tx_resets))
            if cycle in edge_resets:
                self.tx_reset_edges = edge_resets[cycle]
            if not self.tx_rst_n:
                self.tx_reset_cycles.append(cycle)
            await self.core_step()

    # checks

    def frames_by_tick(self):
        return {slot.frame.tick: slot for slot in self.slots if slot.frame is not None}

    def complete_frames(self):
        """Frames whose 64 rows were all presented live outside core reset, with the
        core cycle of the last row."""
        done = {}
        for tick, rows in self.row_cycles.items():
            if len(rows) == ROWS and all(rst for _, rst in rows):
                done[tick] = rows[-1][0]
        return done

    def check(self, must_send=None, must_drop=(), may_lose=()):
        """Checks the lanes and the drop pulses against the frames that went in.

        Every frame seen on the lanes is whole, bit-exact and seen once, and every
        drop pulse belongs to one complete frame that was not sent. must_send lists
        frames that must be sent (all complete frames if None), must_drop frames
        that must be dropped and counted, and may_lose frames that may be neither.
        """
        monitor = self.monitor
        assert not monitor.errors, "lane errors:\n" + "\n".join(monitor.errors)
        checker = self.checker
        assert not checker.errors, "column checker:\n" + "\n".join(checker.errors[:20])
        assert [f.columns for f in checker.frames] == [c for _, c in monitor.frames], (
            "the column checker decoded other frames")
        assert all(f.crc_ok for f in checker.frames)
        slots = self.frames_by_tick()
        complete = self.complete_frames()

        sent = []
        for start, columns in monitor.frames:
            header = columns[0]
            tick = header & TICK_MASK
            assert tick in slots, f"frame at link cycle {start} has unknown stamp {tick:#x}"
            frame = slots[tick].frame
            assert tick in complete, f"frame {tick:#x} sent though its rows were not all live"
            trailer = columns[-1]
            data = b"".join(c.to_bytes(64, "little") for c in columns[:-1])
            data += trailer.to_bytes(64, "little")[:60]
            assert trailer >> 480 == zlib.crc32(data), f"frame {tick:#x}: CRC field wrong"
            for index, (got, want) in enumerate(zip(columns, frame.columns)):
                assert got == want, (f"frame {tick:#x} column {index} differs: "
                                     f"xor {got ^ want:#x}")
            assert tick not in sent, f"frame {tick:#x} sent twice"
            sent.append(tick)
        assert sent == sorted(sent), "frames out of order"

        dropped = []
        ends = sorted((cycle, tick) for tick, cycle in complete.items())
        for cycle in self.drops:
            owners = [tick for end, tick in ends if 0 < cycle - end <= DROP_WINDOW]
            assert len(owners) == 1, f"drop pulse at core cycle {cycle} belongs to no frame"
            assert owners[0] not in dropped, f"frame {owners[0]:#x} dropped twice"
            dropped.append(owners[0])
        both = set(sent) & set(dropped)
        assert not both, f"frames sent and dropped: {[hex(t) for t in both]}"

        expected_send = set(complete) if must_send is None else set(must_send)
        for tick in expected_send:
            assert tick in complete, f"frame {tick:#x} expected complete"
            assert tick in sent, f"frame {tick:#x} not sent (dropped: {tick in dropped})"
        for tick in must_drop:
            assert tick in dropped, f"frame {tick:#x} not counted as dropped"
        for tick in complete:
            if tick not in sent and tick not in dropped:
                assert tick in may_lose, f"complete frame {tick:#x} neither sent nor dropped"
        return sent, dropped

    def frames_clear_of(self, resets, complete):
        """Complete frames whose rows start SETTLE_CYCLES after every reset ended, or
        end SEND_CYCLES before it begins."""
        clear = []
        for tick, end in complete.items():
            begin = end - (ROWS - 1)
            ok = True
            for first, length in resets:
                last = first + length
                if not (begin >= last + SETTLE_CYCLES or end + SEND_CYCLES < first):
                    ok = False
            if ok:
                clear.append(tick)
        return clear


SEED = 0x5EED


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_expected_frames_match_model(dut):
    """The test's own frame packing and CRC agree with the project model and zlib."""
    bench = LinkTxBench(dut, SEED + 1)
    for tick in range(4):
        frame = bench.make_frame(FIRST_TICK + 64 * tick)
        assert frame.columns == frame.model_columns(), "packing differs from the model"
        decoded = link.unpack_frame(frame.columns)
        assert decoded.crc_ok and decoded.tick == frame.tick


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_head_frames_every_mode(dut):
    """Head role at 360 MHz against 390.625 MHz: frames of every mode code back to back,
    bit-exact with their CRC, ALIGN spacing and sequence, and no drop."""
    bench = LinkTxBench(dut, SEED + 2, role=ROLE_HEAD, position=0)
    await bench.start()
    for mode in range(4):
        bench.add_frames(6, mode=mode)
    bench.add_frames(6, idle_every=3)
    await bench.run()
    sent, dropped = bench.check()
    frames = [s.frame for s in bench.slots if s.frame is not None]
    assert len(sent) == len(frames) and not dropped
    assert {f.mode for f in frames} == {0, 1, 2, 3}
    assert bench.monitor.longest_gap <= ALIGN_INTERVAL
    assert bench.monitor.align_columns > len(frames)
    dut._log.info(f"{len(sent)} frames, {bench.monitor.align_columns} ALIGN columns, "
                  f"longest ALIGN gap {bench.monitor.longest_gap}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_width_bit(dut):
    """With 4-bit input every header carries bit 77 set, under the CRC, in the head and
    middle roles, and 8-bit input leaves it clear."""
    for offset, (role, position, width) in enumerate(((ROLE_HEAD, 0, 1), (ROLE_MIDDLE, 6, 1),
                                                      (ROLE_MIDDLE, 6, 0))):
        bench = LinkTxBench(dut, SEED + 20 + offset, role=role, position=position, width=width)
        await bench.start()
        bench.add_frames(4, mode=offset)
        await bench.run()
        await bench.stop()
        sent, dropped = bench.check()
        assert len(sent) == 4 and not dropped
        headers = [columns[0] for _, columns in bench.monitor.frames]
        assert headers and all((header >> 77) & 1 == width for header in headers), (
            f"role {role} width {width}: bit 77 of the headers {[h >> 77 for h in headers]}")
        assert all(header >> 78 == 0 for header in headers), "reserved header bits set"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_middle_frames_link_ppm(dut):
    """Middle role with the link clock 390 ppm slow and then fast against the core:
    every frame bit-exact, back to back, no drop."""
    for offset, period in enumerate((LINK_PERIOD_PS + 1, LINK_PERIOD_PS - 1)):
        bench = LinkTxBench(dut, SEED + 3 + offset, role=ROLE_MIDDLE, position=9,
                            link_period=period, core_period=CORE_PERIOD_PS - 1 + 2 * offset)
        await bench.start()
        bench.add_frames(24)
        await bench.run()
        await bench.stop()
        sent, dropped = bench.check()
        assert len(sent) == 24 and not dropped


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_idle_align_only(dut):
    """With no frames, and in the single and tail roles under traffic, only IDLE and
    ALIGN columns go out, ALIGN exactly every 64 link cycles with a rising sequence."""
    for offset, role in enumerate((ROLE_HEAD, ROLE_SINGLE, ROLE_TAIL)):
        bench = LinkTxBench(dut, SEED + 5 + offset, role=role, position=0)
        await bench.start()
        if role == ROLE_HEAD:
            bench.add_idle(10)
        else:
            bench.add_frames(10)
        await bench.run()
        await bench.stop()
        monitor = bench.monitor
        assert not monitor.errors, "\n".join(monitor.errors)
        assert not bench.checker.errors, "\n".join(bench.checker.errors[:20])
        assert bench.checker.data_columns == 0 and bench.checker.longest_gap == ALIGN_INTERVAL
        assert monitor.data_columns == 0, f"{monitor.data_columns} data columns"
        assert not monitor.frames and not bench.drops
        assert monitor.align_columns >= monitor.cycle // ALIGN_INTERVAL - 1
        assert monitor.longest_gap == ALIGN_INTERVAL, monitor.longest_gap
        assert monitor.idle_columns > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_full_rate_no_drop(dut):
    """A long run of frames at the aligner's full rate, modes mixed: none dropped."""
    bench = LinkTxBench(dut, SEED + 8, role=ROLE_MIDDLE, position=15)
    await bench.start()
    bench.add_frames(120)
    await bench.run()
    sent, dropped = bench.check()
    assert len(sent) == 120 and not dropped
    delays = [bench.align_ns[t] - bench.last_row_ns[t] for t in sent]
    dut._log.info(f"last row in to ALIGN column out: {min(delays):.1f} to {max(delays):.1f} ns")
    # 51 link columns per frame, the rest IDLE or ALIGN
    assert bench.monitor.data_columns == DATA_COLUMNS * 120


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_aligner_stop_mid_frame(dut):
    """Frames stopped at the aligner at random rows are never sent and not counted,
    and the frames after them go out whole."""
    bench = LinkTxBench(dut, SEED + 9, role=ROLE_HEAD, position=0)
    await bench.start()
    stopped = []
    for _ in range(8):
        bench.add_frames(2)
        stop = bench.rng.choice([1, 2, 3, 5, 33, 62, 63, bench.rng.randrange(1, 64)])
        bench.add_stopped_frame(stop)
        stopped.append(bench.slots[-1].frame.tick)
    bench.add_frames(3)
    await bench.run()
    sent, dropped = bench.check()
    assert not set(stopped) & set(sent)
    assert not dropped


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_core_reset_mid_frame(dut):
    """Core resets at random points under traffic. No partial or mixed frame goes out,
    frames cut by a reset are never sent or counted, rows are presented from the first
    cycle after each reset, and a frame that starts then is dropped and counted. A
    frame already on the lanes when the core is reset goes out whole."""
    bench = LinkTxBench(dut, SEED + 10, role=ROLE_MIDDLE, position=4)
    await bench.start()
    bench.add_frames(48)
    resets = []
    at = 3 * ROWS
    for _ in range(5):
        at += bench.rng.randrange(2 * ROWS, 5 * ROWS)
        resets.append((at, bench.rng.randrange(2, 12)))
    # One reset ends just before a frame boundary, so its first row is in the
    # first cycle after the reset
    boundary = (at // ROWS + 4) * ROWS
    resets.append((boundary - 5, 5))
    # One reset comes while a frame is on the lanes, which must still go out whole
    on_lanes_end = boundary + 6 * ROWS - 1
    resets.append((on_lanes_end + 20, 4))
    await bench.run(core_resets=resets)
    complete = bench.complete_frames()
    clear = bench.frames_clear_of(resets, complete)
    first_after = FIRST_TICK + boundary
    on_lanes = FIRST_TICK + on_lanes_end - (ROWS - 1)
    lose = [t for t in complete if t not in clear]
    sent, dropped = bench.check(must_send=clear + [on_lanes], must_drop=[first_after],
                                may_lose=lose)
    cut = [tick for tick, rows in bench.row_cycles.items() if len(rows) == ROWS and
           not all(rst for _, rst in rows)]
    assert cut, "no frame was cut by a core reset"
    assert not set(cut) & set(sent)
    assert len(clear) > 15
    dut._log.info(f"{len(sent)} sent, {len(dropped)} dropped, {len(cut)} cut by core resets")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tx_reset_mid_frame(dut):
    """Transmit resets alone at random points under traffic. Lanes are invalid in reset
    and carry a column in the first cycle after it, no frame is sent partly except the
    one the reset cuts on the lanes, and frames that meet the reset are dropped and
    counted or were already in the FIFO."""
    bench = LinkTxBench(dut, SEED + 11, role=ROLE_HEAD, position=0)
    await bench.start()
    bench.add_frames(48)
    resets = []
    at = 3 * ROWS
    for _ in range(6):
        at += bench.rng.randrange(2 * ROWS, 5 * ROWS)
        resets.append((at, bench.rng.randrange(1, 10)))
    await bench.run(tx_resets=resets)
    complete = bench.complete_frames()
    clear = bench.frames_clear_of(resets, complete)
    lose = []
    for tick, end in complete.items():
        if tick not in clear and any(end < first for first, _ in resets):
            lose.append(tick)
    sent, dropped = bench.check(must_send=clear, may_lose=lose)
    monitor = bench.monitor
    assert len(monitor.first_after_reset) == len(resets) + 1
    for names in monitor.first_after_reset:
        assert names <= {"IDLE", "ALIGN"}, f"first column after reset {names}"
    assert len(clear) > 15
    dut._log.info(f"{len(sent)} sent, {len(dropped)} dropped, "
                  f"{monitor.cut_by_reset} cut on the lanes by the reset")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tx_held_in_reset(dut):
    """A transmit domain held in reset: each frame from the aligner is dropped whole
    with one drop pulse, nothing is sent, and frames go out again after the reset."""
    bench = LinkTxBench(dut, SEED + 12, role=ROLE_MIDDLE, position=2)
    await bench.start()
    bench.add_frames(20)
    first, length = 3 * ROWS + 17, 10 * ROWS
    await bench.run(tx_resets=[(first, length)])
    complete = bench.complete_frames()
    inside = [tick for tick, end in complete.items()
              if end - (ROWS - 1) > first + 8 and end < first + length]
    clear = bench.frames_clear_of([(first, length)], complete)
    lose = [tick for tick, end in complete.items() if end < first]
    sent, dropped = bench.check(must_send=clear, must_drop=inside, may_lose=lose)
    assert len(inside) >= 8 and set(inside) <= set(dropped)
    assert len(dropped) <= len(inside) + 2
    assert len(clear) >= 5


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_core_reset_while_discarding(dut):
    """Short core resets soon after frames stopped late at the aligner, so the
    crossing FIFOs are flushed while the framer drops the stopped frame's columns.
    The stopped frames never go out, and frames clear of the resets go out whole."""
    bench = LinkTxBench(dut, SEED + 13, role=ROLE_HEAD, position=0)
    await bench.start()
    resets, stopped = [], []
    for delay in (4, 10, 16, 24, 32, 44):
        bench.add_frames(8)
        stop = bench.rng.randrange(48, 64)
        bench.add_stopped_frame(stop)
        stopped.append(bench.slots[-1].frame.tick)
        resets.append((ROWS * (len(bench.slots) - 1) + stop + delay, bench.rng.randrange(2, 6)))
    bench.add_frames(8)
    await bench.run(core_resets=resets)
    complete = bench.complete_frames()
    clear = bench.frames_clear_of(resets, complete)
    lose = [tick for tick in complete if tick not in clear]
    sent, dropped = bench.check(must_send=clear, may_lose=lose)
    assert not set(stopped) & set(sent)
    assert len(clear) >= 12
    dut._log.info(f"{len(sent)} sent, {len(dropped)} dropped, {len(clear)} clear of the resets")


def pad_to_now(bench):
    """Idle slots up to the next frame period boundary, so that frames added next start
    after the current core cycle."""
    bench.add_idle(max(0, -(-bench.core_cycle // ROWS) - len(bench.slots)))


async def run_to_end(bench, extra=ROWS, **resets):
    await bench.run(cycles=ROWS * len(bench.slots) + extra - bench.core_cycle, **resets)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_idle_tx_clock_tail(dut):
    """The transmit clock stops for good in the head role while one frame is on the lanes
    and the next is written into the crossing, with no reset of its domain. After a core
    reset into the tail role, and another into the single role, frames from the aligner
    count no drop. Once the clock runs again and its domain is reset, the head role sends
    frames whole."""
    bench = LinkTxBench(dut, SEED + 14, role=ROLE_HEAD, position=0)
    await bench.start()
    bench.add_frames(4)
    await bench.run(cycles=5 * ROWS + 40)
    assert len(bench.monitor.frames) >= 2 and not bench.drops
    bench.tx_thread.cancel()
    bench.clocks[1].stop()
    dut.tx_clk.value = 0

    for role in (ROLE_TAIL, ROLE_SINGLE):
        dut.role.value = role
        pad_to_now(bench)
        bench.add_frames(4)
        await run_to_end(bench, core_resets=[(bench.core_cycle, 6)])
    assert not bench.drops, f"drops at core cycles {bench.drops} with the transmit clock idle"

    # Clock and reset first, then the role that uses them
    dut.tx_rst_n.value = 0
    bench.tx_rst_n = bench.driven_tx_rst_n = 0
    await Timer(1, unit="ns")
    bench.clocks[1] = Clock(dut.tx_clk, bench.link_period, unit="ps",
                            period_high=bench.link_period // 2)
    bench.clocks[1].start()
    bench.tx_thread = cocotb.start_soon(bench.tx_loop())
    await bench.run(cycles=16, tx_resets=[(bench.core_cycle, 16)])
    dut.role.value = ROLE_HEAD
    pad_to_now(bench)
    bench.add_idle(2)
    bench.add_frames(3)
    frames = [slot.frame for slot in bench.slots[-3:]]
    await run_to_end(bench, extra=4 * ROWS)
    sent = {columns[0] & TICK_MASK: columns for _, columns in bench.monitor.frames}
    for frame in frames:
        assert sent.get(frame.tick) == frame.columns, f"frame {frame.tick:#x} not sent whole"
    assert not bench.drops
    assert not bench.monitor.errors, "\n".join(bench.monitor.errors)


# Short resets of one domain

SHORT_RESET_EDGES = (1, 1, 2, 1, 3, 1, 4, 1, 1, 2, 1, 1)


def short_reset_schedule(bench, lengths, before_first):
    """Groups of six frame periods with one short reset each, at a random row in
    traffic, at the cycles just before a frame's first row, or soon after a frame
    stopped at the aligner. Gives the resets as (core cycle, length), the frames that
    start right after a reset and the stopped frames."""
    resets, firsts, stopped = [], [], []
    for index, length in enumerate(lengths):
        kind = index % 3
        if kind == 2:
            bench.add_frames(5)
            stop = bench.rng.randrange(1, ROWS)
            bench.add_stopped_frame(stop)
            stopped.append(bench.slots[-1].frame.tick)
            at = ROWS * (len(bench.slots) - 1) + stop + bench.rng.randrange(24)
        else:
            bench.add_frames(6)
            if kind == 1:
                gap = bench.rng.randrange(before_first)
                at = ROWS * (len(bench.slots) - 1) - length - gap
                firsts.append(bench.slots[-1].frame.tick)
            else:
                at = ROWS * (len(bench.slots) - 3) + bench.rng.randrange(2 * ROWS)
        resets.append((at, length))
    bench.add_frames(4)
    return resets, firsts, stopped


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_core_resets(dut):
    """Core resets of one to four edges in traffic, just before a frame's first row and
    soon after a stop at the aligner, in the head and middle roles. Frames clear of the
    resets go out whole, a frame that starts right after a reset is dropped and
    counted, and stopped frames never go out."""
    for offset, (role, name) in enumerate(((ROLE_HEAD, "head"), (ROLE_MIDDLE, "middle"))):
        bench = LinkTxBench(dut, SEED + 30 + offset, role=role, position=5)
        await bench.start()
        bench.add_frames(3)
        resets, firsts, stopped = short_reset_schedule(bench, SHORT_RESET_EDGES, 4)
        await bench.run(core_resets=resets)
        await bench.stop()
        complete = bench.complete_frames()
        clear = bench.frames_clear_of(resets, complete)
        lose = [tick for tick in complete if tick not in clear]
        sent, dropped = bench.check(must_send=clear, must_drop=firsts, may_lose=lose)
        assert not set(stopped) & set(sent)
        assert len(clear) >= len(resets), f"only {len(clear)} frames clear of the resets"
        dut._log.info(f"{name} role: {len(sent)} sent, {len(dropped)} dropped, "
                      f"{len(clear)} clear of {len(resets)} resets")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_tx_resets(dut):
    """Transmit resets of one to four transmit clock edges in traffic and soon after a
    stop at the aligner, in the head and middle roles. Every reset shows on the lanes,
    each is followed by IDLE or ALIGN, and frames clear of the resets go out whole."""
    for offset, (role, name) in enumerate(((ROLE_HEAD, "head"), (ROLE_MIDDLE, "middle"))):
        bench = LinkTxBench(dut, SEED + 40 + offset, role=role, position=6)
        await bench.start()
        bench.add_frames(3)
        resets, _, stopped = short_reset_schedule(bench, SHORT_RESET_EDGES, 4)
        await bench.run(tx_edge_resets=resets)
        await bench.stop()
        # A reset of n link edges covers at most n + 1 core cycles
        spans = [(at, edges + 1) for at, edges in resets]
        complete = bench.complete_frames()
        clear = bench.frames_clear_of(spans, complete)
        lose = [tick for tick in complete if tick not in clear]
        sent, dropped = bench.check(must_send=clear, may_lose=lose)
        monitor = bench.monitor
        assert len(monitor.first_after_reset) == len(resets) + 1, (
            f"{len(monitor.first_after_reset) - 1} transmit resets seen of {len(resets)}")
        for names in monitor.first_after_reset:
            assert names <= {"IDLE", "ALIGN"}, f"first column after reset {names}"
        assert not set(stopped) & set(sent)
        assert len(clear) >= len(resets), f"only {len(clear)} frames clear of the resets"
        dut._log.info(f"{name} role: {len(sent)} sent, {len(dropped)} dropped, "
                      f"{monitor.cut_by_reset} cut on the lanes")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_one_edge_core_reset_row_sweep(dut):
    """A one-edge core reset at each of rows 36 to 52 of the third frame after a restart,
    where the crossing's read pointer passes the middle of its range, with two idle frame
    periods after it. Every frame whose rows were all live is sent whole."""
    bench = LinkTxBench(dut, SEED + 50, role=ROLE_HEAD, position=1)
    await bench.start()
    resets = []
    for row in range(36, 53):
        bench.add_frames(3)
        resets.append((ROWS * (len(bench.slots) - 1) + row, 1))
        bench.add_idle(2)
    await bench.run(core_resets=resets)
    sent, dropped = bench.check()
    assert len(sent) == 2 * len(resets) and not dropped
