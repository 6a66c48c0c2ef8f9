"""Transaction-level model of one chip, with ticks as time.

We replay the accepted input beats through the input checks into the coarse delay
buffers and read them back on every sample tick. The branch filters then run over
each epoch at once, and every block of lanes is evaluated from the closed-form
table state. The aligner adds the upstream frames it is given, and the tail turns
the result into beam packets.
"""

from dataclasses import dataclass, field, replace
from typing import Optional

import numpy as np

from . import engine, farrow, lane, phasor
from .arith import rnd, sat, to_signed, wrap
from .frame import Frame
from .link import check_frame, combine, pack_frame
from .packet import build_packet
from .tables import Bank
from .tail import RESET_SCALE

ROLE_SINGLE, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL = 0, 1, 2, 3

ANTENNAS = 16
APS = 32
SLOTS = 4
BUFFER_SAMPLES = 512
INPUT_LEAD = 256
WINDOW_CENTRE = 16
START_BOUNDARIES = 3
EPOCH_MIN_LEAD = 2048
SWITCH_MARGIN = 64
H_STEP = 256
FAR_FUTURE = 384
UPSTREAM_FRAMES = 6
COUNTER_MASK = (1 << 32) - 1

COUNTER_NAMES = [
    "CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP",
    "CNT_RX_CRC", "CNT_RX_ALIGN", "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE",
    "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH", "CNT_TX_DROP", "CNT_PKT_DROP",
    "CNT_PKT_SENT", "CNT_FRAMES",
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


def samples_from_tdata(tdata):
    raw = np.frombuffer(int(tdata).to_bytes(64, "little"), dtype=np.int8)
    return raw.astype(np.int64).reshape(APS, 2)


def tdata_from_samples(samples):
    raw = np.asarray(samples, dtype=np.int64).reshape(APS * 2).astype(np.int8)
    return int.from_bytes(raw.tobytes(), "little")


def tuser(ts, flags):
    return (int(ts) & ((1 << 64) - 1)) | (int(flags) & 0xFFFF) << 64


# staged settings and events

@dataclass
class Settings:
    mode: int = 0
    coarse: np.ndarray = field(default_factory=lambda: np.zeros(ANTENNAS, dtype=np.int64))
    coefs: np.ndarray = field(default_factory=lambda: np.array(farrow.RESET_COEFS, dtype=np.int64))
    scales: np.ndarray = field(default_factory=lambda: np.full(2 * 32, RESET_SCALE, dtype=np.int64))

    @property
    def n(self):
        return 1 << self.mode

    def updated(self, mode=None, coarse=None, coefs=None, scales=None):
        out = replace(self)
        if mode is not None:
            out.mode = int(mode) & 3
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


@dataclass
class Segment:
    start: int
    end: int
    settings: Settings
    base: int
    previous_n: int
    epoch: bool


@dataclass
class BlockState:
    """Engine values that the lanes of one block use, indexed [context, antenna, slot]."""

    valid: np.ndarray
    k0: np.ndarray
    r0: np.ndarray
    w: np.ndarray
    weights: np.ndarray


class ChipModel:
    def __init__(self, role=ROLE_SINGLE, position=0, mode=0, coarse=None, coefs=None,
                 tail_scales=None, pwr_samples=1024, read_lag=0, tail_lag=64, readout_lag=64):
        self.role = role
        self.position = position
        self.initial = Settings().updated(mode, coarse, coefs, tail_scales)
        self.pwr_samples = pwr_samples

        # Latencies that the specification leaves to the design. They decide only
        # the exact cycle of epoch completion, buffer reads and aligner readouts.
        self.read_lag = read_lag
        self.tail_lag = tail_lag
        self.readout_lag = readout_lag

        self.enable_tb = None
        self.t_start = None
        self.epochs = []
        self.switches = []
        self.beats = []
        self.upstream = []
        self.rejected = []
        self.released = 0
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

    def set_coarse_delays(self, delays):
        self.initial = self.initial.updated(coarse=delays)

    def set_farrow(self, coefs):
        self.initial = self.initial.updated(coefs=coefs)

    def set_tail_scales(self, words):
        self.initial = self.initial.updated(scales=words)

    def enable(self, tb):
        """tb is the timebase value in the first cycle with ENABLE set and the timebase running."""
        self.enable_tb = tb
        self.t_start = 512 * (tb // 512 + START_BOUNDARIES)
        return self.t_start

    def _pending_epoch(self, tb):
        for epoch in self.epochs:
            if epoch.arm_tb <= tb < epoch.done_tb:
                return epoch
        return None

    def arm_epoch(self, arm_tb, tick, mode=None, coarse=None, coefs=None, tail_scales=None):
        """Arms an epoch with the given shadow values and returns whether the arm was accepted."""
        if tick % 512 or tick < arm_tb + EPOCH_MIN_LEAD or self._pending_epoch(arm_tb):
            return False
        if self.epochs and arm_tb < self.epochs[-1].arm_tb:
            raise ValueError("epochs must be armed in time order")
        previous = self.epochs[-1].settings if self.epochs else self.initial
        settings = previous.updated(mode, coarse, coefs, tail_scales)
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
        base = 0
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
        landed = None
        for switch in self.switches:
            if switch.accepted and switch.landing <= block:
                if landed is None or switch.landing >= landed.landing:
                    landed = switch
        return landed

    # input side

    def _process_input(self):
        counters = dict.fromkeys(["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS"], 0)
        writes = []
        power_sum = np.zeros(APS, dtype=np.int64)
        power_count = 0
        self.power = np.zeros(APS, dtype=np.int64)
        self.flagcnt = np.zeros(ANTENNAS, dtype=np.int64)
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

            if self.enable_tb is None or tb < self.enable_tb:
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
                samples = np.asarray(beat.samples, dtype=np.int64).reshape(APS, 2)
                flags = np.array([(beat.flags >> a) & 1 for a in range(ANTENNAS)], dtype=bool)
                index = self._index(stamp, self._segment_starts(known_at=tb))
                writes.append((tb, index, stamp, samples, flags))

                power_sum += (samples ** 2).sum(axis=1)
                power_count += 1
                if power_count == period:
                    self.power = np.minimum(power_sum, COUNTER_MASK)
                    power_sum = np.zeros(APS, dtype=np.int64)
                    power_count = 0
                self.flagcnt += flags
        return counters, writes

    def _lead_entries(self, tb, stamp, stride, pending):
        """Lead of a beat in buffer entries, old-mode samples up to a pending epoch."""
        if pending and tb < pending.tick <= stamp:
            old = self.active_settings(tb).n
            return -(-(pending.tick - tb) // old) + (stamp - pending.tick) // pending.settings.n
        return (stamp - tb) // stride

    def _read_buffers(self, segments, writes):
        """Coarse delay reads on every sample tick: values [ap, I/Q], flags and misses per antenna."""
        tags = np.full(BUFFER_SAMPLES, -1, dtype=np.int64)
        written = np.zeros(BUFFER_SAMPLES, dtype=bool)
        data = np.zeros((BUFFER_SAMPLES, APS, 2), dtype=np.int64)
        flagged = np.zeros((BUFFER_SAMPLES, ANTENNAS), dtype=bool)
        antenna_of_ap = np.repeat(np.arange(ANTENNAS), 2)
        aps = np.arange(APS)
        position = 0

        reads = []
        for segment in segments:
            n = segment.settings.n
            count = (segment.end - segment.start) // n
            values = np.zeros((count, APS, 2), dtype=np.int64)
            flags = np.zeros((count, ANTENNAS), dtype=bool)
            missing = np.zeros((count, ANTENNAS), dtype=bool)
            offsets = n * segment.settings.coarse
            for i in range(count):
                tick = segment.start + i * n
                while position < len(writes) and writes[position][0] <= tick + self.read_lag:
                    _, index, stamp, samples, beat_flags = writes[position]
                    tags[index], written[index] = stamp, True
                    data[index], flagged[index] = samples, beat_flags
                    position += 1

                stamps = tick - offsets
                index = (segment.base + (stamps - segment.start) // n) % BUFFER_SAMPLES
                present = written[index] & (tags[index] == stamps) & (stamps >= segment.start)
                missing[i] = ~present
                flags[i] = ~present | flagged[index, np.arange(ANTENNAS)]
                values[i] = np.where(present[antenna_of_ap, None], data[index[antenna_of_ap], aps], 0)
            reads.append((values, flags, missing))
        return reads

    @staticmethod
    def _filter(values, flags, coefs):
        count = values.shape[0]
        padded = np.concatenate([np.zeros((7,) + values.shape[1:], dtype=np.int64), values])
        taps = np.stack([padded[7 - k:7 - k + count] for k in range(8)], axis=-1)
        results = farrow.filter_array(coefs, taps)
        padded_flags = np.concatenate([np.ones((7, ANTENNAS), dtype=bool), flags])
        result_flags = np.zeros_like(flags)
        for k in range(8):
            result_flags |= padded_flags[7 - k:7 - k + count]
        return results, result_flags

    # engine and lanes

    def _block_state(self, segment, block):
        n = segment.settings.n
        switch = self._bank_for(block)
        shape = (n, ANTENNAS, SLOTS)
        if switch is None:
            zeros = np.zeros(shape, dtype=np.int64)
            return BlockState(np.zeros(shape, dtype=bool), zeros, zeros, zeros,
                              np.zeros(shape + (2, 2), dtype=np.int64))

        bank = switch.bank
        origin = max(switch.landing, segment.start)
        k_block = (block - origin) // (64 * n)
        beams = 4 * np.arange(n)[:, None, None] + np.arange(SLOTS)[None, None, :]
        antennas = np.broadcast_to(np.arange(ANTENNAS)[None, :, None], shape)
        beams = np.broadcast_to(beams, shape)
        fields = [getattr(bank, name)[antennas, beams] for name in ("c0", "c1", "c2", "p0", "p1")]
        tau, delta, phi = engine.state_array(*fields, np.full(shape, k_block))
        k0, r0, w, theta = engine.lane_values_array(tau, delta, phi)

        cos, sin = phasor.cordic(theta)
        gains = bank.gains.reshape(ANTENNAS, 2, 2)
        g_re = gains[None, :, None, :, 0]
        g_im = gains[None, :, None, :, 1]
        w_re, w_im = phasor.weight(cos[..., None], sin[..., None], g_re, g_im)
        weights = np.stack([w_re, w_im], axis=-1)

        # an epoch that raises N leaves the later contexts of its first block unevaluated
        evaluated = np.arange(n) < (segment.previous_n if block == segment.start and segment.epoch else n)
        valid = np.broadcast_to(evaluated[:, None, None], shape).copy()
        return BlockState(valid, k0, r0, w, weights)

    def _lanes(self, state, results, result_flags, first_sample):
        """Rows [tick, element, I/Q], counts [tick, slot] and clamps [tick] for one block."""
        n = state.k0.shape[0]
        mb = np.arange(64)[:, None, None, None]
        k, mu = lane.counter(state.k0[None], state.r0[None], state.w[None], mb)
        inside = lane.in_range(k)
        clamped = state.valid[None] & ~inside

        entry = first_sample + mb - WINDOW_CENTRE - np.clip(k, -15, 15)
        antennas = np.arange(ANTENNAS)[None, None, :, None]
        entry_flag = (entry < 0) | result_flags[np.maximum(entry, 0), antennas]
        contributing = state.valid[None] & inside & ~entry_flag

        per_antenna = results.reshape(results.shape[0], ANTENNAS, 2, 2, 4)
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

        segments = self._segments(end)
        reads = self._read_buffers(segments, writes)
        span = segments[-1].end - self.t_start
        rows = np.zeros((span, 8, 2), dtype=np.int64)
        counts = np.zeros((span, SLOTS), dtype=np.int64)
        clamps = np.zeros(span, dtype=np.int64)
        underrun = np.zeros(span, dtype=np.int64)
        self.blocks = {}

        for segment, (values, flags, missing) in zip(segments, reads):
            n = segment.settings.n
            offset = segment.start - self.t_start
            underrun[offset:offset + missing.shape[0] * n:n] = missing.sum(axis=1)
            results, result_flags = self._filter(values, flags, segment.settings.coefs)
            for block in range(segment.start, segment.end, 64 * n):
                state = self._block_state(segment, block)
                first_sample = (block - segment.start) // n
                block_rows, block_counts, block_clamps, k, mu, clamped = \
                    self._lanes(state, results, result_flags, first_sample)
                here = slice(block - self.t_start, block - self.t_start + 64 * n)
                rows[here], counts[here], clamps[here] = block_rows, block_counts, block_clamps
                self.blocks[block] = (segment, state, k, mu, clamped)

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
                tick=f, mode=settings.mode, chips=1, position=self.position,
                in_missing=bool(underrun[here].any()), rows=rows[here].copy(), count_sums=count_sums))
            self.frame_stats[f] = {"underrun": int(underrun[here].sum()), "clamp": int(clamps[here].sum())}
            counters["CNT_UNDERRUN"] += int(underrun[here].sum())
            counters["CNT_CLAMP"] += int(clamps[here].sum())
        if counters["CNT_CLAMP"]:
            self.irq_status.add("CLAMP")

        self.frames = self._align(counters)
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
        self.counters = {name: value & COUNTER_MASK for name, value in counters.items()}
        return self.frames

    def _align(self, counters):
        if self.role in (ROLE_SINGLE, ROLE_HEAD):
            return [replace(frame) for frame in self.local_frames]

        commits = sorted(self.upstream, key=lambda item: item[0])
        queue = []
        releases = []
        position = 0
        out = []
        for local in self.local_frames:
            f = local.tick
            readout = self.readout_tb(f)
            while position < len(commits) and commits[position][0] < readout:
                commit_tb, frame = commits[position]
                position += 1
                held = len(queue) + sum(1 for r in releases if r > commit_tb)
                if held >= UPSTREAM_FRAMES:
                    counters["CNT_UP_FULL"] += 1
                else:
                    queue.append(frame)

            matched = None
            while queue:
                head = queue[0]
                if head.tick < f or head.tick > f + FAR_FUTURE:
                    queue.pop(0)
                    counters["CNT_UP_STALE"] += 1
                    continue
                if head.tick == f:
                    queue.pop(0)
                    if head.mode == local.mode:
                        matched = head
                        releases.append(readout + 64)
                        counters["CNT_UP_MATCH"] += 1
                    else:
                        counters["CNT_UP_MODE"] += 1
                break

            if matched is None:
                counters["CNT_UP_MISSING"] += 1
                self.irq_status.add("UP_MISSING")
            out.append(combine(local, matched))
        return out

    def _tail(self, frame):
        settings = self.settings_at(frame.tick)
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
        out = {"context": context, "valid": valid, "clamped": bool(clamped[mb, context, antenna, slot])}
        if valid:
            weights = state.weights[context, antenna, slot]
            out.update(offset=int(k[mb, context, antenna, slot]), mu=int(mu[mb, context, antenna, slot]),
                       wx=(int(weights[0, 0]), int(weights[0, 1])), wy=(int(weights[1, 0]), int(weights[1, 1])))
        else:
            out.update(offset=None, mu=None, wx=None, wy=None)
        return out
