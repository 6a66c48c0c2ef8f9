"""Model table bank contents and their memory image."""

from dataclasses import dataclass, field

import numpy as np

from .arith import to_signed

ANTENNAS = 16
BEAMS = 32
APS = 32
GAIN_BASE = 0x4000


def _zeros():
    return np.zeros((ANTENNAS, BEAMS), dtype=np.int64)


@dataclass
class Bank:
    """Fields are indexed [antenna, beam], gains [ap, re/im] in units of 2^-14."""

    c0: np.ndarray = field(default_factory=_zeros)
    c1: np.ndarray = field(default_factory=_zeros)
    c2: np.ndarray = field(default_factory=_zeros)
    p0: np.ndarray = field(default_factory=_zeros)
    p1: np.ndarray = field(default_factory=_zeros)
    gains: np.ndarray = field(default_factory=lambda: np.tile([16384, 0], (APS, 1)).astype(np.int64))

    def __post_init__(self):
        for name in ("c0", "c1", "c2", "p0", "p1"):
            value = np.broadcast_to(np.asarray(getattr(self, name), dtype=np.int64), (ANTENNAS, BEAMS))
            setattr(self, name, value.copy())
        self.gains = np.broadcast_to(np.asarray(self.gains, dtype=np.int64), (APS, 2)).copy()

    def words(self):
        """Memory image as {byte address: 64-bit word} for every mapped word."""
        image = {}
        for a in range(ANTENNAS):
            for b in range(BEAMS):
                base = 32 * (32 * a + b)
                image[base] = (int(self.c0[a, b]) & 0xFFFFFFFF) | (int(self.c1[a, b]) & 0xFFFFFFFF) << 32
                image[base + 8] = (int(self.c2[a, b]) & 0xFFFFFFFF) | (int(self.p0[a, b]) & 0xFFFFFFFF) << 32
                image[base + 16] = int(self.p1[a, b]) & 0xFFFFFFFF
                image[base + 24] = 0
        for p in range(APS):
            image[GAIN_BASE + 8 * p] = (int(self.gains[p, 0]) & 0xFFFF) | (int(self.gains[p, 1]) & 0xFFFF) << 16
        return image

    @classmethod
    def from_words(cls, image):
        bank = cls()
        for a in range(ANTENNAS):
            for b in range(BEAMS):
                base = 32 * (32 * a + b)
                first, second, third = (image.get(base + 8 * n, 0) for n in range(3))
                bank.c0[a, b] = to_signed(first & 0xFFFFFFFF, 32)
                bank.c1[a, b] = to_signed(first >> 32, 32)
                bank.c2[a, b] = to_signed(second & 0xFFFFFFFF, 32)
                bank.p0[a, b] = (second >> 32) & 0xFFFFFFFF
                bank.p1[a, b] = to_signed(third & 0xFFFFFFFF, 32)
        for p in range(APS):
            word = image.get(GAIN_BASE + 8 * p, 0)
            bank.gains[p] = (to_signed(word & 0xFFFF, 16), to_signed((word >> 16) & 0xFFFF, 16))
        return bank
