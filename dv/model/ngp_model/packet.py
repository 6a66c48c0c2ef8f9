"""Beam packet layout at the tail output."""

import numpy as np

from .frame import BEAMS, ROWS, Frame
from .link import pack_rows, unpack_rows

MAGIC = 0x4E475042
VERSION = 1
BEATS = 18


def build_packet(frame):
    beat0 = (MAGIC
             | VERSION << 32
             | (int(frame.mode) & 3) << 40
             | (int(frame.chips) & 0x1F) << 48
             | int(bool(frame.up_missing)) << 56
             | int(bool(frame.in_missing)) << 57
             | (int(frame.position) & 0xF) << 64
             | (int(frame.tick) & ((1 << 64) - 1)) << 128)
    beat1 = 0
    for beam in range(BEAMS):
        beat1 |= (int(frame.count_sums[beam]) & 0x7FFF) << (16 * beam)
    beats = [beat0, beat1]
    for k in range(ROWS // 4):
        beats.append(pack_rows(frame.samples[4 * k:4 * k + 4], 8, 128))
    return beats


def parse_packet(beats):
    if len(beats) != BEATS:
        raise ValueError(f"a packet has {BEATS} beats, got {len(beats)}")
    beat0, beat1 = int(beats[0]), int(beats[1])
    samples = np.zeros((ROWS, 8, 2), dtype=np.int64)
    for k in range(ROWS // 4):
        samples[4 * k:4 * k + 4] = unpack_rows(int(beats[2 + k]), 4, 8, 128)
    frame = Frame(
        tick=(beat0 >> 128) & ((1 << 64) - 1),
        mode=(beat0 >> 40) & 3,
        chips=(beat0 >> 48) & 0x1F,
        up_missing=bool((beat0 >> 56) & 1),
        in_missing=bool((beat0 >> 57) & 1),
        position=(beat0 >> 64) & 0xF,
        count_sums=np.array([(beat1 >> (16 * b)) & 0x7FFF for b in range(BEAMS)], dtype=np.int64),
        samples=samples,
    )
    frame.magic = beat0 & 0xFFFFFFFF
    frame.version = (beat0 >> 32) & 0xFF
    reserved = (beat0 & ~((1 << 42) - 1 | 0x1F << 48 | 3 << 56 | 0xF << 64 | ((1 << 64) - 1) << 128)) >> 42
    frame.reserved_zero = reserved == 0 and all((beat1 >> (16 * b + 15)) & 1 == 0 for b in range(BEAMS))
    return frame
