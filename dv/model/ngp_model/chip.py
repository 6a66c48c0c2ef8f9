"""Transaction-level model of one chip, with ticks as time.

We replay the accepted input beats through the input checks into the coarse delay
buffers and read them back on every sample tick. The branch filters then run over
each epoch at once, and every block of lanes is evaluated from the closed-form
table state. The aligner adds the upstream frames it is given, and the tail turns
the result into beam packets.
"""

import copy
from dataclasses import dataclass, field, replace
from typing import Optional

import numpy as np

from . import engine, farrow, lane, phasor, sk
from .arith import rnd, sat, to_signed, wrap
from .frame import Frame
from .link import check_frame, combine, pack_frame
from .packet import build_packet
from .tables import Bank
from .tail import RESET_SCALE, narrow_tail, output_fifo

ROLE_SINGLE, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL = 0, 1, 2, 3

ANTENNAS = 16
APS = 32
NARROW_ANTENNAS = 32
NARROW_APS = 64
FLAG_BITS = 32
FLAG_MASK = (1 << NARROW_ANTENNAS) - 1
FLAG_SHIFTS = np.arange(NARROW_ANTENNAS, dtype=np.int64)
SLOTS = 4
BUFFER_SAMPLES = 512
INPUT_LEAD = 256
WINDOW_CENTRE = 16
START_BOUNDARIES = 3
EPOCH_MIN_LEAD = 2048
SWITCH_MARGIN = 64
H_STEP = 256
FAR_FUTURE = 384
OUT_LATENCY = 111
UPSTREAM_FRAMES = 6
COUNTER_MASK = (1 << 32) - 1

COUNTER_NAMES = [
    "CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP",
    "CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE",
    "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH", "CNT_TX_DROP", "CNT_PKT_DROP",
    "CNT_PKT_SENT", "CNT_FRAMES", "CNT_BF_SAT",
]


# input beats

@dataclass
class Beat:
    """One accepted input beat. samples is [ap, I/Q]."""

    tb: int
    samples: np.ndarray
    ts: int = 0
    flags: int = 0
    last: bool = False


def antennas_of(width):
    return NARROW_ANTENNAS if width == 4 else ANTENNAS


def samples_from_tdata(tdata, width=8):
    """[ap, I/Q] of one beat: 32 APs of 8 bits, or 64 APs with I and Q in the nibbles of a byte."""
    raw = np.frombuffer(int(tdata).to_bytes(64, "little"), dtype=np.uint8).astype(np.int64)
    if width == 4:
        nibbles = np.stack([raw & 0xF, raw >> 4], axis=-1)
        return nibbles - ((nibbles & 8) << 1)
    return (raw - ((raw & 0x80) << 1)).reshape(APS, 2)


def tdata_from_samples(samples, width=8):
    samples = np.asarray(samples, dtype=np.int64)
    if width == 4:
        samples = samples.reshape(NARROW_APS, 2) & 0xF
        raw = (samples[:, 0] | samples[:, 1] << 4).astype(np.uint8)
    else:
        raw = samples.reshape(APS * 2).astype(np.int8)
    return int.from_bytes(raw.tobytes(), "little")


def width_of_samples(samples):
    return 4 if np.asarray(samples).size == 2 * NARROW_APS else 8


def tuser(ts, flags):
    """TUSER of a beat. Flags of antennas 16 to 31 are carried with 8-bit input too, which ignores them."""
    return (int(ts) & ((1 << 64) - 1)) | (int(flags) & ((1 << FLAG_BITS) - 1)) << 64


# lane pairs

def lane_sources(width):
    """Antenna served by lane pair (a, s): a, or with 4-bit input a + 16 for slots 2 and 3."""
    source = np.repeat(np.arange(ANTENNAS)[:, None], SLOTS, axis=1)
    if width == 4:
        source[:, 2:] += ANTENNAS
    return source


def lane_beams(width, n):
    """Beam of lane pair (a, s) in context j, indexed [j, a, s]."""
    contexts = np.arange(n)[:, None, None]
    slots = np.arange(SLOTS)[None, None, :]
    if width == 4:
        return 2 * contexts + slots % 2
    return 4 * contexts + slots


def beams_of(width, mode):
    return (2 if width == 4 else 4) << mode


# staged settings and events

@dataclass
class Settings:
    mode: int = 0
    coarse: np.ndarray = field(default_factory=lambda: np.zeros(ANTENNAS, dtype=np.int64))
    coefs: np.ndarray = field(default_factory=lambda: np.array(farrow.RESET_COEFS, dtype=np.int64))
    scales: np.ndarray = field(default_factory=lambda: np.full(2 * 32, RESET_SCALE, dtype=np.int64))
    width: int = 8
    sk_ctrl: sk.Ctrl = field(default_factory=sk.Ctrl)

    @property
    def n(self):
        return 1 << self.mode

    @property
    def antennas(self):
        return antennas_of(self.width)

    @property
    def delays(self):
        """Coarse delays of the antennas of this width; entries never written are 0."""
        out = np.zeros(NARROW_ANTENNAS, dtype=np.int64)
        out[:len(self.coarse)] = self.coarse[:NARROW_ANTENNAS]
        return out[:self.antennas]

    def updated(self, mode=None, coarse=None, coefs=None, scales=None, width=None, sk_ctrl=None):
        out = replace(self)
        if sk_ctrl is not None:
            out.sk_ctrl = sk.Ctrl.of(sk_ctrl)
        if mode is not None:
            out.mode = int(mode) & 3
        if width is not None:
            if width not in (4, 8):
                raise ValueError(f"input width {width}")
            out.width = width
        if coarse is not None:
            out.coarse = np.asarray(coarse, dtype=np.int64) & 0xFF
        if coefs is not None:
            values = np.asarray(coefs, dtype=np.int64).reshape(4, 8)
            out.coefs = to_signed(values & 0x3FFFF, 18)
        if scales is not None:
            out.scales = np.asarray(scales, dtype=np.int64) & 0x1FFFFF
        return out


@dataclass
class Epoch:
    arm_tb: int
    tick: int
    settings: Settings
    done_tb: int


@dataclass
class Switch:
    arm_tb: int
    tick: int
    bank: Bank
    accepted: bool = False
    landing: Optional[int] = None
    late: bool = False
    # carried across a stop, with the landing and lateness of the run before
    carried: bool = False


@dataclass
class Segment:
    start: int
    end: int
    settings: Settings
    base: int
    previous_n: int
    epoch: bool


@dataclass
class Upstream:
    """An upstream frame that holds a slot from its first column to its verdict."""

    verdict_tb: int
    frame: Frame
    start_tb: Optional[int] = None
    commits: bool = True
    free_tb: Optional[int] = None


@dataclass
class BlockState:
    """Engine values that the lanes of one block use, indexed [context, antenna, slot]."""

    valid: np.ndarray
    k0: np.ndarray
    r0: np.ndarray
    w: np.ndarray
    weights: np.ndarray
    source: np.ndarray = None


class UpstreamBuffer:
    """Slots, commit queue and background purge of the upstream buffer, cycle by cycle.

    A slot freed in a cycle can be taken from the next one. The purge and a readout
    start see the queue as it stood at the end of the previous cycle.
    """

    def __init__(self, upstream, counters):
        self.items = []
        self.starts = []
        self.add(upstream)
        self.allocated = []
        self.verdicts = []
        self.queue = []
        self.counters = counters
        self.cycle = None
        self.next = None

    def add(self, upstream):
        """Frames that reach the buffer later, as (verdict_tb, frame) or Upstream."""
        for item in upstream:
            item = item if isinstance(item, Upstream) else Upstream(*item)
            start = item.verdict_tb if item.start_tb is None else item.start_tb
            self.items.append(replace(item, start_tb=start, free_tb=None))
            self.starts.append(self.items[-1])
        self.starts.sort(key=lambda item: item.start_tb)

    def carried(self, counters, shift=0):
        """A copy for the next run that counts into counters, with its cycles moved by shift."""
        out = copy.copy(self)
        out.counters = None
        out = copy.deepcopy(out)
        out.counters = counters
        for item in out.items:
            item.start_tb += shift
            item.verdict_tb += shift
            if item.free_tb is not None:
                item.free_tb += shift
        if out.cycle is not None:
            out.cycle += shift
        return out

    def _outside(self, frame, n):
        return frame.tick < n or frame.tick > n + FAR_FUTURE

    def _held(self, cycle):
        return sum(1 for item in self.allocated if item.free_tb is None or item.free_tb > cycle)

    def _events(self, cycle, purge):
        if purge and self.queue and self._outside(self.queue[0].frame, self.next):
            self.queue.pop(0).free_tb = cycle + 1
            self.counters["CNT_UP_STALE"] += 1
        while self.starts and self.starts[0].start_tb <= cycle:
            item = self.starts.pop(0)
            if self._held(cycle) >= UPSTREAM_FRAMES:
                self.counters["CNT_UP_FULL"] += 1
                continue
            self.allocated.append(item)
            self.verdicts.append(item)
            self.verdicts.sort(key=lambda entry: entry.verdict_tb)
        while self.verdicts and self.verdicts[0].verdict_tb <= cycle:
            item = self.verdicts.pop(0)
            if item.commits:
                self.queue.append(item)
            else:
                item.free_tb = cycle + 1

    def idle(self, until, scheduled):
        """Every cycle before until without a readout start, as while the datapath is stopped.

        The purge compares the head with scheduled(cycle), the frame of the next readout
        start that the schedule would make at or after that cycle.
        """
        cycle = self.cycle
        if cycle is None:
            cycle = min([item.start_tb for item in self.starts[:1]] + [until])
        while cycle < until:
            self.next = scheduled(cycle)
            self._events(cycle, purge=True)
            cycle += 1
        self.cycle = cycle

    def _advance(self, until):
        """Every cycle before until, skipping those in which nothing can happen."""
        cycle = self.cycle
        while cycle < until:
            self._events(cycle, purge=True)
            upcoming = [until]
            if self.starts:
                upcoming.append(self.starts[0].start_tb)
            if self.verdicts:
                upcoming.append(self.verdicts[0].verdict_tb)
            if self.queue and self._outside(self.queue[0].frame, self.next):
                upcoming.append(cycle + 1)
            cycle = max(cycle + 1, min(upcoming))
        self.cycle = until

    def readout(self, tick, cycle, mode, width=8):
        """Readout start of local frame tick in cycle. Returns the matched frame or None."""
        if self.cycle is None:
            first = [item.start_tb for item in self.starts[:1]]
            self.cycle = min(first + [cycle])
            self.next = tick
        self._advance(cycle)
        self.next = tick + 64

        matched = None
        if self.queue:
            head = self.queue[0]
            if head.frame.tick == tick:
                self.queue.pop(0)
                if head.frame.mode == mode and head.frame.width == width:
                    matched = head.frame
                    head.free_tb = cycle + 64
                    self.counters["CNT_UP_MATCH"] += 1
                else:
                    head.free_tb = cycle + 1
                    self.counters["CNT_UP_MODE"] += 1
            elif self._outside(head.frame, tick):
                self.queue.pop(0).free_tb = cycle + 1
                self.counters["CNT_UP_STALE"] += 1

        # starts and verdicts of the readout cycle come after the readout has looked
        self._events(cycle, purge=False)
        self.cycle = cycle + 1
        return matched


class ChipModel:
    def __init__(self, role=ROLE_SINGLE, position=0, mode=0, coarse=None, coefs=None,
                 tail_scales=None, pwr_samples=1024, read_lag=0, tail_lag=None, readout_lag=64,
                 align_lag=None, out_lag=None, width=8, lane_lag=None):
        self.role = role
        self.position = position
        self.initial = Settings().updated(mode, coarse, coefs, tail_scales, width)
        self.pwr_samples = pwr_samples

        # Latencies that the specification leaves to the design. They decide only
        # the exact cycle of buffer reads and aligner readouts.
        self.read_lag = read_lag
        self.readout_lag = readout_lag

        # The lanes check the offset of tick t at TB t + lane_lag, and a stop cuts the
        # clamps there rather than at the aligner
        self.lane_lag = readout_lag if lane_lag is None else lane_lag

        # Row t leaves the aligner at TB t + H + align_lag, and the packet of frame f
        # can be presented from TB f + H + out_lag (OUT_LATENCY).
        self.align_lag = readout_lag if align_lag is None else align_lag
        self.out_lag = out_lag

        # A row is in the tail scaling stage in the cycle it leaves the aligner, so an
        # epoch E is pending up to TB E + H + align_lag and ends in the next cycle.
        self.tail_lag = self.align_lag + 1 if tail_lag is None else tail_lag
        self.stop_tb = None
        self.idle_until = None
        self.loaded = False
        self.previous = None
        self.carried_bank = None
        self.mac_ready = None
        self.mac_until = None
        self.fifo_lag = None

        self.enable_tb = None
        self.t_start = None
        self.buffer_base = 0
        self.carried_writes = []
        self.epochs = []
        self.switches = []
        self.beats = []
        self.upstream = []
        self.upstream_buffer = None
        self.carried_buffer = None
        self.rejected = []
        self.released = 0
        self.sk_bounds = sk.BoundWrites()
        self.sk_arms = []
        self.sk_carried = None
        self.link_events = dict.fromkeys(["CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_TX_DROP"], 0)

    # configuration

    @property
    def hold(self):
        return H_STEP * self.position

    def set_role(self, role, position=0):
        self.role = role
        self.position = position

    def set_pwr_samples(self, beats):
        self.pwr_samples = beats

    def set_mode(self, mode):
        self.initial = self.initial.updated(mode=mode)

    def set_width(self, width):
        """CTRL.WIDTH, which only changes while the datapath is stopped."""
        self.initial = self.initial.updated(width=width)

    def set_coarse_delays(self, delays):
        self.initial = self.initial.updated(coarse=delays)

    def set_farrow(self, coefs):
        self.initial = self.initial.updated(coefs=coefs)

    def set_tail_scales(self, words):
        self.initial = self.initial.updated(scales=words)

    def set_sk_ctrl(self, value):
        """SK_CTRL as a word, a Ctrl or (enable, m), written while the timebase is not running."""
        self.initial = self.initial.updated(sk_ctrl=value)

    def write_sk_bounds(self, tb, r_low=None, r_high=None, floor=None):
        """Writes of SK_R_LOW, SK_R_HIGH and SK_FLOOR whose handshake comes at TB tb."""
        self.sk_bounds.write(tb, r_low, r_high, floor)

    def arm_sk_capture(self, tb, ap, tick):
        """SK_CAP_ARM with SK_CAP_SEL ap and SK_CAP_TICK tick, its handshake at TB tb."""
        self.sk_arms.append((tb + 1, int(ap) & (sk.APS - 1), int(tick)))

    def enable(self, tb):
        """tb is the timebase value in the first cycle with ENABLE set and the timebase running."""
        self.enable_tb = tb
        self.t_start = 512 * (tb // 512 + START_BOUNDARIES)
        return self.t_start

    def stop(self, tb, idle_until=None, load=False):
        """tb is the TB value in the first cycle with ENABLE clear, or, with load, the value
        the old timebase would have had in the first cycle after a timebase load.

        With idle_until, the upstream buffer goes on discarding by the schedule while
        stopped, up to that TB, which is when its counters are read. Without it the model
        follows the buffer only up to the stop. A load ends a pending epoch at tb, so
        arm the epochs first.
        """
        self.stop_tb = tb
        self.idle_until = idle_until
        self.loaded = load
        if load:
            self.epochs = [replace(epoch, done_tb=tb) if epoch.arm_tb < tb < epoch.done_tb else epoch
                           for epoch in self.epochs]

    def restarted(self, tb, width=None):
        """The next run after stop(): same role, active settings, bank and counters, enabled at tb.

        Call it after run(). The returned model adds this run's counters to its own. The
        coarse delay buffers keep their entries. An epoch that was pending at the stop ends
        by the schedule, whether or not the chip was started again by then, and so does a
        pending table switch, which the start then rebases. The upstream buffer keeps its
        slots and queue, and discards by the schedule up to the start. Upstream frames given
        to either run reach it at their own cycles. After a timebase load tb is the loaded
        value, the buffer's cycles move to the new timebase, and the run starts with the
        shadow values of an epoch that the load ended. A new width applies to the next
        run, and buffer entries of the other width read as missing.
        """
        assert self.stop_tb is not None and hasattr(self, "counters"), "stop and run the model first"
        assert self.loaded or self.idle_until is None or self.idle_until <= tb, "the buffer was followed past the start"
        settings = self.active_settings(self.stop_tb).updated(width=width)
        model = ChipModel(role=self.role, position=self.position, pwr_samples=self.pwr_samples,
                          read_lag=self.read_lag, tail_lag=self.tail_lag, readout_lag=self.readout_lag,
                          align_lag=self.align_lag, out_lag=self.out_lag, lane_lag=self.lane_lag)
        model.initial = settings
        landed = self._bank_for(self.stop_tb - 1)
        model.carried_bank = landed.bank if landed is not None else None
        model.previous = self
        model.sk_bounds = sk.BoundWrites(list(self.sk_bounds.writes))
        model.sk_carried = self._sk_carried(settings.width)
        t_start = model.enable(tb)
        if self.upstream_buffer is not None:
            model.carried_buffer = self.upstream_buffer.carried(None, tb - self.stop_tb if self.loaded else 0)

        # The buffer index runs on across the start as across an epoch, so a beat written
        # before the stop keeps its entry.
        model.buffer_base = self._index(t_start, self._segment_starts())
        model.carried_writes = self.carried_writes + self.writes

        # Tags run on while stopped, so a pending epoch keeps the end it had. Until then the
        # active values are those at the stop, and data from tag E on uses the shadows.
        for epoch in self.epochs:
            if epoch.arm_tb <= self.stop_tb < epoch.done_tb:
                model.epochs.append(replace(epoch, settings=epoch.settings.updated(width=settings.width)))

        # The engine follows the schedule while stopped, so a switch not landed by the stop
        # keeps its block. One that lands before T_START is rebased there by _block_state.
        for switch in self.switches:
            if switch.accepted and switch.landing >= self.stop_tb:
                model.switches.append(replace(switch, carried=True))
        return model

    def counters_at(self, tb):
        """Counters at TB tb while stopped, with the upstream buffer's discards up to tb. Call it after run()."""
        assert self.stop_tb is not None and self.stop_tb <= tb, "the model must be stopped by tb"
        assert self.idle_until is None or self.idle_until <= tb, "the buffer was followed past tb"
        counters = dict(self.counters)
        if self.upstream_buffer is not None:
            buffer = self.upstream_buffer.carried(dict.fromkeys(COUNTER_NAMES, 0))
            buffer.idle(tb, self._scheduled_frame)
            for name, value in buffer.counters.items():
                counters[name] = (counters[name] + value) & COUNTER_MASK
        return counters

    def pending_at(self, tb):
        """Whether an epoch and a table switch are pending at TB tb, as STATUS shows them. Call it after run()."""
        epoch = self._pending_epoch(tb) is not None
        switch = any(s.accepted and s.arm_tb <= tb < self._evaluation_start(s.landing) for s in self.switches)
        return epoch, switch

    def set_mac_ready(self, ready, until=None, fifo_lag=None):
        """TREADY of the MAC by TB, so that the output FIFO decides which packets go.

        Packets whose last beat is taken before until count in CNT_PKT_SENT. fifo_lag
        places the fit check of frame f at TB f + H + fifo_lag, by default when its first
        row leaves the aligner.
        """
        assert self.out_lag is not None, "the FIFO needs out_lag"
        self.mac_ready = ready
        self.mac_until = until
        self.fifo_lag = self.align_lag if fifo_lag is None else fifo_lag

    def _running(self, tb):
        return self.enable_tb is not None and self.enable_tb <= tb and (self.stop_tb is None or tb < self.stop_tb)

    def _pending_epoch(self, tb):
        for epoch in self.epochs:
            if epoch.arm_tb <= tb < epoch.done_tb:
                return epoch
        return None

    def arm_epoch(self, arm_tb, tick, mode=None, coarse=None, coefs=None, tail_scales=None, sk_ctrl=None):
        """Arms an epoch with the given shadow values and returns whether the arm was accepted."""
        if tick % 512 or tick < arm_tb + EPOCH_MIN_LEAD or self._pending_epoch(arm_tb):
            return False
        if self.epochs and arm_tb < self.epochs[-1].arm_tb:
            raise ValueError("epochs must be armed in time order")
        previous = self.epochs[-1].settings if self.epochs else self.initial
        settings = previous.updated(mode, coarse, coefs, tail_scales, sk_ctrl=sk_ctrl)
        self.epochs.append(Epoch(arm_tb, tick, settings, tick + self.hold + self.tail_lag))
        return True

    def arm_switch(self, arm_tb, tick, bank):
        """Arms a table switch. Acceptance and landing are resolved by run(), see switches."""
        if self.switches and arm_tb < self.switches[-1].arm_tb:
            raise ValueError("switches must be armed in time order")
        self.switches.append(Switch(arm_tb, tick, bank))

    def add_beat(self, beat):
        self.beats.append(beat)

    def add_beats(self, beats):
        self.beats.extend(beats)

    def add_upstream(self, frame, commit_tb=None):
        """Commits an upstream frame. Without commit_tb it arrives just before its own readout."""
        if commit_tb is None:
            commit_tb = self.readout_tb(frame.tick) - 1
        self.upstream.append((commit_tb, frame))

    def receive(self, columns, commit_tb=None):
        """A frame off the link: committed when its CRC and header pass, else counted in CNT_RX_CRC.

        Returns the reason for a rejection, or None.
        """
        frame, reason = check_frame(columns, self.position)
        if reason is None:
            self.add_upstream(frame, commit_tb)
        else:
            self.rejected.append((frame, reason))
        return reason

    def add_link_events(self, align_losses=0, overflows=0, tx_drops=0, released=0):
        """Link events that the model does not derive itself, from the lane-level model or the test.

        released counts frames cut short by an ALIGN column, which CNT_RX_CRC counts too.
        """
        self.released += released
        self.link_events["CNT_RX_ALIGN"] += align_losses
        self.link_events["CNT_RX_LANE_OVF"] += overflows
        self.link_events["CNT_TX_DROP"] += tx_drops

    def readout_tb(self, frame_tick):
        return frame_tick + self.hold + self.readout_lag

    def add_upstream_span(self, frame, start_tb, verdict_tb, commits=True):
        """An upstream frame whose first column reaches the buffer at start_tb and its verdict at
        verdict_tb. A frame that does not commit holds its slot until the verdict."""
        self.upstream.append(Upstream(verdict_tb, frame, start_tb, commits))

    # settings in force

    def settings_at(self, tick):
        """Settings in force for data tagged tick."""
        settings = self.initial
        for epoch in self.epochs:
            if epoch.tick <= tick:
                settings = epoch.settings
        return settings

    def active_settings(self, tb):
        """Active register values at timebase value tb."""
        settings = self.initial
        for epoch in self.epochs:
            if epoch.done_tb <= tb:
                settings = epoch.settings
        return settings

    def _segment_starts(self, known_at=None):
        starts = [(self.t_start, self.settings_at(self.t_start), False)]
        for epoch in self.epochs:
            if epoch.tick > self.t_start and (known_at is None or epoch.arm_tb <= known_at):
                starts.append((epoch.tick, epoch.settings, True))
        out = []
        base = self.buffer_base
        for n, (start, settings, is_epoch) in enumerate(starts):
            if n:
                previous_start, previous, _ = starts[n - 1]
                base = (base + (start - previous_start) // previous.n) % BUFFER_SAMPLES
            out.append((start, settings, base, is_epoch))
        return out

    def _segments(self, end):
        starts = self._segment_starts()
        segments = []
        for n, (start, settings, base, is_epoch) in enumerate(starts):
            if start >= end:
                break
            stop = starts[n + 1][0] if n + 1 < len(starts) else -(-end // 512) * 512
            previous_n = starts[n - 1][1].n if n else settings.n
            segments.append(Segment(start, stop, settings, base, previous_n, is_epoch))
        return segments

    @staticmethod
    def _index(stamp, starts):
        chosen = starts[0]
        for entry in starts:
            if entry[0] <= stamp:
                chosen = entry
        start, settings, base, _ = chosen
        return (base + (stamp - start) // settings.n) % BUFFER_SAMPLES

    # table switches

    def _block_after(self, tick):
        n = self.settings_at(tick).n
        return -(-tick // (64 * n)) * 64 * n

    def _evaluation_start(self, block):
        return block - 64 * self.settings_at(block - 1).n

    def _resolve_switches(self):
        pending_until = None
        for switch in self.switches:
            if switch.carried:
                pending_until = self._evaluation_start(switch.landing)
                continue
            switch.accepted = pending_until is None or switch.arm_tb >= pending_until
            if not switch.accepted:
                continue
            block = self._block_after(switch.tick)
            first = block
            while switch.arm_tb > self._evaluation_start(block) - SWITCH_MARGIN:
                block += 64 * self.settings_at(block).n
            switch.landing = block
            switch.late = block != first
            pending_until = self._evaluation_start(block)

    def _bank_for(self, block):
        landed = None if self.carried_bank is None else Switch(None, None, self.carried_bank, True, -1 << 80)
        for switch in self.switches:
            if switch.accepted and switch.landing <= block:
                if landed is None or switch.landing >= landed.landing:
                    landed = switch
        return landed

    # input side

    def _process_input(self):
        counters = dict.fromkeys(["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"], 0)
        writes = []
        power_sum = np.zeros(NARROW_APS, dtype=np.int64)
        power_count = 0
        self.power = np.zeros(NARROW_APS, dtype=np.int64)
        self.flagcnt = np.zeros(NARROW_ANTENNAS, dtype=np.int64)
        if self.previous is not None:
            # An integration carries on across a stop, but the first written
            # beat of the other width starts a new one
            if self.previous.initial.width == self.initial.width:
                power_sum, power_count = self.previous.power_state
                power_sum = power_sum.copy()
            self.power = self.previous.power.copy()
            self.flagcnt = self.previous.flagcnt.copy()
        period = max(1, min(int(self.pwr_samples) & 0x1FFFF, 65536))

        first = True
        for beat in self.beats:
            tb = beat.tb
            if first:
                ts = int(beat.ts)
                pending = self._pending_epoch(tb)
                if pending and ts >= pending.tick:
                    stride = pending.settings.n
                else:
                    stride = self.active_settings(tb).n
                index_in_frame = 0
            stamp = ts + index_in_frame * stride
            index_in_frame += 1
            first = bool(beat.last)

            if not self._running(tb):
                continue
            pending = self._pending_epoch(tb)
            if ts % stride:
                counters["CNT_IN_TS"] += 1
            elif pending and ts < pending.tick <= stamp:
                counters["CNT_IN_TS"] += 1
            elif stamp < tb:
                counters["CNT_IN_LATE"] += 1
            elif self._lead_entries(tb, stamp, stride, pending) >= INPUT_LEAD:
                counters["CNT_IN_EARLY"] += 1
            else:
                width = self.initial.width
                samples = np.zeros((NARROW_APS, 2), dtype=np.int64)
                samples[:2 * antennas_of(width)] = self._decode(beat.samples, width)
                flags = ((int(beat.flags) & FLAG_MASK) >> FLAG_SHIFTS & 1).astype(bool)
                flags[antennas_of(width):] = False
                index = self._index(stamp, self._segment_starts(known_at=tb))
                writes.append((tb, index, stamp, samples, flags, width))

                power_sum += (samples ** 2).sum(axis=1)
                power_count += 1
                if power_count == period:
                    # POWER of the APs that only 4-bit input has keeps its value with 8-bit input
                    aps = 2 * antennas_of(width)
                    self.power[:aps] = np.minimum(power_sum[:aps], COUNTER_MASK)
                    power_sum = np.zeros(NARROW_APS, dtype=np.int64)
                    power_count = 0
                self.flagcnt += flags
        self.power_state = (power_sum, power_count)
        return counters, writes

    @staticmethod
    def _decode(samples, width):
        """Samples of a beat as the given width reads its TDATA."""
        given = width_of_samples(samples)
        if given == width:
            return np.asarray(samples, dtype=np.int64).reshape(2 * antennas_of(width), 2)
        return samples_from_tdata(tdata_from_samples(samples, given), width)

    def _lead_entries(self, tb, stamp, stride, pending):
        """Lead of a beat in buffer entries, old-mode samples up to a pending epoch."""
        if pending and tb < pending.tick <= stamp:
            old = self.active_settings(tb).n
            return -(-(pending.tick - tb) // old) + (stamp - pending.tick) // pending.settings.n
        return (stamp - tb) // stride

    def _read_buffers(self, segments, writes):
        """Coarse delay reads on every sample tick: values [ap, I/Q], flags and misses per antenna.

        A read at tick t sees every write that the design has made by t + read_lag,
        taken in order, so it finds in its entry the last such write. We find it for
        all reads of a segment at once, from the writes sorted by entry."""
        history = list(self.carried_writes) + list(writes)
        total = len(history)
        entry = np.array([w[1] for w in history] + [-1], dtype=np.int64)
        tag = np.array([w[2] for w in history] + [-1], dtype=np.int64)
        width = np.array([w[5] for w in history] + [0], dtype=np.int64)
        data = np.zeros((total + 1, NARROW_APS, 2), dtype=np.int64)
        flagged = np.zeros((total + 1, NARROW_ANTENNAS), dtype=bool)
        for position, (_, _, _, samples, beat_flags, _) in enumerate(history):
            data[position], flagged[position] = samples, beat_flags

        # A write is made once every write before it is due. Row total is a
        # blank entry that no read matches.
        times = np.array([w[0] for w in writes], dtype=np.int64)
        due = np.maximum.accumulate(times) if writes else times
        carried = len(self.carried_writes)
        order = np.lexsort((np.arange(total), entry[:total]))
        keys = entry[order] * (total + 1) + order
        made = carried

        reads = []
        for segment in segments:
            n = segment.settings.n
            count = (segment.end - segment.start) // n
            antennas = segment.settings.antennas
            antenna_of_ap = np.repeat(np.arange(antennas), 2)
            aps = np.arange(2 * antennas)
            ticks = segment.start + n * np.arange(count, dtype=np.int64)
            seen = carried + np.searchsorted(due, ticks + self.read_lag, side="right")
            seen = np.maximum(np.maximum.accumulate(seen), made) if count else seen
            if count:
                made = int(seen[-1])

            stamps = ticks[:, None] - n * segment.settings.delays[None, :]
            index = (segment.base + (stamps - segment.start) // n) % BUFFER_SAMPLES
            found = np.searchsorted(keys, index * (total + 1) + seen[:, None], side="left") - 1
            last = np.append(order, total)[found]
            last = np.where(entry[last] == index, last, total)
            present = (last < total) & (tag[last] == stamps) & (stamps >= segment.start) \
                & (width[last] == segment.settings.width)
            missing = ~present
            flags = missing | flagged[last, np.arange(antennas)]
            values = np.where(present[:, antenna_of_ap, None], data[last[:, antenna_of_ap], aps], 0)
            reads.append((values, flags, missing))
        return reads

    @staticmethod
    def _filter(values, flags, coefs, width=8):
        """Branch outputs [sample, ap, I/Q, branch] on the 20-bit scale, their flags per antenna,
        and the saturated 4-bit outputs per sample."""
        count = values.shape[0]
        padded = np.concatenate([np.zeros((7,) + values.shape[1:], dtype=np.int64), values])
        taps = np.stack([padded[7 - k:7 - k + count] for k in range(8)], axis=-1)
        padded_flags = np.concatenate([np.ones((7, flags.shape[1]), dtype=bool), flags])
        result_flags = np.zeros_like(flags)
        for k in range(8):
            result_flags |= padded_flags[7 - k:7 - k + count]
        if width != 4:
            return farrow.filter_array(coefs, taps), result_flags, np.zeros(count, dtype=np.int64)

        # APs 2a + pol and 2a + pol + 32 are the low and high nibbles of filter 2a + pol
        half = values.shape[1] // 2
        high_sum, low_sum = farrow.split_sums(coefs, taps[:, half:], taps[:, :half])
        narrow, saturated = farrow.narrow_half(np.concatenate([low_sum, high_sum], axis=1))
        ap_flags = np.repeat(result_flags, 2, axis=1)
        counted = saturated.any(axis=(2, 3)) & ~ap_flags
        return farrow.expand(narrow), result_flags, counted.sum(axis=1)

    # engine and lanes

    def _block_state(self, segment, block):
        n = segment.settings.n
        width = segment.settings.width
        switch = self._bank_for(block)
        shape = (n, ANTENNAS, SLOTS)
        source = lane_sources(width)
        if switch is None:
            zeros = np.zeros(shape, dtype=np.int64)
            return BlockState(np.zeros(shape, dtype=bool), zeros, zeros, zeros,
                              np.zeros(shape + (2, 2), dtype=np.int64), source)

        bank = switch.bank.as_width(width)
        origin = max(switch.landing, segment.start)
        k_block = (block - origin) // (64 * n)
        beams = np.broadcast_to(lane_beams(width, n), shape)
        antennas = np.broadcast_to(source[None], shape)
        fields = [getattr(bank, name)[antennas, beams] for name in ("c0", "c1", "c2", "p0", "p1")]
        tau, delta, phi = engine.state_array(*fields, np.full(shape, k_block))
        k0, r0, w, theta = engine.lane_values_array(tau, delta, phi)

        cos, sin = phasor.cordic(theta)
        gains = bank.gains.reshape(-1, 2, 2)[source]
        g_re = gains[None, ..., 0]
        g_im = gains[None, ..., 1]
        w_re, w_im = phasor.weight(cos[..., None], sin[..., None], g_re, g_im)
        weights = np.stack([w_re, w_im], axis=-1)

        # an epoch that raises N leaves the later contexts of its first block unevaluated
        evaluated = np.arange(n) < (segment.previous_n if block == segment.start and segment.epoch else n)
        valid = np.broadcast_to(evaluated[:, None, None], shape).copy()
        return BlockState(valid, k0, r0, w, weights, source)

    def _lanes(self, state, results, result_flags, first_sample):
        """Rows [tick, element, I/Q], counts [tick, slot] and clamps [tick] for one block."""
        n = state.k0.shape[0]
        mb = np.arange(64)[:, None, None, None]
        k, mu = lane.counter(state.k0[None], state.r0[None], state.w[None], mb)
        inside = lane.in_range(k)
        clamped = state.valid[None] & ~inside

        entry = first_sample + mb - WINDOW_CENTRE - np.clip(k, -15, 15)
        antennas = state.source[None, None]
        entry_flag = (entry < 0) | result_flags[np.maximum(entry, 0), antennas]
        contributing = state.valid[None] & inside & ~entry_flag

        per_antenna = results.reshape(results.shape[0], -1, 2, 2, 4)
        v = per_antenna[np.maximum(entry, 0), antennas]
        mu = mu[..., None, None]
        a2 = sat(v[..., 2] + rnd(v[..., 3] * mu, 16), 20)
        a1 = sat(v[..., 1] + rnd(a2 * mu, 16), 20)
        y = sat(v[..., 0] + rnd(a1 * mu, 16), 20)

        w_re = state.weights[None, ..., 0]
        w_im = state.weights[None, ..., 1]
        y_i, y_q = y[..., 0], y[..., 1]
        z_i = sat(rnd(y_i * w_re - y_q * w_im, 17), 16)
        z_q = sat(rnd(y_i * w_im + y_q * w_re, 17), 16)
        z = np.stack([z_i, z_q], axis=-1) * contributing[..., None, None]

        sums = wrap(z.sum(axis=2), 24)
        rows = sums.reshape(64 * n, 8, 2)
        counts = contributing.sum(axis=2).reshape(64 * n, SLOTS)
        clamps = clamped.sum(axis=(2, 3)).reshape(64 * n)
        return rows, counts, clamps, k, mu[..., 0, 0], clamped

    # run

    def run(self, end):
        """Computes every whole frame from T_START up to tick end."""
        if self.t_start is None:
            raise ValueError("the chip was never enabled")
        self._resolve_switches()
        counters = dict.fromkeys(COUNTER_NAMES, 0)
        input_counters, writes = self._process_input()
        counters.update(input_counters)
        self.irq_status = {name for name, counter in
                           [("IN_LATE", "CNT_IN_LATE"), ("IN_EARLY", "CNT_IN_EARLY"), ("IN_TS", "CNT_IN_TS")]
                           if counters[counter]}
        if any(s.late for s in self.switches if s.accepted):
            self.irq_status.add("SWITCH_LATE")
        counters["CNT_RX_CRC"] = len(self.rejected) + self.released
        counters.update(self.link_events)
        for name, counter in (("RX_CRC", "CNT_RX_CRC"), ("RX_ALIGN", "CNT_RX_ALIGN"), ("TX_DROP", "CNT_TX_DROP")):
            if counters[counter]:
                self.irq_status.add(name)

        self.writes = writes
        segments = self._segments(end)
        reads = self._read_buffers(segments, writes)
        reads = self._sk_flags(segments, reads)
        span = segments[-1].end - self.t_start
        rows = np.zeros((span, 8, 2), dtype=np.int64)
        counts = np.zeros((span, SLOTS), dtype=np.int64)
        clamps = np.zeros(span, dtype=np.int64)
        underrun = np.zeros(span, dtype=np.int64)
        bf_sat = np.zeros(span, dtype=np.int64)
        self.blocks = {}

        for segment, (values, flags, missing) in zip(segments, reads):
            n = segment.settings.n
            offset = segment.start - self.t_start
            underrun[offset:offset + missing.shape[0] * n:n] = missing.sum(axis=1)
            results, result_flags, saturated = self._filter(values, flags, segment.settings.coefs,
                                                            segment.settings.width)
            bf_sat[offset:offset + missing.shape[0] * n:n] = saturated
            for block in range(segment.start, segment.end, 64 * n):
                state = self._block_state(segment, block)
                first_sample = (block - segment.start) // n
                block_rows, block_counts, block_clamps, k, mu, clamped = \
                    self._lanes(state, results, result_flags, first_sample)
                here = slice(block - self.t_start, block - self.t_start + 64 * n)
                rows[here], counts[here], clamps[here] = block_rows, block_counts, block_clamps
                self.blocks[block] = (segment, state, k, mu, clamped)

        if self.stop_tb is not None:
            underrun[max(0, self.stop_tb - self.read_lag - self.t_start):] = 0
            bf_sat[max(0, self.stop_tb - self.read_lag - self.t_start):] = 0
            clamps[max(0, self.stop_tb - self.lane_lag - self.t_start):] = 0

        self.tick_counts = counts
        self.tick_clamps = clamps
        self.local_frames = []
        self.frame_stats = {}
        for f in range(self.t_start, end - 63, 64):
            here = slice(f - self.t_start, f - self.t_start + 64)
            settings = self.settings_at(f)
            n = settings.n
            beams = 4 * (np.arange(f, f + 64) % n)[:, None] + np.arange(SLOTS)[None, :]
            count_sums = np.bincount(beams.ravel(), weights=counts[here].ravel(), minlength=32).astype(np.int64)
            self.local_frames.append(Frame(
                tick=f, mode=settings.mode, chips=1, position=self.position, width=settings.width,
                in_missing=bool(underrun[here].any()), rows=rows[here].copy(), count_sums=count_sums))
            self.frame_stats[f] = {"underrun": int(underrun[here].sum()), "clamp": int(clamps[here].sum()),
                                   "bf_sat": int(bf_sat[here].sum())}
            counters["CNT_UNDERRUN"] += int(underrun[here].sum())
            counters["CNT_BF_SAT"] += int(bf_sat[here].sum())
            counters["CNT_CLAMP"] += int(clamps[here].sum())
        if counters["CNT_CLAMP"]:
            self.irq_status.add("CLAMP")
        if self.sk.final_report.irq:
            self.irq_status.add("SK_FLAG")

        self.frames = self._align(counters)
        self.cut_frame = None
        if self.stop_tb is not None:
            emitted = [f for f in self.frames if f.tick + 63 + self.hold + self.align_lag < self.stop_tb]
            cut = self.frames[len(emitted):len(emitted) + 1]
            self.cut_frame = cut[0] if cut and cut[0].tick + self.hold + self.align_lag < self.stop_tb else None
            # CNT_UP_MISSING counts local-only frames sent, and a frame cut by the stop is never sent. A
            # frame with upstream sums carries the upstream's flag, and was never counted.
            counters["CNT_UP_MISSING"] -= sum(1 for frame in self.frames[len(emitted):]
                                              if frame.up_missing and frame.chips == 1)
            self.frames = emitted
        self.sat_cnt = np.zeros(64, dtype=np.int64)
        self.packets = []
        self.link_frames = []
        self.link_ticks = []
        for frame in self.frames:
            counters["CNT_FRAMES"] += 1
            if self.role in (ROLE_SINGLE, ROLE_TAIL):
                frame.samples, saturated = self._tail(frame)
                self.sat_cnt += saturated
                self.frame_stats[frame.tick]["sat"] = saturated
                self.packets.append(build_packet(frame))
                counters["CNT_PKT_SENT"] += 1
            else:
                self.link_frames.append(pack_frame(frame))
                self.link_ticks.append(frame.tick)
        self.sat_cnt &= COUNTER_MASK
        self._stopped_tail()
        self._output_fifo(counters)
        self._add_previous(counters)
        self.counters = {name: value & COUNTER_MASK for name, value in counters.items()}
        return self.frames

    def _add_previous(self, counters):
        """Counters, SAT_CNT and IRQ_STATUS carry over from the run before a restart."""
        if self.previous is None:
            return
        for name in COUNTER_NAMES:
            counters[name] += self.previous.counters[name]
        self.sat_cnt = (self.sat_cnt + self.previous.sat_cnt) & COUNTER_MASK
        self.irq_status |= self.previous.irq_status

    def _stopped_tail(self):
        """Rows of the frame cut by a stop that were scaled before it still count in SAT_CNT."""
        frame = self.cut_frame
        if frame is None or self.role not in (ROLE_SINGLE, ROLE_TAIL):
            return
        rows = min(64, self.stop_tb - (frame.tick + self.hold + self.align_lag))
        partial = replace(frame, rows=np.where(np.arange(64)[:, None, None] < rows, frame.rows, 0))
        self.sat_cnt = (self.sat_cnt + self._tail(partial)[1]) & COUNTER_MASK

    def _output_fifo(self, counters):
        """Packets dropped by the output FIFO and packets taken by the MAC, given its TREADY.

        packets keeps a packet for every frame, and packet_frames lists the frames sent.
        """
        self.packet_times = {}
        if self.mac_ready is None or self.role not in (ROLE_SINGLE, ROLE_TAIL):
            return
        arrivals = [(frame.tick, frame.tick + self.hold + self.fifo_lag) for frame in self.frames]
        times = output_fifo(arrivals, self.mac_ready, self.hold + self.out_lag, self.mac_until)
        kept = [n for n, frame in enumerate(self.frames) if times[frame.tick] is not None]
        self.dropped = [frame.tick for frame in self.frames if times[frame.tick] is None]
        self.packet_frames = [self.frames[n] for n in kept]
        self.packet_times = {tick: value for tick, value in times.items() if value is not None}
        counters["CNT_PKT_DROP"] = len(self.dropped)
        counters["CNT_PKT_SENT"] = sum(1 for value in self.packet_times.values() if value[1] is not None)
        if self.dropped:
            self.irq_status.add("PKT_DROP")

    def _align(self, counters):
        if self.role in (ROLE_SINGLE, ROLE_HEAD):
            return [replace(frame) for frame in self.local_frames]

        if self.carried_buffer is None:
            buffer = UpstreamBuffer(self.upstream, counters)
        else:
            # Until the run's first readout the next readout's frame is T_START
            buffer = self.carried_buffer.carried(counters)
            buffer.add(self.upstream)
            buffer.idle(self.enable_tb, self._scheduled_frame)
            buffer.next = self.t_start
        self.upstream_buffer = buffer
        out = []
        for local in self.local_frames:
            f = local.tick
            readout = self.readout_tb(f)
            if self.stop_tb is not None and readout >= self.stop_tb:
                break
            matched = buffer.readout(f, readout, local.mode, local.width)

            if matched is None:
                counters["CNT_UP_MISSING"] += 1
                self.irq_status.add("UP_MISSING")
            out.append(combine(local, matched))

        if self.stop_tb is not None and self.idle_until is not None:
            buffer.idle(self.idle_until, self._scheduled_frame)
        return out

    def _scheduled_frame(self, tb):
        """Frame of the first readout start the schedule makes at or after TB tb."""
        return -(-(tb - self.hold - self.readout_lag) // 64) * 64

    def _tail(self, frame):
        settings = self.settings_at(frame.tick)
        if frame.width == 4:
            return narrow_tail(frame.rows, frame.tick, settings.n, settings.scales)
        n = settings.n
        ticks = np.arange(frame.tick, frame.tick + 64)
        slots = np.arange(8) // 2
        pols = np.arange(8) % 2
        scale_index = 2 * (4 * (ticks % n)[:, None] + slots[None, :]) + pols[None, :]
        words = settings.scales[scale_index][..., None]
        multiplier, shift = words & 0xFFFF, (words >> 16) & 0x1F
        scaled = rnd(frame.rows * multiplier, shift)
        samples = sat(scaled, 8)
        saturated = (samples != scaled).any(axis=-1)
        per_index = np.bincount(scale_index.ravel(), weights=saturated.ravel(), minlength=64)
        return samples, per_index.astype(np.int64)

    # spectral-kurtosis flagging

    def _sk_clears(self):
        """Read ticks of the epochs at which the active SK_CTRL changes.

        With a stop we keep only those whose read comes before the stop cycle, because
        the flags carried into the next run already hold them and the next run clears
        at the later ones.
        """
        clears = []
        previous = self.initial.sk_ctrl
        after = self.sk_carried["cleared_before"] if self.sk_carried else None
        for epoch in self.epochs:
            read_tb = epoch.tick + self.read_lag
            if epoch.settings.sk_ctrl != previous and (after is None or read_tb >= after) \
                    and (self.stop_tb is None or read_tb < self.stop_tb):
                clears.append(epoch.tick)
            previous = epoch.settings.sk_ctrl
        return clears

    def _sk_flags(self, segments, reads):
        """Runs the SK unit on the reads and ORs its flags into theirs, as the coarse delay read does."""
        carried = self.sk_carried or {}
        self.sk = sk.SkUnit(self.sk_bounds, self.read_lag, self.stop_tb, carried.get("flags"),
                            carried.get("report"), self.sk_arms, carried.get("arm"))
        runs = []
        for index, (segment, (values, flags, _)) in enumerate(zip(segments, reads)):
            runs.append(sk.Run(segment.start, segment.settings.n, segment.settings.width, segment.settings.sk_ctrl,
                               values, flags, segment.end, index + 1 < len(segments)))
        self.sk.evaluate(runs, self._sk_clears())
        out = []
        for run, (values, flags, missing) in zip(runs, reads):
            out.append((values, flags | self.sk.flags_for(run), missing))
        return out

    def _sk_carried(self, width):
        """SK flags, report and pending capture that the next run starts from. A new width clears the flags."""
        flags = self.sk.final_flags.copy()
        report = self.sk.final_report.copy()
        if width != self.initial.width:
            flags[:] = False
            report.flagged[:] = False
        return {"flags": flags, "report": report, "arm": self.sk.final_arm, "cleared_before": self.stop_tb}

    def sk_registers(self, tb):
        """SK registers and IRQ_STATUS.SK_FLAG as a read whose ar handshake comes at TB tb sees them.

        Exact from the start of this run up to what run() simulated, reports included."""
        out = self.sk.report_at(tb).registers()
        out["SK_CTRL_ACTIVE"] = self.active_settings(tb).sk_ctrl.word
        return out

    # probe

    def probe(self, antenna, slot, tick):
        """What lane pair (antenna, slot) uses at tick, as the probe registers capture it."""
        segment_block = None
        for block, entry in self.blocks.items():
            n = entry[0].settings.n
            if block <= tick < block + 64 * n:
                segment_block = block
                break
        if segment_block is None:
            raise ValueError(f"tick {tick} was not simulated")
        segment, state, k, mu, clamped = self.blocks[segment_block]
        n = segment.settings.n
        context = tick % n
        mb = (tick - context - segment_block) // n
        valid = bool(state.valid[context, antenna, slot])
        width = segment.settings.width
        out = {"context": context, "valid": valid, "clamped": bool(clamped[mb, context, antenna, slot]),
               "source": int(state.source[antenna, slot]),
               "beam": int(lane_beams(width, n)[context, 0, slot])}
        if valid:
            weights = state.weights[context, antenna, slot]
            out.update(offset=int(k[mb, context, antenna, slot]), mu=int(mu[mb, context, antenna, slot]),
                       wx=(int(weights[0, 0]), int(weights[0, 1])), wy=(int(weights[1, 0]), int(weights[1, 1])))
        else:
            out.update(offset=None, mu=None, wx=None, wy=None)
        return out
