"""Bit-exact reference model of the Mashhad-BTR signal path."""

from . import decim, frontend, nco, signals

__all__ = ["decim", "frontend", "nco", "signals"]
