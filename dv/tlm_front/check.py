#!/usr/bin/env python3
"""Telemetry front-end checks: chain output level, frequency, delay and the other channels."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import decim as dc  # noqa: E402
from mbt_model import signals as sg  # noqa: E402

SINE_AMPLITUDE = 2**21 - 20
FLAG_CIC_GAIN = 1 << 2

# Pipeline clocks from the last ADC sample of a window to the chain output
PIPELINE = {0: 68, 1: 88, 2: 110, 3: 132, 4: 154, 5: 176, 6: 198}
ENGINE_PASS = 12

LEVEL_DB_TOL = 0.005
FREQ_TOL = 1e-5            # of fs_mf
OTHER_DBC_MAX = -80.0      # another channel's tone against its level if it were selected
RESIDUE_DBC_MAX = -80.0
PHASE_NOISE_RAD = 2e-4

failures = []


def fail(message):
    failures.append(message)
    print(f"FAIL: {message}")


def chain_response(freq_hz, ratio, hb_count):
    """Magnitude of CIC, compensating FIR and halfbands at offsets from the NCO."""
    f = np.atleast_1d(np.asarray(freq_hz, dtype=float))
    x = np.pi * f * ratio / sg.FS
    small = np.pi * f / sg.FS
    with np.errstate(invalid="ignore", divide="ignore"):
        cic = np.where(np.abs(small) < 1e-15, 1.0, np.sin(x) / (ratio * np.sin(small))) ** 5
    rate = sg.FS / ratio
    total = np.abs(cic) * np.abs(signal.freqz(dc.COMP / 2.0**dc.COEF_SHIFT, worN=f, fs=rate)[1])
    for stage in range(1, hb_count + 1):
        rate = sg.FS / (ratio * (1 << stage))
        total *= np.abs(signal.freqz(dc.HALFBAND / 2.0**dc.COEF_SHIFT, worN=f, fs=rate)[1])
    return total


def group_delay(ratio, hb_count):
    filters = 2.5 * (ratio - 1) + 9.5 * ratio + 18 * ratio * ((1 << hb_count) - 1)
    return filters + PIPELINE[hb_count]


def read_samples(path):
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 4:
                raise ValueError(f"{path.name}:{number}: {line.strip()!r}")
            rows.append((int(words[0]), int(words[1], 16), sg.to_signed(int(words[2], 16), 24),
                         sg.to_signed(int(words[3], 16), 24)))
    return rows


def read_events(path):
    events = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        events[key] = int(value)
    return events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    info = json.loads((out / "model.json").read_text())
    rows = read_samples(out / "samples.txt")
    events = read_events(out / "events.txt")

    ratio = info["ratio"]
    hb_count = info["hb_count"]
    spacing = 2 * ratio * (1 << hb_count)
    fs_mf = sg.FS / spacing
    first = info["start_up"] + 1
    if len(rows) < first + info["outputs"]:
        fail(f"{len(rows)} chain samples, at least {first + info['outputs']} expected")
        return 1
    cycles = np.array([r[0] for r in rows], dtype=np.int64)
    flags = np.array([r[1] for r in rows])
    steps = np.diff(cycles)
    if np.any(steps != spacing):
        fail(f"sample spacing {sorted(set(steps.tolist()))} clocks, {spacing} expected")

    # Flags
    if info["expect_sat"]:
        if not np.any(flags & FLAG_CIC_GAIN):
            fail("no cic_gain flag with the gain doubled")
        print(f"cic_gain flag in {int(np.count_nonzero(flags & FLAG_CIC_GAIN))} samples")
        return 1 if failures else 0
    if np.any(flags):
        fail(f"flags {sorted(set(flags[flags != 0].tolist()))} raised")

    if events["nco_write"] < 0 or events["nco_write"] >= events["first_sample"]:
        fail("the NCO write did not come before the first ADC sample")
        return 1

    # Model of the wanted tone and the other channels' tones at the output
    start = events["first_sample"]
    step_int = info["nco_freq"] >> 16
    nco_hz = step_int * sg.FS / 2.0**48
    shift, gain = info["shift"], info["gain"]
    trim = (1 << shift) * ratio**5 * gain / 2.0**67
    delay = group_delay(ratio, hb_count)

    tones = info["tones"]
    wanted = next(t for t in tones if t["channel"] == info["channel"])
    grid = sg.FS / info["period"]

    def offset_hz(tone):
        return tone["steps"] * grid - nco_hz

    def level(tone):
        return (512.0 * tone["amplitude"] * (SINE_AMPLITUDE / 2**21) * trim
                * chain_response(offset_hz(tone), ratio, hb_count)[0])

    used = slice(first, None)
    t = cycles[used].astype(float)
    y = np.array([complex(r[2], r[3]) for r in rows])[used]

    # Least-squares fit at the known frequencies, the wanted tone first
    freqs = [offset_hz(wanted)]
    others = []
    for tone in tones:
        if tone is wanted:
            continue
        if abs(offset_hz(tone) - freqs[0]) < 1e-3 * fs_mf:
            continue
        freqs.append(offset_hz(tone))
        others.append(tone)
    basis = np.exp(2j * np.pi * np.outer(t - start, freqs) / sg.FS)
    coef, *_ = np.linalg.lstsq(basis, y, rcond=None)

    # Level
    expected = level(wanted)
    error_db = 20 * np.log10(abs(coef[0]) / expected)
    print(f"wanted tone at {freqs[0] / fs_mf:+.4f} fs_mf: {abs(coef[0]):.1f} LSB, "
          f"model {expected:.1f}, {error_db:+.5f} dB")
    if abs(error_db) > LEVEL_DB_TOL:
        fail(f"level {error_db:+.5f} dB from the model")

    # Phase, and from it the group delay
    phase_model = (2 * np.pi * (wanted["steps"] / info["period"]) * (-delay)
                   - 2 * np.pi * ((step_int * (-delay)) / 2.0**48) + wanted["phase"])
    phase_error = np.angle(coef[0] * np.exp(-1j * phase_model))
    per_clock = 2 * np.pi * freqs[0] / sg.FS
    delay_error = -phase_error / per_clock
    late = ENGINE_PASS * max(0, hb_count - 2)
    margin = 1.0 + PHASE_NOISE_RAD / abs(per_clock)
    print(f"group delay {delay + delay_error:.2f} clocks, formula {delay:.1f} "
          f"(engine waits allowed up to {late})")
    if not -margin <= delay_error <= late + margin:
        fail(f"group delay {delay + delay_error:.2f} clocks against {delay:.1f}")

    # Frequency, from the phase slope of the wanted tone alone
    alone = y - basis[:, 1:] @ coef[1:] if len(freqs) > 1 else y
    slope = np.polyfit(t, np.unwrap(np.angle(alone)), 1)[0]
    measured_hz = slope * sg.FS / (2 * np.pi)
    print(f"frequency {measured_hz:.3f} Hz, model {freqs[0]:.3f} Hz")
    if abs(measured_hz - freqs[0]) > FREQ_TOL * fs_mf:
        fail(f"frequency {measured_hz:.3f} Hz against {freqs[0]:.3f} Hz")

    # Other channels
    for tone, value in zip(others, coef[1:]):
        if_selected = 512.0 * tone["amplitude"] * trim * chain_response(
            offset_hz(tone), ratio, hb_count)[0]
        dbc = 20 * np.log10(max(abs(value), 1e-12) / if_selected)
        print(f"channel {tone['channel']} tone at {offset_hz(tone) / fs_mf:+.4f} fs_mf: "
              f"{dbc:.1f} dB against its level if selected")
        if dbc > OTHER_DBC_MAX:
            fail(f"channel {tone['channel']} shows at {dbc:.1f} dB")

    # Residue
    residue = y - basis @ coef
    residue_db = 20 * np.log10(np.sqrt(np.mean(np.abs(residue) ** 2)) / expected)
    print(f"residue {residue_db:.1f} dBc over {len(y)} samples")
    if residue_db > RESIDUE_DBC_MAX:
        fail(f"residue {residue_db:.1f} dBc")

    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
