"""Tail requantization."""

import numpy as np

from .arith import rnd, sat, to_signed


def quantize(S, M, R):
    product = to_signed(S, 24) * M
    rounded = rnd(product, R)
    o = sat(rounded, 8)
    if isinstance(o, np.ndarray):
        return o, o != rounded
    return o, bool(o != rounded)


def split_scale(word):
    return word & 0xFFFF, (word >> 16) & 0x1F


RESET_SCALE = 0x00070001
