"""Frame record passed between the aligner, the link and the tail."""

from dataclasses import dataclass, field
from typing import Optional

import numpy as np

ROWS = 64
ELEMENTS = 8
BEAMS = 32


def empty_rows():
    return np.zeros((ROWS, ELEMENTS, 2), dtype=np.int64)


@dataclass
class Frame:
    """Rows are indexed [row, element, I/Q] with element e = 2*slot + pol."""

    tick: int
    mode: int = 0
    chips: int = 1
    up_missing: bool = False
    in_missing: bool = False
    position: int = 0
    width: int = 8
    rows: Optional[np.ndarray] = None
    count_sums: np.ndarray = field(default_factory=lambda: np.zeros(BEAMS, dtype=np.int64))
    samples: Optional[np.ndarray] = None
    crc_ok: Optional[bool] = None

    @property
    def rows_complex(self):
        return self.rows[..., 0] + 1j * self.rows[..., 1]

    def same_content(self, other):
        def equal(x, y):
            if x is None or y is None:
                return x is None and y is None
            return np.array_equal(x, y)

        return (self.tick == other.tick and self.mode == other.mode
                and self.chips == other.chips
                and bool(self.up_missing) == bool(other.up_missing)
                and bool(self.in_missing) == bool(other.in_missing)
                and self.position == other.position
                and self.width == other.width
                and equal(self.rows, other.rows)
                and np.array_equal(self.count_sums, other.count_sums)
                and equal(self.samples, other.samples))
