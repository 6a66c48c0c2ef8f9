"""Link frame layout, lane words, CRC-32, the receiver's frame checks and chain sums."""

import zlib
from dataclasses import replace

import numpy as np

from .arith import to_signed, wrap
from .frame import BEAMS, ROWS, ELEMENTS, Frame

LANES = 4
LANE_BITS = 128
LANE_MASK = (1 << LANE_BITS) - 1
COLUMN_BYTES = 64
PAYLOAD_COLUMNS = 48
DATA_COLUMNS = PAYLOAD_COLUMNS + 2

IDLE_CODE = 0x07
ALIGN_CODE = 0x78
IDLE_WORD = IDLE_CODE

# header bit that marks a frame of 4-bit input, and the first reserved bit
WIDTH_BIT = 77
RESERVED_FROM = 78


def crc32(data, crc=0):
    """The link's CRC-32: polynomial 0xEDB88320, reflected, with the register and result inverted, as in zlib."""
    return zlib.crc32(bytes(data), crc & 0xFFFFFFFF)


def column_bytes(column):
    return int(column).to_bytes(COLUMN_BYTES, "little")


# lane words

def align_word(lane, sequence):
    sequence &= 0xFF
    return ALIGN_CODE | (lane << 8) | (sequence << 16) | ((~sequence & 0xFF) << 24)


def align_column(sequence):
    """Lane words and control bits of one ALIGN column."""
    return [align_word(lane, sequence) for lane in range(LANES)], [1] * LANES


def idle_column():
    return [IDLE_WORD] * LANES, [1] * LANES


def split_column(column):
    return [(int(column) >> (LANE_BITS * lane)) & LANE_MASK for lane in range(LANES)]


def join_column(words):
    return sum(int(word) << (LANE_BITS * lane) for lane, word in enumerate(words))


def decode_control(word):
    """Returns ("IDLE",), ("ALIGN", lane, sequence) or None for a control word read as data."""
    if word == IDLE_WORD:
        return ("IDLE",)
    if word & ~0xFFFFFFFF or word & 0xFF != ALIGN_CODE:
        return None
    sequence = (word >> 16) & 0xFF
    if (word >> 24) & 0xFF != (~sequence & 0xFF):
        return None
    return ("ALIGN", (word >> 8) & 0xFF, sequence)


# frame columns

def pack_header(frame):
    return ((int(frame.tick) & ((1 << 64) - 1))
            | (int(frame.mode) & 3) << 64
            | (int(frame.chips) & 0x1F) << 66
            | int(bool(frame.up_missing)) << 71
            | int(bool(frame.in_missing)) << 72
            | (int(frame.position) & 0xF) << 73
            | int(frame.width == 4) << WIDTH_BIT)


def pack_rows(rows, bits, row_bits):
    """Concatenate rows into one integer, element e holding I then Q of `bits` each."""
    mask = (1 << bits) - 1
    rows = np.asarray(rows, dtype=np.int64)
    if _packed(rows.shape[1], bits, row_bits):
        fields = (rows.reshape(-1) & mask)[:, None] >> (8 * np.arange(bits // 8))
        return int.from_bytes((fields & 0xFF).astype(np.uint8).tobytes(), "little")
    out = 0
    for r in range(rows.shape[0]):
        row = 0
        for e in range(rows.shape[1]):
            i_value = int(rows[r, e, 0]) & mask
            q_value = int(rows[r, e, 1]) & mask
            row |= (i_value | q_value << bits) << (2 * bits * e)
        out |= row << (row_bits * r)
    return out


def unpack_rows(value, count, bits, row_bits, elements=ELEMENTS):
    mask = (1 << bits) - 1
    if _packed(elements, bits, row_bits):
        size = count * row_bits // 8
        raw = np.frombuffer((int(value) & ((1 << (8 * size)) - 1)).to_bytes(size, "little"), dtype=np.uint8)
        fields = raw.astype(np.int64).reshape(-1, bits // 8) << (8 * np.arange(bits // 8))
        return wrap(fields.sum(axis=1), bits).reshape(count, elements, 2)
    rows = np.zeros((count, elements, 2), dtype=np.int64)
    for r in range(count):
        row = value >> (row_bits * r)
        for e in range(elements):
            field = row >> (2 * bits * e)
            rows[r, e, 0] = to_signed(field & mask, bits)
            rows[r, e, 1] = to_signed((field >> bits) & mask, bits)
    return rows


def _packed(elements, bits, row_bits):
    """Whether the fields lie back to back in whole bytes, so that the bytes of the value hold them."""
    return bits % 8 == 0 and row_bits == 2 * bits * elements


def pack_frame(frame):
    """The 50 data columns of a frame: header, 48 payload columns, trailer."""
    columns = [pack_header(frame)]
    for group in range(ROWS // 4):
        bits = pack_rows(frame.rows[4 * group:4 * group + 4], 24, 384)
        columns += [(bits >> (512 * c)) & ((1 << 512) - 1) for c in range(3)]

    trailer = 0
    for beam in range(BEAMS):
        trailer |= (int(frame.count_sums[beam]) & 0x7FFF) << (15 * beam)
    data = b"".join(column_bytes(c) for c in columns) + column_bytes(trailer)[:60]
    trailer |= crc32(data) << 480
    return columns + [trailer]


def unpack_frame(columns):
    if len(columns) != DATA_COLUMNS:
        raise ValueError(f"a frame has {DATA_COLUMNS} data columns, got {len(columns)}")
    header = int(columns[0])
    trailer = int(columns[-1])

    rows = np.zeros((ROWS, ELEMENTS, 2), dtype=np.int64)
    for group in range(ROWS // 4):
        bits = sum(int(columns[1 + 3 * group + c]) << (512 * c) for c in range(3))
        rows[4 * group:4 * group + 4] = unpack_rows(bits, 4, 24, 384)

    data = b"".join(column_bytes(c) for c in columns[:-1]) + column_bytes(trailer)[:60]
    crc = (trailer >> 480) & 0xFFFFFFFF
    return Frame(
        tick=header & ((1 << 64) - 1),
        mode=(header >> 64) & 3,
        chips=(header >> 66) & 0x1F,
        up_missing=bool((header >> 71) & 1),
        in_missing=bool((header >> 72) & 1),
        position=(header >> 73) & 0xF,
        width=4 if (header >> WIDTH_BIT) & 1 else 8,
        rows=rows,
        count_sums=np.array([(trailer >> (15 * b)) & 0x7FFF for b in range(BEAMS)], dtype=np.int64),
        crc_ok=crc == crc32(data),
    )


def header_valid(columns, position):
    """Header rule of the receiver for a chip at `position`."""
    return header_error(columns, position) is None


def header_error(columns, position):
    header = int(columns[0])
    chips = (header >> 66) & 0x1F
    sender = (header >> 73) & 0xF
    if header >> RESERVED_FROM:
        return "reserved bits set"
    if not 1 <= chips <= 15:
        return f"chips summed {chips}"
    if sender != position - 1:
        return f"sender position {sender}"
    return None


def check_frame(columns, position):
    """The receiver's verdict on a frame for a chip at position: (frame, None) or (frame, reason)."""
    frame = unpack_frame(columns)
    if not frame.crc_ok:
        return frame, "CRC"
    return frame, header_error(columns, position)


# frame sums

def combine(local, upstream):
    """Frame out of the aligner: local plus a matched upstream frame, or local-only when upstream is None."""
    frame = replace(local, rows=local.rows.copy(), count_sums=local.count_sums.copy())
    if upstream is None:
        frame.up_missing = True
        frame.chips = 1
        return frame
    frame.rows = wrap(local.rows + upstream.rows, 24)
    frame.count_sums = local.count_sums + upstream.count_sums
    frame.in_missing = bool(local.in_missing or upstream.in_missing)
    frame.up_missing = bool(upstream.up_missing)
    frame.chips = upstream.chips + 1
    return frame


def chain_sum(chips_alone):
    """Frames out of each chip of a chain in which every upstream frame matched.

    chips_alone[p] holds the local frames of the chip at position p, as a chip run on
    its own gives them, in the same frame order for every chip. Returns one list of
    frames per position, each with the sending chip's position set.
    """
    out = []
    upstream = None
    for position, frames in enumerate(chips_alone):
        summed = []
        for n, local in enumerate(frames):
            local = replace(local, position=position, up_missing=False, chips=1)
            summed.append(replace(local, rows=local.rows.copy(), count_sums=local.count_sums.copy())
                          if upstream is None else combine(local, upstream[n]))
        out.append(summed)
        upstream = summed
    return out


def frame_lane_words(frame, sequence):
    """The 51 columns of a frame on the lanes as (words, ctrl) pairs, ALIGN first."""
    out = [align_column(sequence)]
    for column in pack_frame(frame):
        out.append((split_column(column), [0] * LANES))
    return out
