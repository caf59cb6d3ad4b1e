"""Borax-CP transaction-level reference model"""

from . import calib, coinc, hist, link, lmode, lor, pipeline, regs, stats, stimulus, stream, timebase  # noqa: F401
