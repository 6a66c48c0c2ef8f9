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


# output FIFO

PACKET_BEATS = 18
FIFO_PACKETS = 4


def output_fifo(arrivals, ready, present_lag, until=None, depth=FIFO_PACKETS):
    """Which packets the output FIFO drops, and when the MAC takes the others.

    arrivals lists (tick, check_tb) in frame order, check_tb being the TB at which the
    packet's first row reaches the FIFO. ready(tb) is the MAC's TREADY in the cycle with
    that TB. A packet's beats can be presented from TB tick + present_lag on. Returns
    {tick: None for a drop, else (first_tb, last_tb)}, with last_tb None when the last
    beat was not taken before until.
    """
    out = {}
    queue = []
    pending = list(arrivals)
    tb = min((check for _, check in pending), default=0)
    if until is None:
        until = max((check for _, check in pending), default=0) + (1 << 20)
    beat = 0
    first = None
    while pending or queue:
        if tb >= until:
            break

        # The slot of a packet whose last beat goes this cycle is free from the next one.
        while pending and pending[0][1] <= tb:
            tick, _ = pending.pop(0)
            if len(queue) < depth:
                queue.append(tick)
                out[tick] = None
            else:
                out[tick] = "drop"

        # MAC side
        if queue and tb >= queue[0] + present_lag and ready(tb):
            if beat == 0:
                first = tb
            beat += 1
            if beat == PACKET_BEATS:
                out[queue.pop(0)] = (first, tb)
                beat = 0
        tb += 1
        if not queue and pending:
            tb = max(tb, pending[0][1])

    for tick in queue:
        out[tick] = (first if tick == queue[0] and beat else None, None)
    return {tick: (None if value == "drop" else value) for tick, value in out.items()}


# 4-bit input

NARROW_SUM_BITS = 25


def narrow_tail(rows, first_tick, n, scales):
    """Samples [row, 2s' + pol, I/Q] and saturation counts per scale index of a 4-bit frame.

    Beam 2j + s' adds the 24-bit sums of slots s' and s' + 2 and takes the scale of
    TAIL_SCALE[2(2j + s') + pol].
    """
    rows = to_signed(np.asarray(rows, dtype=np.int64), 24)
    sums = rows[:, 0:4] + rows[:, 4:8]
    ticks = np.arange(first_tick, first_tick + rows.shape[0])
    beams = 2 * (ticks % n)[:, None] + (np.arange(4) // 2)[None, :]
    scale_index = 2 * beams + (np.arange(4) % 2)[None, :]
    words = np.asarray(scales, dtype=np.int64)[scale_index][..., None]
    multiplier, shift = words & 0xFFFF, (words >> 16) & 0x1F
    scaled = rnd(sums * multiplier, shift)
    samples = sat(scaled, 8)
    saturated = (samples != scaled).any(axis=-1)
    per_index = np.bincount(scale_index.ravel(), weights=saturated.ravel(), minlength=64)
    return samples, per_index.astype(np.int64)
