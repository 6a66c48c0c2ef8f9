"""Beam packet layout at the tail output."""

import numpy as np

from .frame import BEAMS, ROWS, Frame
from .link import pack_rows, unpack_rows

MAGIC = 0x4E475042
VERSION = 1
BEATS = 18

# 4-bit input: 16 beams, 2 elements per slot pair, 8 rows of 64 bits per beat
WIDTH_BIT = 42
NARROW_BEATS = 10
NARROW_BEAMS = 16
NARROW_ELEMENTS = 4
NARROW_ROWS_PER_BEAT = 8


def beats_of(width):
    return NARROW_BEATS if width == 4 else BEATS


def narrow_count_sums(count_sums, mode):
    """Count sum of beam 2j + s, the sum of slot-beams 4j + s and 4j + s + 2."""
    sums = np.zeros(NARROW_BEAMS, dtype=np.int64)
    for j in range(1 << mode):
        for s in range(2):
            sums[2 * j + s] = count_sums[4 * j + s] + count_sums[4 * j + s + 2]
    return sums


def build_packet(frame):
    narrow = frame.width == 4
    beat0 = (MAGIC
             | VERSION << 32
             | (int(frame.mode) & 3) << 40
             | int(narrow) << WIDTH_BIT
             | (int(frame.chips) & 0x1F) << 48
             | int(bool(frame.up_missing)) << 56
             | int(bool(frame.in_missing)) << 57
             | (int(frame.position) & 0xF) << 64
             | (int(frame.tick) & ((1 << 64) - 1)) << 128)
    beat1 = 0
    beats = [beat0]
    if narrow:
        for beam, value in enumerate(narrow_count_sums(frame.count_sums, frame.mode)):
            beat1 |= (int(value) & 0xFFFF) << (16 * beam)
        beats.append(beat1)
        for k in range(ROWS // NARROW_ROWS_PER_BEAT):
            rows = frame.samples[NARROW_ROWS_PER_BEAT * k:NARROW_ROWS_PER_BEAT * (k + 1)]
            beats.append(pack_rows(rows, 8, 64))
        return beats
    for beam in range(BEAMS):
        beat1 |= (int(frame.count_sums[beam]) & 0x7FFF) << (16 * beam)
    beats.append(beat1)
    for k in range(ROWS // 4):
        beats.append(pack_rows(frame.samples[4 * k:4 * k + 4], 8, 128))
    return beats


def parse_packet(beats):
    """Fields of a packet of either width. A 4-bit packet gives count_sums per beam 2j + s."""
    beat0 = int(beats[0])
    narrow = bool((beat0 >> WIDTH_BIT) & 1)
    expected = beats_of(4 if narrow else 8)
    if len(beats) != expected:
        raise ValueError(f"a packet has {expected} beats, got {len(beats)}")
    beat1 = int(beats[1])
    if narrow:
        samples = np.zeros((ROWS, NARROW_ELEMENTS, 2), dtype=np.int64)
        per = NARROW_ROWS_PER_BEAT
        for k in range(ROWS // per):
            samples[per * k:per * (k + 1)] = unpack_rows(int(beats[2 + k]), per, 8, 64, NARROW_ELEMENTS)
        count_sums = np.array([(beat1 >> (16 * b)) & 0xFFFF for b in range(NARROW_BEAMS)], dtype=np.int64)
        reserved_sums = beat1 >> (16 * NARROW_BEAMS) == 0
    else:
        samples = np.zeros((ROWS, 8, 2), dtype=np.int64)
        for k in range(ROWS // 4):
            samples[4 * k:4 * k + 4] = unpack_rows(int(beats[2 + k]), 4, 8, 128)
        count_sums = np.array([(beat1 >> (16 * b)) & 0x7FFF for b in range(BEAMS)], dtype=np.int64)
        reserved_sums = all((beat1 >> (16 * b + 15)) & 1 == 0 for b in range(BEAMS))
    frame = Frame(
        tick=(beat0 >> 128) & ((1 << 64) - 1),
        mode=(beat0 >> 40) & 3,
        chips=(beat0 >> 48) & 0x1F,
        up_missing=bool((beat0 >> 56) & 1),
        in_missing=bool((beat0 >> 57) & 1),
        position=(beat0 >> 64) & 0xF,
        width=4 if narrow else 8,
        count_sums=count_sums,
        samples=samples,
    )
    frame.magic = beat0 & 0xFFFFFFFF
    frame.version = (beat0 >> 32) & 0xFF
    used = (1 << 42) - 1 | 1 << WIDTH_BIT | 0x1F << 48 | 3 << 56 | 0xF << 64 | ((1 << 64) - 1) << 128
    frame.reserved_zero = beat0 & ~used == 0 and reserved_sums
    return frame
