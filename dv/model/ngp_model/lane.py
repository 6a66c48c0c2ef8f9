"""Beam lane arithmetic: modulo-1 counter, Horner sum and weight."""

import numpy as np

from .arith import rnd, sat, to_signed

COUNTER_BITS = 40
COUNTER_MASK = (1 << COUNTER_BITS) - 1
MAX_OFFSET = 15


def counter(k0, r0, w, mb):
    if isinstance(mb, np.ndarray) or isinstance(w, np.ndarray) or isinstance(k0, np.ndarray):
        k0 = np.asarray(k0, dtype=np.int64)
        start = ((k0 & 0xFF) << 32) | (np.asarray(r0, dtype=np.int64) & 0xFFFFFFFF)
        c = (start - np.asarray(mb, dtype=np.int64) * np.asarray(w, dtype=np.int64)) & COUNTER_MASK
        return to_signed(c >> 32, 8), (c >> 16) & 0xFFFF
    start = ((int(k0) & 0xFF) << 32) | (int(r0) & 0xFFFFFFFF)
    c = (start - int(mb) * to_signed(int(w), 32)) & COUNTER_MASK
    return to_signed(c >> 32, 8), (c >> 16) & 0xFFFF


def horner_part(v, mu):
    a3 = v[3]
    a2 = sat(v[2] + rnd(a3 * mu, 16), 20)
    a1 = sat(v[1] + rnd(a2 * mu, 16), 20)
    return sat(v[0] + rnd(a1 * mu, 16), 20)


def horner(v_i, v_q, mu):
    return horner_part(v_i, mu), horner_part(v_q, mu)


def apply_weight(y_i, y_q, w_re, w_im):
    z_i = sat(rnd(y_i * w_re - y_q * w_im, 17), 16)
    z_q = sat(rnd(y_i * w_im + y_q * w_re, 17), 16)
    return z_i, z_q


def in_range(k):
    return (k >= -MAX_OFFSET) & (k <= MAX_OFFSET)


def contributes(table_valid, k, flag):
    if isinstance(k, np.ndarray):
        return np.asarray(table_valid, bool) & in_range(k) & ~np.asarray(flag, bool)
    return bool(table_valid) and bool(in_range(k)) and not bool(flag)


def clamped(table_valid, k):
    """A clamp is counted only for a pair with a valid table."""
    if isinstance(k, np.ndarray):
        return np.asarray(table_valid, bool) & ~in_range(k)
    return bool(table_valid) and not in_range(k)
