#!/usr/bin/env python3
"""Compares what a main-path run observed over APB with the model."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from mbt_model import top  # noqa: E402


def read_observed(path):
    states = []
    acq = []
    nco = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) < 2:
                continue
            kind = words[1]
            try:
                if kind == "state":
                    states.append(words[2])
                elif kind == "acq":
                    acq.append((int(words[2]), int(words[3], 16), int(words[4], 16)))
                elif kind == "nco":
                    nco.setdefault(words[2], []).append((int(words[3]), int(words[4])))
            except (IndexError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}") from error
    return states, acq, nco


def check_lock(expected, states, acq, nco):
    failures = []
    wanted = expected["states"][1:]
    if states != wanted:
        failures.append(f"state sequence {states}, expected {wanted}")

    carrier = expected["carrier_freq"]
    bin_units = expected["bin_hz"] * top.FREQ_UNITS_PER_HZ
    if not acq:
        failures.append("no acquisition result was read")
    else:
        freq, peak, _ = acq[0]
        event = (peak >> 12) & 7
        error_bins = (freq - carrier) / bin_units
        print(f"verified line {error_bins:+.3f} bins from the carrier, event {event}")
        if event != 2:
            failures.append(f"last acquisition event {event} at handover, expected 2 (verified)")
        if abs(error_bins) > expected["acq_tolerance_bins"]:
            failures.append(f"verified line {error_bins:+.3f} bins off, limit 0.5")

    readings = nco.get("lock", [])
    if len(readings) != expected["nco_reads"]:
        failures.append(f"{len(readings)} NCO readings in lock, expected {expected['nco_reads']}")
        return failures
    tolerance = expected["freq_tolerance_hz"]
    errors = []
    for freq, rate in readings:
        error_hz = (freq - carrier) / top.FREQ_UNITS_PER_HZ
        errors.append(error_hz)
        print(f"NCO in lock {error_hz:+.2f} Hz from the carrier, rate {rate}")
        if abs(error_hz) > tolerance:
            failures.append(f"NCO {error_hz:+.2f} Hz from the carrier, tolerance {tolerance:.1f} Hz")
        if rate != 0:
            failures.append(f"NCO rate {rate} in lock, expected 0 (no Doppler, first-order FLL)")
    mean = sum(errors) / len(errors)
    print(f"mean {mean:+.2f} Hz, tolerance {expected['mean_tolerance_hz']:.1f} Hz "
          f"(written-frequency jitter {expected['jitter_hz']:.1f} Hz RMS)")
    if abs(mean) > expected["mean_tolerance_hz"]:
        failures.append(f"mean NCO error {mean:+.2f} Hz, tolerance {expected['mean_tolerance_hz']:.1f} Hz")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)

    if not opts.test.startswith("main_"):
        print("checked in the simulation only")
        return 0

    expected = json.loads((out / "expect.json").read_text(encoding="ascii"))
    states, acq, nco = read_observed(out / "observed.txt")
    if opts.test == "main_enable_abort":
        failures = [] if nco.get("abort") else ["no NCO reading after the abort"]
    else:
        failures = check_lock(expected, states, acq, nco)
    for failure in failures:
        print(f"ERROR: {failure}")
    print("check passed" if not failures else f"{len(failures)} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
