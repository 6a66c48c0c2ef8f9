"""Branch filters of the Farrow structure."""

import numpy as np

from .arith import rnd, sat

TAPS = 8
BRANCHES = 4

RESET_COEFS = [
    [0, 0, 0, 65536, 0, 0, 0, 0],
    [0, 0, -21845, -32768, 65536, -10923, 0, 0],
    [0, 0, 32768, -65536, 32768, 0, 0, 0],
    [0, 0, -10923, 32768, -32768, 10923, 0, 0],
]


def branch(coefs_row, taps):
    acc = sum(int(h) * int(x) for h, x in zip(coefs_row, taps))
    return sat(rnd(acc, 8), 20)


def branch_outputs(coefs, taps_i, taps_q):
    v_i = [branch(coefs[r], taps_i) for r in range(BRANCHES)]
    v_q = [branch(coefs[r], taps_q) for r in range(BRANCHES)]
    return v_i, v_q


def filter_array(coefs, taps):
    """Vector form: taps has the tap index on its last axis, result gains a branch axis."""
    h = np.asarray(coefs, dtype=np.int64)
    acc = np.tensordot(np.asarray(taps, dtype=np.int64), h.T, axes=([-1], [0]))
    return sat(rnd(acc, 8), 20)


# 4-bit input

NARROW_SHIFT = 12
NARROW_BITS = 11
NARROW_SCALE = 8


def narrow_branch(coefs_row, taps):
    """One branch on 4-bit taps: (value in 1/16 of an input step, saturated)."""
    acc = sum(int(h) * int(x) for h, x in zip(coefs_row, taps))
    rounded = rnd(acc, NARROW_SHIFT)
    value = sat(rounded, NARROW_BITS)
    return value, value != rounded


def narrow_array(coefs, taps):
    """Vector form of narrow_branch: the values and where they saturated."""
    h = np.asarray(coefs, dtype=np.int64)
    acc = np.tensordot(np.asarray(taps, dtype=np.int64), h.T, axes=([-1], [0]))
    rounded = rnd(acc, NARROW_SHIFT)
    value = sat(rounded, NARROW_BITS)
    return value, value != rounded


def expand(value):
    """A 4-bit branch output on the 20-bit scale of an 8-bit sample whose high nibble it is."""
    return np.asarray(value, dtype=np.int64) << NARROW_SCALE


def split_array(coefs, taps):
    """8-bit filter built from the signed high and unsigned low nibbles of each tap."""
    taps = np.asarray(taps, dtype=np.int64)
    h = np.asarray(coefs, dtype=np.int64)
    high = np.tensordot(taps >> 4, h.T, axes=([-1], [0]))
    low = np.tensordot(taps & 0xF, h.T, axes=([-1], [0]))
    return sat(rnd((high << 4) + low, 8), 20)
