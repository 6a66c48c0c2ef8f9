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

HALF_BITS = 11
HALF_ROUND = 12
EXPAND_SHIFT = 8
FIELD_BITS = 22
ENTRY_BITS = 178


def nibbles(x):
    """High nibble (signed) and low nibble (unsigned) of 8-bit samples, x = 16*high + low."""
    x = np.asarray(x, dtype=np.int64)
    return x >> 4, x & 0xF


def split_sums(coefs, high, low):
    """H_r and L_r: the tap sums of the high and the low nibbles, with a branch axis last."""
    h = np.asarray(coefs, dtype=np.int64).T
    high_sum = np.tensordot(np.asarray(high, dtype=np.int64), h, axes=([-1], [0]))
    low_sum = np.tensordot(np.asarray(low, dtype=np.int64), h, axes=([-1], [0]))
    return high_sum, low_sum


def split_array(coefs, taps):
    """8-bit filter in the split form, sat_20(rnd_8((H << 4) + L))."""
    high_sum, low_sum = split_sums(coefs, *nibbles(taps))
    return sat(rnd((high_sum << 4) + low_sum, 8), 20)


def narrow_half(sums):
    """u_r of one half from its tap sum, and where sat_11 clamped it."""
    rounded = rnd(np.asarray(sums, dtype=np.int64), HALF_ROUND)
    value = sat(rounded, HALF_BITS)
    return value, value != rounded


def narrow_array(coefs, taps):
    """4-bit filter of one half: u_r for each tap row, and where it saturated."""
    h = np.asarray(coefs, dtype=np.int64)
    return narrow_half(np.tensordot(np.asarray(taps, dtype=np.int64), h.T, axes=([-1], [0])))


def narrow_branch(coefs_row, taps):
    value, clamped = narrow_half(sum(int(h) * int(x) for h, x in zip(coefs_row, taps)))
    return int(value), bool(clamped)


def expand(value):
    """A half's output on the 20-bit lane scale, where 4-bit x counts as 8-bit 16x."""
    return np.asarray(value, dtype=np.int64) << EXPAND_SHIFT


# window entry

def window_entry(fields, flags):
    """Bits of one window entry from fields [branch, I/Q] of 22 bits and the flags of halves 0 and 1."""
    entry = 0
    for r in range(BRANCHES):
        for part in range(2):
            entry |= (int(fields[r][part]) & ((1 << FIELD_BITS) - 1)) << (2 * FIELD_BITS * r + FIELD_BITS * part)
    return entry | int(bool(flags[0])) << 176 | int(bool(flags[1])) << 177


def wide_fields(v):
    """Fields of an 8-bit entry: v_r sign-extended."""
    return [[int(v[r][part]) for part in range(2)] for r in range(BRANCHES)]


def narrow_fields(u0, u1):
    """Fields of a 4-bit entry: u1_r in bits [21:11] and u0_r in bits [10:0]."""
    mask = (1 << HALF_BITS) - 1
    return [[(int(u1[r][part]) & mask) << HALF_BITS | (int(u0[r][part]) & mask) for part in range(2)]
            for r in range(BRANCHES)]


def entry_fields(entry):
    """[branch][I/Q] fields of an entry, unsigned, and its two flags."""
    mask = (1 << FIELD_BITS) - 1
    fields = [[(entry >> (2 * FIELD_BITS * r + FIELD_BITS * part)) & mask for part in range(2)]
              for r in range(BRANCHES)]
    return fields, ((entry >> 176) & 1, (entry >> 177) & 1)
