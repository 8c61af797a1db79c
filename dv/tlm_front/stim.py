#!/usr/bin/env python3
"""Telemetry front-end stimulus: IF tones on the four channels and the unit settings."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import signals as sg  # noqa: E402

# The ADC file is one period of every tone and is played in a loop
PERIOD = 4096
GRID_HZ = sg.FS / PERIOD
FREQ_UNIT = sg.FS / 2.0**64  # NCO frequency LSB (48.16)
LIMIT = (1 << 62) - (1 << 40)
GAIN_MAX = (1 << 18) - 1

# name: channel, R, H, wanted tone (grid steps, amplitude in full scale),
# NCO offset below the tone in units of fs_mf, other tones (grid steps from
# the wanted tone, amplitude), outputs to capture after the start-up
TESTS = {
    "r38_h0": dict(channel=2, ratio=38, hb_count=0, steps=523, level=0.5, offset=0.047,
                   others=[(4, 0.7), (-7, 0.7), (11, 0.6)], outputs=400),
    "r16_h2": dict(channel=1, ratio=16, hb_count=2, steps=301, level=0.25, offset=-0.061,
                   others=[(-3, 0.7), (5, 0.7), (2, 0.9)], outputs=400),
    # The grid is far wider than the band at this rate, so the other channels
    # carry the wanted frequency with their own levels and phases, and a
    # wrong channel shows in the level and phase of the fit.
    "r250_h6": dict(channel=3, ratio=250, hb_count=6, steps=177, level=0.4, offset=0.083,
                    others=[(0, 0.8), (0, 0.6), (0, 0.9)], outputs=14),
    # The NCO at zero leaves the real tone at full level on I, and the
    # largest gain doubles it, so the gain multiply saturates.
    "sat_gain": dict(channel=0, ratio=16, hb_count=2, steps=1, level=0.999, offset=None,
                     others=[(3, 0.5), (5, 0.5), (7, 0.5)], outputs=40, gain=GAIN_MAX),
}


def cic_settings(ratio):
    shift = max(s for s in range(64) if (1 << s) * ratio**5 <= 1 << 50)
    gain = round(2.0 ** (67 - shift) / ratio**5)
    return shift, gain


def start_up_outputs(ratio, hb_count):
    span = 5 * (ratio - 1) + 19 * ratio + 36 * ratio * ((1 << hb_count) - 1)
    return math.ceil(span / (2 * ratio * (1 << hb_count)))


def build(name, seed):
    spec = TESTS[name]
    generator = sg.rng(seed)
    ratio = spec["ratio"]
    hb_count = spec["hb_count"]
    fs_mf = sg.FS / (2 * ratio * (1 << hb_count))
    shift, gain = cic_settings(ratio)
    gain = spec.get("gain", gain)

    # Tones, one per channel, the wanted one on the selected channel
    tones = []
    others = iter(spec["others"])
    for channel in range(sg.CHANNELS):
        if channel == spec["channel"]:
            steps, level = spec["steps"], spec["level"]
        else:
            delta, level = next(others)
            steps = spec["steps"] + delta
        phase = float(generator.uniform(-np.pi, np.pi))
        amplitude = level * sg.ADC_MAX
        tones.append({"channel": channel, "steps": steps, "amplitude": amplitude,
                      "phase": phase})

    n = np.arange(PERIOD)
    words = np.zeros((PERIOD, sg.CHANNELS), dtype=np.int64)
    for tone in tones:
        x = tone["amplitude"] * np.cos(2 * np.pi * tone["steps"] * n / PERIOD + tone["phase"])
        code = np.clip(np.round(x), sg.ADC_MIN, sg.ADC_MAX).astype(np.int64)
        words[:, tone["channel"]] = (code << 2) & 0xFFFF

    # NCO below the wanted tone by the offset, rounded to its integer step
    wanted_hz = spec["steps"] * GRID_HZ
    if spec["offset"] is None:
        nco_freq = 0
    else:
        nco_hz = wanted_hz - spec["offset"] * fs_mf
        nco_freq = int(round(nco_hz / FREQ_UNIT)) & ~0xFFFF

    start_up = start_up_outputs(ratio, hb_count)
    total = start_up + 2 + spec["outputs"]
    cycles = total * 2 * ratio * (1 << hb_count) + 4000

    cfg = [spec["channel"], ratio, shift, gain, hb_count, (nco_freq >> 32) & 0xFFFFFFFF,
           nco_freq & 0xFFFFFFFF, cycles]
    info = {"test": name, "channel": spec["channel"], "ratio": ratio, "hb_count": hb_count,
            "shift": shift, "gain": gain, "nco_freq": nco_freq, "period": PERIOD,
            "tones": tones, "start_up": start_up, "outputs": spec["outputs"],
            "cycles": cycles, "expect_sat": "gain" in spec}
    return cfg, words, info


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    if opts.test not in TESTS:
        print(f"unknown test {opts.test}")
        return 1
    cfg, words, info = build(opts.test, opts.seed)
    (out / "cfg.hex").write_text("".join(f"{value:08x}\n" for value in cfg))
    (out / "adc.hex").write_text(
        "".join(" ".join(f"{w:04x}" for w in row) + "\n" for row in words))
    (out / "model.json").write_text(json.dumps(info, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
