#!/usr/bin/env python3
"""Loop sets for the measurement bench, with the true levels of each interval."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import meas as model  # noqa: E402

FULL_SCALE = 2.0**23
TARGET = 2.0**15.5
DATA_MAX = (1 << 23) - 1


class Sets:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.truth = []
        self.index = int(rng.integers(0, 1 << 16))

    def gain_for(self, level_dbfs):
        amplitude = FULL_SCALE * 10.0 ** (level_dbfs / 20.0)
        return int(round(256.0 * math.log2(TARGET / amplitude)))

    def add(self, samples, gain, active=0xF, dump=1, flags=0, restart=0, gap=None):
        if gap is None:
            gap = int(self.rng.integers(64, 96))
        lanes = []
        for re, im in samples:
            lanes += [int(min(max(re, -DATA_MAX - 1), DATA_MAX)),
                      int(min(max(im, -DATA_MAX - 1), DATA_MAX))]
        self.lines.append(" ".join(str(x) for x in
                                   [gap, restart, active, dump, gain & 0xFFFF, flags,
                                    self.index] + lanes))
        self.index = (self.index + 1) & 0xFFFF

    def carrier(self, count, level_dbfs, rel_db, rel_deg, gains, active=0xF, rotation=0.0,
                flags=None, check=True):
        """One interval of a noiseless carrier; rel_db and rel_deg hold channels 1 to 3."""
        amplitude = FULL_SCALE * 10.0 ** (level_dbfs / 20.0)
        phase = self.rng.uniform(0.0, 2.0 * math.pi)
        ratios = [1.0] + [10.0 ** (r / 20.0) for r in rel_db]
        offsets = [0.0] + [math.radians(d) for d in rel_deg]
        for n in range(count):
            gain = gains[n] if isinstance(gains, list) else gains
            g = model.gain_linear(gain)
            angle = phase + 2.0 * math.pi * rotation * n / count
            samples = []
            for c in range(4):
                z = g * amplitude * ratios[c] * complex(math.cos(angle + offsets[c]),
                                                        math.sin(angle + offsets[c]))
                samples.append((round(z.real), round(z.imag)))
            self.add(samples, gain, active=active, dump=count,
                     flags=0 if flags is None else flags[n])
        if check:
            self.truth.append({"power_db": level_dbfs, "rel_db": list(rel_db),
                               "rel_deg": list(rel_deg), "active": active | 1,
                               "rotation": rotation})
        else:
            self.truth.append(None)


def power_sweep(sets):
    levels = [-5.0 - 5.0 * k for k in range(13)] + [-17.3, -48.9, -64.9]
    for level in levels:
        for active in (0x1, 0xF):
            gain = sets.gain_for(level)
            gains = [gain + int(sets.rng.integers(-6, 7)) for _ in range(200)]
            sets.carrier(200, level, [-3.0, -10.0, 0.0], [10.0, -20.0, 90.0], gains, active)
    return {"power_tol": 0.02, "rel_tol": 0.05, "phase_tol": 0.3}


def rel_35(sets):
    phases = [[37.2, -150.0, 179.95], [-179.95, 0.0, 90.0], [1.0, -1.0, 120.5]]
    for k, degrees in enumerate(phases * 2):
        level = -20.0 if k < 3 else -45.0
        sets.carrier(1000, level, [-35.0, -35.0, -35.0], degrees, sets.gain_for(level),
                     rotation=0.3 * k)
    return {"power_tol": None, "rel_tol": 0.05, "phase_tol": 0.3}


def crosspolar(sets):
    for k in range(4):
        level = -25.0 - 10.0 * k
        sets.carrier(500, level, [10.0, 20.0, 29.5], [45.0, -135.0, 170.0],
                     sets.gain_for(level))
    return {"power_tol": 0.02, "rel_tol": 0.05, "phase_tol": 0.3}


def agc_steps(sets):
    for k in range(6):
        level = -30.0 - 6.0 * k
        base = sets.gain_for(level)
        gains = []
        gain = base
        for n in range(600):
            if n % 17 == 0:
                gain = base + int(sets.rng.integers(-256, 257))
            gains.append(gain)
        sets.carrier(600, level, [-35.0, 10.0, -12.0], [30.0, -100.0, 160.0], gains)
    return {"power_tol": 0.02, "rel_tol": 0.05, "phase_tol": 0.3}


def saturation(sets):
    rng = sets.rng
    # gain shift out of range on one set
    for bad in (-25 * 256, 24 * 256 + 17, -128 * 256):
        gains = [sets.gain_for(-30.0)] * 50
        gains[int(rng.integers(0, 50))] = bad
        sets.carrier(50, -30.0, [-3.0, -6.0, -9.0], [0.0, 0.0, 0.0], gains, check=False)
    # relative level beyond the dB range
    for n in range(40):
        sets.add([(1, 0), (DATA_MAX, DATA_MAX), (0, 1), (-DATA_MAX - 1, 0)], 0, dump=40)
    sets.truth.append(None)
    # power beyond the dB range: full-scale samples with the largest gain
    for n in range(40):
        sets.add([(DATA_MAX, DATA_MAX)] * 4, -24 * 256, dump=40)
    sets.truth.append(None)
    # input flags and full-scale lanes
    flags = [0] * 64
    for n in rng.integers(0, 64, size=5):
        flags[int(n)] |= 1 << int(rng.integers(0, 8))
    sets.carrier(64, 0.0, [6.0, 0.0, -6.0], [0.0, 0.0, 0.0], 0, flags=flags, check=False)
    return {}


def inactive(sets):
    level = -30.0
    gain = sets.gain_for(level)
    for active in (0x0, 0x1, 0x5, 0xA, 0x8, 0xE):
        sets.carrier(30, level, [-10.0, -20.0, -30.0], [10.0, 20.0, 30.0], gain, active)
    # empty channels
    for empty in ((2,), (0,), (0, 1, 2, 3), (3,)):
        for n in range(25):
            samples = [(0, 0) if c in empty else (1000 * (c + 1), -500) for c in range(4)]
            if 0 in empty and n == 3:
                samples[0] = (-1, -1)
            sets.add(samples, gain, dump=25)
        sets.truth.append(None)
    # mask and length change inside an interval: both wait for the next interval
    for n in range(40):
        sets.add([(5000, 0), (0, 300), (-100, 0), (0, -20)], gain, active=0xF if n < 10 else 0x2,
                 dump=20 if n < 10 else 7)
    for length in (0, 1, 2, 3):
        for n in range(max(length, 1) * 3):
            sets.add([(7000, 7000), (100, 0), (0, 0), (3, 4)], gain, active=0xB, dump=length)
    sets.truth.append(None)
    return {}


def restart(sets):
    rng = sets.rng
    gain = sets.gain_for(-20.0)
    for k in range(30):
        mode = [0, 0, 1, 2][int(rng.integers(0, 4))]
        samples = [(int(rng.integers(-40000, 40000)), int(rng.integers(-40000, 40000)))
                   for _ in range(4)]
        sets.add(samples, gain, dump=int(rng.integers(1, 6)), restart=mode)
    # a restart just after an interval end keeps that result
    for n in range(4):
        sets.add([(3000, 0)] * 4, gain, dump=4)
    sets.add([(3000, 0)] * 4, gain, dump=4, restart=2)
    sets.add([(3000, 0)] * 4, gain, dump=1)
    sets.truth.append(None)
    return {}


def spacing(sets):
    rng = sets.rng
    for n in range(400):
        samples = [(int(rng.integers(-3000000, 3000000)), int(rng.integers(-3000000, 3000000)))
                   for _ in range(4)]
        sets.add(samples, int(rng.integers(-2000, 2000)), active=int(rng.integers(0, 16)),
                 dump=int(rng.integers(1, 3)), flags=int(rng.integers(0, 256)) if n % 7 == 0
                 else 0, gap=model.SET_SPACING)
    sets.truth.append(None)
    return {}


def latency(sets):
    rng = sets.rng
    for n in range(60):
        samples = [(int(rng.integers(-100000, 100000)), 0) for _ in range(4)]
        sets.add(samples, 0, active=int(rng.integers(0, 16)), dump=int(rng.integers(1, 4)))
    sets.truth.append(None)
    return {}


TESTS = {
    "latency": latency,
    "power_sweep": power_sweep,
    "rel_35": rel_35,
    "crosspolar": crosspolar,
    "agc_steps": agc_steps,
    "saturation": saturation,
    "inactive": inactive,
    "restart": restart,
    "spacing": spacing,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.test not in TESTS:
        print(f"unknown test {args.test}")
        return 1
    sets = Sets(np.random.default_rng(args.seed))
    tolerances = TESTS[args.test](sets)
    out = Path(args.out)
    (out / "sets.txt").write_text("\n".join(sets.lines) + "\n")
    (out / "truth.json").write_text(json.dumps({"tolerances": tolerances,
                                                "intervals": sets.truth}))
    print(f"{args.test}: {len(sets.lines)} sets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
