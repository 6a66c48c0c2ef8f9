"""Lane driver, monitor, channel model and frame decoder of the four-lane link."""

import random
import zlib
from collections import deque
from dataclasses import dataclass, field

import ngp_cover

LANES = 4
LANE_BITS = 128
LANE_MASK = (1 << LANE_BITS) - 1
COLUMN_MASK = (1 << (LANES * LANE_BITS)) - 1
DATA_COLUMNS = 50
PAYLOAD_COLUMNS = 48
SEQUENCE_WINDOW = 128
MAX_SKEW = 32
ALIGN_INTERVAL = 64

IDLE_CODE = 0x07
ALIGN_CODE = 0x78
IDLE = (IDLE_CODE, 1)


# lane words

def align_word(lane, sequence):
    sequence &= 0xFF
    return ALIGN_CODE | (lane & 0xFF) << 8 | sequence << 16 | (~sequence & 0xFF) << 24


def align_column(sequence):
    return [(align_word(lane, sequence), 1) for lane in range(LANES)]


def idle_column():
    return [IDLE] * LANES


def data_column(column):
    return [((int(column) >> (LANE_BITS * lane)) & LANE_MASK, 0) for lane in range(LANES)]


def join_words(words):
    return sum((int(word) & LANE_MASK) << (LANE_BITS * lane) for lane, word in enumerate(words))


def classify(word, ctrl):
    """Returns ("IDLE",), ("ALIGN", lane, sequence) or ("DATA",)."""
    if not ctrl:
        return ("DATA",)
    if word == IDLE_CODE:
        return ("IDLE",)
    sequence = (word >> 16) & 0xFF
    if word >> 32 == 0 and word & 0xFF == ALIGN_CODE and (word >> 24) & 0xFF == ~sequence & 0xFF:
        return ("ALIGN", (word >> 8) & 0xFF, sequence)
    return ("DATA",)


def classify_on_lane(word, ctrl, lane):
    """As classify, with an ALIGN word whose index names another lane read as data."""
    kind = classify(word, ctrl)
    return ("DATA",) if kind[0] == "ALIGN" and kind[1] != lane else kind


def is_idle(entry):
    return entry is not None and entry[1] and entry[0] == IDLE_CODE


def behind(sequence, other):
    """True when sequence is behind other, compared within a window of 128 modulo 256."""
    return 0 < (other - sequence) % 256 < SEQUENCE_WINDOW


# frames

@dataclass
class LinkFrame:
    """One frame as the lanes carried it, with its fields and checks."""

    sequence: int
    columns: list
    start: int = None
    tick: int = 0
    mode: int = 0
    chips: int = 0
    up_missing: bool = False
    in_missing: bool = False
    position: int = 0
    width: int = 8
    reserved_zero: bool = True
    count_sums: list = field(default_factory=list)
    crc: int = 0
    crc_ok: bool = False

    def __post_init__(self):
        header, trailer = self.columns[0], self.columns[-1]
        self.tick = header & ((1 << 64) - 1)
        self.mode = (header >> 64) & 0x3
        self.chips = (header >> 66) & 0x1F
        self.up_missing = bool((header >> 71) & 1)
        self.in_missing = bool((header >> 72) & 1)
        self.position = (header >> 73) & 0xF
        self.width = 4 if (header >> 77) & 1 else 8
        self.reserved_zero = header >> 78 == 0
        self.count_sums = [(trailer >> (15 * beam)) & 0x7FFF for beam in range(32)]
        self.crc = (trailer >> 480) & 0xFFFFFFFF
        self.crc_ok = self.crc == frame_crc(self.columns)

    def header_valid(self, position):
        """The receiver's header rule for a chip at position."""
        return self.reserved_zero and 1 <= self.chips <= 15 and self.position == position - 1

    def to_model(self):
        from ngp_model.link import unpack_frame
        return unpack_frame(self.columns)


def frame_crc(columns):
    """zlib CRC-32 over the header, payload and the first 60 bytes of the trailer."""
    data = b"".join(int(c).to_bytes(64, "little") for c in columns[:-1])
    return zlib.crc32(data + int(columns[-1]).to_bytes(64, "little")[:60])


def with_crc(columns):
    """The columns with the trailer's CRC field filled in."""
    columns = [int(c) for c in columns]
    trailer = columns[-1] & ~(0xFFFFFFFF << 480)
    columns[-1] = trailer | frame_crc(columns[:-1] + [trailer]) << 480
    return columns


# receiver

class LaneReceiver:
    """Lane FIFOs, alignment search and frame assembly of the link receiver, cycle by cycle.

    Feed it one entry per lane and link cycle, (word, ctrl) or None for no valid
    word. In each cycle it first removes words, then writes the cycle's words.
    While aligned it pops at most one word per lane. While searching, a lane skips
    instead. A skip drops the head and every data word behind it up to the lane's
    next ALIGN word (or all the lane holds), and the lane then shows no head for
    two cycles while its head refills.
    fifo_words=None gives FIFOs without limit, which suits a plain decoder.
    """

    QUIET_CYCLES = 256
    REFILL_CYCLES = 2

    def __init__(self, fifo_words=128, position=None):
        self.fifo_words = fifo_words
        self.position = position
        self.fifos = [deque() for _ in range(LANES)]
        self.quiet = [0] * LANES
        self.refill_until = [0] * LANES
        self.aligned = False
        self.frame = None
        self.sequence = None
        self.cycle = 0
        self.frames = []
        self.committed = []
        self.rejected = []
        self.released = []
        self.align_columns = []
        self.align_losses = []
        self.overflows = []
        self.quiet_flushes = []
        self.skips = []

    @property
    def counters(self):
        return {"CNT_RX_CRC": len(self.rejected) + len(self.released), "CNT_RX_ALIGN": len(self.align_losses),
                "CNT_RX_LANE_OVF": len(self.overflows)}

    def reset(self):
        for fifo in self.fifos:
            fifo.clear()
        self.quiet = [0] * LANES
        self.refill_until = [0] * LANES
        self.aligned = False
        self.frame = None

    def feed(self, entries):
        self.cycle += 1
        if self.aligned:
            self._take()
        else:
            self._search()
        self._write(entries)

    def feed_columns(self, columns):
        for entries in columns:
            self.feed(entries)

    def _heads(self):
        return [classify_on_lane(*fifo[0], lane) if fifo else None for lane, fifo in enumerate(self.fifos)]

    def _search_heads(self):
        return [None if self.cycle <= self.refill_until[lane] else head for lane, head in enumerate(self._heads())]

    def _skip(self, lane):
        fifo = self.fifos[lane]
        dropped = 1
        fifo.popleft()
        while fifo and classify_on_lane(*fifo[0], lane)[0] != "ALIGN":
            fifo.popleft()
            dropped += 1
        self.refill_until[lane] = self.cycle + self.REFILL_CYCLES
        self.skips.append((self.cycle, lane, dropped))

    def _lose(self, what):
        self.align_losses.append((self.cycle, what))
        ngp_cover.receiver_event("alignment loss")
        if self.frame:
            ngp_cover.alignment_loss_mid_frame(True)
        self.frame = None
        self.aligned = False

    def _write(self, entries):
        overflow = False
        for lane, entry in enumerate(entries):
            if entry is None or is_idle(entry):
                self.quiet[lane] += 1
                if self.quiet[lane] == self.QUIET_CYCLES:
                    if self.fifos[lane]:
                        self.quiet_flushes.append((self.cycle, lane))
                    self.fifos[lane].clear()
                continue
            self.quiet[lane] = 0
            if self.fifo_words is not None and len(self.fifos[lane]) >= self.fifo_words:
                overflow = True
            self.fifos[lane].append((int(entry[0]), int(entry[1])))
        if overflow:
            for fifo in self.fifos:
                fifo.clear()
            self.overflows.append(self.cycle)
            ngp_cover.receiver_event("lane overflow")
            if self.aligned:
                self._lose("overflow")

    def _search(self):
        heads = self._search_heads()
        aligns = {lane: head[2] for lane, head in enumerate(heads) if head is not None and head[0] == "ALIGN"}
        if len(aligns) == LANES and len(set(aligns.values())) == 1:
            self.aligned = True
            self._take()
            return

        # data heads skip first, behind lanes only when every lane shows a head
        data = [lane for lane, head in enumerate(heads) if head is not None and head[0] != "ALIGN"]
        if data:
            for lane in data:
                self._skip(lane)
            return
        if len(aligns) < LANES:
            return
        late = [lane for lane in range(LANES) if any(behind(aligns[lane], other) for other in aligns.values())]
        for lane in late:
            self._skip(lane)

    def _take(self):
        if not all(self.fifos):
            return
        heads = [fifo[0] for fifo in self.fifos]
        kinds = self._heads()
        aligns = [kind for kind in kinds if kind[0] == "ALIGN"]
        if aligns and (len(aligns) < LANES or len({kind[2] for kind in aligns}) > 1):
            self._lose([kind[0] for kind in kinds])
            return
        if not aligns and self.frame is None:
            self._lose("data outside a frame")
            return
        for fifo in self.fifos:
            fifo.popleft()
        if aligns:
            if self.frame:
                self.released.append((self.cycle, self.sequence, len(self.frame)))
            self.sequence = aligns[0][2]
            self.align_columns.append((self.cycle, self.sequence))
            self.frame = []
            return
        self.frame.append(join_words(word for word, _ in heads))
        if len(self.frame) == DATA_COLUMNS:
            frame = LinkFrame(self.sequence, self.frame, start=self.cycle)
            self.frame = None
            self.frames.append(frame)
            if frame.crc_ok and (self.position is None or frame.header_valid(self.position)):
                self.committed.append(frame)
            else:
                self.rejected.append(frame)
                ngp_cover.receiver_event("CRC" if not frame.crc_ok else "header")


# transmit stream check

class ColumnChecker:
    """Checks the columns of one transmitter, cycle by cycle, and decodes its frames.

    Each entry fed is the monitored lanes of one link cycle. The checker expects
    whole columns (all lanes valid or none), correct ALIGN words with one sequence
    number that steps by one, ALIGN at least every 64 cycles, frames back to back
    and only IDLE between them. The first ALIGN column is due within 64 cycles of
    the first cycle fed, or of the first cycle after restart().
    """

    def __init__(self, align_interval=ALIGN_INTERVAL):
        self.align_interval = align_interval
        self.cycle = 0
        self.frames = []
        self.errors = []
        self.idle_columns = 0
        self.align_columns = 0
        self.data_columns = 0
        self.valid_cycles = 0
        self.sequence = None
        self.last_align = None
        self.longest_gap = 0
        self.frame = None
        self.frame_start = None
        self.origin = 0
        self.cover = None

    def error(self, message):
        self.errors.append(f"link cycle {self.cycle}: {message}")

    def feed(self, entries):
        self.cycle += 1
        valid = [entry is not None for entry in entries]
        if not any(valid):
            self._gap()
            return
        if not all(valid):
            self.error(f"lane valid {''.join(str(int(v)) for v in valid)}, not a whole column")
            self._gap()
            return
        self.valid_cycles += 1
        kinds = [classify(*entry) for entry in entries]
        names = {kind[0] for kind in kinds}

        if names == {"ALIGN"}:
            lanes = [kind[1] for kind in kinds]
            sequences = {kind[2] for kind in kinds}
            if lanes != list(range(LANES)):
                self.error(f"ALIGN lane indices {lanes}")
            if len(sequences) > 1:
                self.error(f"ALIGN sequence numbers {[kind[2] for kind in kinds]} differ")
            sequence = kinds[0][2]
            if self.sequence is not None and sequence != (self.sequence + 1) % 256:
                self.error(f"ALIGN sequence {sequence} after {self.sequence}")
            self.sequence = sequence
            self._note_align()
            if self.frame:
                self.error(f"frame from link cycle {self.frame_start} cut after {len(self.frame)} data columns")
            self.frame = []
            self.frame_start = self.cycle
            self.align_columns += 1
        elif names == {"IDLE"}:
            self.idle_columns += 1
            if self.frame:
                self.error(f"IDLE after {len(self.frame)} data columns of a frame")
            self.frame = None
        elif names == {"DATA"} and all(not entry[1] for entry in entries):
            self.data_columns += 1
            if self.frame is None:
                self.error("data column outside a frame")
            else:
                self.frame.append(join_words(entry[0] for entry in entries))
                if len(self.frame) == DATA_COLUMNS:
                    self.frames.append(LinkFrame(self.sequence, self.frame, start=self.frame_start))
                    self.frame = None
                    if self.cover is not None:
                        self.cover(self.frames[-1])
        else:
            self.error(f"mixed column {[kind[0] for kind in kinds]}, ctrl {[entry[1] for entry in entries]}")
            self.frame = None
        self._check_interval()

    def _gap(self):
        if self.frame:
            self.error(f"no valid column after {len(self.frame)} data columns of a frame")
        self._check_interval()

    def _note_align(self):
        if self.last_align is not None:
            self.longest_gap = max(self.longest_gap, self.cycle - self.last_align)
        self.last_align = self.cycle

    def _check_interval(self):
        since = self.origin if self.last_align is None else self.last_align
        if self.cycle - since == self.align_interval + 1:
            self.error(f"no ALIGN column since link cycle {since}")

    def restart(self):
        """Forgets the sequence and ALIGN timing, as in a transmitter reset. The next cycle counts as the first."""
        self.sequence = None
        self.last_align = None
        self.frame = None
        self.origin = self.cycle


# model-side transmitter

class FrameSource:
    """Columns of a transmitter fed from the model: frames back to back, IDLE and ALIGN between.

    next_column() returns the four lane entries of one link cycle.
    """

    def __init__(self, align_every=ALIGN_INTERVAL, sequence=0):
        self.align_every = align_every
        self.sequence = sequence
        self.queue = deque()
        self.current = deque()
        self.since_align = align_every
        self.cycle = 0
        self.starts = {}
        self.sent = []
        self.started = None

    def send(self, columns, tag=None):
        """Queues one frame given as its 50 data columns. tag names it in starts and sent."""
        columns = [int(c) & COLUMN_MASK for c in columns]
        if len(columns) != DATA_COLUMNS:
            raise ValueError(f"a frame has {DATA_COLUMNS} data columns, got {len(columns)}")
        self.queue.append((columns, tag))

    @property
    def idle(self):
        return not self.queue and not self.current

    def _align(self):
        column = align_column(self.sequence)
        self.sequence = (self.sequence + 1) % 256
        self.since_align = 1
        return column

    def next_column(self):
        self.cycle += 1
        self.started = None
        if self.current:
            self.since_align += 1
            return data_column(self.current.popleft())
        if self.queue:
            columns, tag = self.queue.popleft()
            self.current.extend(columns)
            self.starts[tag] = self.cycle
            self.started = tag
            self.sent.append((tag, self.sequence, self.cycle))
            return self._align()
        if self.since_align >= self.align_every:
            return self._align()
        self.since_align += 1
        return idle_column()


# channel

@dataclass
class Fault:
    kind: str
    lane: int
    index: int
    length: int = 1
    bit: int = 0
    word: int = 0
    frame: object = None
    offset: int = 0


class LaneChannel:
    """Four lanes from a transmitter to a receiver, with skew, jitter and faults.

    The transmitter side is either pushed, one column per transmitter cycle
    (push), or pulled from a source with next_column() at a rate ppm above the
    receiver's. The receiver side takes one entry per lane and receiver cycle
    (next_column). Each lane holds its words in its own queue, whose depth is kept
    at its skew plus a small base by inserting and deleting IDLE words, as a PCS
    does for rate matching. Faults are placed by the index of the transmitter
    column they hit.
    """

    BASE_DEPTH = 2

    def __init__(self, seed=0, skew=None, source=None, ppm=0.0, bubble_rate=0.0, idle_rate=0.0,
                 max_skew=MAX_SKEW):
        self.random = random.Random(seed)
        if skew is None:
            skew = [self.random.randint(0, max_skew) for _ in range(LANES)]
        self.skew = list(skew)
        self.source = source
        self.ratio = 1.0 + ppm * 1e-6
        self.phase = 0.0
        self.bubble_rate = bubble_rate
        self.idle_rate = idle_rate
        self.max_skew = max_skew
        self.queues = [deque() for _ in range(LANES)]
        self.pushed = 0
        self.faults = []
        self.dark = [0] * LANES
        self.inserted_idles = [0] * LANES
        self.deleted_idles = [0] * LANES
        self.bubbles = [0] * LANES
        self.applied = []
        self.ber = 0.0
        self.skew_sampled = False

    # faults
    #
    # A fault hits the word of transmitter column index on one lane. With frame
    # given instead, index counts from the ALIGN column of the frame that the
    # source sent with that tag (1 is the header, 50 the trailer).

    def _add(self, kind, lane, index, frame, **values):
        fault = Fault(kind, lane, index, **values)
        if frame is not None:
            fault.frame = frame
            fault.offset = index
            fault.index = None
        self.faults.append(fault)
        return fault

    def flip(self, lane, index, bit, frame=None):
        """Flips bit (0 to 127, or 128 for the control bit) of one word."""
        return self._add("flip", lane, index, frame, bit=bit)

    def drop(self, lane, index, length=1, frame=None):
        """Loses length words of one lane (a slip back)."""
        return self._add("drop", lane, index, frame, length=length)

    def repeat(self, lane, index, frame=None):
        """Sends one word twice on one lane (a slip forward)."""
        return self._add("repeat", lane, index, frame)

    def insert(self, lane, index, word=None, ctrl=0, frame=None):
        """Puts an extra word before one word of one lane."""
        word = self.random.getrandbits(LANE_BITS) if word is None else word
        return self._add("insert", lane, index, frame, word=word, bit=ctrl)

    def darken(self, lane, cycles):
        """The lane carries no valid word for the next cycles receiver cycles."""
        self.dark[lane] = max(self.dark[lane], cycles)

    def set_skew(self, lane, skew):
        self.skew[lane] = skew
        self.skew_sampled = False

    # transmitter side

    def frame_started(self, tag):
        """Places the faults of the frame tag, whose ALIGN column is the next one pushed."""
        for fault in self.faults:
            if fault.index is None and fault.frame == tag:
                fault.index = self.pushed + fault.offset

    def push(self, entries):
        index = self.pushed
        self.pushed += 1
        for lane, entry in enumerate(entries):
            if entry is None:
                continue
            words = [(int(entry[0]), int(entry[1]))]
            original = classify(*words[0])[0]
            for fault in self.faults:
                if fault.lane != lane or fault.index is None \
                        or not fault.index <= index < fault.index + fault.length:
                    continue
                self.applied.append((fault.kind, lane, index, original))
                if fault.kind == "flip":
                    word, ctrl = words[-1]
                    words[-1] = (word, ctrl ^ 1) if fault.bit == LANE_BITS else (word ^ 1 << fault.bit, ctrl)
                elif fault.kind == "drop":
                    words = []
                elif fault.kind == "repeat":
                    words = words + words[-1:]
                elif fault.kind == "insert":
                    words = [(fault.word, fault.bit)] + words
            if self.ber and words:
                word, ctrl = words[-1]
                for bit in range(LANE_BITS + 1):
                    if self.random.random() < self.ber:
                        self.applied.append(("ber", lane, index, None))
                        word, ctrl = (word, ctrl ^ 1) if bit == LANE_BITS else (word ^ 1 << bit, ctrl)
                words[-1] = (word, ctrl)
            self.queues[lane].extend(words)
        self.faults = [f for f in self.faults if f.index is None or f.index + f.length > self.pushed]

    # receiver side

    def next_column(self):
        if not self.skew_sampled:
            for lane, skew in enumerate(self.skew):
                ngp_cover.lane_skew(lane, skew - min(self.skew))
            self.skew_sampled = True
        if self.source is not None:
            self.phase += self.ratio
            while self.phase >= 1.0:
                self.phase -= 1.0
                entries = self.source.next_column()
                started = getattr(self.source, "started", None)
                if started is not None:
                    self.frame_started(started)
                self.push(entries)

        depths = [len(queue) for queue in self.queues]
        shallowest = min(depths)
        out = []
        for lane, queue in enumerate(self.queues):
            target = self.BASE_DEPTH + self.skew[lane]
            if self.dark[lane]:
                self.dark[lane] -= 1
                if queue:
                    queue.popleft()
                out.append(None)
                continue

            # rate matching: delete IDLE words above the target depth
            while len(queue) > target and is_idle(queue[0]):
                queue.popleft()
                self.deleted_idles[lane] += 1

            room = len(queue) - shallowest < self.max_skew
            if len(queue) < target or not queue:
                out.append(IDLE)
                self.inserted_idles[lane] += 1
            elif room and self.bubble_rate and self.random.random() < self.bubble_rate:
                out.append(None)
                self.bubbles[lane] += 1
            elif room and self.idle_rate and self.random.random() < self.idle_rate:
                out.append(IDLE)
                self.inserted_idles[lane] += 1
            else:
                out.append(queue.popleft())
        return out


# cocotb side

def _read_int(handle):
    text = str(handle.value)
    try:
        return int(text, 2)
    except ValueError:
        return None


class LaneDriver:
    """Drives the lane inputs of a receiver from a source with next_column(), one column per clock.

    Signals change at the falling edge, clear of the rising edge that samples them.
    While hold() is true the lanes are driven invalid and the source is not asked.
    """

    def __init__(self, clock, data, ctrl, valid, source=None, hold=None):
        self.clock = clock
        self.data = data
        self.ctrl = ctrl
        self.valid = valid
        self.source = source
        self.hold = hold
        self.cycle = 0
        self.task = None
        self.driven = None
        self.tap = None
        self.hook = None

    def start(self):
        import cocotb
        self.data.value = 0
        self.ctrl.value = 0
        self.valid.value = 0
        self.driven = (0, 0, 0)
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _drive(self, entries):
        data = ctrl = valid = 0
        for lane, entry in enumerate(entries):
            if entry is None:
                continue
            data |= (int(entry[0]) & LANE_MASK) << (LANE_BITS * lane)
            ctrl |= (int(entry[1]) & 1) << lane
            valid |= 1 << lane
        previous = self.driven
        if data != previous[0]:
            self.data.value = data
        if ctrl != previous[1]:
            self.ctrl.value = ctrl
        if valid != previous[2]:
            self.valid.value = valid
        self.driven = (data, ctrl, valid)

    async def _run(self):
        from cocotb.triggers import FallingEdge
        edge = FallingEdge(self.clock)
        quiet = [None] * LANES
        while True:
            await edge
            self.cycle += 1
            if self.hook is not None:
                self.hook(self.cycle)
            if self.source is None or (self.hold is not None and self.hold()):
                entries = quiet
            else:
                entries = self.source.next_column()
            if self.tap is not None:
                self.tap(self.cycle, entries)
            self._drive(entries)


class LaneMonitor:
    """Samples lane outputs once per clock, at the falling edge, and passes each cycle to its sinks.

    A sink is called as sink(cycle, entries) with one (word, ctrl) or None per lane.
    Cycles in which reset() is true are passed as all None and counted in reset_cycles,
    and in_reset holds that value for the sinks of the cycle.
    """

    def __init__(self, clock, data, ctrl, valid, reset=None, sinks=()):
        self.clock = clock
        self.data = data
        self.ctrl = ctrl
        self.valid = valid
        self.reset = reset
        self.sinks = list(sinks)
        self.cycle = 0
        self.reset_cycles = 0
        self.in_reset = False
        self.errors = []
        self.task = None

    def start(self):
        import cocotb
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        from cocotb.triggers import FallingEdge
        edge = FallingEdge(self.clock)
        quiet = [None] * LANES
        while True:
            await edge
            self.cycle += 1
            self.in_reset = self.reset is not None and self.reset()
            if self.in_reset:
                self.reset_cycles += 1
                entries = quiet
            else:
                valid = _read_int(self.valid)
                if valid is None:
                    self.errors.append(f"link cycle {self.cycle}: valid is {self.valid.value}")
                    valid = 0
                entries = quiet
                if valid:
                    data, ctrl = _read_int(self.data), _read_int(self.ctrl)
                    if data is None or ctrl is None:
                        self.errors.append(f"link cycle {self.cycle}: data or ctrl not 0/1 with valid {valid:04b}")
                        data, ctrl = data or 0, ctrl or 0
                    entries = [((data >> (LANE_BITS * lane)) & LANE_MASK, (ctrl >> lane) & 1)
                               if valid >> lane & 1 else None for lane in range(LANES)]
            for sink in self.sinks:
                sink(self.cycle, entries)
