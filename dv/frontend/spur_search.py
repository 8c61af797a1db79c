#!/usr/bin/env python3
"""Worst NCO spur of the model's sine over every phase word, for short-period tones."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import nco  # noqa: E402

PERIODS = (3, 5, 8, 12)
WORDS = 1 << nco.PHASE_WORD_W
KEEP = 4


def line_levels(cos, nsin):
    """Worst spur in dBc of each row (one period each), complex pair and cosine alone.

    A tone of period N samples has all its lines on the bins of an N-point DFT,
    so one period with no window gives the line levels exactly.
    """
    period = cos.shape[1]
    pair = np.abs(np.fft.fft(cos + 1j * nsin, axis=1))
    carrier = pair[:, period - 1].copy()
    pair[:, period - 1] = 0
    complex_dbc = 20 * np.log10(np.maximum(pair.max(axis=1), 1e-300) / carrier)

    # One-sided levels of the real cosine: DC and fs/2 do not split in two
    real = np.abs(np.fft.rfft(cos, axis=1))
    real[:, 1 : (period + 1) // 2] *= 2
    real_carrier = real[:, 1].copy()
    real[:, 1] = 0
    cosine_dbc = 20 * np.log10(np.maximum(real.max(axis=1), 1e-300) / real_carrier)
    return complex_dbc, cosine_dbc


def period_phases(period):
    increment = nco.freq_word(nco.FS / period) >> nco.FREQ_FRAC_W
    return (np.arange(period, dtype=np.uint64) * np.uint64(increment)) & np.uint64(nco.PHASE_MASK)


def search(period, words=None, chunk=1 << 16):
    """(level, word) lists of the KEEP worst words, complex and cosine."""
    phases = period_phases(period)
    words = np.arange(WORDS, dtype=np.uint64) if words is None else np.asarray(words, np.uint64)
    worst = {"complex": [], "cosine": []}
    shift = np.uint64(nco.PHASE_W - nco.PHASE_WORD_W)
    for start in range(0, len(words), chunk):
        block = words[start : start + chunk]
        theta = (phases[None, :] + (block[:, None] << shift)) & np.uint64(nco.PHASE_MASK)
        cos, nsin = nco.sincos(theta.ravel())
        levels = line_levels(cos.reshape(theta.shape).astype(np.float64),
                             nsin.reshape(theta.shape).astype(np.float64))
        for name, level in zip(("complex", "cosine"), levels):
            top = np.argsort(level)[-KEEP:]
            worst[name] += [(float(level[k]), int(block[k])) for k in top]
            worst[name] = sorted(worst[name], reverse=True)[:KEEP]
    return worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--periods", type=int, nargs="+", default=PERIODS)
    parser.add_argument("--sample", type=int, default=0,
                        help="random phase words per period instead of all of them")
    opts = parser.parse_args()
    generator = np.random.default_rng(1)
    for period in opts.periods:
        words = generator.integers(0, WORDS, opts.sample) if opts.sample else None
        worst = search(period, words)
        for name in ("complex", "cosine"):
            shown = ", ".join(f"{level:.1f} dBc at {word:06x}" for level, word in worst[name])
            print(f"fs/{period} {name}: {shown}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
