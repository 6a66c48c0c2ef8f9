"""Model table bank contents and their memory image."""

from dataclasses import dataclass, field

import numpy as np

from .arith import to_signed

ANTENNAS = 16
BEAMS = 32
APS = 32
GAIN_BASE = 0x4000

# antennas, beams and APs of a bank by input width
SHAPES = {8: (16, 32, 32), 4: (32, 16, 64)}


def pair_index(antenna, beam, width=8):
    """Table pair q of (antenna, beam), whose words sit at byte address 32q."""
    beams = SHAPES[width][1]
    return beams * antenna + beam


def lane_slot(antenna, beam, width=8):
    """Lane pair (a, s) and context j that hold pair (antenna, beam) in the banks."""
    if width == 4:
        return antenna % 16, beam % 2 + 2 * (antenna // 16), beam // 2
    return antenna, beam % 4, beam // 4


def gain_address(ap):
    return GAIN_BASE + 8 * ap


@dataclass
class Bank:
    """Fields are indexed [antenna, beam], gains [ap, re/im] in units of 2^-14.

    An 8-bit bank holds 16 antennas of 32 beams and 32 gains, a 4-bit bank 32 antennas
    of 16 beams and 64 gains, in the same 512 pairs.
    """

    c0: np.ndarray = None
    c1: np.ndarray = None
    c2: np.ndarray = None
    p0: np.ndarray = None
    p1: np.ndarray = None
    gains: np.ndarray = None
    width: int = 8

    def __post_init__(self):
        antennas, beams, aps = SHAPES[self.width]
        for name in ("c0", "c1", "c2", "p0", "p1"):
            value = 0 if getattr(self, name) is None else getattr(self, name)
            value = np.broadcast_to(np.asarray(value, dtype=np.int64), (antennas, beams))
            setattr(self, name, value.copy())
        gains = np.array([16384, 0]) if self.gains is None else self.gains
        self.gains = np.broadcast_to(np.asarray(gains, dtype=np.int64), (aps, 2)).copy()

    @property
    def antennas(self):
        return SHAPES[self.width][0]

    @property
    def beams(self):
        return SHAPES[self.width][1]

    def words(self):
        """Memory image as {byte address: 64-bit word} for every mapped word."""
        image = {}
        for a in range(self.antennas):
            for b in range(self.beams):
                base = 32 * pair_index(a, b, self.width)
                image[base] = (int(self.c0[a, b]) & 0xFFFFFFFF) | (int(self.c1[a, b]) & 0xFFFFFFFF) << 32
                image[base + 8] = (int(self.c2[a, b]) & 0xFFFFFFFF) | (int(self.p0[a, b]) & 0xFFFFFFFF) << 32
                image[base + 16] = int(self.p1[a, b]) & 0xFFFFFFFF
                image[base + 24] = 0
        for p in range(self.gains.shape[0]):
            image[gain_address(p)] = (int(self.gains[p, 0]) & 0xFFFF) | (int(self.gains[p, 1]) & 0xFFFF) << 16
        return image

    @classmethod
    def from_words(cls, image, width=8):
        bank = cls(width=width)
        for a in range(bank.antennas):
            for b in range(bank.beams):
                base = 32 * pair_index(a, b, width)
                first, second, third = (image.get(base + 8 * n, 0) for n in range(3))
                bank.c0[a, b] = to_signed(first & 0xFFFFFFFF, 32)
                bank.c1[a, b] = to_signed(first >> 32, 32)
                bank.c2[a, b] = to_signed(second & 0xFFFFFFFF, 32)
                bank.p0[a, b] = (second >> 32) & 0xFFFFFFFF
                bank.p1[a, b] = to_signed(third & 0xFFFFFFFF, 32)
        for p in range(bank.gains.shape[0]):
            word = image.get(gain_address(p), 0)
            bank.gains[p] = (to_signed(word & 0xFFFF, 16), to_signed((word >> 16) & 0xFFFF, 16))
        return bank

    def as_width(self, width):
        """The pairs as the other width reads the same lane storage. Gains are held by AP."""
        if width == self.width:
            return self
        out = Bank(width=width)
        out.gains[:] = 0
        count = min(out.gains.shape[0], self.gains.shape[0])
        out.gains[:count] = self.gains[:count]
        stored = {}
        for a in range(self.antennas):
            for b in range(self.beams):
                stored[lane_slot(a, b, self.width)] = (a, b)
        for a in range(out.antennas):
            for b in range(out.beams):
                source = stored[lane_slot(a, b, width)]
                for name in ("c0", "c1", "c2", "p0", "p1"):
                    getattr(out, name)[a, b] = getattr(self, name)[source]
        return out
