"""Top-level testbench of ngp_top: register map, clocks, drivers, monitors and checks."""

import logging
import os
import random
import re
from dataclasses import dataclass, field
from pathlib import Path
from typing import Optional

import numpy as np

import ngp_cover
from ngp_model import farrow, reference
from ngp_model.chip import OUT_LATENCY, ROLE_SINGLE, Beat, ChipModel, antennas_of, beams_of, tdata_from_samples
from ngp_model.packet import WIDTH_BIT, beats_of, narrow_count_sums
from ngp_model.tables import Bank, pair_index
from ngp_model.tail import RESET_SCALE

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "ngp_regs.h"
PACKAGE = ROOT / "rtl" / "ngp_pkg.sv"

CORE_PERIOD_PS = 2778
LINK_PERIOD_PS = 2560
ANTENNAS = 16
APS = 32
BEAMS = 32
PACKET_BEATS = 18
NARROW_ANTENNAS = 32
NARROW_APS = 64
NARROW_BEAMS = 16
TUSER_BITS = 96
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

OKAY, SLVERR, DECERR = 0, 2, 3
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

LATENCY_NAMES = ("SCHED_LEAD", "INGEST_READ_LAG", "INGEST_LAT", "BF_LAT", "LANE_LAT", "TREE_LAT",
                 "ENGINE_LAT", "ALIGN_LAT", "TAIL_LAT", "OUT_LATENCY", "LANE_LAG")

IRQ_NAMES = ("IN_LATE", "IN_EARLY", "IN_TS", "CLAMP", "SWITCH_LATE", "RX_ALIGN", "RX_CRC",
             "UP_MISSING", "TX_DROP", "PKT_DROP", "SK_FLAG")


# register map from the software header

class RegisterMap:
    """Every #define of sw/ngp_regs.h, without the NGP_ prefix; array macros become functions."""

    ARRAY_INDICES = {"POWER": range(32), "POWER_UPPER": range(32, 64), "FLAGCNT": range(32),
                     "COARSE_DELAY": range(32), "FARROW": range(32)}

    DEFINE = re.compile(r"^\s*#define\s+NGP_(\w+?)(\(([\w\s,]*)\))?\s+(.+?)\s*$")

    def __init__(self, path=HEADER):
        self.values = {}
        self.arrays = {}
        text = re.sub(r"/\*.*?\*/", "", Path(path).read_text(), flags=re.S)
        for line in text.splitlines():
            match = self.DEFINE.match(line)
            if not match:
                continue
            name, arguments, body = match.group(1), match.group(3), match.group(4)
            body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]*\b", r"\1", body)
            if not re.fullmatch(r"[\w\s()+\-*<>|&~]*", body):
                raise ValueError(f"{path.name}: cannot read NGP_{name}")
            if arguments is not None:
                names = [a.strip() for a in arguments.split(",")]
                self.arrays[name] = eval(f"lambda {', '.join(names)}: {body}", {})
            else:
                self.values[name] = eval(body, {}, dict(self.values))

    def __getattr__(self, name):
        if name in ("values", "arrays"):
            raise AttributeError(name)
        if name in self.values:
            return self.values[name]
        if name in self.arrays:
            return self.arrays[name]
        raise AttributeError(f"NGP_{name} is not defined in {HEADER.name}")

    def array_addresses(self, name, count):
        return [self.arrays[name](i) for i in range(count)]

    def name_of(self, address):
        for name, value in self.values.items():
            if value == address and not name.endswith(("_VALUE", "_RESET", "_MASK", "_SHIFT")) \
                    and not name.startswith(("NUM_", "ROLE_", "STATUS_", "IRQ_", "CTRL_")):
                return name
        for name, function in self.arrays.items():
            if name.startswith("TBL"):
                continue
            for index in self.ARRAY_INDICES.get(name, range(64)):
                if function(index) == address:
                    return f"{name}[{index}]"
        return f"0x{address:03X}"


REGS = RegisterMap()


def register_table(regs=REGS):
    """Access, reset value and field mask of every register, by address, from the specification."""
    table = {}

    def add(address, access, reset=0, mask=MASK32):
        table[address] = (access, reset, mask)

    add(regs.ID, "RO", regs.ID_VALUE)
    add(regs.VERSION, "RO", regs.VERSION_VALUE)
    add(regs.CTRL, "RW", 0, regs.CTRL_ENABLE | regs.CTRL_ROLE_MASK | regs.CTRL_POSITION_MASK | regs.CTRL_WIDTH_MASK)
    add(regs.STATUS, "RO")
    add(regs.IRQ_STATUS, "W1C")
    add(regs.IRQ_ENABLE, "RW", 0, regs.IRQ_ALL)
    for name in ("TB_LOAD_LO", "TB_LOAD_HI", "EPOCH_LO", "EPOCH_HI", "SWITCH_LO", "SWITCH_HI",
                 "PROBE_TICK_LO", "PROBE_TICK_HI"):
        add(getattr(regs, name), "RW")
    add(regs.TB_ARM, "ARM")
    for name in ("TB_LO", "TB_HI", "MODE_ACTIVE", "PROBE_STATE", "PROBE_MU", "PROBE_WX_I", "PROBE_WX_Q",
                 "PROBE_WY_I", "PROBE_WY_Q"):
        add(getattr(regs, name), "RO")
    for name in ("EPOCH_ARM", "SWITCH_ARM", "PROBE_ARM"):
        add(getattr(regs, name), "WO")
    add(regs.MODE, "RW", 0, 0x3)
    add(regs.PWR_SAMPLES, "RW", regs.PWR_SAMPLES_RESET, 0x1FFFF)
    add(regs.PROBE_SEL, "RW", 0, regs.PROBE_SEL_ANTENNA_MASK | regs.PROBE_SEL_SLOT_MASK)
    for name, value in regs.values.items():
        if name.startswith("CNT_"):
            add(value, "RO")
    for p in range(regs.NUM_AP_4BIT):
        add(power_address(p, regs), "RO")
    for a in range(regs.NUM_ANT_4BIT):
        add(regs.FLAGCNT(a), "RO")
        add(regs.COARSE_DELAY(a), "RW", 0, 0xFF)
    for i, value in enumerate(np.asarray(farrow.RESET_COEFS).ravel()):
        add(regs.FARROW(i), "FARROW", int(value) & MASK32)
    for i in range(regs.NUM_SCALE):
        add(regs.TAIL_SCALE(i), "RW", regs.TAIL_SCALE_RESET, regs.TAIL_SCALE_MULT_MASK | regs.TAIL_SCALE_SHIFT_MASK)
        add(regs.SAT_CNT(i), "RO")

    # SK_CTRL refuses any m outside 8 to 16, so random values cannot be written to it
    add(regs.SK_CTRL, "SK_CTRL", regs.SK_CTRL_RESET)
    add(regs.SK_CTRL_ACTIVE, "RO", regs.SK_CTRL_RESET)
    add(regs.SK_R_LOW, "RW", regs.SK_R_LOW_RESET, 0x3FFFF)
    add(regs.SK_R_HIGH, "RW", regs.SK_R_HIGH_RESET, 0x3FFFF)
    add(regs.SK_FLOOR, "RW", regs.SK_FLOOR_RESET, 0xFFFF)
    add(regs.SK_CAP_SEL, "RW", 0, 0x3F)
    add(regs.SK_CAP_TICK_LO, "RW")
    add(regs.SK_CAP_TICK_HI, "RW")
    add(regs.SK_CAP_ARM, "WO")
    for name in ("SK_FLAGGED", "SK_CAP_STATE", "SK_CAP_S1", "SK_CAP_S2_LO", "SK_CAP_S2_HI", "SK_CAP_BLOCK_LO",
                 "SK_CAP_BLOCK_HI"):
        add(getattr(regs, name), "RO")
    for a in range(regs.NUM_ANT_4BIT):
        add(regs.SK_CNT(a), "RO")
    return table


def power_address(ap, regs=REGS):
    return regs.POWER(ap) if ap < regs.NUM_AP else regs.POWER_UPPER(ap)


def read_latencies(path=PACKAGE):
    """Latency constants of the design, from their own localparam lines only.

    Returns the values, and the expressions that refer to names outside those lines.
    """
    names = "|".join(LATENCY_NAMES)
    pattern = re.compile(rf"^\s*localparam\s+(?:int\s+(?:unsigned\s+)?|integer\s+|logic\s*\[[^\]]*\]\s*)?"
                         rf"({names})\s*=\s*([^;]+);", re.M)
    found = {}
    for name, expression in pattern.findall(Path(path).read_text()):
        expression = re.sub(r"\d*'[sS]?[dD](\d+)", r"\1", expression)
        expression = re.sub(r"\d*'[sS]?[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)),
                            expression)
        found[name] = " ".join(expression.split())
    values = {}
    for _ in range(len(found) + 1):
        for name, expression in found.items():
            if name not in values:
                try:
                    values[name] = int(eval(expression, {"__builtins__": {}}, dict(values)))
                except (NameError, SyntaxError):
                    pass
    unresolved = {name: expression for name, expression in found.items() if name not in values}
    return values, unresolved


LATENCIES, UNRESOLVED = read_latencies()


def model_lags():
    """Model parameters for the latencies that the specification leaves to the design.

    We take the buffer read lag as the ingest read lag and the aligner readout as the
    time a row takes to reach the aligner, and LANE_LAG, which the specification names,
    as the cycle of a tick's offset check in the lanes. The epoch end is not left to the design: the
    row tagged E is in the tail scaling stage in the cycle it leaves the aligner, after
    the aligner's own stages, and the epoch ends in the next cycle. A name missing from
    the package counts as zero.
    """
    get = LATENCIES.get
    to_aligner = sum(get(n, 0) for n in ("INGEST_READ_LAG", "INGEST_LAT", "BF_LAT", "LANE_LAT", "TREE_LAT"))
    return {"read_lag": get("INGEST_READ_LAG", 0),
            "lane_lag": get("LANE_LAG", 0),
            "readout_lag": to_aligner,
            "tail_lag": to_aligner + get("ALIGN_LAT", 0) + 1}


def aligner_out_lag():
    """TB offset of the cycle in which row 0 of a frame leaves the aligner, with no hold."""
    return model_lags()["tail_lag"] - 1


# Restart bound of the link crossing FIFOs in cycles of each clock, and the core
# cycles after its last row within which a frame is whole in the transmit
# crossing FIFO. The core clock is the slower, so the bound is also in core cycles.
TX_RESTART_CYCLES = 32
TX_WHOLE_CYCLES = 16


def tx_reset_drops(ticks, first_row_lag, low_tb, high_tb):
    """Frames that a transmit reset drops and counts in CNT_TX_DROP, by the rule
    of the specification (Resets of one domain).

    Row 0 of frame f leaves the aligner at TB f + first_row_lag and the other 63
    rows follow one a cycle. low_tb and high_tb are the first and last edges of
    the reset. A frame is counted when it is not whole as the reset starts and
    its first row leaves the aligner before the reset ends. Returns the counted
    frames and the frames that the restart bound or the time to be whole leaves
    undecided."""
    counted, undecided = [], []
    for tick in ticks:
        first = tick + first_row_lag
        last = first + 63
        if (low_tb - TX_WHOLE_CYCLES <= last < low_tb + TX_RESTART_CYCLES
                or high_tb <= first < high_tb + TX_RESTART_CYCLES):
            undecided.append(tick)
        elif last >= low_tb and first < high_tb:
            counted.append(tick)
    return counted, undecided


def out_latency():
    """OUT_LATENCY of the specification, as the model holds it, never the design's own constant."""
    return OUT_LATENCY


def irq_bits(names):
    return sum(getattr(REGS, f"IRQ_{name}") for name in names)


def irq_names(bits):
    return sorted(name for name in IRQ_NAMES if bits & getattr(REGS, f"IRQ_{name}"))


# configuration

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Config:
    role: int = ROLE_SINGLE
    position: int = 0
    mode: int = 0
    coarse: np.ndarray = field(default_factory=lambda: np.zeros(ANTENNAS, dtype=np.int64))
    coefs: np.ndarray = field(default_factory=lambda: np.array(farrow.RESET_COEFS, dtype=np.int64))
    scales: np.ndarray = field(default_factory=lambda: np.full(2 * BEAMS, RESET_SCALE, dtype=np.int64))
    pwr_samples: int = 1024
    irq_enable: int = 0
    width: int = 8

    @property
    def n(self):
        return 1 << self.mode

    @property
    def antennas(self):
        return antennas_of(self.width)

    @property
    def beams(self):
        return beams_of(self.width, self.mode)

    @property
    def ctrl(self):
        """CTRL without ENABLE."""
        return (self.role << REGS.CTRL_ROLE_SHIFT | self.position << REGS.CTRL_POSITION_SHIFT
                | int(self.width == 4) << REGS.CTRL_WIDTH_SHIFT)

    @property
    def hold(self):
        return 256 * self.position

    def model(self):
        return ChipModel(role=self.role, position=self.position, mode=self.mode, coarse=self.coarse,
                         coefs=self.coefs, tail_scales=self.scales, pwr_samples=self.pwr_samples,
                         width=self.width, **model_lags())


def random_bank(rng, c0_samples=10.0, c1_limit=1 << 26, c2_limit=1 << 29, gain_limit=24000, width=8):
    shape = (NARROW_ANTENNAS, NARROW_BEAMS) if width == 4 else (ANTENNAS, BEAMS)
    aps = NARROW_APS if width == 4 else APS
    return Bank(width=width,
                c0=rng.integers(-int(c0_samples * 65536), int(c0_samples * 65536) + 1, shape),
                c1=rng.integers(-c1_limit, c1_limit + 1, shape),
                c2=rng.integers(-c2_limit, c2_limit + 1, shape),
                p0=rng.integers(0, 1 << 32, shape),
                p1=rng.integers(-(1 << 31), 1 << 31, shape),
                gains=rng.integers(-gain_limit, gain_limit + 1, (aps, 2)))


def random_coefs(rng, spread=1 << 15):
    values = np.round(rng.normal(0, spread, (4, 8))).astype(np.int64)
    return np.clip(values, -(1 << 17), (1 << 17) - 1)


def random_scales(rng, low=9.0, high=14.0):
    """Tail scales with gains from 2^-high to 2^-low, so that some samples saturate and most do not."""
    scales = np.zeros(2 * BEAMS, dtype=np.int64)
    for i in range(2 * BEAMS):
        shift = int(rng.integers(14, 32))
        multiplier = int(round(2.0 ** (shift - rng.uniform(low, high))))
        scales[i] = min(max(multiplier, 1), 0xFFFF) | shift << 16
    return scales


# input stimulus

class InBeat:
    """One input beat, presented when the timebase reads tb (or in core cycle cycle).

    With 8-bit input, TUSER bits 95 to 80 carry junk taken from junk, which the chip must ignore.
    """

    __slots__ = ("stamp", "tb", "cycle", "samples", "ts", "flags", "last", "first", "tdata", "tuser", "width")

    def __init__(self, stamp, tb, samples, ts, flags=0, last=True, first=True, cycle=None, junk=0, width=8):
        self.stamp = stamp
        self.tb = tb
        self.cycle = cycle
        self.width = width
        self.samples = np.asarray(samples, dtype=np.int64).reshape(2 * antennas_of(width), 2)
        self.ts = ts
        if width == 8:
            flags = int(flags) & 0xFFFF | ((int(junk) >> 17) & 0xFFFF) << 16
        self.flags = int(flags) & MASK32
        self.last = last
        self.first = first
        self.tdata = tdata_from_samples(self.samples, width)
        timestamp = ts if first else junk
        self.tuser = (int(timestamp) & MASK64) | self.flags << 64


def stream(rng, stamps, n, lead, samples, flags=None, frame_lengths=(1, 64), width=8):
    """Input beats for sorted sample stamps, in frames of random length that end at every gap."""
    stamps = [int(s) for s in stamps]
    flags = [0] * len(stamps) if flags is None else [int(f) for f in flags]
    beats = []
    index = 0
    while index < len(stamps):
        length = int(rng.integers(frame_lengths[0], frame_lengths[1] + 1))
        end = index + 1
        while end < len(stamps) and end - index < length and stamps[end] == stamps[end - 1] + n:
            end += 1
        ts = stamps[index]
        for k in range(index, end):
            beats.append(InBeat(stamps[k], stamps[k] - lead, samples[k], ts, flags[k], last=k == end - 1,
                                first=k == index, junk=int(rng.integers(0, 1 << 63)), width=width))
        index = end
    return beats


def random_samples(rng, count, width=8):
    if width == 4:
        return rng.integers(-8, 8, (count, NARROW_APS, 2))
    return rng.integers(-128, 128, (count, APS, 2))


def sparse_flags(rng, count, probability, width=8):
    hits = rng.random(count) < probability
    return np.where(hits, rng.integers(1, 1 << antennas_of(width), count), 0)


# packets

@dataclass
class Packet:
    beats: list
    first_cycle: int
    first_tb: Optional[int]

    @property
    def tick(self):
        return (self.beats[0] >> 128) & MASK64

    @property
    def width(self):
        return packet_width(self.beats[0])


def packet_width(beat0):
    return 4 if (int(beat0) >> WIDTH_BIT) & 1 else 8


HEADER_FIELDS = (("magic", 0, 32), ("version", 32, 8), ("mode", 40, 2), ("input width", 42, 1),
                 ("reserved [47:43]", 43, 5),
                 ("chips summed", 48, 5), ("reserved [55:53]", 53, 3), ("upstream missing", 56, 1),
                 ("input missing", 57, 1), ("reserved [63:58]", 58, 6), ("position", 64, 4),
                 ("reserved [127:68]", 68, 60), ("timestamp", 128, 64), ("reserved [511:192]", 192, 320))


def describe_beat(tick, index, expected, actual, n, width=8):
    """Names every field of one packet beat that differs, with the expected and actual values."""
    def bits(value, low, width):
        return (value >> low) & ((1 << width) - 1)

    problems = []
    if index == 0:
        for name, low, size in HEADER_FIELDS:
            if bits(expected, low, size) != bits(actual, low, size):
                problems.append(f"{name}: expected {bits(expected, low, size):#x}, got {bits(actual, low, size):#x}")
    elif index == 1 and width == 4:
        for beam in range(NARROW_BEAMS):
            if bits(expected, 16 * beam, 16) != bits(actual, 16 * beam, 16):
                problems.append(f"count sum of beam {beam}: expected {bits(expected, 16 * beam, 16)}, "
                                f"got {bits(actual, 16 * beam, 16)}")
        if bits(actual, 256, 256):
            problems.append(f"reserved [511:256]: got {bits(actual, 256, 256):#x}")
    elif width == 4:
        for i in range(8):
            row = 8 * (index - 2) + i
            for element in range(4):
                slot, pol = element // 2, element % 2
                beam = 2 * ((tick + row) % n) + slot
                for part, name in ((0, "I"), (1, "Q")):
                    low = 64 * i + 16 * element + 8 * part
                    want, got = signed(bits(expected, low, 8), 8), signed(bits(actual, low, 8), 8)
                    if want != got:
                        problems.append(f"row {row} element {element} (beam {beam} pol {'XY'[pol]}) {name}: "
                                        f"expected {want}, got {got}")
    elif index == 1:
        for beam in range(BEAMS):
            if bits(expected, 16 * beam, 16) != bits(actual, 16 * beam, 16):
                problems.append(f"count sum of beam {beam}: expected {bits(expected, 16 * beam, 16)}, "
                                f"got {bits(actual, 16 * beam, 16)}")
    else:
        for i in range(4):
            row = 4 * (index - 2) + i
            for element in range(8):
                slot, pol = element // 2, element % 2
                beam = 4 * ((tick + row) % n) + slot
                for part, name in ((0, "I"), (1, "Q")):
                    low = 128 * i + 16 * element + 8 * part
                    want, got = signed(bits(expected, low, 8), 8), signed(bits(actual, low, 8), 8)
                    if want != got:
                        problems.append(f"row {row} element {element} (beam {beam} pol {'XY'[pol]}) {name}: "
                                        f"expected {want}, got {got}")
    shown = "; ".join(problems[:4])
    more = f" and {len(problems) - 4} more" if len(problems) > 4 else ""
    return f"frame {tick} beat {index}: {shown}{more}"


def compare_packet(tick, expected, actual, n):
    """Returns a message for the first differing beat, or None."""
    if len(actual) != len(expected):
        return f"frame {tick}: {len(actual)} beats, expected {len(expected)}"
    width = packet_width(expected[0])
    for index, (want, got) in enumerate(zip(expected, actual)):
        if int(want) != int(got):
            return describe_beat(tick, index, int(want), int(got), n, width)
    return None


def expected_packets(model):
    """Model packets keyed by frame tick, with the mode of each frame."""
    return {frame.tick: (packet, 1 << frame.mode) for frame, packet in zip(model.frames, model.packets)}


def check_stream(received, model, first, last, drops=False):
    """Every packet received bit-exact to the model; without drops, every frame first..last in order.

    A failure names the first differing field and counts the frames that differ.
    Returns the number of packets compared.
    """
    expected = expected_packets(model)
    ticks = [packet.tick for packet in received]
    compared = 0
    differing = []
    for index, packet in enumerate(received):
        tick = packet.tick
        if not drops:
            want_tick = first + 64 * index
            assert tick == want_tick, \
                f"packet {index}: frame {tick} received, expected frame {want_tick} (frames in order, none missing)"
        else:
            assert index == 0 or tick > ticks[index - 1], \
                f"packet {index}: frame {tick} received after frame {ticks[index - 1]}"
        if tick > last:
            continue
        assert tick in expected, f"packet {index}: frame {tick} is not a frame of the model"
        beats, n = expected[tick]
        message = compare_packet(tick, beats, packet.beats, n)
        if message is not None:
            differing.append((tick, message))
        compared += 1
    if differing:
        ticks_wrong = [tick for tick, _ in differing]
        raise AssertionError(f"{differing[0][1]} ({len(differing)} of {compared} frames differ, frames "
                             f"{(ticks_wrong[0] - first) // 64} to {(ticks_wrong[-1] - first) // 64} after the first)")
    if not drops:
        count = (last - first) // 64 + 1
        assert compared == count, \
            f"{compared} packets received for frames {first} to {last}, expected {count} (first missing frame " \
            f"{first + 64 * compared})"
    return compared


# checks shared by the benches

async def read_counters(bench, names):
    return {name: await bench.read(getattr(REGS, name)) for name in names}


def check_counters(values, model, names=None):
    wrong = [f"{name}: read {values[name]}, model {model.counters[name]}"
             for name in names or values if values[name] != model.counters[name]]
    assert not wrong, "; ".join(wrong)



def soft(bench, check, *args, **kwargs):
    """Runs a check and records its failure, so that the test goes on and reports every mismatch."""
    try:
        return check(*args, **kwargs)
    except AssertionError as error:
        message = str(error).splitlines()[0]
        bench.findings.append(message)
        bench.log.error("%s", message)
        return None



def probe_fields(state, mu, wx_i, wx_q, wy_i, wy_q):
    regs = REGS
    return {"offset": signed(state & regs.PROBE_STATE_OFFSET_MASK, 8),
            "valid": bool(state & regs.PROBE_STATE_VALID),
            "clamped": bool(state & regs.PROBE_STATE_CLAMPED),
            "context": (state & regs.PROBE_STATE_CTX_MASK) >> regs.PROBE_STATE_CTX_SHIFT,
            "mu": mu & 0xFFFF,
            "wx": (signed(wx_i, 32), signed(wx_q, 32)),
            "wy": (signed(wy_i, 32), signed(wy_q, 32))}


async def read_probe(bench):
    regs = REGS
    values = [await bench.read(a) for a in (regs.PROBE_STATE, regs.PROBE_MU, regs.PROBE_WX_I, regs.PROBE_WX_Q,
                                            regs.PROBE_WY_I, regs.PROBE_WY_Q)]
    return values[0], probe_fields(*values)



def snr_db(output, reference_signal):
    scale = np.vdot(reference_signal, output) / np.vdot(reference_signal, reference_signal)
    noise = output - scale * reference_signal
    return 10 * np.log10(np.abs(scale) ** 2 * np.vdot(reference_signal, reference_signal).real
                         / np.vdot(noise, noise).real)


def packet_rows(packets):
    """Output samples [tick, element] as complex values, from packets keyed by frame.

    A 4-bit packet gives 4 elements per row (e = 2s' + pol), an 8-bit one 8.
    """
    rows = {}
    for packet in packets:
        beats = packet.beats
        if packet_width(beats[0]) == 4:
            for k in range(8):
                for i in range(8):
                    row = (beats[2 + k] >> (64 * i)) & MASK64
                    values = [signed((row >> (8 * b)) & 0xFF, 8) for b in range(8)]
                    rows[packet.tick + 8 * k + i] = np.array(values[0::2]) + 1j * np.array(values[1::2])
            continue
        for k in range(16):
            for i in range(4):
                row = (beats[2 + k] >> (128 * i)) & ((1 << 128) - 1)
                values = [signed((row >> (8 * b)) & 0xFF, 8) for b in range(16)]
                rows[packet.tick + 4 * k + i] = np.array(values[0::2]) + 1j * np.array(values[1::2])
    return rows



FD_BAND = 0.9
FD_LENGTH = 1024
FD_SCALE = 15 | 15 << 16


def fd_error_of_rows(rows, x, mu, origin, n, settle, antennas=ANTENNAS, scale=FD_SCALE, width=8):
    """In-band error of beams 0 to len(mu) - 1 over one period, against the ideal delay of 19 + mu samples.

    With 4-bit input beam 2j + s' is element 2s' + pol of the rows, over 32 antennas by default.
    """
    if width == 4 and antennas == ANTENNAS:
        antennas = NARROW_ANTENNAS
    gain = antennas * reference.STEP_GAIN[width] * (scale & 0xFFFF) / 2 ** (scale >> 16)
    per_context = 2 if width == 4 else 4
    length = x.size
    inside = np.abs(np.fft.fftfreq(length)) <= FD_BAND / 2
    error = power = 0.0
    for beam, delay in enumerate(mu):
        j, slot = beam // per_context, beam % per_context
        ideal = reference.fractional_delay(x, 19 + delay / 65536)
        for pol in range(2):
            output = np.zeros(length, dtype=complex)
            for m in range(settle, settle + length):
                output[m % length] = rows[origin + n * m + j][2 * slot + pol] / gain
            error += np.sum(np.abs(np.fft.fft(output - ideal)[inside]) ** 2)
            power += np.sum(np.abs(np.fft.fft(ideal)[inside]) ** 2)
    return 10 * np.log10(error / power)


SNR_BAND = 0.5
SNR_LENGTH = 2048
SNR_SCALE = 96 | 16 << 16


def point_source(coefs, band=SNR_BAND, length=SNR_LENGTH, seed=5, width=8):
    """Noise-like point source and its float64 beams, built as the model's beam SNR reference builds them.

    With 4-bit input the source reaches 32 antennas, quantized to 4 bits.
    """
    antennas = antennas_of(width)
    rng = np.random.default_rng(seed)
    frequency = np.abs(np.fft.fftfreq(length))
    shape = (frequency <= band / 2).astype(float)
    source = np.fft.ifft(shape * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
    source /= np.sqrt(np.mean(np.abs(source) ** 2))
    geometric = rng.uniform(0, 6, antennas)
    c0 = np.round((8.0 - geometric) * 65536).astype(np.int64)
    lane_delay = c0 / 65536
    received = reference.fractional_delay(np.tile(source, (antennas, 1)), geometric)
    received += (rng.standard_normal((antennas, length)) + 1j * rng.standard_normal((antennas, length))) / np.sqrt(2)
    amplitude = reference.RMS[width] * 20.0 / 32.0 / np.sqrt(np.mean(np.abs(received) ** 2) / 2)
    samples = reference.quantize_samples(received * amplitude, width)
    beam = np.zeros(length, dtype=complex)
    for a in range(antennas):
        whole = int(np.floor(lane_delay[a]))
        beam += np.roll(reference.farrow_float(np.asarray(coefs) / 65536, samples[a], lane_delay[a] - whole), 16 + whole)
    target = reference.fractional_delay(source, 8.0 + 3 + 16)
    return samples, c0, beam, target


# cocotb side

async def release_reset(clock, reset, count):
    """Raises reset after count rising edges of clock."""
    from cocotb.triggers import RisingEdge
    for _ in range(count):
        await RisingEdge(clock)
    reset.value = 1


class LowEdges:
    """Counts the rising edges of clock that sample reset low."""

    def __init__(self, clock, reset):
        import cocotb
        self.count = 0
        self.task = cocotb.start_soon(self._run(clock, reset))

    async def _run(self, clock, reset):
        from cocotb.triggers import RisingEdge
        edge = RisingEdge(clock)
        while True:
            await edge
            if str(reset.value) == "0":
                self.count += 1

    def stop(self):
        self.task.cancel()


def chosen_cases(cases, label=lambda case: case.label):
    """The cases of a test, or those that NGP_RESET_CASE names (labels separated by commas)."""
    names = os.environ.get("NGP_RESET_CASE")
    if not names:
        return cases
    wanted = [name.strip() for name in names.split(",")]
    picked = [case for case in cases if label(case) in wanted]
    assert picked, f"NGP_RESET_CASE={names} names no case of this test, whose cases are " \
                   f"{', '.join(label(case) for case in cases)}"
    return picked


def tuser_bits(dut):
    """Width of the TUSER port: 96, or 80 on a bench that has not grown it yet."""
    try:
        return len(dut.in_tuser)
    except TypeError:
        return TUSER_BITS


def _bit(handle):
    text = str(handle.value)
    return 1 if text == "1" else 0 if text == "0" else None


class Ports:
    """The ports of one chip of a multi-chip bench, named as on the single-chip bench."""

    def __init__(self, top, prefix, shared=("clk", "sync")):
        self._top = top
        self._prefix = prefix
        self._shared = shared

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        handle = getattr(self._top, name if name in self._shared else self._prefix + name)
        # kept, so that the per-cycle loops find it without this lookup
        setattr(self, name, handle)
        return handle


class Bench:
    """Clocks, resets, register and table access, input driver and packet monitor of one test."""

    def __init__(self, dut, seed, prefix="", name="bench"):
        self.top = dut
        self.prefix = prefix
        self.dut = Ports(dut, prefix) if prefix else dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        self.log = logging.getLogger(f"cocotb.{name}")
        self.cycle = 0
        self.core_reset = True
        self.load_value = None
        self.load_cycle = None
        self.sync_request = False
        self.errors = []
        self.findings = []
        self.ready_policy = lambda cycle, tb: True
        self.packets = []
        self.partial = []
        self.partial_first = None
        self.cut_packets = 0
        self.pending = []
        self.pending_index = 0
        self.presented = None
        self.accepted = []
        self.accepted_raw = []
        self.sync_high = False
        self.valid_driven = False
        self.reset_plan = None
        self.release_cycle = None
        self.watch = []
        self.cover = ngp_cover.ChipCover(self, REGS)
        self.tuser_mask = (1 << tuser_bits(self.dut)) - 1
        # A slow run, such as one at gate level, can log its progress
        self.progress_cycles = int(os.environ.get("NGP_PROGRESS_CYCLES", "0"))

    # time

    def tb_of(self, cycle):
        if self.load_cycle is None or cycle <= self.load_cycle:
            return None
        return self.load_value + cycle - self.load_cycle - 1

    @property
    def tb(self):
        return self.tb_of(self.cycle)

    async def cycles(self, count):
        from cocotb.triggers import ClockCycles, Timer
        if count > 8:
            await Timer((count - 4) * CORE_PERIOD_PS, "ps")
            count = 4
        await ClockCycles(self.dut.clk, count)

    async def until_tb(self, value):
        from cocotb.triggers import FallingEdge, Timer
        edge = FallingEdge(self.dut.clk)
        while self.tb is None or self.tb < value:
            if self.tb is not None and value - self.tb > 8:
                await Timer((value - self.tb - 4) * CORE_PERIOD_PS, "ps")
            await edge

    # start

    def drive_idle(self):
        from cocotb.utils import get_sim_time

        dut = self.dut
        if get_sim_time() == 0:
            dut.rst_n.value = 0
        dut.rx_rst_n.value = 0
        dut.tx_rst_n.value = 0
        dut.in_tvalid.value = 0
        dut.in_tdata.value = 0
        dut.in_tuser.value = 0
        dut.in_tlast.value = 0
        dut.out_tready.value = 0
        dut.rx_data.value = 0
        dut.rx_ctrl.value = 0
        dut.rx_valid.value = 0

    def attach(self):
        """Register and table masters and the per-cycle loop."""
        import cocotb
        from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiMaster

        # The masters are not told about the core reset, because they would restart
        # after its release and could not drive the first cycle after reset.
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.top, self.prefix + "s_axil"), self.dut.clk)
        self.axi = AxiMaster(AxiBus.from_prefix(self.top, self.prefix + "s_axi"), self.dut.clk)
        for interface in (self.axil.write_if, self.axil.read_if, self.axi.write_if, self.axi.read_if):
            interface.log.setLevel(logging.WARNING)
        ngp_cover.activate()
        self.core_task = cocotb.start_soon(self._core_loop())

    async def start(self):
        import cocotb
        from cocotb.clock import Clock
        from cocotb.triggers import RisingEdge, Timer

        dut = self.dut
        self.drive_idle()
        dut.sync.value = 0

        # random clock phases
        async def clock(signal, period, phase):
            await Timer(phase, "ps")
            Clock(signal, period, "ps").start(start_high=False)

        for signal, period in ((dut.clk, CORE_PERIOD_PS), (dut.rx_clk, LINK_PERIOD_PS), (dut.tx_clk, LINK_PERIOD_PS)):
            cocotb.start_soon(clock(signal, period, self.random.randrange(1, period)))
        self.attach()

        # resets, released in each domain after a random number of its cycles
        await RisingEdge(dut.clk)
        link = [cocotb.start_soon(release_reset(dut.rx_clk, dut.rx_rst_n, self.random.randint(8, 24))),
                cocotb.start_soon(release_reset(dut.tx_clk, dut.tx_rst_n, self.random.randint(8, 24)))]
        await self._reset_plan(self.random.randint(8, 24), None)
        for task in link:
            await task
        await self.cycles(4)

    async def quiesce(self):
        """Clears ENABLE and lets the output drain, so that the next reset meets an idle stream."""
        if self.core_reset or not (self.axil.write_if.idle() and self.axil.read_if.idle()):
            return
        self.ready_policy = lambda cycle, tb: True
        ctrl, resp = await self.read_resp(REGS.CTRL)
        if resp == OKAY:
            await self.write_resp(REGS.CTRL, ctrl & ~REGS.CTRL_ENABLE)
            await self.cycles(300)

    async def reset_core(self, count=12, before_release=None):
        """Core reset with the link domains running. before_release runs in the last reset cycle."""
        assert self.axil.write_if.idle() and self.axil.read_if.idle(), "register access in flight at reset"
        assert self.axi.write_if.idle() and self.axi.read_if.idle(), "table access in flight at reset"
        await self._reset_plan(count, before_release)

    async def _reset_plan(self, count, hook, start=True):
        """The core loop drives i_rst_n at falling edges, clear of the rising edge that samples it."""
        from cocotb.triggers import Event
        done = Event()
        self.reset_plan = {"start": start, "count": count, "hook": hook, "done": done, "at": None}
        await done.wait()

    def _step_reset(self, cycle):
        """Returns True in the cycle in which the reset ends."""
        plan = self.reset_plan
        dut = self.dut
        if plan["at"] is None:
            plan["at"] = cycle + plan["count"]
            if plan["start"]:
                self.cover.core_reset()
                dut.rst_n.value = 0
                self.core_reset = True
                self.pending = []
                self.pending_index = 0
            return False
        if cycle == plan["at"] - 1 and plan["hook"] is not None:
            plan["hook"]()
        if cycle < plan["at"]:
            return False
        dut.rst_n.value = 1
        self.core_reset = False
        self.release_cycle = cycle
        self.load_cycle = None
        self.load_value = None
        self.reset_plan = None
        plan["done"].set()
        return True

    async def _release_ready(self, cycle):
        from cocotb.triggers import ReadOnly
        await ReadOnly()
        if _bit(self.dut.in_tready) != 1:
            self.error(f"cycle {cycle}: o_in_tready is {self.dut.in_tready.value} in the first cycle after reset")
        self.cover.first_core_cycle()

    # per-cycle work, at the falling edge of the core clock

    async def _core_loop(self):
        import cocotb
        from cocotb.triggers import FallingEdge
        dut = self.dut
        edge = FallingEdge(dut.clk)
        ready_driven = None
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            tb = self.tb_of(cycle)
            if self.progress_cycles and cycle % self.progress_cycles == 0:
                self.log.info("cycle %d, TB %s", cycle, tb)

            # timebase load strobe
            if self.sync_request:
                dut.sync.value = 1
                self.sync_request = False
                self.sync_high = True
                self.sync_cycle = cycle
            elif self.sync_high:
                dut.sync.value = 0
                self.sync_high = False

            released = False
            if self.reset_plan is not None:
                released = self._step_reset(cycle)

            for hook in self.watch:
                hook(cycle)
            self.cover.cycle()

            if self.core_reset:
                if self.partial:
                    self.cut_packets += 1
                    self.partial = []
                self.partial_first = None
                if self.valid_driven:
                    dut.in_tvalid.value = 0
                    self.valid_driven = False
                self.presented = None
                continue

            # input stream never stalls outside reset
            if released:
                ready_in = 1
                cocotb.start_soon(self._release_ready(cycle))
            else:
                ready_in = _bit(dut.in_tready)
                if ready_in != 1:
                    self.error(f"cycle {cycle}: o_in_tready is {dut.in_tready.value} outside reset")

            # beam packet monitor
            ready = bool(self.ready_policy(cycle, tb))
            if ready != ready_driven:
                dut.out_tready.value = int(ready)
                ready_driven = ready
            valid = _bit(dut.out_tvalid)
            if valid is None:
                self.error(f"cycle {cycle}: o_out_tvalid is {dut.out_tvalid.value}")
            elif valid:
                if self.partial_first is None:
                    self.partial_first = cycle
                if ready:
                    self._take_beat(cycle)

            # input driver
            if self.presented is None and self.pending_index < len(self.pending):
                beat = self.pending[self.pending_index]
                due, now = (beat.cycle, cycle) if beat.cycle is not None else (beat.tb, tb)
                if now is not None and now >= due:
                    self.pending_index += 1
                    self.presented = beat
                    dut.in_tdata.value = beat.tdata
                    dut.in_tuser.value = beat.tuser & self.tuser_mask
                    dut.in_tlast.value = int(beat.last)
                    dut.in_tvalid.value = 1
                    self.valid_driven = True
            if self.presented is None:
                if self.valid_driven:
                    dut.in_tvalid.value = 0
                    self.valid_driven = False
            elif ready_in == 1:
                beat = self.presented
                if tb is not None:
                    self.accepted.append(Beat(tb=tb, samples=beat.samples, ts=beat.ts, flags=beat.flags,
                                              last=beat.last))
                self.accepted_raw.append((cycle, tb, beat))
                self.presented = None

    def _take_beat(self, cycle):
        dut = self.dut
        text = str(dut.out_tdata.value)
        try:
            word = int(text, 2)
        except ValueError:
            self.error(f"cycle {cycle}: o_out_tdata is not 0/1 in a transfer")
            return
        last = _bit(dut.out_tlast)
        self.partial.append(word)
        if last:
            expected = beats_of(packet_width(self.partial[0]))
            if len(self.partial) != expected:
                self.error(f"cycle {cycle}: packet of {len(self.partial)} beats, expected {expected} "
                           f"for {packet_width(self.partial[0])}-bit input")
            else:
                self.packets.append(Packet(self.partial, self.partial_first, self.tb_of(self.partial_first)))
                self.cover.packet(self.partial)
            self.partial = []
            self.partial_first = None
        elif len(self.partial) >= beats_of(packet_width(self.partial[0])):
            expected = beats_of(packet_width(self.partial[0]))
            self.error(f"cycle {cycle}: no o_out_tlast on beat {expected - 1} of a packet")
            self.partial = []
            self.partial_first = None

    def error(self, message):
        if len(self.errors) < 20:
            self.log.error(message)
        self.errors.append(message)

    def check_errors(self):
        assert not self.errors, f"{len(self.errors)} monitor errors, first: {self.errors[0]}"

    # input

    def send(self, beats):
        """Queues beats, sorted by presentation, behind those not yet presented."""
        rest = self.pending[self.pending_index:]
        self.pending = rest + list(beats)
        self.pending_index = 0

    def truncate_input(self, stamp):
        """Drops the queued beats stamped stamp or later, and ends the frame before them."""
        rest = [beat for beat in self.pending[self.pending_index:] if beat.stamp < stamp]
        assert rest, f"no queued input left before stamp {stamp}"
        rest[-1].last = True
        self.pending = rest
        self.pending_index = 0

    def clear_accepted(self):
        self.accepted = []
        self.accepted_raw = []

    def model_beats(self):
        return list(self.accepted)

    async def input_done(self):
        from cocotb.triggers import FallingEdge
        edge = FallingEdge(self.dut.clk)
        while self.pending_index < len(self.pending) or self.presented is not None:
            await edge

    # registers

    async def write_resp(self, address, value):
        result = await self.axil.write(address, int(value & MASK32).to_bytes(4, "little"))
        self.cover.register_write(address, value & MASK32, int(result.resp))
        return int(result.resp)

    async def read_resp(self, address):
        result = await self.axil.read(address, 4)
        value = int.from_bytes(result.data, "little")
        self.cover.register_read(address, value, int(result.resp))
        return value, int(result.resp)

    async def write(self, address, value, resp=OKAY):
        start = self.tb
        got = await self.write_resp(address, value)
        assert got == resp, f"write of {value & MASK32:#010x} to {REGS.name_of(address)} answered " \
                            f"{RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"
        return start, self.tb

    async def read(self, address, resp=OKAY):
        value, got = await self.read_resp(address)
        assert got == resp, f"read of {REGS.name_of(address)} answered {RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"
        return value

    async def write_many(self, writes, resp=OKAY):
        """Issues the writes back to back, in order, and checks every response."""
        import cocotb
        tasks = [cocotb.start_soon(self.write_resp(address, value)) for address, value in writes]
        # every write ends before a wrong response is reported, so no transfer is cut short
        answers = [await task for task in tasks]
        for (address, value), got in zip(writes, answers):
            assert got == resp, f"write of {value & MASK32:#010x} to {REGS.name_of(address)} answered " \
                                f"{RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"

    async def write64(self, low, high, value):
        await self.write(low, value & MASK32)
        await self.write(high, (value >> 32) & MASK32)

    async def expect(self, address, expected, what=None):
        value = await self.read(address)
        assert value == expected & MASK32, \
            f"{what or REGS.name_of(address)}: read {value:#010x}, expected {expected & MASK32:#010x}"
        return value

    async def configure(self, config, bank=None, beams=None):
        """Role, staged settings and (optionally) the inactive bank, with the timebase stopped.

        Only the tail scales and table pairs of beams below beams (4N unless given) are
        written, and the other scales are left at, and set in config to, their reset value.
        """
        beams = config.beams if beams is None else beams
        config.scales = np.where(np.arange(2 * BEAMS) < 2 * beams, config.scales, RESET_SCALE)
        writes = [(REGS.CTRL, config.ctrl),
                  (REGS.MODE, config.mode), (REGS.PWR_SAMPLES, config.pwr_samples),
                  (REGS.IRQ_ENABLE, config.irq_enable)]
        coarse = np.zeros(config.antennas, dtype=np.int64)
        coarse[:len(config.coarse)] = np.asarray(config.coarse)[:config.antennas]
        writes += [(REGS.COARSE_DELAY(a), int(coarse[a])) for a in range(config.antennas)]
        writes += [(REGS.FARROW(i), int(value) & 0x3FFFF) for i, value in enumerate(np.ravel(config.coefs))]
        writes += [(REGS.TAIL_SCALE(i), int(value)) for i, value in enumerate(config.scales[:2 * beams])]
        await self.write_many(writes)
        await self.expect(REGS.MODE_ACTIVE, config.mode)
        if bank is not None:
            await self.write_bank(bank, beams)

    async def start_timebase(self, value, enable=True):
        """Enables the datapath and loads the timebase with i_sync, so that T is the load value."""
        if enable:
            ctrl = await self.read(REGS.CTRL)
            await self.write(REGS.CTRL, ctrl | REGS.CTRL_ENABLE)
        await self.write64(REGS.TB_LOAD_LO, REGS.TB_LOAD_HI, value)
        await self.write(REGS.TB_ARM, REGS.ARM)
        await self.cycles(2)
        await self.pulse_sync(value)
        await self.cycles(3)
        status = await self.read(REGS.STATUS)
        assert status & REGS.STATUS_TB_RUNNING, f"STATUS {status:#x}: timebase not running after the load"
        assert not status & REGS.STATUS_TB_ARMED, f"STATUS {status:#x}: load still armed after i_sync"
        return 512 * (value // 512 + 3)

    async def pulse_sync(self, value):
        """Drives i_sync for a load of value armed before, and returns what the old timebase would have
        read in the load cycle (None before the first load)."""
        from cocotb.triggers import FallingEdge
        old_value, old_cycle = self.load_value, self.load_cycle
        self.load_value = value
        self.sync_request = True
        while self.sync_request:
            await FallingEdge(self.dut.clk)
        self.load_cycle = self.sync_cycle
        if old_value is None:
            return None
        return old_value + self.load_cycle - old_cycle

    async def arm_switch(self, tick):
        await self.write64(REGS.SWITCH_LO, REGS.SWITCH_HI, tick)
        return await self.write(REGS.SWITCH_ARM, REGS.ARM)

    async def read_timebase(self):
        """TB read through TB_LO and TB_HI, with the range of TB values in which it was taken."""
        first = self.tb
        low = await self.read(REGS.TB_LO)
        last = self.tb
        high = await self.read(REGS.TB_HI)
        return high << 32 | low, first, last

    async def check_irq_line(self):
        """o_irq against IRQ_STATUS and IRQ_ENABLE read back, once the registered output has settled."""
        status = await self.read(REGS.IRQ_STATUS)
        enable = await self.read(REGS.IRQ_ENABLE)
        await self.cycles(3)
        again = await self.read(REGS.IRQ_STATUS)
        assert again == status, f"IRQ_STATUS changed from {status:#x} to {again:#x} during the o_irq check"
        expected = int(bool(status & enable))
        line = _bit(self.dut.irq)
        assert line == expected, f"o_irq is {self.dut.irq.value}, expected {expected} " \
                                 f"(IRQ_STATUS {status:#x}, IRQ_ENABLE {enable:#x})"
        return status

    async def stop_datapath(self, drain=400):
        """Clears ENABLE, then waits for the output FIFO to drain."""
        ctrl = await self.read(REGS.CTRL)
        await self.write(REGS.CTRL, ctrl & ~REGS.CTRL_ENABLE)
        await self.cycles(drain)

    # tables

    async def write_table(self, image, resp=OKAY):
        """Writes {address: word} as bursts over contiguous addresses."""
        addresses = sorted(image)
        start = 0
        while start < len(addresses):
            end = start + 1
            while end < len(addresses) and addresses[end] == addresses[end - 1] + 8:
                end += 1
            data = b"".join(int(image[a]).to_bytes(8, "little") for a in addresses[start:end])
            result = await self.axi.write(addresses[start], data)
            got = int(result.resp)
            self.cover.table_write(got)
            assert got == resp, f"table write at {addresses[start]:#06x} ({end - start} words) answered " \
                                f"{RESP_NAMES[got]}, expected {RESP_NAMES[resp]}"
            start = end

    async def write_bank(self, bank, beams=BEAMS):
        """Writes the pairs of beams 0 to beams - 1 and the gains; the other pairs are never evaluated.

        The bank's width picks the pair map, which must be the width the chip runs with.
        """
        image = {address: word for address, word in bank.words().items()
                 if address >= REGS.TBL_GAIN(0) or (address // 32) % bank.beams < beams}
        await self.write_table(image)

    async def write_table_raw(self, address, data, size=3):
        result = await self.axi.write(address, data, size=size)
        self.cover.table_write(int(result.resp))
        return int(result.resp)

    async def read_table(self, address, words):
        result = await self.axi.read(address, 8 * words)
        self.cover.table_read(int(result.resp))
        data = bytes(result.data)
        return [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(words)], int(result.resp)

    # bookkeeping

    def take_packets(self):
        packets, self.packets = self.packets, []
        return packets


def run_model(config, t_start_tb, switches, beats, end, epochs=(), upstream=(), stop=None):
    """ChipModel of config, enabled at t_start_tb, with switches (arm_tb, tick, bank) and the accepted beats.

    upstream holds the frames committed from the link, each just before its readout, and
    stop is the TB of the first cycle with ENABLE clear.
    """
    model = config.model()
    model.enable(t_start_tb)
    for epoch in epochs:
        arm_tb, tick, settings = epoch
        assert model.arm_epoch(arm_tb, tick, **settings), f"model refused the epoch at {tick}"
    for arm_tb, tick, bank in switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(beats)
    for frame in upstream:
        model.add_upstream(frame)
    if stop is not None:
        model.stop(stop)
    model.run(end)
    return model
