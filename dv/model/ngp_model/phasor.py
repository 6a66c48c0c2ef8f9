"""CORDIC phasor and calibration weights."""

import math

import numpy as np

from .arith import rnd, sat, wrap

STAGES = 16
X0 = 159188
ATAN = [round(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(STAGES)]


def cordic(theta):
    vector = isinstance(theta, np.ndarray)
    if vector:
        theta = theta.astype(np.int64)
    quadrant = (theta >> 22) & 3
    z = theta & ((1 << 22) - 1)
    x = X0 + 0 * z
    y = 0 * z

    for i in range(STAGES):
        if vector:
            d = np.where(z >= 0, 1, -1)
        else:
            d = 1 if z >= 0 else -1
        x, y = wrap(x - d * (y >> i), 22), wrap(y + d * (x >> i), 22)
        z = wrap(z - d * ATAN[i], 26)

    if vector:
        c = np.choose(quadrant, [x, -y, -x, y])
        s = np.choose(quadrant, [y, x, -y, -x])
    else:
        c, s = [(x, y), (-y, x), (-x, -y), (y, -x)][quadrant]
    return sat(rnd(c, 2), 18), sat(rnd(s, 2), 18)


def weight(cos, sin, g_re, g_im):
    w_re = sat(rnd(cos * g_re - sin * g_im, 14), 18)
    w_im = sat(rnd(cos * g_im + sin * g_re, 14), 18)
    return w_re, w_im
