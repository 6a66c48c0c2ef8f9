"""Frame builder, core-side collector and clocks of the link receiver bench."""

import random
import zlib
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

from ngp_lanes import FrameSource, LaneChannel, LaneDriver
from ngp_model import link

RX_PERIOD_PS = 2560
CORE_PERIOD_PS = 2778

ROLE_SINGLE, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL = 0, 1, 2, 3
UP_HEADER, UP_PAYLOAD, UP_TRAILER, UP_VERDICT = 0, 1, 2, 3

COLUMN_BITS = 512
COLUMN_MASK = (1 << COLUMN_BITS) - 1
PAYLOAD_COLUMNS = 48
CRC_SHIFT = 480

# A frame leaves the aligner every 64 core cycles, 69.4 link cycles
FRAME_PERIOD_LINK = 70

# Relock bound of the search model after the last fault, and the cycles the
# aligned status takes into the core
RELOCK_LINK_CYCLES = 400
SYNC_CYCLES = 3

# Link cycles by which one word fault may delay the verdict of a later frame
# at the core side (RX_FAULT_LAG of the specification)
RX_FAULT_LAG = 12


# frames, from the Link section of the interface specification

def header_column(stamp, mode=0, chips=1, up_missing=0, in_missing=0, position=0, reserved=0,
                  width=0):
    return ((stamp & ((1 << 64) - 1)) | (mode & 3) << 64 | (chips & 0x1F) << 66
            | (up_missing & 1) << 71 | (in_missing & 1) << 72 | (position & 0xF) << 73
            | (width & 1) << 77 | reserved << 78)


def frame_bytes(columns):
    """Header, payload and the first 60 trailer bytes, each column as bytes 0 to 63."""
    data = b"".join(int(c).to_bytes(64, "little") for c in columns[:-1])
    return data + int(columns[-1]).to_bytes(64, "little")[:60]


def build_frame(rng, stamp, sender, chips=None, mode=0, reserved=0, crc_error=False, width=0):
    """The 50 data columns of one frame, with a CRC from zlib."""
    chips = rng.randint(1, 15) if chips is None else chips
    columns = [header_column(stamp, mode, chips, rng.getrandbits(1), rng.getrandbits(1), sender,
                             reserved, width)]
    columns += [rng.getrandbits(COLUMN_BITS) for _ in range(PAYLOAD_COLUMNS)]
    trailer = 0
    for beam in range(32):
        trailer |= rng.getrandbits(15) << (15 * beam)
    columns.append(trailer)
    crc = zlib.crc32(frame_bytes(columns))
    # the project model computes the same CRC by its own table
    assert crc == link.crc32(frame_bytes(columns))
    if crc_error:
        crc ^= 1 << rng.randrange(32)
    columns[-1] = trailer | crc << CRC_SHIFT
    return columns


def frame_good(columns, position):
    """Receiver checks of the specification for a chip at position."""
    header = columns[0]
    chips = (header >> 66) & 0x1F
    sender = (header >> 73) & 0xF
    crc_ok = zlib.crc32(frame_bytes(columns)) == (columns[-1] >> CRC_SHIFT) & 0xFFFFFFFF
    return crc_ok and header >> 78 == 0 and 1 <= chips <= 15 and sender + 1 == position


class ScriptedSource:
    """Lane entries given cycle by cycle, then the columns of a frame source."""

    def __init__(self, source):
        self.source = source
        self.script = deque()

    def next_column(self):
        if self.script:
            return self.script.popleft()
        return self.source.next_column()


# word-level receiver model, from the Receiver section of the specification and
# the rules of the search model

IDLE_WORD = 0x07
ALIGN_CODE = 0x78
SEQ_WINDOW = 128


def decode_word(lane, word, ctrl):
    """("IDLE",), ("ALIGN", seq) or ("DATA",) for a word on a lane."""
    if ctrl and word == IDLE_WORD:
        return ("IDLE",)
    seq = (word >> 16) & 0xFF
    if ctrl and word >> 32 == 0 and word & 0xFF == ALIGN_CODE and (word >> 8) & 0xFF == lane \
            and (word >> 24) & 0xFF == ~seq & 0xFF:
        return ("ALIGN", seq)
    return ("DATA",)


class RxModel:
    """Lane FIFOs without a limit, the search and the frame checks, one word at a time.

    The outcome depends on the words alone, not on when they arrive, as long as no
    lane FIFO overflows and no lane is quiet for 256 cycles, so a bench that keeps
    to that can compare frames and counts with the design exactly.
    """

    def __init__(self, position):
        self.position = position
        self.fifos = [deque() for _ in range(4)]
        self.aligned = False
        self.place = "outside"
        self.seq = None
        self.frame = None
        self.committed = []
        self.released = 0
        self.crc_events = 0
        self.align_events = 0
        self.most_words = 0

    def feed(self, entries):
        for lane, entry in enumerate(entries):
            if entry is None:
                continue
            word, ctrl = int(entry[0]), int(entry[1])
            kind = decode_word(lane, word, ctrl)
            if kind[0] != "IDLE":
                self.fifos[lane].append((kind, word))
        self.most_words = max(self.most_words, max(len(f) for f in self.fifos))
        while self._step():
            pass

    def _pop_all(self):
        return [fifo.popleft() for fifo in self.fifos]

    def _step(self):
        if not self.aligned:
            return self._search()
        if not all(self.fifos):
            return False
        kinds = [fifo[0][0] for fifo in self.fifos]
        aligns = [kind for kind in kinds if kind[0] == "ALIGN"]
        if len(aligns) == 4 and len({kind[1] for kind in aligns}) == 1:
            self._pop_all()
            if self.place == "frame":
                self.released += 1
                self.crc_events += 1
            self.place, self.seq, self.frame = "header", aligns[0][1], None
            return True
        if not aligns and self.place != "outside":
            column = sum(word << (128 * lane) for lane, (_, word) in enumerate(self._pop_all()))
            self.frame = [column] if self.place == "header" else self.frame + [column]
            self.place = "frame"
            if len(self.frame) == 50:
                if frame_good(self.frame, self.position):
                    self.committed.append(self.frame[0] & ((1 << 64) - 1))
                else:
                    self.released += 1
                    self.crc_events += 1
                self.place, self.frame = "outside", None
            return True
        # alignment loss, the column stays for the search
        self.align_events += 1
        if self.place == "frame":
            self.released += 1
        self.place, self.frame, self.aligned = "outside", None, False
        return True

    @staticmethod
    def _skip(fifo):
        """Drops the head and every data word behind it up to the next ALIGN word."""
        fifo.popleft()
        while fifo and fifo[0][0][0] != "ALIGN":
            fifo.popleft()

    def _search(self):
        data = [fifo for fifo in self.fifos if fifo and fifo[0][0][0] != "ALIGN"]
        if data:
            for fifo in data:
                self._skip(fifo)
            return True
        if not all(self.fifos):
            return False
        seqs = [fifo[0][0][1] for fifo in self.fifos]
        if len(set(seqs)) == 1:
            self._pop_all()
            self.aligned, self.place, self.seq = True, "header", seqs[0]
            return True
        behind = [lane for lane in range(4)
                  if any(0 < (other - seqs[lane]) % 256 < SEQ_WINDOW for other in seqs)]
        for lane in behind:
            self._skip(self.fifos[lane])
        return bool(behind)


# core side

@dataclass
class Collector:
    """Rebuilds frames from the words that cross into the core, and checks their order."""

    position: int
    sent: dict = field(default_factory=dict)
    committed: list = field(default_factory=list)
    released: list = field(default_factory=list)
    flushed: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    words: int = 0
    crc_events: int = 0
    align_events: int = 0
    lane_ovf_events: int = 0
    aligned_cycles: int = 0
    open: object = None
    cycle: int = 0
    aligned_since: object = None
    unaligned_since: object = None
    longest_unaligned: int = 0
    commit_times: dict = field(default_factory=dict)

    def sample_aligned(self, aligned):
        """Longest run of core cycles without alignment, once the receiver first aligned."""
        self.cycle += 1
        if aligned:
            if self.unaligned_since is not None:
                self.longest_unaligned = max(self.longest_unaligned,
                                             self.cycle - self.unaligned_since)
            self.unaligned_since = None
            if self.aligned_since is None:
                self.aligned_since = self.cycle
        elif self.aligned_since is not None and self.unaligned_since is None:
            self.unaligned_since = self.cycle

    def error(self, message):
        if len(self.errors) < 20:
            self.errors.append(message)

    def flush(self):
        if self.open is not None:
            self.flushed.append(self.open)
        self.open = None

    def word(self, kind, seq, commit, data):
        self.words += 1
        if kind == UP_HEADER:
            if self.open is not None:
                self.error(f"header while the frame of seq {self.open['seq']} is open")
            self.open = {"seq": seq, "columns": [data]}
            return
        if self.open is None:
            self.error(f"word of kind {kind} outside a frame")
            return
        if kind in (UP_PAYLOAD, UP_TRAILER):
            if seq != self.open["seq"]:
                self.error(f"column with seq {seq} in frame of seq {self.open['seq']}")
            expected = UP_TRAILER if len(self.open["columns"]) == PAYLOAD_COLUMNS + 1 else UP_PAYLOAD
            if kind != expected:
                self.error(f"kind {kind} at column {len(self.open['columns'])}")
            self.open["columns"].append(data)
            return
        frame, self.open = self.open, None
        if seq != frame["seq"]:
            self.error(f"verdict seq {seq} for frame of seq {frame['seq']}")
        stamp = frame["columns"][0] & ((1 << 64) - 1)
        if not commit:
            self.released.append(stamp)
            return
        columns = frame["columns"]
        if len(columns) != 50:
            self.error(f"commit of a frame with {len(columns)} columns")
            return
        if not frame_good(columns, self.position):
            self.error(f"commit of frame {stamp:#x} that fails the checks")
        if self.sent.get(stamp) != columns:
            self.error(f"committed frame {stamp:#x} differs from the frame sent")
        self.committed.append(stamp)
        self.commit_times[stamp] = get_sim_time("ns")


class RxBench:
    """Clocks, resets, lane traffic and the core-side collector."""

    def __init__(self, dut, seed=1, position=2, role=ROLE_MIDDLE, skew=(0, 0, 0, 0), ppm=0.0,
                 bubble_rate=0.0, idle_rate=0.0, direct=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.position = position
        self.role = role
        self.source = FrameSource()
        self.channel = LaneChannel(seed=seed, skew=None if skew is None else list(skew),
                                   source=self.source, ppm=ppm, bubble_rate=bubble_rate,
                                   idle_rate=idle_rate)
        # direct: the source drives the lanes with no channel between, so a
        # column reaches the pins in the cycle the source gives it. The script
        # comes first, for words that differ from lane to lane.
        self.direct = direct
        self.scripted = ScriptedSource(self.source)
        self.collector = Collector(position)
        self.driver = None
        self.ready_low = 0
        self.ready_rate = 1.0
        self.core_reset_cycles = 0
        self.rx_reset_cycles = 0
        self.core_cycle = 0
        self.rx_clock = None
        self.stamp = 0
        self.frames = []

    async def start(self, core_reset=4, rx_reset=4, rx_clock=True):
        """Starts the clocks and resets. Without rx_clock the receive clock stays low and
        the receive domain keeps the state it has, as a chip whose role leaves it idle."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.rx_rst_n.value = 0 if rx_clock else 1
        dut.role.value = self.role
        dut.position.value = self.position
        dut.up_ready.value = 0
        dut.rx_valid.value = 0
        dut.rx_ctrl.value = 0
        dut.rx_data.value = 0
        dut.rx_clk.value = 0
        await Timer(1, unit="ns")
        if rx_clock:
            self.start_rx_clock()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start())
        self.core_reset_cycles = core_reset
        self.rx_reset_cycles = rx_reset if rx_clock else 0
        cocotb.start_soon(self._core_side())
        cocotb.start_soon(self._rx_reset())
        # The link runs on through a receive reset, whose words are lost
        self.driver = LaneDriver(dut.rx_clk, dut.rx_data, dut.rx_ctrl, dut.rx_valid,
                                 source=self.scripted if self.direct else self.channel)
        self.driver.start()
        await ClockCycles(dut.clk, core_reset + 8)

    async def _rx_reset(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.rx_clk)
            if self.rx_reset_cycles > 0:
                dut.rx_rst_n.value = 0
                self.rx_reset_cycles -= 1
            elif self.rx_reset_cycles == 0:
                dut.rx_rst_n.value = 1

    def start_rx_clock(self):
        self.rx_clock = Clock(self.dut.rx_clk, RX_PERIOD_PS, unit="ps")
        self.rx_clock.start()

    def stop_rx_clock(self):
        """Stops the receive clock low, for good or until start_rx_clock."""
        self.rx_clock.stop()
        self.dut.rx_clk.value = 0

    def set_rx_reset(self, active):
        """Drives the receive reset now, for a caller at the falling edge, and holds it."""
        self.rx_reset_cycles = -1 if active else 0
        self.dut.rx_rst_n.value = 0 if active else 1

    async def _core_side(self):
        dut = self.dut
        collector = self.collector
        in_reset = True
        while True:
            await FallingEdge(dut.clk)
            self.core_cycle += 1
            # The port is driven from registers, so it answers the reset that
            # the last rising edge sampled
            sampled_in_reset = in_reset
            if self.core_reset_cycles > 0:
                dut.rst_n.value = 0
                self.core_reset_cycles -= 1
                in_reset = True
            else:
                dut.rst_n.value = 1
                in_reset = False
            if self.ready_low > 0:
                self.ready_low -= 1
                ready = 0
            else:
                ready = int(self.rng.random() < self.ready_rate)
            dut.up_ready.value = ready
            await ReadOnly()
            valid = int(dut.up_valid.value)
            if sampled_in_reset and valid:
                collector.error("up_valid high after a rising edge in core reset")
            if in_reset:
                collector.flush()
                continue
            if int(dut.up_flush.value):
                collector.flush()
            if valid and ready:
                collector.word(int(dut.up_kind.value), int(dut.up_seq.value),
                               int(dut.up_commit.value), int(dut.up_data.value))
            collector.crc_events += int(dut.event_crc.value)
            collector.align_events += int(dut.event_align.value)
            collector.lane_ovf_events += int(dut.event_lane_ovf.value)
            collector.aligned_cycles += int(dut.aligned.value)
            collector.sample_aligned(int(dut.aligned.value))

    async def watch_occupancy(self):
        """Largest lane FIFO occupancy, read from the lanes' word counts."""
        self.most_words = 0
        lanes = [self.dut.dut.g_lane[lane].u_lane.count_r for lane in range(4)]
        while True:
            await FallingEdge(self.dut.rx_clk)
            self.most_words = max([self.most_words] + [int(count.value) for count in lanes])

    # traffic

    def new_frame(self, **options):
        """Builds the next frame in stamp order and remembers it as sent."""
        self.stamp += 64
        sender = options.pop("sender", self.position - 1)
        columns = build_frame(self.rng, self.stamp, sender, **options)
        self.collector.sent[self.stamp] = columns
        self.frames.append(self.stamp)
        return self.stamp, columns

    def send(self, **options):
        stamp, columns = self.new_frame(**options)
        self.source.send(columns, tag=stamp)
        return stamp

    async def send_paced(self, count, period=FRAME_PERIOD_LINK, burst_chance=0.0, **options):
        """Sends frames at the aligner's rate, now and then two back to back."""
        stamps = []
        for _ in range(count):
            stamps.append(self.send(**options))
            if self.rng.random() < burst_chance:
                stamps.append(self.send(**options))
                await ClockCycles(self.dut.rx_clk, 2 * period)
            else:
                await ClockCycles(self.dut.rx_clk, period)
        return stamps

    def verdict_lags(self):
        """Link cycles from each committed frame's ALIGN column at the source to its
        verdict at the core, by stamp."""
        period_ns = RX_PERIOD_PS / 1000
        return {stamp: time / period_ns - self.source.starts[stamp]
                for stamp, time in self.collector.commit_times.items()}

    async def drain(self, link_cycles=400):
        while not self.source.idle:
            await ClockCycles(self.dut.rx_clk, 10)
        await ClockCycles(self.dut.rx_clk, link_cycles)

    def check(self, lost=(), crc=0, align=0, lane_ovf=None, relock=RELOCK_LINK_CYCLES):
        """Every frame sent and not listed as lost is committed once, in order, and after a
        loss the receiver is aligned again within relock link cycles."""
        collector = self.collector
        assert not collector.errors, collector.errors
        if relock is not None:
            limit = relock * RX_PERIOD_PS // CORE_PERIOD_PS + SYNC_CYCLES
            assert collector.unaligned_since is None, "not aligned at the end"
            assert collector.longest_unaligned <= limit, \
                f"unaligned for {collector.longest_unaligned} core cycles, limit {limit}"
        expected = [stamp for stamp in self.frames if stamp not in set(lost)]
        assert collector.committed == expected, (
            f"committed {[hex(s) for s in collector.committed]}, "
            f"expected {[hex(s) for s in expected]}, released "
            f"{[hex(s) for s in collector.released]}, flushed {len(collector.flushed)}, events "
            f"CRC {collector.crc_events} align {collector.align_events} "
            f"overflow {collector.lane_ovf_events}")
        if crc is not None:
            assert collector.crc_events == crc, f"CRC events {collector.crc_events}, expected {crc}"
        if align is not None:
            assert collector.align_events == align, \
                f"alignment losses {collector.align_events}, expected {align}"
        if lane_ovf is not None:
            assert collector.lane_ovf_events == lane_ovf, \
                f"lane overflows {collector.lane_ovf_events}, expected {lane_ovf}"
