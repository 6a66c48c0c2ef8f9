"""Unit tests of the ingest: input checks, coarse delay buffers, power and flag counts.

The expected outcome of every beat comes from the input rules written out
below, and every buffer read is compared with the beats that were written,
with either input width."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CORE_PERIOD_PS = 2780
TICK_MASK = (1 << 64) - 1
ANTENNAS = 16
APS = 32
ANTENNAS_4BIT = 32
APS_4BIT = 64
WIDTH_8BIT = 0
WIDTH_4BIT = 1
LEAD_SAMPLES = 256
EVENT_WINDOW = 8
PWR_RESET = 1024


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def pack_tag(valid, run, restart, staged, mode, tick):
    return ((valid << 69) | (run << 68) | (restart << 67) | (staged << 66) | (mode << 64)
            | (tick & TICK_MASK))


def pack_delays(delays):
    return sum((d & 0xFF) << (8 * a) for a, d in enumerate(delays))


def pad_delays(delays):
    """Delays of all 32 antennas. A list of 16 gets antennas 16 to 31 at 255 - d, which
    8-bit input must ignore."""
    delays = list(delays)
    if len(delays) == ANTENNAS:
        delays += [255 - d for d in delays]
    assert len(delays) == ANTENNAS_4BIT
    return delays


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def ap_sample(data, p, width):
    """I and Q of AP p in an input beat, from the input beat table."""
    if width == WIDTH_4BIT:
        return signed((data >> (8 * p)) & 0xF, 4), signed((data >> (8 * p + 4)) & 0xF, 4)
    return signed((data >> (16 * p)) & 0xFF, 8), signed((data >> (16 * p + 8)) & 0xFF, 8)


def power_of(data, width):
    aps = APS_4BIT if width == WIDTH_4BIT else APS
    return [i * i + q * q for i, q in (ap_sample(data, p, width) for p in range(aps))]


def out_sample(data, p):
    return (data >> (16 * p)) & 0xFFFF


def out_flag(data, p, half):
    return (data >> (512 + 2 * p + half)) & 1


class Frame:
    """One input frame, each beat with the earliest timebase value to send it at."""

    def __init__(self, ts, send, data, flags):
        self.ts = ts
        count = len(data)
        self.beats = [{"send": send[k], "data": data[k], "flags": flags[k], "last": k == count - 1}
                      for k in range(count)]


class Expect:
    """The input rules of the specification, applied beat by beat."""

    def __init__(self):
        self.in_frame = False
        self.ts = 0
        self.stride = 1
        self.k = 0
        self.written = {}
        self.power_width = WIDTH_8BIT
        self.power_sum = [0] * APS_4BIT
        self.power_count = 0
        self.power = [0] * APS_4BIT
        self.flagcnt = [0] * ANTENNAS_4BIT
        self.counts = {"ts": 0, "late": 0, "early": 0, "write": 0}

    def lead(self, chip, stamp):
        """Lead in buffer entries, old-mode samples up to a pending epoch."""
        if chip.pending and chip.tb < chip.epoch <= stamp:
            old = 1 << chip.mode_active
            return -(-(chip.epoch - chip.tb) // old) + (stamp - chip.epoch) // self.stride
        return (stamp - chip.tb) // self.stride

    def beat(self, chip, ts, flags, data, last):
        if not self.in_frame:
            self.ts = ts
            staged = chip.pending and ts >= chip.epoch
            self.stride = 1 << (chip.mode_shadow if staged else chip.mode_active)
            self.k = 0
        stamp = self.ts + self.k * self.stride
        self.k += 1
        self.in_frame = not last

        if not chip.accept:
            return None
        if self.ts % self.stride:
            outcome = "ts"
        elif chip.pending and self.ts < chip.epoch <= stamp:
            outcome = "ts"
        elif stamp < chip.tb:
            outcome = "late"
        elif self.lead(chip, stamp) >= LEAD_SAMPLES:
            outcome = "early"
        else:
            outcome = "write"
            width = chip.width
            self.written[stamp] = (data, flags, width)
            # A beat of the other width starts a new integration
            if width != self.power_width:
                self.power_width = width
                self.power_sum = [0] * APS_4BIT
                self.power_count = 0
            for p, value in enumerate(power_of(data, width)):
                self.power_sum[p] += value
            self.power_count += 1
            if self.power_count >= max(1, chip.pwr_samples):
                aps = APS_4BIT if width == WIDTH_4BIT else APS
                self.power[:aps] = [min(v, (1 << 32) - 1) for v in self.power_sum[:aps]]
                self.power_sum = [0] * APS_4BIT
                self.power_count = 0
            antennas = ANTENNAS_4BIT if width == WIDTH_4BIT else ANTENNAS
            for a in range(antennas):
                self.flagcnt[a] += (flags >> a) & 1
        self.counts[outcome] += 1
        return outcome


class Chip:
    """The control side as the ingest sees it: timebase, epoch and schedule tags."""

    def __init__(self):
        self.running = False
        self.enabled = False
        self.tb = 0
        self.lag = 0
        self.mode_active = 0
        self.mode_shadow = 0
        self.width = WIDTH_8BIT
        self.delay_active = [0] * ANTENNAS_4BIT
        self.delay_shadow = [0] * ANTENNAS_4BIT
        self.pending = False
        self.epoch = 0
        self.epoch_done = 0
        self.t_start = None
        self.pwr_samples = PWR_RESET

    @property
    def accept(self):
        return self.running and self.enabled

    def load(self, tb, t_start):
        """The timebase reads tb in the next cycle that the bench drives."""
        self.running = True
        self.enabled = True
        self.tb = tb - 1
        self.t_start = t_start

    def arm_epoch(self, epoch, mode, delays, done_after=200):
        assert epoch % 512 == 0 and epoch >= self.tb + 2048 and not self.pending
        self.pending = True
        self.epoch = epoch
        self.mode_shadow = mode
        self.delay_shadow = pad_delays(delays)
        self.epoch_done = epoch + self.lag + done_after

    def mode_at(self, stamp):
        return self.mode_shadow if self.pending and stamp >= self.epoch else self.mode_active

    def tag(self):
        if not self.running:
            return None
        tick = self.tb - self.lag
        staged = self.pending and tick >= self.epoch
        restart = tick == self.t_start or (staged and tick == self.epoch)
        return {
            "tick": tick & TICK_MASK,
            "staged": int(staged),
            "mode": self.mode_shadow if staged else self.mode_active,
            "restart": int(restart),
            "run": int(self.enabled and tick >= self.t_start),
            "delays": list(self.delay_shadow if staged else self.delay_active),
            "width": self.width,
        }

    def advance(self):
        if self.running:
            self.tb += 1
        if self.pending and self.tb == self.epoch_done:
            self.pending = False
            self.mode_active = self.mode_shadow
            self.delay_active = list(self.delay_shadow)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.chip = Chip()
        self.expect = Expect()
        self.frames = deque()
        self.current = deque()
        self.current_ts = 0
        self.current_first = None
        self.events = deque()
        self.tags = deque()
        self.restart_in_force = None
        self.cycle = 0
        self.reads_checked = 0
        self.reads_present = 0
        self.reads_other_width = 0
        self.reads_split = 0
        self.watched = set()
        self.reads_watched = 0
        self.latency = None

    # setup

    async def start(self, clock):
        dut = self.dut
        dut.i_in_tvalid.value = 0
        dut.i_in_tdata.value = 0
        dut.i_in_tuser.value = 0
        dut.i_in_tlast.value = 0
        dut.i_width.value = self.chip.width
        dut.i_tag.value = 0
        if clock:
            Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
        self.drive_chip()
        await self.reset(4)
        self.chip.lag = read(dut.o_read_lag)
        self.latency = read(dut.o_ingest_lat)

    async def reset(self, cycles, beat_after=None, keep_running=False, hold_inputs=False):
        """Core reset, optionally with a frame that starts in the first cycle after it.

        The timebase stops at a core reset. A test of the ingest alone can
        keep it running, so that the first beat after the reset is taken.
        With hold_inputs the beat, tag and control inputs of the cycle driven
        last stay for the first reset edge, as in the chip, where the units
        that drive them are reset at that edge too."""
        dut = self.dut
        dut.i_rst_n.value = 0
        if not hold_inputs:
            self.quiet(keep_running)
        for edge in range(cycles + 1):
            await FallingEdge(dut.i_clk)
            if hold_inputs and edge == 0:
                self.quiet(keep_running)
            assert read(dut.o_in_tready) == 0, "TREADY high in reset"
            assert read(dut.o_tag) >> 69 == 0, "valid tag in reset"
            assert read(dut.o_in_late) + read(dut.o_in_early) + read(dut.o_in_ts) == 0
        dut.i_rst_n.value = 1
        self.expect = Expect()
        self.events.clear()
        self.tags.clear()
        self.current.clear()
        self.restart_in_force = None
        if beat_after is not None:
            self.frames.appendleft(beat_after)

    def quiet(self, keep_running):
        dut = self.dut
        dut.i_in_tvalid.value = 0
        dut.i_tag.value = 0
        if not keep_running:
            self.chip.running = False
            self.chip.enabled = False
        self.chip.pending = False
        self.drive_chip()

    def drive_chip(self):
        dut, chip = self.dut, self.chip
        dut.i_tb.value = chip.tb & TICK_MASK
        dut.i_accept.value = int(chip.accept)
        dut.i_epoch_pending.value = int(chip.pending)
        dut.i_epoch_tick.value = chip.epoch & TICK_MASK
        dut.i_mode_active.value = chip.mode_active
        dut.i_mode_shadow.value = chip.mode_shadow
        dut.i_width.value = chip.width
        dut.i_delay_active.value = pack_delays(chip.delay_active)
        dut.i_delay_shadow.value = pack_delays(chip.delay_shadow)
        dut.i_pwr_samples.value = chip.pwr_samples

    # stimulus

    def stream(self, first, last, lead, frame_lengths=(1, 48), skip=0.0, flag_rate=0.05):
        """In-order frames covering stamps first to last, each sent lead samples ahead.

        A beat goes out in the first free cycle at or after its stamp less the
        lead, so a faster mode's beats queue behind a slower one's. Frames end
        at the pending epoch, and stamps are skipped with probability skip."""
        rng, chip = self.rng, self.chip
        stamp = first
        while stamp <= last:
            mode = chip.mode_at(stamp)
            stride = 1 << mode
            count = rng.randint(*frame_lengths)
            if chip.pending and stamp < chip.epoch:
                count = min(count, (chip.epoch - stamp) // stride)
            count = max(1, min(count, (last - stamp) // stride + 1))
            sends = [stamp + k * stride - lead * stride for k in range(count)]
            data = [rng.getrandbits(512) for _ in range(count)]
            flags = [self.random_flags(flag_rate) for _ in range(count)]
            self.frames.append(Frame(stamp, sends, data, flags))
            stamp += count * stride
            while rng.random() < skip:
                stamp += stride

    def single_frame(self, ts, count, send, flag_rate=0.05):
        rng = self.rng
        data = [rng.getrandbits(512) for _ in range(count)]
        flags = [self.random_flags(flag_rate) for _ in range(count)]
        self.frames.append(Frame(ts, [send + k for k in range(count)], data, flags))

    def random_flags(self, rate):
        return sum(1 << a for a in range(ANTENNAS_4BIT) if self.rng.random() < rate)

    # cycle

    async def step(self):
        dut, chip = self.dut, self.chip
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.check_events()
        self.check_read()

        chip.advance()
        self.drive_chip()

        tag = chip.tag()
        if tag is None:
            dut.i_tag.value = 0
        else:
            dut.i_tag.value = pack_tag(1, tag["run"], tag["restart"], tag["staged"], tag["mode"],
                                       tag["tick"])
            if tag["restart"]:
                self.restart_in_force = tag["tick"]
            tag["restart_in_force"] = self.restart_in_force
            tag["cycle"] = self.cycle
            self.tags.append(tag)

        beat = self.next_beat()
        if beat is None:
            dut.i_in_tvalid.value = 0
            dut.i_in_tdata.value = self.rng.getrandbits(512)
            dut.i_in_tuser.value = self.rng.getrandbits(96)
            dut.i_in_tlast.value = self.rng.getrandbits(1)
        else:
            ts, first, flags, data, last = beat
            assert read(dut.o_in_tready) == 1, "TREADY low outside reset"
            dut.i_in_tvalid.value = 1
            dut.i_in_tdata.value = data
            # The timestamp counts on the first beat of a frame only
            stamp_field = ts if first else self.rng.getrandbits(64)
            dut.i_in_tuser.value = (stamp_field & TICK_MASK) | (flags << 64)
            dut.i_in_tlast.value = int(last)
            outcome = self.expect.beat(chip, ts, flags, data, last)
            if outcome in ("ts", "late", "early"):
                self.events.append((self.cycle, outcome))

    def next_beat(self):
        if not self.current:
            if not self.frames:
                return None
            frame = self.frames[0]
            if frame.beats[0]["send"] > self.chip.tb and self.chip.running:
                return None
            self.frames.popleft()
            self.current = deque(frame.beats)
            self.current_ts = frame.ts
            self.current_first = frame.beats[0]
        beat = self.current[0]
        if beat["send"] > self.chip.tb and self.chip.running:
            return None
        self.current.popleft()
        first = beat is self.current_first
        return self.current_ts, first, beat["flags"], beat["data"], beat["last"]

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_sent(self, limit):
        for _ in range(limit):
            if not self.frames and not self.current:
                return
            await self.step()
        raise AssertionError(f"watchdog: input still queued after {limit} cycles")

    # checks

    def check_events(self):
        dut = self.dut
        seen = [name for name, signal in (("ts", dut.o_in_ts), ("late", dut.o_in_late),
                                          ("early", dut.o_in_early)) if read(signal)]
        assert len(seen) <= 1, f"cycle {self.cycle}: several input events {seen}"
        if seen:
            assert self.events, f"cycle {self.cycle}: unexpected {seen[0]} event"
            beat_cycle, outcome = self.events.popleft()
            assert seen[0] == outcome, f"beat of cycle {beat_cycle}: {seen[0]}, expected {outcome}"
            assert self.cycle - beat_cycle <= EVENT_WINDOW
        if self.events:
            assert self.cycle - self.events[0][0] <= EVENT_WINDOW, (
                f"no {self.events[0][1]} event for the beat of cycle {self.events[0][0]}")

    def check_read(self):
        dut = self.dut
        out_tag = read(dut.o_tag)
        if not out_tag >> 69:
            assert read(dut.o_underrun) == 0
            return
        assert self.tags, f"cycle {self.cycle}: output tag without an input tag"
        tag = self.tags.popleft()
        assert self.cycle - tag["cycle"] == self.latency, (
            f"tag out after {self.cycle - tag['cycle']} cycles, INGEST_LAT is {self.latency}")
        want_tag = pack_tag(1, tag["run"], tag["restart"], tag["staged"], tag["mode"], tag["tick"])
        assert out_tag == want_tag, f"tag {out_tag:#x}, expected {want_tag:#x}"

        data = read(dut.o_data)
        strobe = (data >> 577) & 1
        tick, mode = tag["tick"], tag["mode"]
        stride = 1 << mode
        assert strobe == int(tick % stride == 0), f"tick {tick}: strobe {strobe}"
        if not strobe or tag["restart_in_force"] is None:
            assert read(dut.o_underrun) == 0
            return

        if tag["width"] == WIDTH_4BIT:
            missing_count = self.check_read_4bit(tag, data)
        else:
            missing_count = self.check_read_8bit(tag, data)
        assert (data >> 576) & 1 == int(missing_count > 0), f"tick {tick}: missing_any"
        want_underrun = missing_count if tag["run"] else 0
        assert read(dut.o_underrun) == want_underrun, (
            f"tick {tick}: underrun {read(dut.o_underrun)}, expected {want_underrun}")

    def lookup(self, tag, antenna):
        """The entry that antenna's read of this tick should find, or None when missing."""
        stamp = tag["tick"] - (1 << tag["mode"]) * tag["delays"][antenna]
        entry = self.expect.written.get(stamp)
        present = entry is not None and stamp >= tag["restart_in_force"]
        if present and entry[2] != tag["width"]:
            self.reads_other_width += 1
            present = False
        self.reads_watched += int(present and stamp in self.watched)
        self.reads_checked += 1
        self.reads_present += int(present)
        return stamp, (entry if present else None), entry is not None

    def check_read_8bit(self, tag, data):
        missing_count = 0
        for a in range(ANTENNAS):
            stamp, entry, written = self.lookup(tag, a)
            want_flag = ((entry[1] >> a) & 1) if entry else 1
            for pol in range(2):
                p = 2 * a + pol
                want_word = (entry[0] >> (16 * p)) & 0xFFFF if entry else 0
                got_word = out_sample(data, p)
                got_flags = (out_flag(data, p, 0), out_flag(data, p, 1))
                assert got_word == want_word and got_flags == (want_flag, want_flag), (
                    f"tick {tag['tick']} AP {p} stamp {stamp} (d={tag['delays'][a]}): "
                    f"word {got_word:#06x} flags {got_flags}, "
                    f"expected {want_word:#06x} flag {want_flag}"
                    f" ({'written' if written else 'not written'})")
            missing_count += int(entry is None)
        return missing_count

    def check_read_4bit(self, tag, data):
        """Antenna a in the low nibbles and flag 0 of AP 2a + pol, antenna a + 16 in the high
        nibbles and flag 1, each read with its own delay."""
        missing_count = 0
        for a in range(ANTENNAS):
            halves = [(a + ANTENNAS * half, *self.lookup(tag, a + ANTENNAS * half))
                      for half in range(2)]
            present = [entry is not None for _, _, entry, _ in halves]
            self.reads_split += int(present[0] != present[1])
            missing_count += present.count(False)
            for pol in range(2):
                p = 2 * a + pol
                want_re = want_im = 0
                for half, (antenna, stamp, entry, written) in enumerate(halves):
                    if entry is None:
                        want_flag = 1
                    else:
                        value_i, value_q = ap_sample(entry[0], 2 * antenna + pol, WIDTH_4BIT)
                        want_re |= (value_i & 0xF) << (4 * half)
                        want_im |= (value_q & 0xF) << (4 * half)
                        want_flag = (entry[1] >> antenna) & 1
                    got_flag = out_flag(data, p, half)
                    assert got_flag == want_flag, (
                        f"tick {tag['tick']} AP {p} half {half} antenna {antenna} stamp {stamp}"
                        f" (d={tag['delays'][antenna]}): flag {got_flag}, expected {want_flag}"
                        f" ({'written' if written else 'not written'})")
                want_word = (want_im << 8) | want_re
                got_word = out_sample(data, p)
                assert got_word == want_word, (
                    f"tick {tag['tick']} AP {p}: word {got_word:#06x}, expected {want_word:#06x}"
                    f" (halves present {present})")
        return missing_count

    def check_counts(self):
        dut = self.dut
        power = read(dut.o_power)
        flagcnt = read(dut.o_flagcnt)
        for p in range(APS_4BIT):
            got = (power >> (32 * p)) & 0xFFFFFFFF
            assert got == self.expect.power[p], f"POWER[{p}] {got}, expected {self.expect.power[p]}"
        for a in range(ANTENNAS_4BIT):
            got = (flagcnt >> (32 * a)) & 0xFFFFFFFF
            assert got == self.expect.flagcnt[a], (
                f"FLAGCNT[{a}] {got}, expected {self.expect.flagcnt[a]}")

    async def drain(self, cycles=16):
        await self.run(cycles)
        assert not self.events, f"events never seen: {list(self.events)[:4]}"
        self.check_counts()


def random_delays(rng, low=0, high=255):
    return [rng.randint(low, high) for _ in range(ANTENNAS_4BIT)]


async def started(dut, seed, mode=0, delays=None, clock=True, pwr=PWR_RESET, width=WIDTH_8BIT):
    """Bench out of reset with the timebase loaded 400 ticks before a start tick."""
    bench = Bench(dut, random.Random(seed))
    chip = bench.chip
    chip.mode_active = chip.mode_shadow = mode
    chip.width = width
    chip.delay_active = pad_delays(delays or [0] * ANTENNAS)
    chip.delay_shadow = list(chip.delay_active)
    chip.pwr_samples = pwr
    await bench.start(clock)
    t_start = 512 * bench.rng.randint(8, 1 << 30)
    chip.load(t_start - 400, t_start)
    return bench, t_start


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_delay_limits_mode0(dut):
    """Mode 0 with coarse delays from 0 to 255 and the input lead at 0 and at 255 samples."""
    delays = [0, 1, 2, 3, 64, 127, 128, 129, 200, 253, 254, 255, 255, 0, 17, 250]
    # An odd first stamp starts with a half word, which delays every later
    # word write by a cycle, so both parities are run at the full lead.
    for lead, first in ((0, 0), (255, 0), (255, 1)):
        bench, t_start = await started(dut, 11 + lead + first, 0, delays, clock=lead == 0)
        first_stamp = t_start - 400 + lead
        first_stamp += (first_stamp + first) % 2
        bench.stream(first_stamp, t_start + 1400, lead, frame_lengths=(1, 300))
        await bench.run_until_sent(3000)
        await bench.drain(400)
        assert bench.reads_present > 16 * 1100, f"only {bench.reads_present} reads present"
        delays = delays[::-1]


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_frames_all_modes(dut):
    """Random frame lengths, leads, gaps and delays in every mode."""
    for mode in range(4):
        delays = random_delays(random.Random(mode))
        bench, t_start = await started(dut, 20 + mode, mode, delays, clock=mode == 0)
        rng = bench.rng
        stride = 1 << mode
        stamp = t_start
        for _ in range(6):
            lead = rng.choice([0, 1, 5, 64, 200, 254, 255])
            span = stride * rng.randint(40, 160)
            bench.stream(stamp, stamp + span, lead, skip=0.02)
            stamp += span + stride * rng.randint(1, 8)
        await bench.run_until_sent(4000 * stride)
        await bench.drain(300 * stride)
        assert bench.reads_present > 2000


async def epoch_case(dut, seed, old_mode, new_mode, lead, epoch_offset, clock, width=WIDTH_8BIT):
    delays = random_delays(random.Random(seed))
    bench, t_start = await started(dut, seed, old_mode, delays, clock=clock, width=width)
    chip, rng = bench.chip, bench.rng
    old_stride = 1 << old_mode
    armed_until = t_start + epoch_offset // 2
    bench.stream(t_start, armed_until, lead)
    await bench.run(64)
    epoch = t_start + epoch_offset
    new_delays = random_delays(rng)
    new_delays[:4] = [0, 1, 254, 255]
    new_delays[16:20] = [255, 254, 1, 0]
    chip.arm_epoch(epoch, new_mode, new_delays, done_after=300)
    bench.stream(armed_until + old_stride, epoch + 300 * (1 << new_mode), lead)
    await bench.run_until_sent(20000)
    await bench.drain(280 * (1 << new_mode))
    return bench


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_epoch_mode_change(dut):
    """Mode changes at an epoch with the input leading by 0, 64 and 255 samples."""
    cases = [(0, 3, 255, 3584), (0, 3, 64, 2048), (0, 3, 0, 2048), (3, 0, 255, 2048),
             (3, 0, 0, 2048), (1, 2, 64, 2048), (2, 1, 255, 2048), (0, 0, 255, 2048)]
    for n, (old_mode, new_mode, lead, offset) in enumerate(cases):
        bench = await epoch_case(dut, 40 + n, old_mode, new_mode, lead, offset, clock=n == 0)
        counts = bench.expect.counts
        assert counts["late"] == 0 and counts["early"] == 0 and counts["ts"] == 0, counts


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_input_errors(dut):
    """Late, early, bad-timestamp and epoch-straddling frames, and beats while stopped."""
    bench, _ = await started(dut, 60, 2, random_delays(random.Random(60), 0, 20))
    chip = bench.chip

    # Stopped: beats are taken and dropped without a count
    tb = chip.tb
    chip.enabled = False
    bench.single_frame(tb + 10, 5, tb)
    await bench.run(20)
    chip.enabled = True
    await bench.run(8)
    assert sum(bench.expect.counts.values()) == 0

    # Mode 2 frames: late, partly late, early, partly early, bad, written
    tb = chip.tb - chip.tb % 4 + 4
    bench.single_frame(tb - 40, 6, tb + 2)
    bench.single_frame(tb - 4, 6, tb + 10)
    bench.single_frame(tb + 1100, 3, tb + 20)
    bench.single_frame(tb + 1044, 6, tb + 30)
    bench.single_frame(tb + 66, 4, tb + 40)
    bench.single_frame(tb + 96, 8, tb + 50)
    await bench.run_until_sent(200)
    await bench.run(20)

    # Exactly at the limits: a lead of 256 samples is early, 255 and 0 are
    # written and -1 is late
    base = chip.tb - chip.tb % 4 + 16
    before = dict(bench.expect.counts)
    for n, lead in enumerate((256, 255, 0, -1)):
        send = base + 8 * n
        bench.single_frame(send + 4 * lead, 1, send)
    await bench.run_until_sent(100)
    await bench.run(20)
    counts = {key: value - before[key] for key, value in bench.expect.counts.items()}
    assert counts == {"ts": 0, "late": 1, "early": 1, "write": 2}, counts

    # The frame's timestamp against the pending epoch decides its stride. A
    # frame that straddles the epoch loses its beats from the epoch on, and
    # one stamped at the epoch plus 4 is bad for the new stride of 8.
    epoch = 512 * (chip.tb // 512) + 4096
    chip.arm_epoch(epoch, 3, [3] * ANTENNAS, done_after=100)
    bench.stream(epoch - 1000, epoch - 16, 100)
    bench.single_frame(epoch - 8, 6, epoch - 900)
    bench.single_frame(epoch, 20, epoch - 1000)
    bench.single_frame(epoch + 4, 2, epoch - 700)
    bench.stream(epoch + 160, epoch + 1600, 100)
    await bench.run_until_sent(8000)
    await bench.drain(300)
    counts = bench.expect.counts
    assert counts["ts"] >= 10 and counts["late"] >= 8 and counts["early"] >= 4, counts


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_lead_across_epoch(dut):
    """Before a pending epoch that raises N, old-mode entries up to the epoch count in the lead."""
    bench, _ = await started(dut, 70, 0, random_delays(random.Random(70), 0, 20))
    chip = bench.chip
    epoch = 512 * (chip.tb // 512) + 4096
    chip.arm_epoch(epoch, 3, [0] * ANTENNAS, done_after=100)
    await bench.run(8)
    before = dict(bench.expect.counts)

    # 100 + 156 entries is early, 99 + 155 is written, 98 + 158 is early
    send = epoch - 100
    for n, ahead in enumerate((156, 155, 158)):
        bench.single_frame(epoch + 8 * ahead, 1, send + n)
    await bench.run_until_sent(8000)
    await bench.run(20)
    counts = {key: value - before[key] for key, value in bench.expect.counts.items()}
    assert counts == {"ts": 0, "late": 0, "early": 2, "write": 1}, counts


def epoch_lead_probes(rng, epoch, old_mode, new_mode):
    """Single beats around a pending epoch as (send tick, stamp, lead by the rule).

    Each beat is sent at the timebase value that gives it the lead chosen for
    it, 255 or 256 entries or a value near them. The stamps fall before the
    epoch, at it and after it, and are sent with the timebase before the epoch
    and, for stamps after it, also at or after the epoch."""
    old, new = 1 << old_mode, 1 << new_mode
    probes = []

    def add(send, stamp, lead):
        probes.append((send, stamp, lead))

    for lead in (255, 256, rng.randint(200, 254), rng.randint(257, 320)):
        # Stamp before the epoch, plain lead in old-mode samples
        for _ in range(3):
            stamp = epoch - old * rng.randint(1, 60)
            add(stamp - lead * old - rng.randrange(old), stamp, lead)

        # Stamp at or after the epoch with the timebase before it, so
        # ceil((E - T) / N_old) = ahead and (s - E) / N_new = lead - ahead
        for after in {0, 1, lead - 1, rng.randint(0, lead - 1), rng.randint(0, lead - 1)}:
            ahead = lead - after
            if ahead < 1:
                continue
            add(epoch - ahead * old + rng.randrange(old), epoch + after * new, lead)

        # Timebase at or after the epoch while it is still pending
        for _ in range(3):
            stamp = epoch + new * (lead + rng.randint(1, 20))
            add(stamp - lead * new - rng.randrange(new), stamp, lead)

    probes.sort()
    distinct = []
    for probe in probes:
        if not distinct or probe[0] > distinct[-1][0]:
            distinct.append(probe)
    return distinct


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_lead_across_epoch_all_modes(dut):
    """The early check around a pending epoch for every pair of old and new modes.

    The lead is counted as the rule gives it, so a lead of 255 entries is
    written and 256 is early whether the epoch raises N, lowers it or keeps
    it. Every written beat is read back at its tick."""
    for old_mode in range(4):
        for new_mode in range(4):
            seed = 300 + 4 * old_mode + new_mode
            bench, _ = await started(dut, seed, old_mode, clock=seed == 300)
            chip = bench.chip
            epoch = 512 * (chip.tb // 512) + 4096
            chip.arm_epoch(epoch, new_mode, [0] * ANTENNAS, done_after=400)
            probes = epoch_lead_probes(bench.rng, epoch, old_mode, new_mode)
            for send, stamp, _ in probes:
                bench.single_frame(stamp, 1, send, flag_rate=0.0)
            await bench.run_until_sent(8000)
            last = max(stamp for _, stamp, _ in probes)
            await bench.run(last + 300 - chip.tb)
            await bench.drain()

            counts = bench.expect.counts
            early = sum(lead >= LEAD_SAMPLES for _, _, lead in probes)
            cocotb.log.info("mode %d to %d: %d beats, %s, %d reads present", old_mode, new_mode,
                            len(probes), counts, bench.reads_present)
            assert counts == {"ts": 0, "late": 0, "early": early,
                              "write": len(probes) - early}, (counts, early)
            assert bench.reads_present == ANTENNAS * len(set(
                stamp for _, stamp, lead in probes if lead < LEAD_SAMPLES)), bench.reads_present


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_lead_after_epoch_lowering_n(dut):
    """Mode 3 to mode 0, single beats stamped E to E + 100, each sent 800 ticks ahead.

    The lead by the rule is ceil((800 - k) / 8) + k entries for the beat
    stamped E + k, 100 to 188, so every beat is written and read at its tick."""
    bench, _ = await started(dut, 320, 3)
    chip = bench.chip
    epoch = 512 * (chip.tb // 512) + 4096
    chip.arm_epoch(epoch, 0, [0] * ANTENNAS)
    for k in range(101):
        bench.single_frame(epoch + k, 1, epoch + k - 800, flag_rate=0.0)
    await bench.run_until_sent(8000)
    await bench.run(epoch + 300 - chip.tb)
    await bench.drain()
    assert bench.expect.counts == {"ts": 0, "late": 0, "early": 0, "write": 101}, (
        bench.expect.counts)
    assert bench.reads_present == ANTENNAS * 101, bench.reads_present


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_power_and_flags(dut):
    """Power over PWR_SAMPLES written beats and flag counts, for several periods."""
    for seed, pwr in ((70, 1), (71, 0), (72, 5), (73, 97)):
        bench, t_start = await started(dut, seed, seed % 4, pwr=pwr, clock=seed == 70)
        stride = 1 << (seed % 4)
        bench.stream(t_start, t_start + 300 * stride, 100, flag_rate=0.3)
        await bench.run_until_sent(3000 * stride)
        await bench.drain()
        assert bench.expect.counts["write"] > 250
        assert any(bench.expect.power) and any(bench.expect.flagcnt)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A core reset in the middle of a frame, then a beat in the first cycle after it.

    The timebase is then loaded as before, so the ticks read the same stamps
    as before the reset, which must all be missing."""
    await reset_mid_traffic(dut, 3)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_one_edge_reset_mid_traffic(dut):
    """The same with the reset low for a single rising edge."""
    await reset_mid_traffic(dut, 0)


async def reset_mid_traffic(dut, cycles):
    delays = random_delays(random.Random(80), 0, 40)
    bench, t_start = await started(dut, 80, 0, delays, pwr=3)
    load = bench.chip.tb
    bench.stream(t_start - 300, t_start + 600, 30, frame_lengths=(20, 60), flag_rate=0.2)
    await bench.run(800)
    for _ in range(100):
        if len(bench.current) >= 2:
            break
        await bench.step()
    assert len(bench.current) >= 2, "the reset should fall inside a frame"
    assert bench.expect.counts["write"] > 500 and bench.reads_present > 1000
    bench.frames.clear()
    bench.current.clear()

    data = [bench.rng.getrandbits(512) for _ in range(3)]
    after = Frame(t_start + 5, [0, 0, 0], data, [1, 2, 3])
    await bench.reset(cycles, beat_after=after)
    bench.check_counts()
    await bench.run(10)

    chip = bench.chip
    chip.load(load, t_start)
    bench.stream(t_start + 700, t_start + 1500, 30, flag_rate=0.2)
    await bench.run_until_sent(3000)
    await bench.drain(300)
    assert bench.reads_present > 10000


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_short_resets(dut):
    """Core resets of one to five edges at random cycles in traffic and just after a stop.

    Each case runs a stream in one mode and width, some with an epoch pending,
    resets with the inputs of the last cycle held for the first edge, and then
    checks the counts and a new run from the same timebase load. The ticks of
    the new run read the stamps written before the reset first, which must all
    be missing."""
    # mode, width, reset edges, reset after a stop, epoch pending
    cases = [(0, WIDTH_8BIT, 1, False, False), (0, WIDTH_8BIT, 1, True, False),
             (1, WIDTH_4BIT, 1, False, True), (1, WIDTH_8BIT, 1, True, True),
             (2, WIDTH_8BIT, 1, False, False), (2, WIDTH_4BIT, 1, True, False),
             (3, WIDTH_8BIT, 1, False, True), (3, WIDTH_4BIT, 1, True, False),
             (0, WIDTH_4BIT, 2, False, False), (0, WIDTH_8BIT, 3, True, True),
             (1, WIDTH_8BIT, 4, False, False), (0, WIDTH_4BIT, 5, True, False),
             (2, WIDTH_8BIT, 2, True, False), (3, WIDTH_4BIT, 3, False, False)]
    for n, (mode, width, edges, after_stop, epoch) in enumerate(cases):
        seed = 300 + n
        bench, t_start = await started(dut, seed, mode, random_delays(random.Random(seed), 0, 60),
                                       clock=n == 0, pwr=seed % 7 + 1, width=width)
        chip, rng = bench.chip, bench.rng
        stride = 1 << mode
        load = t_start - 400
        if epoch:
            chip.arm_epoch(512 * ((chip.tb + 2048) // 512 + 1), (mode + 1) % 4,
                           random_delays(rng, 0, 60))

        # Traffic up to the reset
        bench.stream(t_start - 256, t_start + 400 * stride, rng.choice([5, 30, 100]),
                     frame_lengths=(4, 40), flag_rate=0.2)
        await bench.run(400 + rng.randint(20, 300))
        if after_stop:
            chip.enabled = False
            await bench.run(rng.randint(0, 12))
        assert bench.expect.counts["write"] > 20 and bench.reads_present > 0
        bench.frames.clear()
        data = [bench.rng.getrandbits(512) for _ in range(3)]
        await bench.reset(edges - 1, beat_after=Frame(t_start + 5, [0, 0, 0], data, [1, 2, 3]),
                          hold_inputs=True)
        bench.check_counts()
        cocotb.log.info("mode %d width %d: %d-edge reset at TB %d%s", mode, width, edges, chip.tb,
                        " after a stop" if after_stop else "")
        await bench.run(rng.randint(1, 8))

        # A new run from the same load
        chip.load(load, t_start)
        chip.mode_shadow = chip.mode_active
        chip.delay_shadow = list(chip.delay_active)
        before = bench.reads_present
        first = t_start + stride * rng.randint(60, 120)
        bench.stream(first, first + 200 * stride, 30, flag_rate=0.2)
        await bench.run_until_sent(4000 * stride)
        await bench.drain(100 * stride)
        assert bench.expect.counts["write"] > 150, bench.expect.counts
        assert bench.reads_present - before > 100 * ANTENNAS, bench.reads_present - before


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_overload_never_corrupts(dut):
    """Single-beat frames of every other stamp, one per cycle in mode 0.

    The stamps step by two, so the burst writes entries of one index parity
    only. Every beat of the burst must read back, and the stream after it
    must be whole."""
    bench, t_start = await started(dut, 90, 0, random_delays(random.Random(90), 0, 255))
    bench.stream(t_start - 200, t_start + 99, 100)
    for n in range(150):
        stamp = t_start + 100 + 2 * n
        bench.single_frame(stamp, 1, t_start + n)
    bench.stream(t_start + 400, t_start + 1200, 100)
    await bench.run_until_sent(3000)
    await bench.drain(300)
    assert bench.reads_present > 8000


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_first_cycle_after_reset(dut):
    """A frame whose first beat comes in the first cycle after a reset is written and read back."""
    bench, t_start = await started(dut, 95, 0, [0] * 8 + [5] * 8)
    await bench.run(50)
    tb = bench.chip.tb
    restart = tb - tb % 8 + 64
    count = 40
    data = [bench.rng.getrandbits(512) for _ in range(count)]
    flags = [bench.random_flags(0.2) for _ in range(count)]
    frame = Frame(restart, [0] * count, data, flags)
    await bench.reset(2, beat_after=frame, keep_running=True)
    bench.chip.t_start = restart
    await bench.run_until_sent(100)
    await bench.drain(200)
    assert bench.expect.counts["write"] == count
    assert bench.reads_present == ANTENNAS * count


def scattered_frames(bench, first, last):
    """Short frames over stamps first to last, each with its own lead, sent in order of send time.

    Neighbouring stamps can then arrive hundreds of cycles apart, and frames
    go out of stamp order. Gaps between frames keep mode 0 below one beat per cycle."""
    rng = bench.rng
    stride = 1 << bench.chip.mode_at(first)
    frames = []
    stamp = first
    while stamp <= last:
        count = max(1, min(rng.randint(1, 12), (last - stamp) // stride + 1))
        send = stamp - stride * rng.randint(8, 240)
        data = [rng.getrandbits(512) for _ in range(count)]
        flags = [bench.random_flags(0.1) for _ in range(count)]
        frames.append(Frame(stamp, [send + k for k in range(count)], data, flags))
        stamp += stride * (count + rng.randint(0, 6 if stride == 1 else 1))
    frames.sort(key=lambda frame: frame.beats[0]["send"])
    bench.frames.extend(frames)


def stream_with_extras(bench, first, last):
    """An in-order stream 100 samples ahead, with an extra frame after about half of its frames.

    The extra frame is sent right after the frame before it and is late, on
    time over stamps already written, exactly at its last tick in time, early,
    or has a timestamp that is not a multiple of N."""
    rng = bench.rng
    stride = 1 << bench.chip.mode_at(first)
    bench.stream(first, last, 100, frame_lengths=(1, 16), skip=0.6 if stride == 1 else 0.1)
    stream = list(bench.frames)
    bench.frames.clear()
    kinds = ["late", "on_time", "last_in_time", "early"] + (["bad_ts"] if stride > 1 else [])
    for frame in stream:
        bench.frames.append(frame)
        if rng.random() < 0.5:
            continue
        send = frame.beats[-1]["send"] + stride
        kind = rng.choice(kinds)
        if kind == "late":
            ts = send - stride * rng.randint(1, 20)
        elif kind == "on_time":
            ts = send + stride * rng.randint(0, 90)
        elif kind == "last_in_time":
            ts = send
        elif kind == "early":
            ts = send + stride * rng.randint(256, 300)
        else:
            ts = send + stride * rng.randint(0, 90) + rng.randint(1, stride - 1)
        count = rng.randint(1, 3)
        data = [rng.getrandbits(512) for _ in range(count)]
        flags = [bench.random_flags(0.1) for _ in range(count)]
        bench.frames.append(Frame(ts, [send + k for k in range(count)], data, flags))


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_scattered_frames_and_rewrites(dut):
    """Frames out of stamp order, then on-time frames that rewrite written stamps.

    Every read is checked against the samples written so far, so a sample
    lost to a later write of a neighbouring stamp shows as a mismatch."""
    for mode in (2, 0, 1, 3):
        delays = random_delays(random.Random(100 + mode))
        delays[:4] = [0, 1, 254, 255]
        bench, t_start = await started(dut, 100 + mode, mode, delays, clock=mode == 2)
        chip = bench.chip
        stride = 1 << mode

        scattered_frames(bench, t_start, t_start + 400 * stride)
        await bench.run_until_sent(2000 * stride)
        first = chip.tb - chip.tb % stride + 120 * stride
        stream_with_extras(bench, first, first + 600 * stride)
        await bench.run_until_sent(4000 * stride)
        await bench.drain(300 * stride)

        counts = bench.expect.counts
        rewrites = counts["write"] - len(bench.expect.written)
        cocotb.log.info("mode %d: %s, %d rewrites, %d reads present", mode, counts, rewrites,
                        bench.reads_present)
        assert counts["late"] > 0 and counts["early"] > 0 and rewrites >= 10, counts
        assert stride == 1 or counts["ts"] > 0, counts
        assert bench.reads_present > ANTENNAS * 700, bench.reads_present


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_4bit_frames_all_modes(dut):
    """4-bit input: random frame lengths, leads, gaps, flags and delays of 32 antennas in every
    mode."""
    for mode in range(4):
        delays = random_delays(random.Random(200 + mode))
        bench, t_start = await started(dut, 210 + mode, mode, delays, clock=mode == 0,
                                       width=WIDTH_4BIT)
        rng = bench.rng
        stride = 1 << mode
        stamp = t_start
        for _ in range(6):
            lead = rng.choice([0, 1, 5, 64, 200, 254, 255])
            span = stride * rng.randint(40, 160)
            bench.stream(stamp, stamp + span, lead, skip=0.02, flag_rate=0.1)
            stamp += span + stride * rng.randint(1, 8)
        await bench.run_until_sent(4000 * stride)
        await bench.drain(300 * stride)
        assert bench.reads_present > 4000 and bench.reads_split > 100, (
            bench.reads_present, bench.reads_split)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_4bit_half_delays(dut):
    """Antennas a and a + 16 at delays 0 and 255, then the reverse, then mixed in mode 2.

    The stream starts shortly before the start tick and ends before the last
    reads, so at each end one half of every buffer is missing while the
    other is present, and the underrun counts the missing halves."""
    cases = [(0, [0] * 16 + [255] * 16), (0, [255] * 16 + [0] * 16),
             (2, [0, 255] * 8 + [255, 0] * 8)]
    for n, (mode, delays) in enumerate(cases):
        bench, t_start = await started(dut, 220 + n, mode, delays, clock=n == 0, width=WIDTH_4BIT)
        stride = 1 << mode
        bench.stream(t_start - 100 * stride, t_start + 1000 * stride, 100, skip=0.03, flag_rate=0.2)
        await bench.run_until_sent(3000 * stride)
        await bench.drain(400 * stride)
        cocotb.log.info("case %d: %d reads present, %d with one half missing", n,
                        bench.reads_present, bench.reads_split)
        assert bench.reads_split > 16 * 300, bench.reads_split
        assert bench.reads_present > 32 * 700, bench.reads_present


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_4bit_power_and_flags(dut):
    """4-bit input: power of 64 APs over PWR_SAMPLES written beats and flag counts of 32
    antennas."""
    for seed, pwr in ((230, 1), (231, 0), (232, 5), (233, 97)):
        bench, t_start = await started(dut, seed, seed % 4, pwr=pwr, clock=seed == 230,
                                       width=WIDTH_4BIT)
        stride = 1 << (seed % 4)
        bench.stream(t_start, t_start + 300 * stride, 100, flag_rate=0.3)
        await bench.run_until_sent(3000 * stride)
        await bench.drain()
        assert bench.expect.counts["write"] > 250
        assert all(bench.expect.power[32:]) and all(bench.expect.flagcnt[16:]), (
            bench.expect.power, bench.expect.flagcnt)


async def stop_and_start(bench, width):
    """Let the frame in progress end, stop, set the width and start again at the next start
    tick, as software would. Returns the new start tick and the last stamp written before."""
    chip = bench.chip
    while bench.current:
        await bench.step()
    bench.frames.clear()
    await bench.run(12)
    last = max(bench.expect.written)
    chip.enabled = False
    await bench.run(20)
    bench.check_counts()
    chip.width = width
    await bench.run(10)
    chip.enabled = True
    chip.t_start = 512 * (chip.tb // 512 + 3)
    return chip.t_start, last


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_width_change(dut):
    """Entries written with the other width read as missing after a stop and a width change.

    Mode 3 with the input 250 samples ahead writes past the next start tick.
    A restart with the same width reads those entries back, and one with the
    other width finds them missing. POWER and FLAGCNT are compared after each
    stop, and with 8-bit input POWER[32..63] and FLAGCNT[16..31] keep the
    values of the 4-bit run."""
    stride = 8
    lead = 250
    bench, t_start = await started(dut, 240, 3, random_delays(random.Random(240), 0, 40), pwr=7)

    widths = (WIDTH_8BIT, WIDTH_4BIT, WIDTH_8BIT)
    bench.stream(t_start, t_start + 500 * stride, lead, flag_rate=0.2)
    await bench.run(2000)
    for width in widths:
        before = bench.reads_other_width
        new_start, last = await stop_and_start(bench, width)
        assert last >= new_start + 20 * stride, (last, new_start)
        if width == bench.expect.written[last][2]:
            bench.watched = {stamp for stamp in bench.expect.written if stamp >= new_start}
            bench.reads_watched = 0
        bench.stream(last + stride, last + 600 * stride, lead, flag_rate=0.2)
        await bench.run(2000)
        cocotb.log.info("width %d: %d reads of the other width, %d of entries kept over the stop",
                        width, bench.reads_other_width - before, bench.reads_watched)
        if bench.watched:
            assert bench.reads_watched > 16 * 10, bench.reads_watched
            bench.watched = set()
        else:
            assert bench.reads_other_width - before > 16 * 10, bench.reads_other_width
    await bench.run_until_sent(8000)
    await bench.drain(300 * stride)
    assert all(bench.expect.power[32:]) and any(bench.expect.flagcnt[16:])


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_4bit_epoch_mode_change(dut):
    """4-bit input across mode changes at an epoch, with the delays of antennas a and a + 16
    changing apart."""
    cases = [(0, 3, 255, 3584), (3, 0, 0, 2048), (1, 2, 64, 2048)]
    for n, (old_mode, new_mode, lead, offset) in enumerate(cases):
        bench = await epoch_case(dut, 250 + n, old_mode, new_mode, lead, offset, clock=n == 0,
                                 width=WIDTH_4BIT)
        counts = bench.expect.counts
        assert counts["late"] == 0 and counts["early"] == 0 and counts["ts"] == 0, counts


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_4bit_scattered_frames_and_rewrites(dut):
    """4-bit input: frames out of stamp order, then on-time frames that rewrite written
    stamps."""
    for mode in (0, 3):
        delays = random_delays(random.Random(100 + mode))
        delays[:4] = [0, 1, 254, 255]
        delays[16:20] = [255, 254, 1, 0]
        bench, t_start = await started(dut, 100 + mode, mode, delays, clock=mode == 0,
                                       width=WIDTH_4BIT)
        chip = bench.chip
        stride = 1 << mode

        scattered_frames(bench, t_start, t_start + 400 * stride)
        await bench.run_until_sent(2000 * stride)
        first = chip.tb - chip.tb % stride + 120 * stride
        stream_with_extras(bench, first, first + 600 * stride)
        await bench.run_until_sent(4000 * stride)
        await bench.drain(300 * stride)

        counts = bench.expect.counts
        rewrites = counts["write"] - len(bench.expect.written)
        assert counts["late"] > 0 and counts["early"] > 0 and rewrites >= 10, counts
        assert bench.reads_present > ANTENNAS_4BIT * 700, bench.reads_present
