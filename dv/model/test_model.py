import math
import random
import zlib

import numpy as np
import pytest

from ngp_model import arith, engine, farrow, lane, link, packet, phasor, tail
from ngp_model.frame import Frame


# rounding and saturation

def test_rnd_ties_go_up():
    assert arith.rnd(5, 1) == 3
    assert arith.rnd(-5, 1) == -2
    assert arith.rnd(3, 2) == 1
    assert arith.rnd(-6, 2) == -1
    assert arith.rnd(-7, 2) == -2
    assert arith.rnd(-123, 0) == -123


def test_rnd_array_matches_scalar():
    values = np.arange(-300, 300, dtype=np.int64)
    shifts = np.arange(600, dtype=np.int64) % 9
    expected = [math.floor(v / 2 ** s + 0.5) for v, s in zip(values.tolist(), shifts.tolist())]
    assert arith.rnd(values, shifts).tolist() == expected


def test_sat_and_wrap_edges():
    assert arith.sat(127, 8) == 127
    assert arith.sat(128, 8) == 127
    assert arith.sat(-128, 8) == -128
    assert arith.sat(-129, 8) == -128
    assert arith.wrap(128, 8) == -128
    assert arith.wrap(256, 8) == 0
    assert arith.wrap(-129, 8) == 127
    assert arith.to_signed(0xFFFFFF, 24) == -1
    assert arith.to_signed(0x7FFFFF, 24) == 0x7FFFFF
    assert arith.to_signed(1 << 63, 64) == -(1 << 63)
    assert arith.sat(np.array([-600000, 0, 600000]), 20).tolist() == [-524288, 0, 524287]
    assert arith.wrap(np.array([1 << 23, -(1 << 23) - 1]), 24).tolist() == [-(1 << 23), (1 << 23) - 1]


# branch filters and lane

def test_reset_set_interpolates_ramp():
    taps = [100 - 10 * k for k in range(8)]
    v_i, v_q = farrow.branch_outputs(farrow.RESET_COEFS, taps, [-t for t in taps])
    assert v_i == [70 * 256, -10 * 256, 0, 0]
    assert v_q == [-70 * 256, 10 * 256, 0, 0]
    for mu, expected in [(0, 70 * 256), (0x8000, 65 * 256), (0x4000, 67.5 * 256)]:
        y_i, y_q = lane.horner(v_i, v_q, mu)
        assert y_i == expected
        assert y_q == -expected


def test_reset_set_on_parabola():
    # taps x(t - kN) = k^2, the cubic interpolant is exact: x(3 + mu) = (3 + mu)^2
    taps = [k * k for k in range(8)]
    v_i, _ = farrow.branch_outputs(farrow.RESET_COEFS, taps, taps)
    for mu in [0, 0x4000, 0x8000, 0xC000]:
        y, _ = lane.horner(v_i, v_i, mu)
        assert abs(y / 256 - (3 + mu / 65536) ** 2) < 0.02


def test_reset_set_is_rounded_fractions():
    fractions = [
        [0, 1, 0, 0],
        [-1 / 3, -1 / 2, 1, -1 / 6],
        [1 / 2, -1, 1 / 2, 0],
        [-1 / 6, 1 / 2, -1 / 2, 1 / 6],
    ]
    for r in range(4):
        assert farrow.RESET_COEFS[r][2:6] == [round(65536 * c) for c in fractions[r]]
        assert farrow.RESET_COEFS[r][:2] == [0, 0] and farrow.RESET_COEFS[r][6:] == [0, 0]


def test_branch_and_horner_extremes():
    big = [131071] * 8
    v, w = farrow.branch_outputs([big] * 4, [127] * 8, [-128] * 8)
    assert v == [520188] * 4
    assert w == [-524284] * 4
    assert lane.horner([524287] * 4, [-524288] * 4, 0xFFFF) == (524287, -524288)
    assert lane.horner([0, 0, 0, 1], [0, 0, 0, -1], 0x8000) == (1, 0)


def test_unit_gain_gives_128():
    v_i, v_q = farrow.branch_outputs(farrow.RESET_COEFS, [0, 0, 0, 1, 0, 0, 0, 0], [0] * 8)
    y_i, y_q = lane.horner(v_i, v_q, 0)
    assert lane.apply_weight(y_i, y_q, 65536, 0) == (128, 0)
    assert lane.apply_weight(y_i, y_q, 0, 65536) == (0, 128)


def test_weight_rounding_and_saturation():
    assert lane.apply_weight(1, 0, 65536, 0) == (1, 0)
    assert lane.apply_weight(-1, 0, 65536, 0) == (0, 0)
    assert lane.apply_weight(524287, 524287, 131071, 131071) == (0, 32767)


def test_counter_steps():
    k0, r0 = 3, 0x40000000
    assert lane.counter(k0, r0, 0, 5) == (3, 0x4000)
    assert lane.counter(k0, r0, -(1 << 30), 3) == (4, 0)
    assert lane.counter(k0, r0, 1 << 30, 2) == (2, 0xC000)
    assert lane.counter(-1, 0, 1, 1) == (-2, 0xFFFF)
    assert lane.counter(127, 0xFFFFFFFF, -1, 1) == (-128, 0)
    mb = np.arange(64)
    k, mu = lane.counter(np.full(64, -2), np.full(64, 123456), np.full(64, -98765432), mb)
    assert list(zip(k.tolist(), mu.tolist())) == [lane.counter(-2, 123456, -98765432, m) for m in range(64)]


def test_contributes():
    assert lane.contributes(True, 15, False)
    assert lane.contributes(True, -15, False)
    assert not lane.contributes(True, 16, False)
    assert not lane.contributes(True, -16, False)
    assert not lane.contributes(False, 0, False)
    assert not lane.contributes(True, 0, True)
    assert not lane.clamped(False, 40)
    assert lane.clamped(True, -16)


# model engine

def test_engine_example():
    c0 = int(3.25 * 65536)
    c1 = 1 << 30
    tau, delta, phi = engine.state(c0, c1, 0, 0x80000000, 0, 0)
    assert engine.lane_values(tau, delta, phi) == (3, 0x40000000, -(1 << 22), 0x800000)
    tau, delta, phi = engine.state(c0, c1, 0, 0x80000000, 0, 1)
    assert engine.lane_values(tau, delta, phi)[:2] == (3, int(0.3125 * 2 ** 32))


def test_engine_saturates_offset():
    tau, delta, phi = engine.state(200 << 16, 0, 0, 0, 0, 0)
    assert engine.lane_values(tau, delta, phi)[0] == 127
    tau, delta, phi = engine.state(-200 << 16, 0, 0, 0, 0, 0)
    assert engine.lane_values(tau, delta, phi)[0] == -128


def test_closed_form_equals_forward_differences():
    rng = random.Random(7)
    for _ in range(40):
        fields = [rng.getrandbits(32) for _ in range(5)]
        c2, p1 = fields[2], fields[4]
        state = engine.state(*fields, 0)
        for k in range(1, 600):
            state = engine.step(*state, c2, p1)
            assert state == engine.state(*fields, k)
        skipped = engine.state(*fields, 1)
        assert engine.step(*skipped, c2, p1) == engine.state(*fields, 2)


def test_engine_arrays_match_scalar():
    rng = np.random.default_rng(3)
    fields = [rng.integers(0, 1 << 32, 200, dtype=np.int64) for _ in range(5)]
    k = rng.integers(0, 5000, 200)
    tau, delta, phi = engine.state_array(*fields, k)
    values = engine.lane_values_array(tau, delta, phi)
    for i in range(200):
        scalar = engine.state(*(int(f[i]) for f in fields), int(k[i]))
        assert scalar == (tau[i], delta[i], phi[i])
        assert engine.lane_values(*scalar) == tuple(int(v[i]) for v in values)


# phasor

def test_atan_table():
    assert phasor.ATAN == [2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                           10430, 5215, 2608, 1304, 652, 326, 163, 81]


def cordic_by_rotation(theta):
    # independent restatement: rotate the complex start vector, pick quadrant by angle
    x, y = 159188, 0
    z = theta % (1 << 22)
    for i in range(16):
        d = 1 if z >= 0 else -1
        x, y = x - d * (y // 2 ** i), y + d * (x // 2 ** i)
        z -= d * phasor.ATAN[i]
    quadrant = theta // (1 << 22)
    c, s = x, y
    for _ in range(quadrant):
        c, s = -s, c

    def q18(v):
        return max(-(1 << 17), min((1 << 17) - 1, math.floor(v / 4 + 0.5)))

    return q18(c), q18(s)


def test_cordic_exact_and_accurate():
    rng = random.Random(11)
    thetas = [0, 1 << 22, 1 << 23, 3 << 22, (1 << 24) - 1] + [rng.getrandbits(24) for _ in range(3000)]
    array_cos, array_sin = phasor.cordic(np.array(thetas))
    worst = 0.0
    for n, theta in enumerate(thetas):
        c, s = phasor.cordic(theta)
        assert (c, s) == cordic_by_rotation(theta)
        assert (c, s) == (array_cos[n], array_sin[n])
        angle = 2 * math.pi * theta / 2 ** 24
        worst = max(worst, abs(c - 65536 * math.cos(angle)), abs(s - 65536 * math.sin(angle)))
    assert worst < 4
    print(f"CORDIC worst error {worst:.2f} LSB of 2^-16")
    assert phasor.cordic(0)[1] in (-1, 0, 1)
    assert abs(phasor.cordic(0)[0] - 65536) <= 2


def test_weight_unit_gain():
    assert phasor.weight(65536, 0, 16384, 0) == (65536, 0)
    assert phasor.weight(0, 65536, 16384, 0) == (0, 65536)
    assert phasor.weight(65536, 0, 0, -16384) == (0, -65536)
    assert phasor.weight(65536, 65536, 32767, -32768) == (131071, -4)
    assert phasor.weight(1, 0, 8192, 0) == (1, 0)
    assert phasor.weight(-1, 0, 8192, 0) == (0, 0)


# tail

def test_tail_quantize():
    assert tail.quantize(128, 1, 7) == (1, False)
    assert tail.quantize(-64, 1, 7) == (0, False)
    assert tail.quantize(-192, 1, 7) == (-1, False)
    assert tail.quantize(127, 1, 0) == (127, False)
    assert tail.quantize(128, 1, 0) == (127, True)
    assert tail.quantize(-128, 1, 0) == (-128, False)
    assert tail.quantize((1 << 23) - 1, 255, 31) == (1, False)
    assert tail.quantize((1 << 23) - 1, 65535, 31) == (127, True)
    assert tail.quantize(-(1 << 23), 65535, 0) == (-128, True)
    assert tail.quantize(0xFFFF80, 1, 0) == (-128, False)
    assert tail.split_scale(tail.RESET_SCALE) == (1, 7)


# link and packet

def test_crc_matches_zlib():
    rng = random.Random(5)
    for length in [0, 1, 2, 7, 64, 1000]:
        data = bytes(rng.getrandbits(8) for _ in range(length))
        assert link.crc32(data) == zlib.crc32(data)
    assert link.crc32(b"123456789") == 0xCBF43926


def test_control_words():
    assert link.align_word(2, 5) == 0xFA050278
    assert link.decode_control(0xFA050278) == ("ALIGN", 2, 5)
    assert link.decode_control(0x07) == ("IDLE",)
    assert link.decode_control(0xFB050278) is None
    assert link.decode_control(0x07 | 1 << 100) is None
    assert link.join_column(link.split_column(12345 << 300)) == 12345 << 300


def random_frame(rng, bits=24):
    low, high = -(1 << (bits - 1)), 1 << (bits - 1)
    return Frame(
        tick=int(rng.integers(0, 1 << 40)) * 64, mode=int(rng.integers(0, 4)),
        chips=int(rng.integers(1, 16)), up_missing=bool(rng.integers(2)),
        in_missing=bool(rng.integers(2)), position=int(rng.integers(0, 16)),
        rows=rng.integers(low, high, (64, 8, 2)), samples=rng.integers(-128, 128, (64, 8, 2)),
        count_sums=rng.integers(0, 1 << 15, 32))


def test_frame_layout():
    rng = np.random.default_rng(1)
    frame = random_frame(rng)
    columns = link.pack_frame(frame)
    assert len(columns) == 50
    header = columns[0]
    assert header & ((1 << 64) - 1) == frame.tick
    assert (header >> 64) & 3 == frame.mode
    assert (header >> 66) & 31 == frame.chips
    assert (header >> 73) & 15 == frame.position
    assert header >> 77 == 0

    # row 5 is row 1 of group 1, element 3 Q sits at 384 + 48*3 + 24 of that group
    group = columns[4] | columns[5] << 512 | columns[6] << 1024
    assert arith.to_signed((group >> (384 + 144 + 24)) & 0xFFFFFF, 24) == frame.rows[5, 3, 1]
    assert (columns[-1] >> (15 * 31)) & 0x7FFF == frame.count_sums[31]

    data = b"".join(c.to_bytes(64, "little") for c in columns[:-1]) + columns[-1].to_bytes(64, "little")[:60]
    assert (columns[-1] >> 480) == zlib.crc32(data)

    back = link.unpack_frame(columns)
    assert back.crc_ok
    frame.samples = None
    assert back.same_content(frame)
    assert link.header_valid(columns, frame.position + 1) == (frame.chips <= 15)
    columns[10] ^= 1 << 77
    assert not link.unpack_frame(columns).crc_ok


def test_packet_layout():
    rng = np.random.default_rng(2)
    frame = random_frame(rng)
    beats = packet.build_packet(frame)
    assert len(beats) == 18
    assert beats[0] & 0xFFFFFFFFFF == 0x014E475042
    assert (beats[0] >> 128) & ((1 << 64) - 1) == frame.tick
    assert (beats[0] >> 48) & 31 == frame.chips
    assert (beats[1] >> 16 * 7) & 0xFFFF == frame.count_sums[7]
    assert arith.to_signed((beats[2 + 3] >> (128 * 2 + 16 * 5 + 8)) & 0xFF, 8) == frame.samples[14, 5, 1]
    back = packet.parse_packet(beats)
    assert back.magic == packet.MAGIC and back.version == 1 and back.reserved_zero
    frame.rows = None
    assert back.same_content(frame)


# whole chip

from ngp_model import reference
from ngp_model.chip import (Beat, ChipModel, ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL,
                            samples_from_tdata, tdata_from_samples)
from ngp_model.tables import Bank


def random_bank(rng, offset=(-2, 6), drift=1 << 26):
    return Bank(c0=rng.integers(offset[0] << 16, offset[1] << 16, (16, 32)),
                c1=rng.integers(-drift, drift, (16, 32)),
                c2=rng.integers(-1 << 20, 1 << 20, (16, 32)),
                p0=rng.integers(0, 1 << 32, (16, 32)),
                p1=rng.integers(-1 << 24, 1 << 24, (16, 32)),
                gains=rng.integers(-20000, 20000, (32, 2)))


def timely_beats(rng, stamps, lead=4, flag_rate=0.0):
    beats = {}
    for stamp in stamps:
        flags = sum(1 << a for a in range(16) if rng.random() < flag_rate)
        beats[stamp] = Beat(tb=stamp - lead, samples=rng.integers(-128, 128, (32, 2)),
                            ts=stamp, flags=flags, last=True)
    return beats


class ScalarChip:
    """Tick-by-tick restatement of the datapath, reading samples by stamp from a dictionary."""

    def __init__(self, beats, segments, switches):
        self.beats = beats
        self.segments = segments      # (start, mode, coarse, coefs) in time order
        self.switches = switches      # (landing block, bank) in time order

    def segment(self, tick):
        index = max(i for i, s in enumerate(self.segments) if s[0] <= tick)
        return index, self.segments[index]

    def tap(self, read_tick, antenna, start, n, coarse):
        if read_tick < start:
            return None
        beat = self.beats.get(read_tick - n * coarse[antenna])
        if read_tick - n * coarse[antenna] < start or beat is None:
            return None
        return beat

    def lane(self, tick, antenna, slot):
        index, (start, mode, coarse, coefs) = self.segment(tick)
        n = 1 << mode
        context = tick % n
        sample = tick - context
        block = start + (sample - start) // (64 * n) * 64 * n
        mb = (sample - block) // n
        landed = [s for s in self.switches if s[0] <= block]
        previous_n = 1 << self.segments[index - 1][1] if index else n
        if not landed or (block == start and index and context >= previous_n):
            return None
        landing, bank = landed[-1]
        k_block = (block - max(landing, start)) // (64 * n)
        beam = 4 * context + slot
        fields = [int(getattr(bank, f)[antenna, beam]) for f in ("c0", "c1", "c2", "p0", "p1")]
        k0, r0, w, theta = engine.lane_values(*engine.state(*fields, k_block))
        k, mu = lane.counter(k0, r0, w, mb)
        if not -15 <= k <= 15:
            return "clamp", k, mu
        entry = sample - (16 + k) * n
        taps = [self.tap(entry - kk * n, antenna, start, n, coarse) for kk in range(8)]
        if any(t is None or (t.flags >> antenna) & 1 for t in taps):
            return "flagged", k, mu
        cos, sin = phasor.cordic(theta)
        out = []
        for pol in range(2):
            p = 2 * antenna + pol
            v_i, v_q = farrow.branch_outputs(coefs, [int(t.samples[p, 0]) for t in taps],
                                             [int(t.samples[p, 1]) for t in taps])
            y_i, y_q = lane.horner(v_i, v_q, mu)
            w_re, w_im = phasor.weight(cos, sin, int(bank.gains[p, 0]), int(bank.gains[p, 1]))
            out.append(lane.apply_weight(y_i, y_q, w_re, w_im))
        return "sum", k, mu, out

    def row(self, tick):
        sums = np.zeros((8, 2), dtype=np.int64)
        counts = [0] * 4
        clamps = 0
        for slot in range(4):
            for antenna in range(16):
                result = self.lane(tick, antenna, slot)
                if result is None:
                    continue
                if result[0] == "clamp":
                    clamps += 1
                elif result[0] == "sum":
                    counts[slot] += 1
                    for pol in range(2):
                        sums[2 * slot + pol] += result[3][pol]
        return arith.wrap(sums, 24), counts, clamps


def model_rows(chip):
    rows = np.concatenate([f.rows for f in chip.local_frames])
    return lambda tick: rows[tick - chip.t_start]


def test_tdata_round_trip():
    rng = np.random.default_rng(4)
    samples = rng.integers(-128, 128, (32, 2))
    tdata = tdata_from_samples(samples)
    assert (tdata >> 16 * 5) & 0xFF == samples[5, 0] & 0xFF
    assert (tdata >> (16 * 5 + 8)) & 0xFF == samples[5, 1] & 0xFF
    assert np.array_equal(samples_from_tdata(tdata), samples)


def test_impulse_gives_fixed_delay():
    for mode in range(4):
        n = 1 << mode
        chip = ChipModel(mode=mode, coarse=[3] * 16)
        t_start = chip.enable(1000)
        chip.arm_switch(1000, 0, Bank())
        stamps = range(t_start, t_start + 2048, n)
        beats = {s: Beat(tb=s - 2, samples=np.zeros((32, 2), dtype=np.int64), ts=s, last=True) for s in stamps}
        impulse = t_start + 200 * n
        beats[impulse].samples[4, 0] = 50
        chip.add_beats(list(beats.values()))
        chip.run(t_start + 2048)
        rows = model_rows(chip)
        expected_tick = impulse + (19 + 3) * n
        for context in range(n):
            assert rows(expected_tick + context)[0::2, 0].tolist() == [50 * 128] * 4
            assert rows(expected_tick + context)[1::2].sum() == 0
        nonzero = [t for t in range(t_start, t_start + 2048) if rows(t).any()]
        assert nonzero == list(range(expected_tick, expected_tick + n))


def test_half_sample_delay_is_lagrange_midpoint():
    chip = ChipModel(mode=0)
    t_start = chip.enable(0)
    chip.arm_switch(0, 0, Bank(c0=1 << 15))
    beats = {s: Beat(tb=s, samples=np.zeros((32, 2), dtype=np.int64), ts=s, last=True)
             for s in range(t_start, t_start + 512)}
    beats[t_start + 100].samples[0, 0] = 64
    chip.add_beats(list(beats.values()))
    chip.run(t_start + 512)
    rows = model_rows(chip)
    response = [int(rows(t_start + 100 + 19 + shift)[0, 0]) for shift in range(-2, 4)]
    assert response == [0, -512, 4608, 4608, -512, 0]


def scenario(mode_before, mode_after, seed, ticks=4096, flag_rate=0.02, gaps=20):
    rng = np.random.default_rng(seed)
    coarse_before = rng.integers(0, 4, 16)
    coarse_after = rng.integers(0, 4, 16)
    coefs_after = reference.quantize_coefs(reference.design_farrow_cubic(0.7))
    chip = ChipModel(mode=mode_before, coarse=coarse_before)
    t_start = chip.enable(5000)
    epoch = t_start + 1536
    assert chip.arm_epoch(5200, epoch, mode=mode_after, coarse=coarse_after, coefs=coefs_after)
    banks = [random_bank(rng), random_bank(rng)]
    chip.arm_switch(5000, 0, banks[0])
    second = epoch + 64 * (1 << mode_after) * 3 + 5
    chip.arm_switch(epoch, second, banks[1])
    n_before, n_after = 1 << mode_before, 1 << mode_after
    stamps = list(range(t_start - 256, epoch, n_before)) + list(range(epoch, t_start + ticks, n_after))
    beats = timely_beats(rng, stamps, flag_rate=flag_rate)
    for stamp in rng.choice(stamps, gaps, replace=False):
        del beats[int(stamp)]
    chip.add_beats(sorted(beats.values(), key=lambda b: b.tb))
    chip.run(t_start + ticks)

    # the first arm is late for tick 0 and lands on the first block it can reach
    block = 64 * n_before
    first = -(-(5000 + block + 64) // block) * block
    landing = second + (-second) % (64 * n_after)
    assert [(s.landing, s.late) for s in chip.switches] == [(first, True), (landing, False)]
    scalar = ScalarChip(beats, [(t_start, mode_before, coarse_before, farrow.RESET_COEFS),
                                (epoch, mode_after, coarse_after, coefs_after.tolist())],
                        [(first, banks[0]), (landing, banks[1])])
    return chip, scalar, rng, epoch, landing


@pytest.mark.parametrize("modes", [(0, 3), (2, 1), (1, 1), (3, 0)])
def test_rows_match_scalar_restatement(modes):
    chip, scalar, rng, epoch, landing = scenario(*modes, seed=sum(modes) + 10 * modes[0])
    rows = model_rows(chip)
    n_after = 1 << modes[1]
    ticks = list(rng.integers(chip.t_start, chip.t_start + 4096, 40))
    ticks += list(range(epoch - 4, epoch + 4)) + list(range(epoch + 64 * n_after - 2, epoch + 64 * n_after + 2))
    ticks += [landing - 1, landing, landing + 1]
    checked = 0
    for tick in ticks:
        sums, counts, clamps = scalar.row(int(tick))
        assert np.array_equal(rows(int(tick)), sums), tick
        assert chip.tick_counts[int(tick) - chip.t_start].tolist() == counts
        assert chip.tick_clamps[int(tick) - chip.t_start] == clamps
        checked += sum(counts)
    assert checked > 500


def test_count_sums_and_missing_flags():
    chip, scalar, rng, epoch, landing = scenario(1, 2, seed=3, ticks=2048, flag_rate=0.0, gaps=3)
    for frame in chip.local_frames:
        n = 1 << frame.mode
        expected = np.zeros(32, dtype=np.int64)
        for tick in range(frame.tick, frame.tick + 64):
            expected[4 * (tick % n):4 * (tick % n) + 4] += chip.tick_counts[tick - chip.t_start]
        assert np.array_equal(frame.count_sums, expected)
    frame = chip.local_frames[-2]
    for tick in range(frame.tick, frame.tick + 64):
        assert chip.tick_counts[tick - chip.t_start].tolist() == scalar.row(tick)[1]
    assert frame.count_sums[:16].sum() > 0 and frame.count_sums[16:].sum() == 0

    underrun = 0
    for frame in chip.local_frames:
        index, (start, mode, coarse, _) = scalar.segment(frame.tick)
        n = 1 << mode
        missing = 0
        for tick in range(frame.tick, frame.tick + 64, n):
            for a in range(16):
                stamp = tick - n * coarse[a]
                missing += stamp < start or stamp not in scalar.beats
        assert frame.in_missing == (missing > 0)
        underrun += missing
    assert chip.counters["CNT_UNDERRUN"] == underrun
    assert underrun > 3


def test_first_block_after_raising_mode():
    chip, scalar, rng, epoch, landing = scenario(0, 3, seed=8, ticks=2048 + 512)
    first_block = [f for f in chip.local_frames if epoch <= f.tick < epoch + 512]
    # only context 0 (beams 0 to 3) was evaluated for the first mode 3 block
    assert len(first_block) == 8
    assert sum(f.count_sums[4:].sum() for f in first_block) == 0
    assert first_block[-1].count_sums[:4].sum() > 0
    later = next(f for f in chip.local_frames if f.tick == epoch + 512)
    assert (later.count_sums > 0).sum() > 16
    assert not chip.probe(3, 2, epoch + 5)["valid"]
    assert chip.probe(3, 2, epoch + 8)["valid"]


def test_input_checks_and_counters():
    chip = ChipModel(mode=2, pwr_samples=4)
    zero = np.zeros((32, 2), dtype=np.int64)

    def beat(tb, ts=0, last=True, flags=0, value=0):
        data = zero.copy()
        data[3] = (value, -value)
        return Beat(tb=tb, samples=data, ts=ts, flags=flags, last=last)

    chip.add_beat(beat(900, ts=1000))                          # before enable, discarded
    t_start = chip.enable(1000)
    assert t_start == 2048
    epoch = 4096
    assert not chip.arm_epoch(2000, 4000, mode=1)              # not a multiple of 512
    assert not chip.arm_epoch(2100, 4096)                      # less than 2048 ahead
    assert chip.arm_epoch(2000, epoch, mode=1)
    assert not chip.arm_epoch(2001, 8192)                      # epoch pending

    chip.add_beats([beat(1001, ts=1202, last=False), beat(1002, last=False), beat(1003)])  # bad ts, 3 beats
    chip.add_beat(beat(1100, ts=1096))                         # late
    chip.add_beat(beat(1101, ts=1101 + 1027))                  # early by the old stride
    chip.add_beat(beat(1102, ts=2120, flags=0x8001, value=3))  # written

    # old stride 4: stamps 4088 and 4092 are written, 4096 and 4100 straddle the epoch
    chip.add_beats([beat(3100 + i, ts=4088, last=i == 3, value=1, flags=1) for i in range(4)])
    # new stride 2: stamps 4098 and 4100 are written
    chip.add_beats([beat(3700, ts=4098, last=False, value=1), beat(3701, value=1)])
    chip.add_beat(beat(3800, ts=4099))                         # odd stamp in mode 1
    chip.run(t_start + 64)

    assert chip.counters["CNT_IN_TS"] == 3 + 2 + 1
    assert chip.counters["CNT_IN_LATE"] == 1
    assert chip.counters["CNT_IN_EARLY"] == 1
    assert chip.flagcnt[0] == 3 and chip.flagcnt[15] == 1 and chip.flagcnt[1:15].sum() == 0
    # one full group of four written beats: 9 + 9 on AP 3 for the first, 1 + 1 for each other
    assert chip.power[3] == 18 + 2 + 2 + 2
    assert chip.irq_status >= {"IN_TS", "IN_LATE", "IN_EARLY"}


def test_switch_landing_and_late_switch():
    chip = ChipModel(mode=1)
    t_start = chip.enable(0)
    bank = Bank()
    chip.arm_switch(1000, 1500, bank)          # B0 = 1536, needs TB <= 1536 - 128 - 64
    chip.arm_switch(1100, 3000, bank)          # refused, first one still pending
    chip.arm_switch(1500, 3000, bank)          # B0 = 3072 reachable
    chip.run(t_start + 64)
    first, refused, third = chip.switches
    assert (first.accepted, first.landing, first.late) == (True, 1536, False)
    assert not refused.accepted
    assert (third.accepted, third.landing, third.late) == (True, 3072, False)

    chip = ChipModel(mode=1)
    chip.enable(0)
    chip.arm_switch(1400, 1500, bank)          # too late for 1536, lands at 1664
    chip.run(1536 + 64)
    assert chip.switches[0].landing == 1664 and chip.switches[0].late
    assert "SWITCH_LATE" in chip.irq_status
    assert chip.local_frames[0].count_sums.sum() == 0


def test_clamp_counter_and_probe():
    c0 = np.zeros((16, 32), dtype=np.int64)
    c0[5] = 20 << 16
    c0[6] = (-3 << 16) + 0x1234
    chip = ChipModel(mode=1)
    t_start = chip.enable(0)
    chip.arm_switch(0, 0, Bank(c0=c0, p0=0x40000000))
    chip.run(t_start + 256)
    assert chip.counters["CNT_CLAMP"] == 256 * 4
    assert "CLAMP" in chip.irq_status
    captured = chip.probe(5, 1, t_start + 77)
    assert (captured["valid"], captured["clamped"], captured["offset"], captured["context"]) == (True, True, 20, 1)
    captured = chip.probe(6, 3, t_start + 100)
    assert (captured["offset"], captured["mu"], captured["clamped"]) == (-3, 0x1234, False)
    cos, sin = phasor.cordic(0x400000)
    assert captured["wx"] == phasor.weight(cos, sin, 16384, 0)
    assert abs(captured["wx"][0]) <= 2 and abs(captured["wx"][1] - 65536) <= 2


def test_tail_scaling_and_packets():
    rng = np.random.default_rng(12)
    scales = [(int(m) | int(r) << 16) for m, r in zip(rng.integers(0, 1 << 16, 64), rng.integers(0, 32, 64))]
    scales[0] = 1 << 16 | 200
    chip = ChipModel(mode=3, tail_scales=scales)
    t_start = chip.enable(0)
    chip.arm_switch(0, 0, random_bank(rng))
    chip.add_beats(timely_beats(rng, range(t_start, t_start + 1024, 8)).values())
    chip.run(t_start + 1024)
    frame = chip.frames[-1]
    saturated = np.zeros(64, dtype=np.int64)
    for f in chip.frames:
        for r in range(64):
            for e in range(8):
                index = 2 * (4 * ((f.tick + r) % 8) + e // 2) + e % 2
                m, shift = scales[index] & 0xFFFF, scales[index] >> 16
                outs = [tail.quantize(int(f.rows[r, e, iq]), m, shift) for iq in range(2)]
                assert [o[0] for o in outs] == f.samples[r, e].tolist()
                saturated[index] += outs[0][1] or outs[1][1]
    assert np.array_equal(chip.sat_cnt, saturated)
    assert saturated.sum() > 0
    assert chip.counters["CNT_PKT_SENT"] == len(chip.frames) == 16
    back = packet.parse_packet(chip.packets[-1])
    assert back.tick == frame.tick and back.mode == 3 and back.chips == 1
    assert np.array_equal(back.samples, frame.samples)
    assert np.array_equal(back.count_sums, frame.count_sums)


def chain_chip(role, position, seed, ticks):
    rng = np.random.default_rng(seed)
    chip = ChipModel(role=role, position=position, mode=1, coarse=rng.integers(0, 3, 16))
    t_start = chip.enable(700)
    chip.arm_switch(700, 0, random_bank(rng))
    chip.add_beats(timely_beats(rng, range(t_start - 64, t_start + ticks, 2), flag_rate=0.01).values())
    return chip


def test_chain_equals_sum_of_chips():
    ticks = 1024
    chips = [chain_chip(role, p, 30 + p, ticks) for p, role in enumerate([ROLE_HEAD, ROLE_MIDDLE, ROLE_TAIL])]
    chips[0].run(chips[0].t_start + ticks)
    for frame in chips[0].frames:
        chips[1].add_upstream(link.unpack_frame(chips[0].link_frames[len(chips[1].upstream)]))
    chips[1].run(chips[1].t_start + ticks)
    for columns in chips[1].link_frames:
        received = link.unpack_frame(columns)
        assert received.crc_ok and link.header_valid(columns, 2)
        chips[2].add_upstream(received)
    chips[2].run(chips[2].t_start + ticks)

    alone = []
    for p in range(3):
        single = chain_chip(0, 0, 30 + p, ticks)
        single.run(single.t_start + ticks)
        alone.append(single.frames)
    for n, frame in enumerate(chips[2].frames):
        assert np.array_equal(frame.rows, arith.wrap(sum(a[n].rows for a in alone), 24))
        assert np.array_equal(frame.count_sums, sum(a[n].count_sums for a in alone))
        assert frame.chips == 3 and not frame.up_missing
        assert frame.in_missing == any(a[n].in_missing for a in alone)
    assert chips[2].counters["CNT_UP_MATCH"] == len(chips[2].frames) == 16
    assert chips[2].counters["CNT_UP_MISSING"] == 0
    assert len(chips[2].packets) == 16 and not chips[1].packets


def test_chain_sum_of_chips_alone():
    ticks = 512
    alone = []
    for p in range(3):
        single = chain_chip(0, 0, 40 + p, ticks)
        single.run(single.t_start + ticks)
        alone.append(single.frames)
    chain = link.chain_sum(alone)
    for n, frame in enumerate(chain[2]):
        assert np.array_equal(frame.rows, arith.wrap(sum(a[n].rows for a in alone), 24))
        assert frame.chips == 3 and frame.position == 2 and not frame.up_missing

    # the same sums through a middle chip's receiver and transmitter
    middle = chain_chip(ROLE_MIDDLE, 1, 41, ticks)
    for frame in chain[0]:
        assert middle.receive(link.pack_frame(frame)) is None
    middle.run(middle.t_start + ticks)
    assert middle.link_ticks == [frame.tick for frame in chain[1]]
    for columns, frame in zip(middle.link_frames, chain[1]):
        assert columns == link.pack_frame(frame)


def test_receiver_checks():
    rng = np.random.default_rng(9)
    chip = ChipModel(role=ROLE_TAIL, position=4, mode=0)
    t_start = chip.enable(0)
    good = Frame(tick=t_start, position=3, chips=3, rows=rng.integers(-1000, 1000, (64, 8, 2)),
                 count_sums=rng.integers(0, 100, 32))
    cases = {"CRC": None, "reserved bits set": None, "chips summed 0": dict(chips=0),
             "chips summed 16": dict(chips=16), "sender position 2": dict(position=2)}
    for reason, change in cases.items():
        frame = Frame(**{**good.__dict__, **(change or {})})
        columns = link.pack_frame(frame)
        if reason == "CRC":
            columns[20] ^= 1 << 300
        if reason == "reserved bits set":
            columns[0] |= 1 << 200
            trailer = columns[-1] & ~(0xFFFFFFFF << 480)
            data = b"".join(c.to_bytes(64, "little") for c in columns[:-1]) + trailer.to_bytes(64, "little")[:60]
            columns[-1] = trailer | zlib.crc32(data) << 480
        assert chip.receive(columns) == reason
    assert chip.receive(link.pack_frame(good)) is None
    chip.add_link_events(align_losses=2)
    chip.run(t_start + 128)
    assert chip.counters["CNT_RX_CRC"] == 5 and chip.counters["CNT_RX_ALIGN"] == 2
    assert {"RX_CRC", "RX_ALIGN", "UP_MISSING"} <= chip.irq_status and "TX_DROP" not in chip.irq_status
    assert [frame.chips for frame in chip.frames] == [4, 1]


def test_aligner_rules():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0)
    t_start = chip.enable(0)
    f = [t_start + 64 * i for i in range(8)]

    def upstream(tick, mode=0):
        return Frame(tick=tick, mode=mode, chips=1, rows=np.ones((64, 8, 2), dtype=np.int64),
                     count_sums=np.ones(32, dtype=np.int64))

    early = chip.readout_tb(f[0]) - 100
    chip.add_upstream(upstream(f[0] - 64), early)          # stale at f0
    chip.add_upstream(upstream(f[0]), early)                # match f0
    chip.add_upstream(upstream(f[1], mode=2), early)        # mode mismatch at f1
    chip.add_upstream(upstream(f[3] + 1024), early)         # far future, discarded at f2
    chip.add_upstream(upstream(f[3]), early)                # kept at f2, matched at f3
    chip.add_upstream(upstream(f[4]), chip.readout_tb(f[4]))  # committed at the readout, missed
    chip.run(f[6])
    flags = [frame.up_missing for frame in chip.frames]
    assert flags == [False, True, True, False, True, True]
    assert [frame.chips for frame in chip.frames] == [2, 1, 1, 2, 1, 1]
    assert chip.counters["CNT_UP_STALE"] == 3
    assert chip.counters["CNT_UP_MODE"] == 1
    assert chip.counters["CNT_UP_MATCH"] == 2
    assert chip.counters["CNT_UP_MISSING"] == 4
    assert chip.frames[0].rows[0, 0, 0] == 1 and chip.frames[0].count_sums[0] == 1


def test_tail_without_upstream():
    chip = ChipModel(role=ROLE_TAIL, position=3, mode=2)
    t_start = chip.enable(0)
    chip.run(t_start + 640)
    assert chip.counters["CNT_UP_MISSING"] == 10
    assert all(frame.up_missing and frame.chips == 1 for frame in chip.frames)
    assert "UP_MISSING" in chip.irq_status


def test_twenty_thousand_ticks_in_mode_0():
    import time

    rng = np.random.default_rng(99)
    chip = ChipModel(mode=0, coarse=rng.integers(0, 8, 16))
    t_start = chip.enable(0)
    chip.arm_switch(0, 0, random_bank(rng))
    chip.add_beats(timely_beats(rng, range(t_start - 64, t_start + 20000)).values())
    begin = time.time()
    chip.run(t_start + 20000)
    elapsed = time.time() - begin
    print(f"20000 ticks in mode 0: {elapsed:.1f} s")
    assert elapsed < 30
    assert len(chip.frames) == 312


# accuracy against float64

BAND = 0.8


def test_designed_set_fits_coefficient_format():
    designed = reference.design_farrow_cubic(BAND)
    quantized = reference.quantize_coefs(designed)
    assert np.abs(designed).max() < 2
    assert np.abs(quantized - designed * 65536).max() <= 0.5
    assert reference.response_error_db(designed, BAND) < -30
    # the reset set is the cubic Lagrange interpolator, far worse at this band
    assert reference.response_error_db(np.array(farrow.RESET_COEFS) / 65536, BAND) > -20


def test_reference_delay_matches_farrow_on_low_band():
    x = reference.multitone(0.2, 1024, seed=3)
    delayed = reference.fractional_delay(x, 3.25)
    farrowed = reference.farrow_float(np.array(farrow.RESET_COEFS) / 65536, x, 0.25)
    assert np.mean(np.abs(delayed - farrowed) ** 2) / np.mean(np.abs(delayed) ** 2) < 1e-3
    assert np.allclose(reference.fractional_delay(x, 5), np.roll(x, 5))


def test_fractional_delay_error_fixed_vs_float():
    quantized = reference.quantize_coefs(reference.design_farrow_cubic(BAND))
    floating = reference.fd_error_db(quantized, BAND, fixed=False)
    fixed = reference.fd_error_db(quantized, BAND, fixed=True)
    print(f"fractional-delay error over 0.8 of Nyquist: float64 {floating:.2f} dB, fixed point {fixed:.2f} dB")
    assert floating < -30
    assert abs(fixed - floating) < 1.0


def test_beam_snr_fixed_vs_float():
    quantized = reference.quantize_coefs(reference.design_farrow_cubic(BAND))
    figures = reference.beam_snr(quantized, BAND)
    print("beam SNR: fixed {fixed:.3f} dB, float64 same set {float:.3f} dB, ideal delay {ideal:.3f} dB, "
          "fixed against float64 beam {fixed_vs_float_error_db:.1f} dB".format(**figures))
    assert abs(figures["fixed"] - figures["float"]) < 0.1
    assert figures["fixed_vs_float_error_db"] < -60
    assert figures["fixed"] > 10


# stopping, restarting and the output FIFO

def stopped_chip(seed, mode=0, lead=4):
    rng = np.random.default_rng(seed)
    chip = ChipModel(mode=mode, coarse=rng.integers(0, 8, 16), readout_lag=26, align_lag=36, out_lag=110)
    t_start = chip.enable(100)
    chip.arm_switch(100, 0, random_bank(rng))
    beats = timely_beats(rng, range(t_start - 64, t_start + 4096, chip.initial.n), lead)
    return chip, t_start, beats, rng


def test_stop_cuts_the_frame_at_the_aligner_output():
    chip, t_start, beats, _ = stopped_chip(50)
    chip.add_beats(beats.values())
    # frame 5 is complete at the aligner output in TB t_start + 5 * 64 + 63 + 36
    stop = t_start + 5 * 64 + 63 + 36 + 1
    chip.stop(stop)
    chip.run(t_start + 4096)
    assert [f.tick for f in chip.frames] == [t_start + 64 * k for k in range(6)]
    assert chip.cut_frame is None
    assert chip.counters["CNT_FRAMES"] == chip.counters["CNT_PKT_SENT"] == 6

    earlier, _, _, _ = stopped_chip(50)
    earlier.add_beats(beats.values())
    earlier.stop(stop - 1)
    earlier.run(t_start + 4096)
    assert len(earlier.frames) == 5 and earlier.cut_frame.tick == t_start + 5 * 64
    for one, other in zip(earlier.frames, chip.frames):
        assert one.same_content(other)


def test_stop_discards_input_from_its_cycle():
    chip, t_start, beats, rng = stopped_chip(51)
    stop = t_start + 700
    late = [Beat(tb=tb, samples=rng.integers(-128, 128, (32, 2)), ts=tb - 3, last=True) for tb in (stop - 1, stop)]
    chip.add_beats(list(beats.values()) + late)
    chip.stop(stop)
    chip.run(t_start + 2048)
    assert chip.counters["CNT_IN_LATE"] == 1


def test_restart_after_stop_is_a_fresh_start_with_the_same_bank():
    chip, t_start, beats, rng = stopped_chip(52)
    again = t_start + 2000
    more = timely_beats(rng, range(again, again + 3000))
    beats = {stamp: beat for stamp, beat in beats.items() if beat.tb < again}
    chip.add_beats(list(beats.values()) + list(more.values()))
    chip.stop(t_start + 1000)
    chip.run(t_start + 1000)
    second = chip.restarted(again)
    assert second.t_start == 512 * (again // 512 + 3)
    second.add_beats(list(beats.values()) + list(more.values()))
    second.run(second.t_start + 1024)

    # the same as a chip enabled at the restart whose bank landed long before
    fresh, _, _, _ = stopped_chip(52)
    fresh.enable(again)
    fresh.add_beats(more.values())
    fresh.run(second.t_start + 1024)
    assert len(second.frames) == len(fresh.frames) == 16
    for one, other in zip(second.frames, fresh.frames):
        assert one.same_content(other)
    assert second.counters["CNT_FRAMES"] == len(chip.frames) + 16
    assert second.counters["CNT_UNDERRUN"] == chip.counters["CNT_UNDERRUN"] + fresh.counters["CNT_UNDERRUN"]


def test_timebase_load_while_running_restarts_from_the_loaded_value():
    chip, t_start, beats, rng = stopped_chip(53)
    chip.add_beats(beats.values())
    chip.stop(t_start + 800, load=True)
    chip.run(t_start + 800)
    load = 7 << 40
    second = chip.restarted(load)
    second.add_beats(timely_beats(rng, range(load + 1000, load + 3000)).values())
    second.run(second.t_start + 512)
    assert second.t_start == load + 1536
    assert [f.tick for f in second.frames] == [load + 1536 + 64 * k for k in range(8)]
    assert second.counters["CNT_FRAMES"] == len(chip.frames) + 8


def test_timebase_load_ends_a_pending_epoch():
    chip, t_start, beats, rng = stopped_chip(57)
    chip.add_beats(beats.values())
    epoch = 512 * -(-(t_start + 2048 + 600) // 512)
    assert chip.arm_epoch(t_start + 600, epoch, mode=2, tail_scales=np.full(64, 0x70000 | 3000))
    stop = epoch - 700
    chip.stop(stop, load=True)
    chip.run(stop + 64)
    assert chip.pending_at(stop - 1)[0] and not chip.pending_at(stop)[0]
    assert chip.active_settings(stop).mode == 2

    # the new run takes the shadows from its start tick, and no epoch is left to end
    second = chip.restarted(3 << 30)
    assert not second.epochs and second.initial.mode == 2
    assert second.settings_at(second.t_start).scales[0] == 0x70000 | 3000
    second.run(second.t_start + 512)
    assert {frame.mode for frame in second.frames} == {2}

    # a stop that is not a load leaves the epoch to end on time
    other, t_start, beats, rng = stopped_chip(57)
    assert other.arm_epoch(t_start + 600, epoch, mode=2)
    other.stop(stop)
    other.run(stop + 64)
    assert other.pending_at(stop)[0]
    assert other.restarted(stop + 200).epochs


def test_stop_cuts_clamps_at_the_lanes_offset_check():
    rng = np.random.default_rng(58)
    bank = random_bank(rng)
    bank.c0[:, 1] = 20 << 16
    counts = {}
    for lane_lag in (15, 27):
        chip = ChipModel(mode=0, readout_lag=27, align_lag=37, lane_lag=lane_lag)
        t_start = chip.enable(0)
        chip.arm_switch(0, t_start, bank)
        stop = t_start + 64 * 5 + 20
        chip.stop(stop)
        chip.run(stop + 64)
        counts[lane_lag] = chip.counters["CNT_CLAMP"]
        # every tick up to the one checked in the cycle before the stop
        assert counts[lane_lag] == 16 * (stop - lane_lag - t_start)
    assert counts[15] - counts[27] == 12 * 16
    assert ChipModel(readout_lag=27).lane_lag == 27


def test_start_keeps_the_coarse_delay_buffers():
    rng = np.random.default_rng(54)
    chip = ChipModel(mode=3, coarse=rng.integers(0, 8, 16), readout_lag=26, align_lag=36, out_lag=110)
    t_start = chip.enable(100)
    chip.arm_switch(100, 0, random_bank(rng))
    lead = 2000
    stop = t_start + 2048 + 100
    again = stop + 300
    beats = timely_beats(rng, range(t_start - 512, again + lead + 4096, 8), lead)
    chip.add_beats(beats.values())
    chip.stop(stop)
    chip.run(stop + 64)
    second = chip.restarted(again)
    second.add_beats(beats.values())
    second.run(second.t_start + 1024)
    assert second.t_start == 512 * (again // 512 + 3)

    # beats stamped T_START or later that were written before the stop are read, so only
    # the stamps presented while stopped and those before T_START are missing
    carried = [b for b in beats.values() if b.tb < stop and b.ts >= second.t_start]
    assert carried
    dropped = {b.ts for b in beats.values() if stop <= b.tb < again}
    missing = sum(1 for t in range(second.t_start, second.t_start + 1024, 8) for d in chip.initial.coarse
                  if t - 8 * int(d) in dropped or t - 8 * int(d) < second.t_start)
    assert missing
    assert second.counters["CNT_UNDERRUN"] == chip.counters["CNT_UNDERRUN"] + missing

    # without them the first samples of the run are missing
    bare = chip.restarted(again)
    bare.carried_writes = []
    bare.add_beats(beats.values())
    bare.run(bare.t_start + 1024)
    assert bare.counters["CNT_UNDERRUN"] > chip.counters["CNT_UNDERRUN"]


def test_epoch_ends_after_its_row_leaves_the_aligner():
    chip = ChipModel(role=ROLE_TAIL, position=2, mode=0, readout_lag=26, align_lag=36, out_lag=110)
    chip.enable(5000)
    epoch = 512 * 20
    assert chip.arm_epoch(6000, epoch, mode=1)
    assert chip.epochs[0].done_tb == epoch + 512 + 36 + 1
    assert chip.pending_at(epoch + 512 + 36)[0] and not chip.pending_at(epoch + 512 + 37)[0]
    assert ChipModel(readout_lag=26, tail_lag=50).tail_lag == 50


def test_epoch_pending_at_a_stop_ends_on_time_while_stopped():
    chip, t_start, beats, rng = stopped_chip(55)
    epoch = 512 * ((t_start + 2048 + 600) // 512 + 1)
    assert chip.arm_epoch(t_start + 500, epoch, mode=1)
    stop = epoch - 200
    chip.add_beats(beats.values())
    chip.stop(stop)
    chip.run(stop + 64)
    assert chip.pending_at(stop)[0]

    # tag E passes the tail at its own time, long before the next start
    done = epoch + chip.hold + chip.tail_lag
    assert chip.pending_at(done - 1)[0] and not chip.pending_at(done)[0]
    assert chip.active_settings(done - 1).mode == 0 and chip.active_settings(done).mode == 1

    second = chip.restarted(done + 100)
    assert second.t_start > done
    assert second.epochs[0].done_tb == done
    assert not second.pending_at(second.enable_tb)[0]
    assert second.settings_at(second.t_start).mode == 1
    assert second.active_settings(second.enable_tb).mode == 1
    more = timely_beats(rng, range(second.t_start - 128, second.t_start + 2048, 2))
    second.add_beats(more.values())
    second.run(second.t_start + 512)
    assert {frame.mode for frame in second.frames} == {1}


def test_epoch_pending_at_a_stop_applies_from_its_tag_after_an_early_start():
    chip, t_start, beats, rng = stopped_chip(57)
    epoch = 512 * ((t_start + 2048 + 600) // 512 + 1)
    assert chip.arm_epoch(t_start + 500, epoch, mode=1)
    stop = t_start + 700
    chip.add_beats(beats.values())
    chip.stop(stop)
    chip.run(stop + 64)

    # started again well before E, so the new run changes mode at E as a running chip would
    second = chip.restarted(stop + 100)
    assert second.t_start < epoch
    done = epoch + second.hold + second.tail_lag
    assert second.epochs[0].done_tb == done
    assert second.pending_at(done - 1)[0] and not second.pending_at(done)[0]
    assert second.settings_at(epoch - 1).mode == 0 and second.settings_at(epoch).mode == 1
    stamps = list(range(second.t_start - 64, epoch)) + list(range(epoch, epoch + 1024, 2))
    second.add_beats(timely_beats(rng, stamps).values())
    second.run(epoch + 512)
    modes = {frame.tick: frame.mode for frame in second.frames}
    assert {modes[tick] for tick in modes if tick < epoch} == {0}
    assert {modes[tick] for tick in modes if tick >= epoch} == {1}


def test_switch_pending_at_a_stop_lands_on_time_while_stopped():
    chip, t_start, beats, rng = stopped_chip(56)
    bank = random_bank(rng)
    tick = t_start + 1024
    chip.arm_switch(t_start + 200, tick, bank)
    chip.add_beats(beats.values())
    stop = t_start + 700
    chip.stop(stop)
    chip.run(stop + 64)
    assert chip.pending_at(stop)[1]
    assert not chip.switches[-1].late

    # the engine starts on the block one block ahead, while the chip is stopped
    assert chip.pending_at(tick - 65)[1] and not chip.pending_at(tick - 64)[1]

    second = chip.restarted(stop + 600)
    assert second.t_start > tick
    assert not second.pending_at(second.enable_tb)[1]
    more = timely_beats(rng, range(second.t_start - 64, second.t_start + 1024))
    second.add_beats(more.values())
    second.run(second.t_start + 512)
    switch = second.switches[0]
    assert (switch.landing, switch.late) == (tick, False)
    assert second._bank_for(second.t_start).bank is bank

    # the rows use the new bank from T_START, with the table rebased there
    scalar = ScalarChip(more, [(second.t_start, 0, chip.initial.coarse, farrow.RESET_COEFS)], [(tick, bank)])
    rows = model_rows(second)
    checked = 0
    for t in range(second.t_start + 100, second.t_start + 512, 37):
        sums, counts, _ = scalar.row(t)
        assert np.array_equal(rows(t), sums), t
        assert second.tick_counts[t - second.t_start].tolist() == counts
        checked += sum(counts)
    assert checked > 100

    # a table left at its landing block would give other rows
    fresh = {stamp: beat for stamp, beat in more.items() if stamp >= second.t_start}
    unbased = ScalarChip(fresh, [(tick, 0, chip.initial.coarse, farrow.RESET_COEFS)], [(tick, bank)])
    differ = [t for t in range(second.t_start + 100, second.t_start + 512, 37)
              if not np.array_equal(unbased.row(t)[0], rows(t))]
    assert differ


def test_switch_for_a_tick_after_the_next_start_stays_pending():
    chip, t_start, beats, rng = stopped_chip(59)
    bank = random_bank(rng)
    chip.arm_switch(t_start + 200, t_start + 4096, bank)
    chip.add_beats(beats.values())
    stop = t_start + 700
    chip.stop(stop)
    chip.run(stop + 64)

    second = chip.restarted(stop + 200)
    assert second.t_start < t_start + 4096 - 64
    second.run(second.t_start + 256)
    assert second.pending_at(second.t_start)[1]
    assert not second.pending_at(t_start + 4096 - 64)[1]
    assert (second.switches[0].landing, second.switches[0].late) == (t_start + 4096, False)
    assert second._bank_for(second.t_start).bank is not bank


def test_switch_in_evaluation_at_a_stop_still_lands():
    chip, t_start, beats, rng = stopped_chip(60)
    bank = random_bank(rng)
    tick = t_start + 1024
    chip.arm_switch(t_start + 200, tick, bank)
    chip.add_beats(beats.values())
    stop = tick - 30
    chip.stop(stop)
    chip.run(stop + 64)
    assert not chip.pending_at(stop)[1]

    second = chip.restarted(stop + 200)
    second.run(second.t_start + 256)
    assert second._bank_for(second.t_start).bank is bank


def test_late_switch_pending_at_a_stop_stays_late():
    chip, t_start, beats, rng = stopped_chip(58)
    bank = random_bank(rng)
    tick = t_start + 1024
    chip.arm_switch(tick - 100, tick, bank)
    chip.add_beats(beats.values())
    stop = tick - 20
    chip.stop(stop)
    chip.run(stop + 64)
    assert chip.pending_at(stop)[1] and chip.switches[-1].late

    # too late for tick, so it lands a block later, still while stopped
    assert chip.pending_at(tick - 1)[1] and not chip.pending_at(tick)[1]
    second = chip.restarted(stop + 200)
    second.run(second.t_start + 256)
    assert (second.switches[0].landing, second.switches[0].late) == (tick + 64, True)
    assert second._bank_for(second.t_start).bank is bank


def test_output_fifo_drops_whole_packets_during_a_stall():
    arrivals = [(64 * k, 64 * k + 36) for k in range(12)]
    times = tail.output_fifo(arrivals, lambda tb: not 100 <= tb < 500, present_lag=110)
    assert [tick // 64 for tick, value in times.items() if value is None] == [4, 5, 6, 7]
    assert times[0] == (500, 517) and times[192] == (554, 571)
    assert times[8 * 64] == (622, 639)

    # a packet whose last beat goes in the check cycle still holds its place
    for check, dropped in ((5, True), (6, False)):
        arrivals = [(64 * k, 64 * k + check) for k in range(12)]
        times = tail.output_fifo(arrivals, lambda tb: not 100 <= tb < 500, present_lag=110)
        assert times[0] == (500, 517)
        assert (times[8 * 64] is None) == dropped


def test_output_fifo_in_the_chip_follows_the_hold():
    chip = ChipModel(role=ROLE_TAIL, position=2, mode=0, readout_lag=26, align_lag=36, out_lag=110)
    t_start = chip.enable(0)
    stall = (t_start + 512 + 300, t_start + 512 + 300 + 700)
    chip.set_mac_ready(lambda tb: not stall[0] <= tb < stall[1], until=t_start + 4096)
    chip.run(t_start + 2048)
    drops = chip.dropped
    assert drops and all(stall[0] - 512 - 64 < f < stall[1] - 512 for f in drops)
    assert chip.counters["CNT_PKT_DROP"] == len(drops) and "PKT_DROP" in chip.irq_status
    assert chip.counters["CNT_PKT_SENT"] == len(chip.packet_frames) == 32 - len(drops)
    assert len(chip.packets) == len(chip.frames) == 32
    assert min(first for first, _ in chip.packet_times.values()) == t_start + 512 + 110


def upstream_frame(tick, mode=0):
    return Frame(tick=tick, mode=mode, chips=1, rows=np.ones((64, 8, 2), dtype=np.int64),
                 count_sums=np.ones(32, dtype=np.int64))


def test_purge_frees_a_slot_for_a_frame_on_a_full_buffer():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    r = chip.readout_tb(f)
    # f at the head, a stale frame behind it, then f + 1 to f + 4: six slots
    for n, tick in enumerate([f, f - 128, f + 64, f + 128, f + 192, f + 256]):
        chip.add_upstream_span(upstream_frame(tick), r - 400 + 50 * n, r - 350 + 50 * n)
    # readout f takes the head, the purge drops the stale frame in the next cycle
    chip.add_upstream_span(upstream_frame(f + 320), r + 2, r + 52)
    chip.run(f + 64 * 8)
    chips = {frame.tick: frame.chips for frame in chip.frames}
    assert [chips[f + 64 * k] for k in range(6)] == [2] * 6
    assert chip.counters["CNT_UP_FULL"] == 0 and chip.counters["CNT_UP_STALE"] == 1


def test_purge_slot_is_free_from_the_cycle_after():
    for start, full in ((1, 1), (2, 0)):
        chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
        t_start = chip.enable(0)
        f = t_start + 64 * 4
        r = chip.readout_tb(f)
        # a second f behind the first goes stale at readout f and is purged in the cycle after
        for n, tick in enumerate([f, f, f + 64, f + 128, f + 192, f + 256]):
            chip.add_upstream_span(upstream_frame(tick), r - 400 + 50 * n, r - 350 + 50 * n)
        chip.add_upstream_span(upstream_frame(f + 320), r + start, r + start + 50)
        chip.run(f + 64 * 6)
        assert chip.counters["CNT_UP_FULL"] == full, start
        assert chip.counters["CNT_UP_STALE"] == 1
        assert chip.frames[-1].chips == 1 + (not full)


def test_bad_frame_holds_its_slot_until_the_verdict():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    r = chip.readout_tb(f)
    for n in range(5):
        chip.add_upstream_span(upstream_frame(f + 64 * n), r - 600 + 50 * n, r - 550 + 50 * n)
    chip.add_upstream_span(upstream_frame(f + 320), r - 300, r - 250, commits=False)
    chip.add_upstream_span(upstream_frame(f + 320), r - 260, r - 210)
    chip.add_upstream_span(upstream_frame(f + 320), r - 200, r - 150)
    chip.run(f + 64 * 6)
    assert chip.counters["CNT_UP_FULL"] == 1
    assert [frame.chips for frame in chip.frames][-2:] == [2, 2]


def test_buffer_discards_by_the_schedule_while_stopped():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    stop = chip.readout_tb(f) + 10
    # on-time frames up to f + 7, and a far-future one committed while stopped
    for tick in [t_start + 64 * k for k in range(12)]:
        chip.add_upstream_span(upstream_frame(tick), chip.readout_tb(tick) - 200, chip.readout_tb(tick) - 150)
    far = chip.readout_tb(f + 128)
    chip.add_upstream_span(upstream_frame(f + 64 * 20), far, far + 50)
    chip.stop(stop, idle_until=chip.readout_tb(f + 64 * 7) + 30)
    chip.run(f + 64 * 12)
    assert [frame.chips for frame in chip.frames] == [2] * 4
    # f + 64 to f + 64 * 7 go stale as the schedule passes them, and the far-future frame
    # goes as soon as it reaches the head
    assert chip.counters["CNT_UP_MATCH"] == 5
    assert chip.counters["CNT_UP_STALE"] == 8

    # the same counts from the buffer as it stood at the stop
    early = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    early.enable(0)
    early.upstream = chip.upstream
    early.stop(stop)
    early.run(f + 64 * 12)
    assert early.counters_at(chip.idle_until) == chip.counters
    # frame f + 64 is the next readout's frame up to the cycle after its readout
    edge = chip.readout_tb(f + 64) + 1
    assert [early.counters_at(tb)["CNT_UP_STALE"] for tb in (edge, edge + 1)] == [0, 1]

    # without the purge while stopped nothing is discarded
    quiet = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    quiet.enable(0)
    quiet.upstream = chip.upstream
    quiet.stop(stop)
    quiet.run(f + 64 * 12)
    assert quiet.counters["CNT_UP_STALE"] == 0


def test_stop_cut_frame_with_upstream_sums_is_not_uncounted():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26, align_lag=28)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    flagged = upstream_frame(f)
    flagged.up_missing = True
    chip.add_upstream(flagged, chip.readout_tb(f) - 100)
    # the last row of f leaves in the stop cycle, after the readout of f + 64
    chip.stop(f + 63 + chip.hold + 28)
    chip.run(f + 64 * 4)
    assert chip.cut_frame.tick == f and chip.cut_frame.chips == 2 and chip.cut_frame.up_missing
    # f carries the upstream's flag but was added, so only the four local-only frames sent
    # before it count
    assert [frame.chips for frame in chip.frames] == [1] * 4
    assert chip.counters["CNT_UP_MISSING"] == 4


def test_buffer_discard_while_stopped_follows_the_readout_grid():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    stop = chip.readout_tb(f) + 10
    chip.add_upstream_span(upstream_frame(f), chip.readout_tb(f) - 200, chip.readout_tb(f) - 150)
    chip.add_upstream_span(upstream_frame(f + 64), stop + 5, stop + 40)
    counts = []
    for until in (chip.readout_tb(f + 64), chip.readout_tb(f + 64) + 2):
        chip.stop(stop, idle_until=until)
        chip.run(f + 64 * 4)
        counts.append(chip.counters["CNT_UP_STALE"])
    # frame f + 64 is the next scheduled readout up to its readout cycle, and stale after it
    assert counts == [0, 1]


def test_buffer_carries_its_queue_across_a_start():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    stop = chip.readout_tb(f) + 10
    for tick in [t_start + 64 * k for k in range(12)]:
        chip.add_upstream_span(upstream_frame(tick), chip.readout_tb(tick) - 200, chip.readout_tb(tick) - 150)
    chip.stop(stop, idle_until=stop + 20)
    chip.run(f + 64 * 8)
    assert chip.counters["CNT_UP_MATCH"] == 5 and chip.counters["CNT_UP_STALE"] == 0

    # f + 64 goes stale by the schedule while stopped, the rest of the old run's frames
    # go at the start, before the first readout of frame T_START
    second = chip.restarted(stop + 100)
    for tick in [second.t_start + 64 * k for k in range(3)]:
        second.add_upstream_span(upstream_frame(tick), second.readout_tb(tick) - 200,
                                 second.readout_tb(tick) - 150)
    second.run(second.t_start + 64 * 4)
    assert [frame.chips for frame in second.frames] == [2, 2, 2, 1]
    assert second.counters["CNT_UP_STALE"] == 7
    assert second.counters["CNT_UP_MATCH"] == 8 and second.counters["CNT_UP_FULL"] == 0

    # a second run of the same restarted model starts from the same carried buffer
    second.run(second.t_start + 64 * 4)
    assert second.counters["CNT_UP_STALE"] == 7


def test_buffer_keeps_the_next_run_frames_from_its_start():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    stop = chip.readout_tb(t_start + 64) + 10
    chip.stop(stop)
    chip.run(t_start + 64 * 4)
    second = chip.restarted(stop + 100)
    begin = second.t_start
    assert begin - second.enable_tb > 384 + 64 * 6

    # six frames of the new run far ahead of the schedule fill the buffer, and the seventh
    # finds no slot
    for k in range(7):
        second.add_upstream_span(upstream_frame(begin + 64 * k), stop + 110 + 20 * k, stop + 150 + 20 * k)
    second.run(begin + 64 * 8)
    assert [frame.chips for frame in second.frames] == [2] * 6 + [1] * 2
    assert second.counters["CNT_UP_FULL"] == 1 and second.counters["CNT_UP_STALE"] == 0

    # the same frames before the start are far-future by the schedule
    early = chip.restarted(stop + 100)
    for k in range(7):
        early.add_upstream_span(upstream_frame(begin + 64 * k), stop + 10 + 10 * k, stop + 20 + 10 * k)
    early.run(begin + 64 * 8)
    assert early.counters["CNT_UP_STALE"] == 7 and early.counters["CNT_UP_MATCH"] == 0


def test_buffer_moves_to_the_new_timebase_at_a_load():
    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, readout_lag=26)
    t_start = chip.enable(0)
    f = t_start + 64 * 4
    stop = chip.readout_tb(f) + 10
    for tick in [t_start + 64 * k for k in range(8)]:
        chip.add_upstream_span(upstream_frame(tick), chip.readout_tb(tick) - 200, chip.readout_tb(tick) - 150)
    chip.stop(stop, load=True)
    chip.run(f + 64 * 4)
    load = 1 << 20
    second = chip.restarted(load)
    second.run(second.t_start + 64 * 2)
    # the old run's two queued frames and the one still to come are stale at the start
    assert second.counters["CNT_UP_STALE"] == 3
    assert second.counters["CNT_UP_FULL"] == 0
    late = [item for item in second.upstream_buffer.items if item.frame.tick == f + 192]
    assert [item.start_tb for item in late] == [load + chip.readout_tb(f + 192) - 200 - stop]
    # purged in the cycle after its verdict, its slot free from the next
    assert late[0].free_tb == late[0].verdict_tb + 2


# 4-bit input

from ngp_model.chip import beams_of, lane_beams, lane_sources, tuser
from ngp_model.tables import pair_index


def test_narrow_tdata_nibbles():
    rng = np.random.default_rng(60)
    samples = rng.integers(-8, 8, (64, 2))
    tdata = tdata_from_samples(samples, 4)
    for p in (0, 17, 63):
        byte = (tdata >> (8 * p)) & 0xFF
        assert byte & 0xF == samples[p, 0] & 0xF
        assert byte >> 4 == samples[p, 1] & 0xF
    assert np.array_equal(samples_from_tdata(tdata, 4), samples)
    assert samples_from_tdata(0x8F, 4)[0].tolist() == [-1, -8]
    assert tuser(5, 1 << 31) == 5 | 1 << 95


def test_narrow_lane_map():
    source = lane_sources(4)
    assert source[3].tolist() == [3, 3, 19, 19]
    assert lane_sources(8)[3].tolist() == [3, 3, 3, 3]
    beams = lane_beams(4, 8)
    assert beams[5, 0].tolist() == [10, 11, 10, 11]
    assert beams_of(4, 3) == 16 and beams_of(8, 3) == 32
    assert pair_index(31, 15, 4) == 511 and pair_index(15, 31, 8) == 511


def direct_branch(coefs_row, taps, shift, bits):
    """rnd and sat written out with exact fractions."""
    from fractions import Fraction
    value = math.floor(Fraction(sum(int(h) * int(x) for h, x in zip(coefs_row, taps)), 1 << shift) + Fraction(1, 2))
    high = (1 << (bits - 1)) - 1
    return min(max(value, -high - 1), high), not -high - 1 <= value <= high


def test_split_filter_equals_release_formula():
    rng = np.random.default_rng(61)
    coefs = rng.integers(-(1 << 17), 1 << 17, (4, 8))
    coefs[0] = (1 << 17) - 1
    coefs[1] = -(1 << 17)
    taps = rng.integers(-128, 128, (4000, 8))
    taps[:4] = [[-128] * 8, [127] * 8, [-128, 127] * 4, [15, -16] * 4]
    split = farrow.split_array(coefs, taps)
    assert np.array_equal(split, farrow.filter_array(coefs, taps))
    for row in range(0, 4000, 97):
        direct = [direct_branch(coefs[r], taps[row], 8, 20)[0] for r in range(4)]
        assert split[row].tolist() == direct
        # the nibbles rebuild the sample
        assert ((taps[row] >> 4) * 16 + (taps[row] & 0xF)).tolist() == taps[row].tolist()


def test_narrow_filter_against_direct_computation():
    rng = np.random.default_rng(62)
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(0.8))
    coefs[3] = rng.integers(1 << 16, 1 << 17, 8) * rng.choice([-1, 1], 8)
    taps = rng.integers(-8, 8, (3000, 8))
    taps[:100:2] = np.where(coefs[3] >= 0, 7, -8)
    taps[1:100:2] = np.where(coefs[3] >= 0, -8, 7)
    values, saturated = farrow.narrow_array(coefs, taps)
    for row in range(3000):
        for r in range(4):
            value, clipped = direct_branch(coefs[r], taps[row], 12, 11)
            assert values[row, r] == value and saturated[row, r] == clipped
            assert farrow.narrow_branch(coefs[r], taps[row]) == (value, clipped)
    assert 0 < saturated.sum() < saturated.size
    # a 4-bit sample counts as the high nibble of an 8-bit one
    wide = farrow.filter_array(coefs, taps * 16)
    unsaturated = ~saturated
    assert np.all(np.abs(farrow.expand(values) - wide)[unsaturated] <= 128)


def test_narrow_filter_saturates_at_64_steps():
    low, high = [-8] * 8, [7] * 8
    near_two = [(1 << 17) - 1] * 8
    assert farrow.narrow_branch(near_two, low) == (-1024, True)
    assert farrow.narrow_branch(near_two, high) == (1023, True)

    # exactly -64 steps fits, and exactly +64 steps is one past the top
    assert farrow.narrow_branch([65536] * 8, low) == (-1024, False)
    assert farrow.narrow_branch([-(1 << 17)] * 4 + [0] * 4, low) == (1023, True)

    # rounding comes first: -64 steps less half a unit rounds back in, a little more does not
    assert farrow.narrow_branch([65536] * 7 + [65536 + 256], low) == (-1024, False)
    assert farrow.narrow_branch([65536] * 7 + [65536 + 257], low) == (-1024, True)
    values, saturated = farrow.narrow_array([near_two, [65536] * 8, [-(1 << 17)] * 4 + [0] * 4, [0] * 8],
                                            np.array([low, high]))
    assert values.tolist() == [[-1024, -1024, 1023, 0], [1023, 896, -896, 0]]
    assert saturated.tolist() == [[True, False, True, False], [True, False, False, False]]
    assert np.abs(farrow.expand(values)).max() <= 1 << 18


class NarrowScalarChip(ScalarChip):
    """The scalar restatement with 4-bit input: lane pair (a, s) reads antenna a or a + 16."""

    def lane(self, tick, antenna, slot):
        index, (start, mode, coarse, coefs) = self.segment(tick)
        n = 1 << mode
        context = tick % n
        sample = tick - context
        block = start + (sample - start) // (64 * n) * 64 * n
        mb = (sample - block) // n
        landed = [s for s in self.switches if s[0] <= block]
        if not landed:
            return None
        landing, bank = landed[-1]
        source = antenna + 16 * (slot >= 2)
        beam = 2 * context + slot % 2
        k_block = (block - max(landing, start)) // (64 * n)
        fields = [int(getattr(bank, f)[source, beam]) for f in ("c0", "c1", "c2", "p0", "p1")]
        k0, r0, w, theta = engine.lane_values(*engine.state(*fields, k_block))
        k, mu = lane.counter(k0, r0, w, mb)
        if not -15 <= k <= 15:
            return "clamp", k, mu
        entry = sample - (16 + k) * n
        taps = [self.tap(entry - kk * n, source, start, n, coarse) for kk in range(8)]
        if any(t is None or (t.flags >> source) & 1 for t in taps):
            return "flagged", k, mu
        cos, sin = phasor.cordic(theta)
        out = []
        for pol in range(2):
            p = 2 * source + pol
            v = [[farrow.narrow_branch(coefs[r], [int(t.samples[p, iq]) for t in taps])[0] << 8 for r in range(4)]
                 for iq in range(2)]
            y_i, y_q = lane.horner(v[0], v[1], mu)
            w_re, w_im = phasor.weight(cos, sin, int(bank.gains[p, 0]), int(bank.gains[p, 1]))
            out.append(lane.apply_weight(y_i, y_q, w_re, w_im))
        return "sum", k, mu, out


def narrow_bank(rng, offset=(-2, 6), drift=1 << 26):
    return Bank(width=4, c0=rng.integers(offset[0] << 16, offset[1] << 16, (32, 16)),
                c1=rng.integers(-drift, drift, (32, 16)),
                c2=rng.integers(-1 << 20, 1 << 20, (32, 16)),
                p0=rng.integers(0, 1 << 32, (32, 16)),
                p1=rng.integers(-1 << 24, 1 << 24, (32, 16)),
                gains=rng.integers(-20000, 20000, (64, 2)))


def narrow_beats(rng, stamps, lead=4, flag_rate=0.0):
    beats = {}
    for stamp in stamps:
        flags = sum(1 << a for a in range(32) if rng.random() < flag_rate)
        beats[stamp] = Beat(tb=stamp - lead, samples=rng.integers(-8, 8, (64, 2)), ts=stamp, flags=flags, last=True)
    return beats


def narrow_chip(mode, seed, ticks=2048, flag_rate=0.02, gaps=10, coefs=None):
    rng = np.random.default_rng(seed)
    coarse = rng.integers(0, 4, 32)
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(0.7)) if coefs is None else coefs
    chip = ChipModel(mode=mode, coarse=coarse, coefs=coefs, width=4)
    t_start = chip.enable(5000)
    bank = narrow_bank(rng)
    chip.arm_switch(5000, 0, bank)
    n = 1 << mode
    beats = narrow_beats(rng, range(t_start - 256, t_start + ticks, n), flag_rate=flag_rate)
    for stamp in rng.choice(list(beats), gaps, replace=False):
        del beats[int(stamp)]
    chip.add_beats(sorted(beats.values(), key=lambda b: b.tb))
    chip.run(t_start + ticks)
    landing = chip.switches[0].landing
    scalar = NarrowScalarChip(beats, [(t_start, mode, coarse, coefs.tolist())], [(landing, bank)])
    return chip, scalar, rng


@pytest.mark.parametrize("mode", [0, 3])
def test_narrow_rows_match_scalar_restatement(mode):
    chip, scalar, rng = narrow_chip(mode, seed=70 + mode)
    rows = model_rows(chip)
    landing = chip.switches[0].landing
    first = max(landing, chip.t_start)
    ticks = list(rng.integers(first, chip.t_start + 2048, 30)) + [first, first + 1]
    checked = 0
    for tick in ticks:
        sums, counts, clamps = scalar.row(int(tick))
        assert np.array_equal(rows(int(tick)), sums), tick
        assert chip.tick_counts[int(tick) - chip.t_start].tolist() == counts
        assert chip.tick_clamps[int(tick) - chip.t_start] == clamps
        checked += sum(counts)
    assert checked > 300
    assert all(frame.width == 4 for frame in chip.frames)


def test_narrow_halves_have_their_own_delays():
    for mode in (0, 2):
        n = 1 << mode
        coarse = np.zeros(32, dtype=np.int64)
        coarse[5], coarse[21] = 0, 255
        chip = ChipModel(mode=mode, coarse=coarse, width=4)
        t_start = chip.enable(1000)
        chip.arm_switch(1000, 0, Bank(width=4))
        span = 640 * n
        stamps = range(t_start - 256 * n, t_start + span, n)
        beats = {s: Beat(tb=s - 2, samples=np.zeros((64, 2), dtype=np.int64), ts=s, last=True) for s in stamps}
        impulse = t_start + 10 * n
        beats[impulse].samples[2 * 21, 0] = 7
        later = t_start + 20 * n
        beats[later].samples[2 * 5 + 1, 1] = -8
        chip.add_beats(list(beats.values()))
        chip.run(t_start + span)
        rows = model_rows(chip)
        # antenna 21 reaches slots 2 and 3 of polarization X after 19 + 255 samples
        at = impulse + (19 + 255) * n
        assert rows(at)[[4, 6], 0].tolist() == [7 * 16 * 128] * 2
        assert rows(at)[:4].sum() == 0 and rows(at)[[5, 7]].sum() == 0
        # antenna 5 reaches slots 0 and 1 of polarization Y after 19 samples
        at = later + 19 * n
        assert rows(at)[[1, 3], 1].tolist() == [-8 * 16 * 128] * 2
        assert rows(at)[4:].sum() == 0
        nonzero = [t for t in range(t_start, t_start + span) if rows(t).any()]
        assert len(nonzero) == 2 * n


def test_narrow_filter_saturation_counter():
    coefs = np.zeros((4, 8), dtype=np.int64)
    coefs[0, 3] = 65536
    coefs[1] = (1 << 17) - 1
    chip, _, _ = narrow_chip(0, seed=75, ticks=1024, flag_rate=0.0, gaps=0, coefs=coefs)
    rng = np.random.default_rng(75)
    # recount from the accepted samples
    expected = 0
    n = 1
    beats = {b.ts: b for b in chip.beats}
    coarse = chip.initial.delays
    for t in range(chip.t_start, chip.t_start + 1024):
        for a in range(32):
            stamps = [t - n * (coarse[a] + k) for k in range(8)]
            if any(s < chip.t_start for s in stamps):
                continue
            for pol in range(2):
                taps = [[int(beats[s].samples[2 * a + pol, iq]) for s in stamps] for iq in range(2)]
                expected += any(farrow.narrow_branch(coefs[r], taps[iq])[1] for r in range(4) for iq in range(2))
    assert chip.counters["CNT_BF_SAT"] == expected > 1000


def test_narrow_tail_adds_slot_pairs():
    rng = np.random.default_rng(76)
    scales = [(int(m) | int(r) << 16) for m, r in zip(rng.integers(0, 1 << 16, 64), rng.integers(0, 32, 64))]
    scales[2] = 1 << 16 | 100
    chip = ChipModel(mode=2, tail_scales=scales, width=4)
    t_start = chip.enable(0)
    chip.arm_switch(0, 0, narrow_bank(rng))
    chip.add_beats(narrow_beats(rng, range(t_start, t_start + 1024, 4)).values())
    chip.run(t_start + 1024)
    saturated = np.zeros(64, dtype=np.int64)
    for f in chip.frames:
        assert f.samples.shape == (64, 4, 2)
        for r in range(64):
            j = (f.tick + r) % 4
            for s in range(2):
                for pol in range(2):
                    index = 2 * (2 * j + s) + pol
                    m, shift = scales[index] & 0xFFFF, scales[index] >> 16
                    outs = []
                    for iq in range(2):
                        total = int(f.rows[r, 2 * s + pol, iq]) + int(f.rows[r, 2 * (s + 2) + pol, iq])
                        rounded = arith.rnd(total * m, shift)
                        outs.append((arith.sat(rounded, 8), arith.sat(rounded, 8) != rounded))
                    assert [o[0] for o in outs] == f.samples[r, 2 * s + pol].tolist()
                    saturated[index] += outs[0][1] or outs[1][1]
    assert np.array_equal(chip.sat_cnt, saturated)
    assert saturated.sum() > 0 and saturated[32:].sum() == 0
    back = packet.parse_packet(chip.packets[-1])
    assert back.width == 4 and back.mode == 2 and len(chip.packets[-1]) == 10
    assert np.array_equal(back.samples, chip.frames[-1].samples)
    cs = chip.frames[-1].count_sums
    assert back.count_sums.tolist() == [cs[4 * (b // 2) + b % 2] + cs[4 * (b // 2) + b % 2 + 2] for b in range(16)]


def test_narrow_tail_sum_needs_25_bits():
    rows = np.zeros((64, 8, 2), dtype=np.int64)
    rows[:, 0, 0] = (1 << 23) - 1
    rows[:, 4, 0] = (1 << 23) - 1
    rows[:, 1, 1] = -(1 << 23)
    rows[:, 5, 1] = -(1 << 23)
    samples, saturated = tail.narrow_tail(rows, 0, 1, np.full(64, 24 << 16 | 1))
    # (2^24 - 2) / 2^24 and -2^24 / 2^24 after a shift of 24: a sum wrapped to 24 bits would give 0 and 0
    assert samples[0, 0, 0] == 1 and samples[0, 1, 1] == -1
    assert not saturated.any()


def test_narrow_packet_layout():
    rng = np.random.default_rng(77)
    frame = random_frame(rng)
    frame.width = 4
    frame.samples = rng.integers(-128, 128, (64, 4, 2))
    frame.count_sums = rng.integers(0, 1 << 15, 32)
    beats = packet.build_packet(frame)
    assert len(beats) == 10
    assert beats[0] & 0xFFFFFFFFFF == 0x014E475042
    assert (beats[0] >> packet.WIDTH_BIT) & 1 == 1
    assert (beats[0] >> 128) & ((1 << 64) - 1) == frame.tick
    # row 13 is row 5 of beat 1, element 3 Q at 64*5 + 16*3 + 8
    assert arith.to_signed((beats[3] >> (64 * 5 + 16 * 3 + 8)) & 0xFF, 8) == frame.samples[13, 3, 1]
    n = 1 << frame.mode
    sums = packet.narrow_count_sums(frame.count_sums, frame.mode)
    assert sums[2 * n:].sum() == 0
    assert (beats[1] >> 16 * 1) & 0xFFFF == frame.count_sums[1] + frame.count_sums[3]
    assert beats[1] >> 256 == 0
    back = packet.parse_packet(beats)
    assert back.width == 4 and back.reserved_zero and np.array_equal(back.samples, frame.samples)
    assert np.array_equal(back.count_sums, sums)
    wide = packet.build_packet(replace_width(frame, 8, rng))
    assert len(wide) == 18 and (wide[0] >> packet.WIDTH_BIT) & 1 == 0


def replace_width(frame, width, rng):
    from dataclasses import replace
    return replace(frame, width=width, samples=rng.integers(-128, 128, (64, 8, 2)))


def test_narrow_count_sums_fill_16_bits():
    sums = packet.narrow_count_sums(np.full(32, 64 * 256), 3)
    assert sums.tolist() == [1 << 15] * 16
    frame = Frame(tick=0, mode=3, width=4, count_sums=np.full(32, 64 * 256),
                  samples=np.zeros((64, 4, 2), dtype=np.int64))
    assert packet.parse_packet(packet.build_packet(frame)).count_sums.tolist() == [1 << 15] * 16


def test_link_header_width_and_mismatch():
    rng = np.random.default_rng(78)
    frame = random_frame(rng)
    frame.width = 4
    frame.chips = 3
    columns = link.pack_frame(frame)
    assert (columns[0] >> link.WIDTH_BIT) & 1 == 1 and columns[0] >> link.RESERVED_FROM == 0
    back = link.unpack_frame(columns)
    assert back.crc_ok and back.width == 4
    assert link.header_valid(columns, frame.position + 1)

    chip = ChipModel(role=ROLE_TAIL, position=1, mode=0, width=4)
    t_start = chip.enable(0)
    f = [t_start + 64 * i for i in range(4)]

    def upstream(tick, width):
        return Frame(tick=tick, mode=0, width=width, chips=1, rows=np.ones((64, 8, 2), dtype=np.int64),
                     count_sums=np.ones(32, dtype=np.int64))

    early = chip.readout_tb(f[0]) - 100
    chip.add_upstream(upstream(f[0], 4), early)
    chip.add_upstream(upstream(f[1], 8), early)
    chip.add_upstream(upstream(f[2], 4), early)
    chip.run(f[3])
    assert [frame.up_missing for frame in chip.frames] == [False, True, False]
    assert chip.counters["CNT_UP_MODE"] == 1
    assert chip.counters["CNT_UP_MATCH"] == 2 and chip.counters["CNT_UP_MISSING"] == 1


def test_wide_input_ignores_the_upper_flags():
    rng = np.random.default_rng(79)
    runs = []
    for upper in (0, 0xFFFF << 16):
        chip = ChipModel(mode=1, coarse=rng.integers(0, 4, 16) * 0 + 2)
        t_start = chip.enable(0)
        chip.arm_switch(0, 0, random_bank(np.random.default_rng(5)))
        beats = timely_beats(np.random.default_rng(6), range(t_start - 64, t_start + 1024, 2), flag_rate=0.05)
        for beat in beats.values():
            beat.flags |= upper
        chip.add_beats(beats.values())
        chip.run(t_start + 1024)
        runs.append(chip)
    for one, other in zip(*(run.frames for run in runs)):
        assert one.same_content(other)
    assert np.array_equal(runs[0].flagcnt, runs[1].flagcnt) and runs[1].flagcnt[16:].sum() == 0


def test_narrow_table_map():
    rng = np.random.default_rng(80)
    bank = narrow_bank(rng)
    image = bank.words()
    assert max(image) == 0x4000 + 8 * 63
    assert image[32 * (16 * 20 + 7)] & 0xFFFFFFFF == int(bank.c0[20, 7]) & 0xFFFFFFFF
    assert Bank.from_words(image, 4).c1.tolist() == bank.c1.tolist()

    # pair (20, 7) is lane pair (4, 3) in context 3, which 8-bit input calls pair (4, 15)
    wide = bank.as_width(8)
    assert wide.c0[4, 15] == bank.c0[20, 7] and wide.p1[4, 12] == bank.p1[4, 6]
    again = wide.as_width(4)
    for name in ("c0", "c1", "c2", "p0", "p1"):
        assert np.array_equal(getattr(again, name), getattr(bank, name))
    assert np.array_equal(again.gains[:32], bank.gains[:32])


def test_window_entry_layout():
    rng = np.random.default_rng(81)
    v = rng.integers(-(1 << 19), 1 << 19, (4, 2))
    entry = farrow.window_entry(farrow.wide_fields(v), (1, 1))
    fields, flags = farrow.entry_fields(entry)
    assert flags == (1, 1) and entry >> 178 == 0
    assert [[arith.to_signed(f, 22) for f in row] for row in fields] == v.tolist()
    assert arith.to_signed((entry >> (44 * 2 + 22)) & 0x3FFFFF, 22) == v[2, 1]

    u0 = rng.integers(-1024, 1024, (4, 2))
    u1 = rng.integers(-1024, 1024, (4, 2))
    entry = farrow.window_entry(farrow.narrow_fields(u0, u1), (0, 1))
    fields, flags = farrow.entry_fields(entry)
    assert flags == (0, 1)
    assert [[arith.to_signed(f & 0x7FF, 11) for f in row] for row in fields] == u0.tolist()
    assert [[arith.to_signed(f >> 11, 11) for f in row] for row in fields] == u1.tolist()


def test_split_form_serves_both_widths():
    rng = np.random.default_rng(82)
    coefs = rng.integers(-(1 << 17), 1 << 17, (4, 8))
    low = rng.integers(-8, 8, (500, 8))
    high = rng.integers(-8, 8, (500, 8))
    high_sum, low_sum = farrow.split_sums(coefs, high, low)
    # 4-bit: the low nibble is antenna a, the high nibble antenna a + 16
    assert np.array_equal(farrow.narrow_half(low_sum)[0], farrow.narrow_array(coefs, low)[0])
    assert np.array_equal(farrow.narrow_half(high_sum)[0], farrow.narrow_array(coefs, high)[0])
    # 8-bit: the same sums of a byte whose low nibble is unsigned
    byte = 16 * high + (low & 0xF)
    assert np.array_equal(farrow.nibbles(byte)[0], high)
    assert np.array_equal(farrow.split_array(coefs, byte), farrow.filter_array(coefs, byte))


def test_narrow_power_and_flag_counts():
    chip = ChipModel(mode=0, pwr_samples=1, width=4)
    t_start = chip.enable(0)
    samples = np.zeros((64, 2), dtype=np.int64)
    samples[40] = (-8, 7)
    samples[1] = (3, 0)
    chip.add_beats([Beat(tb=t_start + k, samples=samples, ts=t_start + k + 2, flags=1 << 30 | 1, last=True)
                    for k in range(3)])
    chip.run(t_start + 64)
    assert chip.power[40] == 113 and chip.power[1] == 9 and chip.power.sum() == 113 + 9
    assert chip.flagcnt[30] == 3 and chip.flagcnt[0] == 3 and chip.flagcnt.sum() == 6

    # with 8-bit input the registers of APs 32 to 63 and antennas 16 to 31 keep their values
    chip.stop(t_start + 100)
    chip.run(t_start + 128)
    wide = chip.restarted(t_start + 200, width=8)
    wide_samples = np.ones((32, 2), dtype=np.int64)
    wide.add_beats([Beat(tb=wide.t_start + k, samples=wide_samples, ts=wide.t_start + k + 2,
                         flags=0xFFFFFFFF, last=True) for k in range(2)])
    wide.run(wide.t_start + 64)
    assert wide.power[:32].tolist() == [2] * 32 and wide.power[40] == 113
    assert wide.flagcnt[:16].tolist() == [5] + [2] * 15
    assert wide.flagcnt[30] == 3 and wide.flagcnt[16:30].sum() == 0


def test_width_change_leaves_entries_missing():
    rng = np.random.default_rng(83)
    chip = ChipModel(mode=3, coarse=np.zeros(16, dtype=np.int64), readout_lag=26, align_lag=36, out_lag=110)
    t_start = chip.enable(100)
    chip.arm_switch(100, 0, random_bank(rng))
    lead = 2000
    stop = t_start + 2048 + 100
    again = stop + 300
    beats = timely_beats(rng, range(t_start - 512, stop + lead, 8), lead)
    chip.add_beats(beats.values())
    chip.stop(stop)
    chip.run(stop + 64)
    kept = chip.restarted(again)
    narrow = chip.restarted(again, width=4)
    for model in (kept, narrow):
        model.run(model.t_start + 512)
    # the same beats written before the stop are read by an 8-bit run and missing for a 4-bit one
    assert kept.counters["CNT_UNDERRUN"] - chip.counters["CNT_UNDERRUN"] < 16 * 64
    assert narrow.counters["CNT_UNDERRUN"] - chip.counters["CNT_UNDERRUN"] == 32 * 64
    assert all(frame.in_missing and frame.width == 4 for frame in narrow.frames)


def test_narrow_probe_names_the_lane_pair():
    chip, _, _ = narrow_chip(2, seed=84, ticks=1024)
    captured = chip.probe(6, 3, chip.t_start + 4 * 70 + 3)
    assert (captured["source"], captured["beam"], captured["context"]) == (22, 7, 3)
    state = chip.blocks[chip.t_start + 256][1]
    assert captured["wx"] == tuple(state.weights[3, 6, 3, 0])


# 4-bit accuracy against float64

def test_narrow_rounding_noise_at_the_lane_output():
    quantized = reference.quantize_coefs(reference.design_farrow_cubic(0.9))
    rng = np.random.default_rng(90)
    x = rng.integers(-8, 8, 8192) + 1j * rng.integers(-8, 8, 8192)
    noise = []
    for step in range(16):
        mu = (step * 65536) // 16 + 2048
        fixed = reference.fixed_farrow(quantized, x, mu, width=4)
        floating = reference.farrow_float(quantized / 65536, x, mu / 65536)
        noise.append(np.mean(np.abs(fixed - floating) ** 2))
    print(f"4-bit rounding noise at the lane output: {np.mean(noise):.2e} step^2 per complex sample")
    assert 0.9e-3 < np.mean(noise) < 1.3e-3
    # 22 dB below the quantization noise of the input itself, 1/6 step^2
    assert 21 < 10 * np.log10((1 / 6) / np.mean(noise)) < 23


def test_narrow_fractional_delay_error_fixed_vs_float():
    quantized = reference.quantize_coefs(reference.design_farrow_cubic(BAND))
    floating = reference.fd_error_db(quantized, BAND, fixed=False, width=4)
    fixed = reference.fd_error_db(quantized, BAND, fixed=True, width=4)
    print(f"4-bit fractional-delay error over 0.8 of Nyquist: float64 {floating:.2f} dB, fixed point {fixed:.2f} dB")
    assert floating < -30
    assert abs(fixed - floating) < 1.5

    narrow_band = reference.quantize_coefs(reference.design_farrow_cubic(0.5))
    floating = reference.fd_error_db(narrow_band, 0.5, fixed=False, width=4)
    fixed = reference.fd_error_db(narrow_band, 0.5, fixed=True, width=4)
    print(f"4-bit fractional-delay error over 0.5 of Nyquist: float64 {floating:.2f} dB, fixed point {fixed:.2f} dB")
    assert floating < -60 and -50 < fixed < -42


def test_narrow_beam_snr_fixed_vs_float():
    quantized = reference.quantize_coefs(reference.design_farrow_cubic(BAND))
    figures = reference.beam_snr(quantized, BAND, width=4)
    print("4-bit beam SNR over 32 antennas: fixed {fixed:.3f} dB, float64 same set {float:.3f} dB, ideal delay "
          "{ideal:.3f} dB, fixed against float64 beam {fixed_vs_float_error_db:.1f} dB".format(**figures))
    assert abs(figures["fixed"] - figures["float"]) < 0.1
    assert figures["fixed_vs_float_error_db"] < -40
    assert figures["fixed"] > 12


def test_reference_runs_on_the_same_4bit_samples():
    x = reference.multitone(0.5, 1024, seed=3, width=4)
    assert np.abs(x.real).max() <= 8 and x.real.min() >= -8 and x.real.max() <= 7
    assert np.array_equal(x, np.round(x))
    # an integer delay of the float64 reference is the same samples moved
    assert np.allclose(reference.fractional_delay(x, 7), np.roll(x, 7))


# spectral-kurtosis flagging

from ngp_model import sk


def float_statistics(block):
    """S1, S2 and SK of one AP's samples [M, I/Q], in float64 and straight from the samples."""
    x = np.asarray(block, dtype=np.float64)
    p = x[:, 0] ** 2 + x[:, 1] ** 2
    s1, s2 = p.sum(), (p * p).sum()
    m = float(len(p))
    return s1, s2, (m + 1) / (m - 1) * (m * s2 / s1 ** 2 - 1) if s1 else math.nan


def float_verdicts(block, r_low, r_high, floor):
    """The compares in float64 on R = M S2 / S1^2, and whether R is too close to a bound to say."""
    s1, s2, _ = float_statistics(block)
    m = len(block)
    if s1 == 0:
        return (False, False, True), False
    r = m * s2 / s1 ** 2
    low, high = r_low / 65536, r_high / 65536
    close = min(abs(r - low), abs(r - high)) <= 1e-6 * r
    return (r < low, r > high, s1 < floor * m), close


def gaussian(rng, shape, sigma, bits=8):
    limit = 1 << (bits - 1)
    return np.clip(np.rint(rng.normal(0, sigma, shape)), -limit, limit - 1).astype(np.int64)


def sk_bounds(m, width_sigmas=3.0):
    spread = width_sigmas * 2 / math.sqrt(1 << m)
    return sk.r_bound(1 - spread, m), sk.r_bound(1 + spread, m)


def test_sk_bound_example():
    assert (sk.r_bound(0.8125, 10), sk.r_bound(1.1875, 10)) == (118680, 143208)
    assert sk.r_bound(1.0, 16) == round(65536 * (1 + 65535 / 65537))


@pytest.mark.parametrize("m", range(8, 17))
def test_sk_sums_and_decisions_against_float(m):
    rng = np.random.default_rng(900 + m)
    count = 1 << m
    blocks = 4 if m < 14 else 1
    r_low, r_high = sk_bounds(m, 1.0)
    decided = 0
    for _ in range(blocks):
        sigma = rng.uniform(1, 30)
        values = gaussian(rng, (count, 32, 2), sigma)
        # a few APs stuck, pulsed or quiet to reach every outcome
        values[:, 1] = values[0, 1]
        values[: count // 8, 2] = gaussian(rng, (count // 8, 2), 5 * sigma)
        values[:, 3] = 0
        s1, s2 = sk.block_sums(values)
        for ap in range(32):
            f1, f2, _ = float_statistics(values[:, ap])
            assert (int(s1[ap]), int(s2[ap])) == (f1, f2)
            got = sk.compare(s1[ap], s2[ap], m, r_low, r_high, 1)
            expected, close = float_verdicts(values[:, ap], r_low, r_high, 1)
            if not close:
                assert got == expected, (m, ap)
                decided += 1
    assert decided >= 30 * blocks


def test_sk_gaussian_flag_rate():
    rng = np.random.default_rng(910)
    m = 10
    r_low, r_high = sk_bounds(m, 3.0)
    values = gaussian(rng, (400, 1 << m, 2), 8.0)
    p = values[..., 0] ** 2 + values[..., 1] ** 2
    s1, s2 = p.sum(axis=1), (p * p).sum(axis=1)
    out = [any(sk.compare(a, b, m, r_low, r_high, 1)) for a, b in zip(s1, s2)]
    # three standard deviations either side leave about 0.3 % out of band
    assert sum(out) <= 8

    r_low, r_high = sk_bounds(m, 1.0)
    out = [any(sk.compare(a, b, m, r_low, r_high, 1)) for a, b in zip(s1, s2)]
    assert 0.2 * 400 < sum(out) < 0.45 * 400
    estimates = [sk.estimate(a, b, m) for a, b in zip(s1, s2)]
    assert abs(np.mean(estimates) - 1) < 0.02
    assert abs(np.std(estimates) - 2 / math.sqrt(1 << m)) < 0.01


def test_sk_tone_stuck_pulse_and_zero():
    rng = np.random.default_rng(911)
    m = 12
    count = 1 << m
    r_low, r_high = sk_bounds(m, 3.0)
    phase = 2 * np.pi * 0.0173 * np.arange(count)
    tone = np.stack([np.rint(60 * np.cos(phase)), np.rint(60 * np.sin(phase))], axis=-1).astype(np.int64)
    stuck = np.tile([[37, -5]], (count, 1))
    pulsed = gaussian(rng, (count, 2), 2.0)
    pulsed[1000:1300] = gaussian(rng, (300, 2), 40.0)
    zero = np.zeros((count, 2), dtype=np.int64)
    noise = gaussian(rng, (count, 2), 12.0)
    for name, block, expected in [("tone", tone, (True, False, False)), ("stuck", stuck, (True, False, False)),
                                  ("pulsed", pulsed, (False, True, False)), ("zero", zero, (False, False, True)),
                                  ("noise", noise, (False, False, False))]:
        s1, s2 = sk.block_sums(block[:, None])
        assert sk.compare(s1[0], s2[0], m, r_low, r_high, 1) == expected, name
        if name != "zero":
            assert float_verdicts(block, r_low, r_high, 1) == (expected, False), name

    # a stuck input gives R = 1 exactly, so the low bound at 1.0 passes it and one LSB above does not
    s1, s2 = sk.block_sums(stuck[:, None])
    assert not sk.compare(s1[0], s2[0], m, 65536, r_high, 1)[0]
    assert sk.compare(s1[0], s2[0], m, 65537, r_high, 1)[0]


def test_sk_full_scale_at_m16():
    for bits, value, power in ((8, -128, 1 << 15), (4, -8, 1 << 7)):
        block = np.full((1 << 16, 2, 2), value, dtype=np.int64)
        s1, s2 = sk.block_sums(block)
        assert int(s1[0]) == power << 16 and int(s2[0]) == power * power << 16
        if bits == 8:
            assert (int(s1[0]), int(s2[0])) == (1 << 31, 1 << 46)
            assert int(s1[0]) < 1 << sk.S1_W and int(s2[0]) < 1 << sk.S2_W
        assert sk.compare(s1[0], s2[0], 16, 65537, sk.R_HIGH_RESET, power) == (True, False, False)
        assert sk.compare(s1[0], s2[0], 16, 65536, 65536, power) == (False, False, False)
        assert sk.compare(s1[0], s2[0], 16, 65536, 65535, power + 1) == (False, True, True)


def test_sk_compare_edges():
    # R_HIGH = ceil(S2 2^(m+16) / S1^2) passes and one less is high, R_LOW = floor of it
    # passes and one more is low. A constant input lies exactly on R = 1.
    rng = np.random.default_rng(912)
    for m in range(8, 17):
        for block in (gaussian(rng, (1 << m, 1, 2), rng.uniform(1, 30)), np.full((1 << m, 1, 2), 9)):
            s1, s2 = (int(v[0]) for v in sk.block_sums(block))
            scaled = s2 << (m + 16)
            ceil, floor = -(-scaled // (s1 * s1)), scaled // (s1 * s1)
            assert not sk.compare(s1, s2, m, 0, ceil, 0)[1]
            assert sk.compare(s1, s2, m, 0, ceil - 1, 0)[1]
            assert not sk.compare(s1, s2, m, floor, sk.R_HIGH_RESET, 0)[0]
            assert sk.compare(s1, s2, m, floor + 1, sk.R_HIGH_RESET, 0)[0]
        assert ceil == floor == 65536
        # the constant block has S1 = 162 M exactly
        assert not sk.compare(s1, s2, m, 0, sk.R_HIGH_RESET, 162)[2]
        assert sk.compare(s1, s2, m, 0, sk.R_HIGH_RESET, 163)[2]
        assert sk.compare(s1 - 1, s2, m, 0, sk.R_HIGH_RESET, 162)[2]


def sk_run(start, n, m, values, flags=None, enable=True, width=8, end=None, cut=False):
    antennas = 32 if width == 4 else 16
    flags = np.zeros((values.shape[0], antennas), dtype=bool) if flags is None else flags
    end = start + n * values.shape[0] if end is None else end
    return sk.Run(start, n, width, sk.Ctrl(enable, m), values, flags, end, cut)


@pytest.mark.parametrize("m", range(8, 17))
def test_sk_blocks_follow_read_ticks(m):
    for n in (1, 8):
        count = 256 + (2 << m) + 100
        values = np.ones((count, 32, 2), dtype=np.int64)
        start = 512 * 41
        blocks, _ = sk.blocks_of_run(sk_run(start, n, m, values), sk.BoundWrites())
        first = start + 256 * n
        assert [(b.first, b.end) for b in blocks] == [(first, first + (n << m)), (first + (n << m), first + (2 * n << m))]
        assert all(b.landing == b.end + 128 and b.report_tb == b.end + 138 for b in blocks)
        # a stop cuts the block whose last read would come in the stop cycle
        last_read = blocks[1].end - n + 6
        assert len(sk.blocks_of_run(sk_run(start, n, m, values), sk.BoundWrites(), 6, last_read + 1)[0]) == 2
        assert len(sk.blocks_of_run(sk_run(start, n, m, values), sk.BoundWrites(), 6, last_read)[0]) == 1


def test_sk_bounds_copied_at_the_block_end():
    writes = sk.BoundWrites()
    end = 10000
    writes.write(end + 15, r_high=1234)
    writes.write(end + 16, r_low=99)
    writes.write(end + 16, floor=7)
    held = writes.at(end + 16)
    assert (held.r_low, held.r_high, held.floor) == (0, 1234, 1)
    assert writes.at(end + 17) == sk.Bounds(99, 1234, 7)


def test_sk_flags_measured_and_missing_samples():
    rng = np.random.default_rng(913)
    m, n = 8, 2
    count = 256 + 4 * 256
    values = gaussian(rng, (count, 32, 2), 10.0)
    flags = np.zeros((count, 16), dtype=bool)
    flags[256 + 5, 3] = True          # one flagged sample in block 0
    flags[256 + 256 + 255, 9] = True  # a missing sample ends block 1
    values[256 + 256 + 255, 18:20] = 0
    values[256 + 512:, 10:12] = 20    # antenna 5 stuck from block 2
    unit = sk.SkUnit()
    r_low, r_high = sk_bounds(m, 4.0)
    unit.bounds.write(0, r_low=r_low, r_high=r_high)
    blocks = unit.evaluate([sk_run(0, n, m, values, flags)])
    assert [b.tested[3] for b in blocks] == [False, True, True, True]
    assert [b.tested[9] for b in blocks] == [True, False, True, True]
    assert blocks[1].s1[18] == (values[512:768, 18] ** 2).sum()
    assert [b.out_of_band[5] for b in blocks] == [False, False, True, True]
    assert not blocks[0].tested[16:].any()
    # flags land 128 read ticks after each end and an untested antenna keeps its flag
    land = blocks[2].landing
    assert not unit.flags_at(land - 1)[5] and unit.flags_at(land)[5]
    run_flags = unit.flags_for(unit.runs[0])
    index = land // n
    assert not run_flags[index - 1, 5] and run_flags[index:, 5].all()


def test_sk_disabled_blocks_are_untested_but_captured():
    values = np.full((256 + 512, 32, 2), 3, dtype=np.int64)
    unit = sk.SkUnit(arms=[(0, 7, 0)])
    blocks = unit.evaluate([sk_run(0, 1, 8, values, enable=False)])
    assert len(blocks) == 2 and not any(b.tested.any() for b in blocks)
    assert not unit.final_flags.any() and not unit.final_report.irq
    capture = unit.final_report.capture
    assert capture.state == sk.CAP_DONE and capture.s1 == 18 * 256 and capture.block == 256


def test_sk_narrow_width_tests_32_antennas():
    rng = np.random.default_rng(914)
    m = 8
    count = 256 + 2 * 256
    values = gaussian(rng, (count, 64, 2), 1.5, bits=4)
    values[256:, 2 * 21 + 1] = [-8, -8]
    unit = sk.SkUnit(arms=[(0, 43, 0)])
    r_low, r_high = sk_bounds(m)
    unit.bounds.write(-10, r_low=r_low, r_high=r_high)
    blocks = unit.evaluate([sk_run(0, 1, m, values, width=4)])
    assert all(b.tested.all() for b in blocks)
    assert [np.flatnonzero(b.out_of_band).tolist() for b in blocks] == [[21], [21]]
    assert blocks[0].s1[43] == 128 * 256 and blocks[0].s2[43] == 128 * 128 * 256
    assert unit.final_report.capture.state == sk.CAP_DONE | sk.CAP_TESTED | sk.CAP_LOW
    assert unit.final_report.counts[21] == 2 and unit.final_report.flagged_word == 1 << 21

    # the same APs read as 8-bit input are APs 32 and up, which capture zero and are never tested
    wide = sk.SkUnit(arms=[(0, 43, 0)])
    wide_values = gaussian(rng, (count, 32, 2), 10.0)
    wide.evaluate([sk_run(0, 1, m, wide_values)])
    assert wide.final_report.capture.state == sk.CAP_DONE and wide.final_report.capture.s1 == 0


def test_sk_capture_takes_the_block_copied_after_its_arm():
    m = 8
    values = np.full((256 + 4 * 256, 32, 2), 2, dtype=np.int64)
    values[256 + 256:, 0, 0] = 3
    end = 512
    for strobe, block in [(end + 16, 256), (end + 17, 512), (0, 256)]:
        unit = sk.SkUnit(arms=[(strobe, 0, 0)])
        unit.evaluate([sk_run(0, 1, m, values)])
        assert unit.final_report.capture.block == block, strobe
    # a later arm before the report cycle cancels the pending one, also with the done strobe;
    # one in the report cycle comes after the capture
    for second, block in [(end + 136, 0), (end + 137, 0), (end + 138, 256)]:
        unit = sk.SkUnit(arms=[(0, 0, 0), (second, 0, 0)])
        unit.evaluate([sk_run(0, 1, m, values)])
        assert unit.report_at(end + 138).capture.state & (sk.CAP_ARMED | sk.CAP_DONE) == sk.CAP_ARMED
        assert unit.report_at(end + 138).capture.block == block
        assert unit.final_report.capture.block == 512
    # the capture waits for a block that starts at or after its tick
    unit = sk.SkUnit(arms=[(0, 0, 700)])
    unit.evaluate([sk_run(0, 1, m, values)])
    assert unit.final_report.capture.block == 768


def test_sk_report_timing():
    m = 8
    values = np.full((256 + 2 * 256, 32, 2), 2, dtype=np.int64)
    unit = sk.SkUnit()
    unit.bounds.write(0, r_low=65537)
    blocks = unit.evaluate([sk_run(0, 1, m, values)])
    report = blocks[0].report_tb
    assert report == 512 + 138
    assert unit.report_at(report - 1).flagged_word == 0 and unit.report_at(report - 1).counts.sum() == 0
    assert unit.report_at(report).flagged_word == 0xFFFF and not unit.report_at(report - 1).irq
    assert unit.report_at(report).irq and unit.report_at(report).counts.tolist() == [1] * 16 + [0] * 16
    assert unit.report_at(blocks[1].report_tb).counts[0] == 2


def sk_beats(rng, stamps, width, stuck=None, sigma=None, flags=None, lead=4):
    """Gaussian beats with antenna stuck held at one value, and input flags by (stamp, antenna)."""
    aps = 64 if width == 4 else 32
    sigma = sigma or (1.2 if width == 4 else 10.0)
    beats = []
    for stamp in stamps:
        samples = gaussian(rng, (aps, 2), sigma, bits=width)
        if stuck is not None and stamp >= stuck[1]:
            samples[2 * stuck[0]:2 * stuck[0] + 2] = 3
        word = sum(1 << a for a in range(32) if flags is not None and (stamp, a) in flags)
        beats.append(Beat(tb=stamp - lead, samples=samples, ts=stamp, flags=word, last=True))
    return beats


def sk_chip(seed, width=8, mode=0, m=8, ticks=3072, stuck=(2, 0), sk_ctrl=True, flags=None, bounds=None,
            coarse=None):
    rng = np.random.default_rng(seed)
    antennas = 32 if width == 4 else 16
    coarse = rng.integers(0, 4, antennas) if coarse is None else coarse
    chip = ChipModel(mode=mode, coarse=coarse, width=width, read_lag=6)
    if sk_ctrl:
        chip.set_sk_ctrl((1, m))
    t_start = chip.enable(100)
    chip.write_sk_bounds(20, *(bounds or sk_bounds(m, 4.0)))
    bank = narrow_bank(rng) if width == 4 else random_bank(rng)
    chip.arm_switch(100, 0, bank)
    n = 1 << mode
    stamps = range(t_start - 512, t_start + ticks, n)
    stuck = None if stuck is None else (stuck[0], t_start + stuck[1])
    chip.add_beats(sk_beats(rng, stamps, width, stuck, flags=flags))
    return chip, t_start


@pytest.mark.parametrize("width, mode", [(8, 0), (4, 1)])
def test_sk_flag_acts_as_an_input_flag(width, mode):
    stuck = 21 if width == 4 else 2
    chip, t_start = sk_chip(920 + mode, width, mode, stuck=(stuck, 700))
    chip.arm_sk_capture(30, 2 * stuck + 1, t_start + 700)
    chip.run(t_start + 3072)
    n = 1 << mode
    decisions = chip.sk.decisions
    assert decisions and all(b.tested[stuck] for b in decisions)
    flagged = [b for b in decisions if b.out_of_band[stuck]]
    assert flagged and flagged[0].end > t_start + 700
    assert chip.sk.flags_at(flagged[0].landing)[stuck] and not chip.sk.flags_at(flagged[0].landing - 1)[stuck]

    # the same chip without SK and with the input flag set on the samples read while flagged
    coarse = chip.initial.delays
    flags = {(tick - n * int(coarse[a]), a) for tick in range(t_start, t_start + 3072, n)
             for a in range(len(coarse)) if chip.sk.flags_at(tick)[a]}
    plain, _ = sk_chip(920 + mode, width, mode, stuck=(stuck, 700), sk_ctrl=False, flags=flags)
    plain.run(t_start + 3072)
    bare, _ = sk_chip(920 + mode, width, mode, stuck=(stuck, 700), sk_ctrl=False)
    bare.run(t_start + 3072)
    assert len(chip.frames) == len(plain.frames) == 48
    assert all(one.same_content(other) for one, other in zip(chip.frames, plain.frames))
    assert not all(one.same_content(other) for one, other in zip(chip.frames, bare.frames))

    registers = chip.sk_registers(t_start + 3072 + 200)
    assert registers[f"SK_CNT[{stuck}]"] == len(flagged)
    assert registers["SK_FLAGGED"] >> stuck & 1 and "SK_FLAG" in chip.irq_status
    assert registers["SK_CAP_STATE"] == sk.CAP_DONE | sk.CAP_TESTED | sk.CAP_LOW
    assert registers["SK_CAP_S1"] == 18 << chip.sk.blocks[0].m
    assert registers["SK_CAP_BLOCK_LO"] == min(b.first for b in decisions if b.first >= t_start + 700)


def test_sk_disabled_or_never_out_of_band_changes_nothing():
    chip, t_start = sk_chip(925, sk_ctrl=False, stuck=(4, 0))
    chip.run(t_start + 2048)
    wide_open, _ = sk_chip(925, stuck=(4, 0), bounds=(0, sk.R_HIGH_RESET, 0))
    wide_open.run(t_start + 2048)
    flagging, _ = sk_chip(925, stuck=(4, 0))
    flagging.run(t_start + 2048)
    assert chip.sk.blocks and not any(b.tested.any() for b in chip.sk.blocks)
    assert wide_open.sk.blocks and all(b.tested[:16].all() for b in wide_open.sk.blocks)
    assert all(one.same_content(other) for one, other in zip(chip.frames, wide_open.frames))
    assert not all(one.same_content(other) for one, other in zip(chip.frames, flagging.frames))
    assert chip.counters == wide_open.counters and "SK_FLAG" not in chip.irq_status
    assert chip.sk_registers(t_start + 2048)["SK_CNT[4]"] == 0


@pytest.mark.parametrize("clearing", [True, False])
def test_sk_epoch_on_a_block_end(clearing):
    chip, t_start = sk_chip(926, stuck=(2, 0), coarse=np.zeros(16, dtype=np.int64))
    epoch = t_start + 1536
    settings = {"sk_ctrl": (1, 9)} if clearing else {"coarse": np.ones(16, dtype=np.int64)}
    assert chip.arm_epoch(t_start - 1000 if t_start > 2200 else 150, epoch, **settings)
    chip.run(t_start + 3584)
    before = [b for b in chip.sk.blocks if b.end <= epoch]
    assert before[-1].end == epoch and before[-1].tested[2] and before[-1].out_of_band[2]
    assert chip.sk.flags_at(epoch - 1)[2]
    after = [b for b in chip.sk.blocks if b.first >= epoch]
    assert after[0].first == epoch + 256 and after[0].m == (9 if clearing else 8)
    if clearing:
        assert before[-1].dropped == "epoch" and not chip.sk.flags_at(epoch).any()
        assert not chip.sk.flags_at(after[0].landing - 1).any() and chip.sk.flags_at(after[0].landing)[2]
        assert chip.sk_registers(epoch + 9)["SK_FLAGGED"] == 1 << 2
        assert chip.sk_registers(epoch + 10)["SK_FLAGGED"] == 0
        counted = [b for b in chip.sk.decisions if b.out_of_band[2]]
    else:
        assert before[-1].dropped is None and chip.sk.flags_at(epoch)[2]
        assert chip.sk_registers(epoch + 10)["SK_FLAGGED"] >> 2 & 1
        counted = [b for b in chip.sk.blocks if b.out_of_band[2]]
    assert chip.sk_registers(t_start + 4000)["SK_CNT[2]"] == len(counted)


def test_sk_epoch_cuts_a_block_short():
    chip, t_start = sk_chip(927, m=9)
    epoch = t_start + 1536
    assert chip.arm_epoch(150, epoch, coarse=np.ones(16, dtype=np.int64))
    chip.run(t_start + 2560)
    # blocks of 512 from t_start + 256; the one from t_start + 1280 reaches past the epoch
    assert [b.first - t_start for b in chip.sk.blocks] == [256, 768, 1536 + 256]
    assert chip.sk.cut == [t_start + 1280]


def test_sk_stop_drops_late_decisions_and_a_start_keeps_the_flags():
    chip, t_start = sk_chip(928, stuck=(2, 0), ticks=6000)
    # the block ending at t_start + 768 lands at read tick t_start + 896, read in TB t_start + 902
    stop = t_start + 902
    chip.stop(stop)
    chip.run(t_start + 1024)
    landed = [b for b in chip.sk.blocks if b.dropped is None]
    assert [b.end - t_start for b in landed] == [512]
    assert [(b.end - t_start, b.dropped) for b in chip.sk.blocks[1:]] == [(768, "stop")]
    assert chip.sk.cut == [t_start + 768]
    assert chip.sk.final_flags[2]

    again = chip.restarted(stop + 900)
    again.run(again.t_start + 1024)
    assert again.sk.flags_at(again.t_start)[2]
    assert again.sk.blocks[0].first == again.t_start + 256
    assert again.sk_registers(again.t_start + 2000)["SK_CNT[2]"] == 1 + sum(b.out_of_band[2] for b in again.sk.decisions)

    narrow = chip.restarted(stop + 900, width=4)
    narrow.run(narrow.t_start + 256)
    assert not narrow.sk.flags_at(narrow.t_start).any()
    assert narrow.sk_registers(narrow.t_start)["SK_FLAGGED"] == 0
    assert narrow.sk_registers(narrow.t_start)["SK_CNT[2]"] == 1
