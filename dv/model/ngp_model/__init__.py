"""Bit-accurate reference model of one Nagpur-BF chip."""

from . import arith, engine, farrow, lane, link, packet, phasor, tail
