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
