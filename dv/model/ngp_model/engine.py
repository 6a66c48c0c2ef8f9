"""Delay and phase state of the model engine."""

import numpy as np

from .arith import sat, to_signed

MASK64 = (1 << 64) - 1
MASK40 = (1 << 40) - 1


def _fields(c0, c1, c2, p0, p1):
    return (to_signed(c0, 32), to_signed(c1, 32), to_signed(c2, 32),
            int(p0) & 0xFFFFFFFF, to_signed(p1, 32))


def state(c0, c1, c2, p0, p1, k):
    c0, c1, c2, p0, p1 = _fields(c0, c1, c2, p0, p1)
    k = int(k)
    tau = ((c0 << 32) + k * (c1 << 14) + k * k * c2) & MASK64
    delta = ((c1 << 14) + (2 * k + 1) * c2) & MASK64
    phi = ((p0 << 8) + k * p1) & MASK40
    return to_signed(tau, 64), to_signed(delta, 64), phi


def step(tau, delta, phi, c2, p1):
    c2 = to_signed(c2, 32)
    p1 = to_signed(p1, 32)
    return (to_signed(int(tau) + int(delta), 64),
            to_signed(int(delta) + 2 * c2, 64),
            (int(phi) + p1) & MASK40)


def lane_values(tau, delta, phi):
    tau = to_signed(tau, 64)
    k0 = sat(tau >> 48, 8)
    r0 = (tau >> 16) & 0xFFFFFFFF
    w = to_signed(to_signed(-int(delta), 64) >> 22, 32)
    theta = (int(phi) >> 16) & 0xFFFFFF
    return k0, r0, w, theta


def state_array(c0, c1, c2, p0, p1, k):
    """Closed forms over arrays. Arithmetic is in uint64 so that it wraps like the registers."""
    def u64(x, signed):
        x = np.asarray(x, dtype=np.int64)
        x = to_signed(x, 32) if signed else (x & 0xFFFFFFFF)
        return x.astype(np.uint64)

    c0, c1, c2 = u64(c0, True), u64(c1, True), u64(c2, True)
    p0, p1 = u64(p0, False), u64(p1, True)
    k = np.asarray(k, dtype=np.int64).astype(np.uint64)
    one = np.uint64(1)
    with np.errstate(over="ignore"):
        tau = (c0 << np.uint64(32)) + k * (c1 << np.uint64(14)) + k * k * c2
        delta = (c1 << np.uint64(14)) + (np.uint64(2) * k + one) * c2
        phi = ((p0 << np.uint64(8)) + k * p1) & np.uint64(MASK40)
    return tau.view(np.int64), delta.view(np.int64), phi.astype(np.int64)


def lane_values_array(tau, delta, phi):
    tau = np.asarray(tau, dtype=np.int64)
    delta = np.asarray(delta, dtype=np.int64)
    k0 = sat(tau >> 48, 8)
    r0 = (tau >> 16) & 0xFFFFFFFF
    with np.errstate(over="ignore"):
        negated = (np.uint64(0) - delta.astype(np.uint64)).view(np.int64)
    w = to_signed(negated >> 22, 32)
    theta = (np.asarray(phi, dtype=np.int64) >> 16) & 0xFFFFFF
    return k0, r0, w, theta
