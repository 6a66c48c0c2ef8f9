"""Integer helpers shared by the model."""

import numpy as np


def _is_array(x):
    return isinstance(x, np.ndarray)


def rnd(x, s):
    if _is_array(x) or _is_array(s):
        x = np.asarray(x, dtype=np.int64)
        s = np.asarray(s, dtype=np.int64)
        half = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)
        return (x + half) >> s
    if s == 0:
        return x
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    low = -(1 << (w - 1))
    high = (1 << (w - 1)) - 1
    if _is_array(x):
        return np.clip(x, low, high)
    return min(max(x, low), high)


def wrap(x, w):
    half = 1 << (w - 1)
    if _is_array(x):
        if w >= 64:
            return x.astype(np.uint64).view(np.int64) if x.dtype != np.int64 else x
        x = x.astype(np.int64)
        return ((x + half) & ((1 << w) - 1)) - half
    return ((int(x) + half) & ((1 << w) - 1)) - half


def to_signed(x, w):
    return wrap(x, w)


def to_unsigned(x, w):
    if _is_array(x):
        if w >= 64:
            return x.astype(np.uint64)
        return x.astype(np.int64) & ((1 << w) - 1)
    return int(x) & ((1 << w) - 1)


def saturates(x, w):
    """True where sat(x, w) differs from x."""
    return sat(x, w) != x
