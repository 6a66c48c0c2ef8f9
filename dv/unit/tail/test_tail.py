"""Unit tests of the tail: quantization, beam packets, backpressure and drops."""

import random
import re
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ngp_model import link, packet, tail
from ngp_model.frame import BEAMS, ROWS, Frame

ROOT = Path(__file__).resolve().parents[3]
CORE_PERIOD_PS = 2780
TIMEOUT_US = 4000
TICK_MASK = (1 << 64) - 1
FIRST_TICK = 0x0000_0ABC_DEF0_0000
# Cycles from an arm before the tail takes a row as past the epoch tick
EPOCH_AGE_MIN = 128
SCALES = 64
WIDTH_8BIT, WIDTH_4BIT = 0, 1
MAGIC = 0x4E475042


def package_constant(name):
    text = (ROOT / "rtl" / "ngp_pkg.sv").read_text()
    match = re.search(rf"localparam int {name} = (\d+);", text)
    assert match, f"{name} not found in the package"
    return int(match.group(1))


TAIL_LAT = package_constant("TAIL_LAT")


def read(signal):
    try:
        return int(signal.value)
    except ValueError as error:
        raise AssertionError(f"{signal._name} is {signal.value}") from error


def quantize_sum(total, mult, shift):
    """sat_8(rnd_R(S * M)) of a sum S of any width, and whether it saturated."""
    product = total * mult
    rounded = product if shift == 0 else (product + (1 << (shift - 1))) >> shift
    value = min(max(rounded, -128), 127)
    return value, value != rounded


def differing_bytes(got, expected):
    return [byte for byte in range(64) if (got >> (8 * byte)) & 0xFF != (expected >> (8 * byte)) & 0xFF]


def pack_tag(valid, run, tick, mode=0, staged=0):
    return (valid << 69) | (run << 68) | (staged << 66) | (mode << 64) | (tick & TICK_MASK)


def pack_frame_info(frame):
    value = 0
    for beam, count in enumerate(frame.count_sums):
        value |= (int(count) & 0x7FFF) << (15 * beam)
    return (value | (frame.chips << 480) | (int(frame.up_missing) << 485)
            | (int(frame.in_missing) << 486))


def pack_scales(words):
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0x1FFFFF) << (21 * index)
    return value


def random_scales(rng):
    """Scale words with the multiplier and shift extremes mixed in."""
    words = []
    for _ in range(SCALES):
        mult = rng.choice([0, 1, 0xFFFF, 0x8000, rng.randrange(1 << 16), rng.randrange(1 << 16)])
        shift = rng.choice([0, 1, 31, 7, 16, rng.randrange(32)])
        words.append(mult | shift << 16)
    return words


class TailBench:
    def __init__(self, dut, seed, mode=0, position=5, width=0):
        self.dut = dut
        self.width = width
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.mode = mode
        self.position = position
        self.cycle = 0
        self.limit = 20000
        self.active = random_scales(self.rng)
        self.shadow = random_scales(self.rng)
        self.staged_from = None
        self.tready = 1.0
        self.enable = 1
        self.frames = []
        self.beats = []
        self.packets = []
        self.first_beat_cycles = []
        self.row_zero_cycles = {}
        self.events = Counter()
        self.epoch_cycles = []
        self.stream = None

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_enable_out.value = 0
        dut.i_position.value = self.position
        dut.i_width.value = self.width
        dut.i_row_tag.value = 0
        dut.i_row.value = 0
        dut.i_frame.value = 0
        dut.i_scale_active.value = pack_scales(self.active)
        dut.i_scale_shadow.value = pack_scales(self.shadow)
        dut.i_epoch_pending.value = 0
        dut.i_epoch_tick.value = 0
        dut.i_out_tready.value = 0
        await Timer(1, unit="ns")
        Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start()
        await self.reset(4)

    async def reset(self, cycles):
        """Core reset driven at a falling edge, with the MAC ready throughout. The valid is
        a register, so from the edge that first samples the reset on, through the first
        cycle after it, no beat may be presented."""
        self.dut.i_rst_n.value = 0
        self.dut.i_out_tready.value = 1
        self.dut.i_row_tag.value = 0
        self.beats = []
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            assert read(self.dut.o_out_tvalid) == 0, f"o_out_tvalid high in reset, cycle {self.cycle}"
        self.dut.i_rst_n.value = 1
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert read(self.dut.o_out_tvalid) == 0, "o_out_tvalid high in the first cycle after reset"

    def make_frame(self, tick, extremes=False):
        if extremes:
            choices = np.array([-(1 << 23), (1 << 23) - 1, 0, -1, 1, 1 << 20, -(1 << 20)])
            rows = self.np_rng.choice(choices, size=(ROWS, 8, 2))
        else:
            rows = self.np_rng.integers(-(1 << 23), 1 << 23, size=(ROWS, 8, 2))
            scale = self.np_rng.integers(0, 24, size=(ROWS, 8, 1))
            rows = rows >> scale
        frame = Frame(tick=tick, mode=self.mode, chips=self.rng.randint(1, 16),
                      up_missing=self.rng.random() < 0.5, in_missing=self.rng.random() < 0.5,
                      position=self.position, rows=rows,
                      count_sums=self.np_rng.integers(0, 1 << 15, size=BEAMS))
        frame.width = self.width
        return frame

    def schedule(self, frames, gap=0, extremes=False, first=FIRST_TICK):
        """Frames back to back from tick first, with gap idle frames between them."""
        stream = []
        for index in range(frames):
            tick = first + 64 * (1 + gap) * index
            frame = self.make_frame(tick, extremes)
            self.frames.append(frame)
            stream.append(frame)
        self.stream = iter(self.rows_of(stream, gap))

    @staticmethod
    def rows_of(frames, gap):
        for frame in frames:
            for index in range(ROWS):
                yield frame, index
            for index in range(64 * gap):
                yield None, frame.tick + 64 + index

    def drive(self):
        dut = self.dut
        item = next(self.stream, None) if self.stream else None
        if item is None or item[0] is None:
            tick = item[1] if item else 0
            dut.i_row_tag.value = pack_tag(int(item is not None), 0, tick, self.mode)
            dut.i_frame.value = 0
            return
        frame, index = item
        tick = frame.tick + index
        staged = int(self.staged_from is not None and tick >= self.staged_from)
        dut.i_row_tag.value = pack_tag(1, 1, tick, self.mode, staged)
        dut.i_row.value = link.pack_rows(frame.rows[index][None], 24, 384)
        dut.i_frame.value = pack_frame_info(frame) if index == 63 else self.rng.getrandbits(487)
        if index == 0:
            self.row_zero_cycles[frame.tick] = self.cycle

    def sample(self, ready):
        """Outputs of this cycle, with the ready that is driven in it."""
        dut = self.dut
        for name in ("o_pkt_drop", "o_pkt_sent", "o_epoch_passed"):
            if read(getattr(dut, name)):
                self.events[name] += 1
                if name == "o_epoch_passed":
                    self.epoch_cycles.append(self.cycle)
        if read(dut.o_out_tvalid):
            if not self.beats:
                self.first_beat_cycles.append(self.cycle)
            if ready:
                self.beats.append(read(dut.o_out_tdata))
                if read(dut.o_out_tlast):
                    self.packets.append(self.beats)
                    self.beats = []

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.limit, f"watchdog: cycle {self.cycle}"
        ready = int(self.rng.random() < self.tready)
        self.dut.i_out_tready.value = ready
        self.sample(ready)
        self.drive()
        self.dut.i_enable_out.value = self.enable
        self.dut.i_width.value = self.width

    async def run_cycles(self, cycles):
        for _ in range(cycles):
            await self.step()

    # Expected values from the model

    def scale_words(self, tick):
        staged = self.staged_from is not None and tick >= self.staged_from
        return self.shadow if staged else self.active

    def expected_packet(self, frame):
        if getattr(frame, "width", WIDTH_8BIT) == WIDTH_4BIT:
            return self.expected_packet_4bit(frame)
        n = 1 << self.mode
        samples = np.zeros((ROWS, 8, 2), dtype=np.int64)
        saturations = Counter()
        for index in range(ROWS):
            tick = frame.tick + index
            words = self.scale_words(tick)
            for element in range(8):
                beam = 4 * (tick % n) + element // 2
                scale = 2 * beam + element % 2
                mult, shift = tail.split_scale(words[scale])
                clipped = False
                for part in range(2):
                    value, saturated = tail.quantize(int(frame.rows[index, element, part]), mult,
                                                     shift)
                    samples[index, element, part] = value
                    clipped |= saturated
                saturations[scale] += int(clipped)
        out = Frame(tick=frame.tick, mode=frame.mode, chips=frame.chips,
                    up_missing=frame.up_missing, in_missing=frame.in_missing,
                    position=self.position, count_sums=frame.count_sums, samples=samples)
        return packet.build_packet(out), saturations

    def expected_packet_4bit(self, frame):
        """Packet of a frame with 4-bit input: the halves of beam beta = 2j + s' are the
        sums of slots s' and s' + 2, added before the scale of 2*beta + pol, and a row
        gives four samples. Built here from the packet layout, not by the model."""
        n = 1 << frame.mode
        samples = np.zeros((ROWS, 4, 2), dtype=np.int64)
        saturations = Counter()
        for index in range(ROWS):
            tick = frame.tick + index
            words = self.scale_words(tick)
            for element in range(4):
                half, pol = divmod(element, 2)
                beta = 2 * (tick % n) + half
                scale = 2 * beta + pol
                mult, shift = tail.split_scale(words[scale])
                clipped = False
                for part in range(2):
                    total = int(frame.rows[index, element, part]) + int(frame.rows[index, element + 4, part])
                    value, saturated = quantize_sum(total, mult, shift)
                    samples[index, element, part] = value
                    clipped |= saturated
                saturations[scale] += int(clipped)
        beat0 = (MAGIC | 1 << 32 | (frame.mode & 3) << 40 | WIDTH_4BIT << 42
                 | (frame.chips & 0x1F) << 48 | int(bool(frame.up_missing)) << 56
                 | int(bool(frame.in_missing)) << 57 | (self.position & 0xF) << 64
                 | (frame.tick & TICK_MASK) << 128)
        beat1 = 0
        for beta in range(16):
            row_beam = 4 * (beta // 2) + beta % 2
            total = int(frame.count_sums[row_beam]) + int(frame.count_sums[row_beam + 2])
            beat1 |= total << (16 * beta)
        beats = [beat0, beat1]
        for k in range(8):
            beat = 0
            for i in range(8):
                for element in range(4):
                    byte = 8 * i + 2 * element
                    beat |= (int(samples[8 * k + i, element, 0]) & 0xFF) << (8 * byte)
                    beat |= (int(samples[8 * k + i, element, 1]) & 0xFF) << (8 * (byte + 1))
            beats.append(beat)
        return beats, saturations

    def check_packets(self, frames):
        """The received packets are exactly the packets of the given frames, in order,
        and the saturation counters add up over all frames that went through."""
        assert len(self.packets) == len(frames), (
            f"{len(self.packets)} packets, expected {len(frames)}")
        for frame, beats in zip(frames, self.packets):
            want, _ = self.expected_packet(frame)
            if len(beats) != len(want):
                where = [want.index(beat) if beat in want else None for beat in beats]
                raise AssertionError(f"frame {frame.tick:#x}: {len(beats)} beats {where}")
            for index, (got, expected) in enumerate(zip(beats, want)):
                if got != expected and getattr(frame, "width", WIDTH_8BIT) == WIDTH_4BIT:
                    raise AssertionError(f"frame {frame.tick:#x} with 4-bit input: beat {index} "
                                         f"differs in bytes {differing_bytes(got, expected)[:8]}")
                if got != expected:
                    parsed = packet.parse_packet(beats)
                    raise AssertionError(
                        f"frame {frame.tick:#x} beat {index} differs; parsed tick "
                        f"{parsed.tick:#x} mode {parsed.mode} chips {parsed.chips}")

    def check_saturation(self, frames):
        total = Counter()
        for frame in frames:
            total.update(self.expected_packet(frame)[1])
        value = read(self.dut.o_sat_cnt)
        got = [(value >> (32 * index)) & 0xFFFFFFFF for index in range(SCALES)]
        want = [total[index] for index in range(SCALES)]
        assert got == want, f"saturation counters {got[:8]}..., expected {want[:8]}..."
        return sum(want)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_quantize_packets(dut):
    """Every sample against the model's quantization in each mode, with random and
    extreme sums and scales, shadow scales from a staged tick on, packet layout against
    the model's packet builder, and the saturation counters."""
    bench = None
    for mode in range(4):
        bench = TailBench(dut, seed=20 + mode, mode=mode)
        if mode == 0:
            await bench.start()
        else:
            dut.i_scale_active.value = pack_scales(bench.active)
            dut.i_scale_shadow.value = pack_scales(bench.shadow)
            await bench.reset(3)
        bench.staged_from = FIRST_TICK + 64 * 2 + 17
        bench.schedule(4, extremes=mode % 2 == 1)
        await bench.run_cycles(4 * 64 + TAIL_LAT + 40)
        bench.check_packets(bench.frames)
        saturated = bench.check_saturation(bench.frames)
        assert saturated > 0, "no saturation exercised"
        assert bench.events["o_pkt_sent"] == 4 and bench.events["o_pkt_drop"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_latency(dut):
    """With the MAC ready and the FIFO empty, the first beat of a packet is presented
    TAIL_LAT cycles after the frame's first row entered."""
    bench = TailBench(dut, seed=30)
    await bench.start()
    bench.schedule(3, gap=1)
    await bench.run_cycles(6 * 64 + TAIL_LAT + 40)
    bench.check_packets(bench.frames)
    for frame, cycle in zip(bench.frames, bench.first_beat_cycles):
        latency = cycle - bench.row_zero_cycles[frame.tick]
        assert latency == TAIL_LAT, f"frame {frame.tick:#x}: latency {latency}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_backpressure(dut):
    """A MAC that is ready half the time still takes every packet whole and in order."""
    bench = TailBench(dut, seed=31, mode=1)
    await bench.start()
    bench.tready = 0.5
    bench.schedule(10, gap=1)
    await bench.run_cycles(20 * 64 + 400)
    bench.check_packets(bench.frames)
    assert bench.events["o_pkt_drop"] == 0 and bench.events["o_pkt_sent"] == 10


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_whole_packet_drop(dut):
    """With the MAC stalled, packets that do not fit when their first row arrives are
    dropped whole and counted. The FIFO holds at least four, and they come out whole
    once the MAC is ready again."""
    bench = TailBench(dut, seed=32, mode=2)
    await bench.start()
    bench.tready = 0.0
    frames = 9
    bench.schedule(frames)
    await bench.run_cycles(frames * 64 + TAIL_LAT + 20)
    dropped = bench.events["o_pkt_drop"]
    kept = frames - dropped
    assert kept >= 4, f"only {kept} packets kept"
    assert dropped > 0
    bench.tready = 1.0
    await bench.run_cycles(kept * 18 + 40)
    bench.check_packets(bench.frames[:kept])
    assert bench.events["o_pkt_sent"] == kept
    # The saturation counters cover every frame, sent or dropped
    bench.check_saturation(bench.frames)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cut_frames(dut):
    """A frame cut by the output being disabled, or with a row missing, is never sent,
    and the frames after it are."""
    bench = TailBench(dut, seed=33)
    await bench.start()
    bench.schedule(4)
    await bench.run_cycles(64 + 20)
    bench.enable = 0
    await bench.step()
    bench.enable = 1
    await bench.run_cycles(3 * 64 + TAIL_LAT + 40)
    bench.check_packets([bench.frames[0], bench.frames[2], bench.frames[3]])
    assert bench.events["o_pkt_drop"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cut_at_every_row(dut):
    """A stop may cut a frame after any number of rows, also in the cycle in which the
    packet before it closes or has its last beat read. Only the cut frames are missing,
    and the FIFO still holds four packets after all the cuts."""
    bench = TailBench(dut, seed=36)
    await bench.start()
    bench.schedule(2 * ROWS)
    for row in range(ROWS):
        await bench.run_cycles(ROWS + row)
        bench.enable = 0
        await bench.step()
        bench.enable = 1
        await bench.run_cycles(ROWS - row - 1)
    await bench.run_cycles(TAIL_LAT + 40)
    bench.check_packets(bench.frames[0::2])
    assert bench.events["o_pkt_drop"] == 0

    bench.packets = []
    bench.frames = []
    bench.tready = 0.0
    frames = 6
    bench.schedule(frames, first=FIRST_TICK + 0x10000)
    await bench.run_cycles(frames * 64 + TAIL_LAT + 20)
    kept = frames - bench.events["o_pkt_drop"]
    assert kept >= 4, f"only {kept} packets kept after the cuts"
    bench.tready = 1.0
    await bench.run_cycles(kept * 18 + 40)
    bench.check_packets(bench.frames[:kept])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_packet(dut):
    """A core reset while a packet goes out ends it at once. The first frame after the
    reset goes out whole."""
    bench = TailBench(dut, seed=34)
    await bench.start()
    bench.tready = 0.3
    bench.schedule(2)
    await bench.run_cycles(64 + TAIL_LAT + 6)
    assert bench.beats, "no packet in progress"
    await bench.reset(3)
    before = len(bench.packets)
    bench.tready = 1.0
    bench.frames = []
    bench.schedule(2, first=FIRST_TICK + 0x1000)
    await bench.run_cycles(2 * 64 + TAIL_LAT + 40)
    bench.packets = bench.packets[before:]
    bench.check_packets(bench.frames)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_epoch_passed(dut):
    """The epoch is reported once, in the cycle before the row tagged with it is on the
    input, so that the control unit ends it as that row reaches the scaling stage. Also
    when the output is disabled and when the stream jumps over the tick, and never from
    rows that arrive within EPOCH_AGE_MIN cycles of the arm."""
    bench = TailBench(dut, seed=35)
    await bench.start()
    bench.enable = 0

    # rows past the tick right after the arm are taken for the old timebase's
    epoch = FIRST_TICK + 100
    dut.i_epoch_tick.value = epoch
    dut.i_epoch_pending.value = 1
    bench.schedule(2)
    await bench.run_cycles(EPOCH_AGE_MIN - 8)
    assert bench.epoch_cycles == [], f"epoch passed {bench.epoch_cycles} within {EPOCH_AGE_MIN} cycles of its arm"
    dut.i_epoch_pending.value = 0
    await bench.run_cycles(200)

    # armed long before its row
    epoch = FIRST_TICK + 0x1000 + 100
    dut.i_epoch_tick.value = epoch
    await bench.step()
    dut.i_epoch_pending.value = 1
    await bench.run_cycles(EPOCH_AGE_MIN + 4)
    bench.schedule(3, first=FIRST_TICK + 0x1000)
    await bench.run_cycles(3)
    entered = bench.row_zero_cycles[FIRST_TICK + 0x1000] + 100
    await bench.run_cycles(150)
    assert bench.epoch_cycles == [entered - 1], f"epoch pulses at {bench.epoch_cycles}, row E entered at {entered}"
    dut.i_epoch_pending.value = 0
    await bench.run_cycles(3)

    # jump over the epoch tick
    epoch = FIRST_TICK + 0x10000 + 3
    dut.i_epoch_tick.value = epoch
    await bench.step()
    dut.i_epoch_pending.value = 1
    await bench.run_cycles(EPOCH_AGE_MIN + 4)
    bench.schedule(1, first=FIRST_TICK + 0x10040)
    await bench.run_cycles(80)
    assert len(bench.epoch_cycles) == 2, f"epoch pulses at {bench.epoch_cycles}"
    assert bench.epoch_cycles[1] - bench.row_zero_cycles[FIRST_TICK + 0x10040] == 2


# 4-bit input

def sat_counters(dut):
    value = read(dut.o_sat_cnt)
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(SCALES)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_quantize_packets(dut):
    """With 4-bit input, every sample of the halves' sum against the bench's own
    computation in each mode, with random and extreme sums and scales, shadow scales
    from a staged tick on, the 10-beat packet layout, and the saturation counters of
    the 4-bit beams, which leave SAT_CNT 32 to 63 at zero."""
    bench = None
    for mode in range(4):
        bench = TailBench(dut, seed=40 + mode, mode=mode, width=WIDTH_4BIT)
        if mode == 0:
            await bench.start()
        else:
            dut.i_scale_active.value = pack_scales(bench.active)
            dut.i_scale_shadow.value = pack_scales(bench.shadow)
            await bench.reset(3)
        bench.staged_from = FIRST_TICK + 64 * 2 + 17
        bench.schedule(4, extremes=mode % 2 == 1)
        await bench.run_cycles(4 * 64 + TAIL_LAT + 40)
        bench.check_packets(bench.frames)
        assert all(len(beats) == 10 for beats in bench.packets)
        saturated = bench.check_saturation(bench.frames)
        assert saturated > 0, "no saturation exercised"
        assert sat_counters(dut)[32:] == [0] * 32, "SAT_CNT 32 to 63 moved with 4-bit input"
        assert bench.events["o_pkt_sent"] == 4 and bench.events["o_pkt_drop"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_latency(dut):
    """The first beat of a packet of 4-bit input leaves TAIL_LAT cycles after the frame's
    first row entered, as with 8-bit input."""
    bench = TailBench(dut, seed=44, mode=1, width=WIDTH_4BIT)
    await bench.start()
    bench.schedule(3, gap=1)
    await bench.run_cycles(6 * 64 + TAIL_LAT + 40)
    bench.check_packets(bench.frames)
    assert len(bench.first_beat_cycles) == 3
    for frame, cycle in zip(bench.frames, bench.first_beat_cycles):
        latency = cycle - bench.row_zero_cycles[frame.tick]
        assert latency == TAIL_LAT, f"frame {frame.tick:#x}: latency {latency}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_coherent_full_scale(dut):
    """A coherent full-scale source puts the largest sums in both halves of every beam.
    Their 25-bit sum saturates every output sample, and each 4-bit beam's counter counts
    its samples. Halves of opposite sign cancel before the scale, and two most negative
    halves keep their 25-bit sum through a shift of 24."""
    mode = 2
    n = 1 << mode
    bench = TailBench(dut, seed=45, mode=mode, width=WIDTH_4BIT)
    bench.active = [0x0007_0001] * SCALES
    bench.shadow = list(bench.active)
    await bench.start()
    top = (1 << 23) - 1

    # Coherent full scale, both polarizations, I and Q
    bench.schedule(1)
    frame = bench.frames[0]
    frame.rows[:, :, :] = top
    await bench.run_cycles(64 + TAIL_LAT + 40)
    bench.check_packets(bench.frames)
    payload = bench.packets[0][2:]
    assert all(beat == int.from_bytes(b"\x7f" * 64, "little") for beat in payload), \
        "a full-scale coherent sum did not saturate to +127 everywhere"
    counts = sat_counters(dut)
    want = [64 // n if index < 4 * n else 0 for index in range(SCALES)]
    assert counts == want, f"SAT_CNT {counts[:4 * n]}, expected {want[:4 * n]}"

    # Cancelling halves, and the most negative halves with a shift of 24
    bench.active = [1 | 24 << 16 if index % 2 else 0x0007_0001 for index in range(SCALES)]
    bench.shadow = list(bench.active)
    dut.i_scale_active.value = pack_scales(bench.active)
    dut.i_scale_shadow.value = pack_scales(bench.shadow)
    await bench.reset(3)
    bench.packets = []
    bench.frames = []
    bench.schedule(1, first=FIRST_TICK + 0x1000)
    frame = bench.frames[0]
    frame.rows[:, 0:4:2, :] = top
    frame.rows[:, 4:8:2, :] = -top
    frame.rows[:, 1:4:2, :] = -(1 << 23)
    frame.rows[:, 5:8:2, :] = -(1 << 23)
    await bench.run_cycles(64 + TAIL_LAT + 40)
    bench.check_packets(bench.frames)
    for beat in bench.packets[0][2:]:
        for row in range(8):
            for element in range(4):
                byte = 8 * row + 2 * element
                want_byte = 0x00 if element % 2 == 0 else 0xFF
                for part in range(2):
                    got = (beat >> (8 * (byte + part))) & 0xFF
                    assert got == want_byte, f"element {element}: byte {got:#04x}, expected {want_byte:#04x}"
    assert sat_counters(dut) == [0] * SCALES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_backpressure(dut):
    """A MAC that is ready half the time takes every 10-beat packet whole and in order."""
    bench = TailBench(dut, seed=46, mode=3, width=WIDTH_4BIT)
    await bench.start()
    bench.tready = 0.5
    bench.schedule(10, gap=1)
    await bench.run_cycles(20 * 64 + 400)
    bench.check_packets(bench.frames)
    assert bench.events["o_pkt_drop"] == 0 and bench.events["o_pkt_sent"] == 10


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_whole_packet_drop(dut):
    """With the MAC stalled, the FIFO keeps four packets of 4-bit input and drops the
    others whole. Then, with packets of both widths in the FIFO after a stop and a width
    change, it still keeps four in all, and each goes out whole at its own length."""
    bench = TailBench(dut, seed=47, mode=0, width=WIDTH_4BIT)
    await bench.start()
    bench.tready = 0.0
    frames = 9
    bench.schedule(frames)
    await bench.run_cycles(frames * 64 + TAIL_LAT + 20)
    dropped = bench.events["o_pkt_drop"]
    assert frames - dropped == 4, f"{frames - dropped} packets kept, expected 4"
    bench.tready = 1.0
    await bench.run_cycles(4 * 10 + 40)
    bench.check_packets(bench.frames[:4])
    assert bench.events["o_pkt_sent"] == 4
    bench.check_saturation(bench.frames)

    # Two packets of 8-bit input, a stop, then 4-bit input with the MAC still stalled
    await bench.reset(3)
    bench.packets = []
    bench.frames = []
    bench.events.clear()
    bench.tready = 0.0
    bench.width = WIDTH_8BIT
    bench.schedule(2, first=FIRST_TICK + 0x2000)
    await bench.run_cycles(2 * 64 + 10)
    bench.enable = 0
    await bench.run_cycles(4)
    bench.width = WIDTH_4BIT
    await bench.run_cycles(4)
    bench.enable = 1
    eight = list(bench.frames)
    bench.schedule(4, first=FIRST_TICK + 0x3000)
    await bench.run_cycles(4 * 64 + TAIL_LAT + 20)
    assert bench.events["o_pkt_drop"] == 2, f"{bench.events['o_pkt_drop']} drops, expected 2"
    bench.tready = 1.0
    await bench.run_cycles(2 * 18 + 2 * 10 + 40)
    kept = eight + bench.frames[2:4]
    bench.check_packets(kept)
    assert [len(beats) for beats in bench.packets] == [18, 18, 10, 10]


# Short resets

async def short_resets(dut, seed, cycles, width=WIDTH_8BIT):
    """Core resets of the given number of edges at random cycles of a frame or its packet,
    and just after a stop with the last rows still in the stages. The frames after the
    last reset go out whole, and the saturation counters count them alone."""
    bench = TailBench(dut, seed=seed, mode=1, width=width)
    await bench.start()
    rng = bench.rng
    first = FIRST_TICK
    for _ in range(3):
        # In traffic
        bench.tready = 0.5
        first += 0x1000
        bench.schedule(2, extremes=True, first=first)
        await bench.run_cycles(rng.randint(8, 64 + TAIL_LAT + 30))
        await bench.reset(cycles)

        # Just after a stop
        first += 0x1000
        bench.schedule(1, gap=1, extremes=True, first=first)
        await bench.run_cycles(64 + rng.randint(0, 8))
        await bench.reset(cycles)

    before = len(bench.packets)
    bench.tready = 1.0
    bench.frames = []
    bench.events.clear()
    bench.schedule(3, extremes=True, first=first + 0x1000)
    await bench.run_cycles(3 * 64 + TAIL_LAT + 60)
    bench.packets = bench.packets[before:]
    bench.check_packets(bench.frames)
    assert bench.check_saturation(bench.frames) > 0, "no saturation exercised"
    assert bench.events["o_pkt_sent"] == 3 and bench.events["o_pkt_drop"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_one_edge_resets(dut):
    """Resets of one edge in traffic and after a stop, with 8-bit input."""
    await short_resets(dut, 61, 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_4bit_one_edge_resets(dut):
    """The same with 4-bit input."""
    await short_resets(dut, 62, 1, WIDTH_4BIT)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_two_edge_resets(dut):
    """The same with resets of two edges."""
    await short_resets(dut, 63, 2)
