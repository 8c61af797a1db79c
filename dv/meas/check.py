#!/usr/bin/env python3
"""Compares the measurement results with the model and with the true input levels."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import meas as model  # noqa: E402

MAX_SHOWN = 12
FIELDS = ["active", "last_index", "power_db", "rel_db1", "rel_db2", "rel_db3", "rel_phase1",
          "rel_phase2", "rel_phase3", "flags", "sat"]


def expected_results(lines):
    """Model results with the index of the set that ended each interval."""
    unit = model.Meas()
    results = []
    for number, line in enumerate(lines):
        words = [int(w) for w in line.split()]
        gap, restart, active, dump, gain, flags, index = words[:7]
        lanes = words[7:]
        if restart:
            unit.drop()
        if restart == 1:
            continue
        result = unit.set(active, dump, gain, flags, index,
                          [(lanes[2 * c], lanes[2 * c + 1]) for c in range(4)])
        if result is not None:
            flat = {"active": result["active"], "last_index": result["last_index"],
                    "power_db": result["power_db"], "flags": result["flags"],
                    "sat": int(result["sat"])}
            for k in range(3):
                flat[f"rel_db{k + 1}"] = result["rel_db"][k]
                flat[f"rel_phase{k + 1}"] = result["rel_phase"][k]
            results.append((number, flat))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    try:
        lines = [l for l in (out / "sets.txt").read_text().splitlines() if l.strip()]
        set_cycles = [int(l) for l in (out / "set_cycles.txt").read_text().split()]
        got = []
        for line in (out / "results.txt").read_text().splitlines():
            words = [int(w) for w in line.split()]
            got.append((words[0], dict(zip(FIELDS, words[1:]))))
        truth = json.loads((out / "truth.json").read_text())
    except (OSError, ValueError) as error:
        print(f"ERROR: {error}")
        return 1
    if len(set_cycles) != len(lines):
        print(f"ERROR: {len(set_cycles)} sets driven of {len(lines)}")
        return 1

    errors = 0

    def fail(text):
        nonlocal errors
        errors += 1
        if errors <= MAX_SHOWN:
            print("ERROR:", text)

    # Every test checks that the latency is the same for every result, and the test latency
    # checks its value.
    want = expected_results(lines)
    if len(got) != len(want):
        fail(f"{len(got)} results, model {len(want)}")
    latencies = set()
    for k, ((cycle, result), (number, expected)) in enumerate(zip(got, want)):
        latency = cycle - set_cycles[number]
        latencies.add(latency)
        if args.test == "latency" and latency != model.RESULT_LATENCY:
            fail(f"result {k}: {latency} clocks after its last set, "
                 f"specified {model.RESULT_LATENCY}")
        for field in FIELDS:
            if result[field] != expected[field]:
                fail(f"result {k}: {field} {result[field]}, model {expected[field]}")

    if len(latencies) > 1:
        fail(f"result latency varies: {sorted(latencies)}")
    print(f"result latency {sorted(latencies)} clocks")

    # accuracy against the true input
    tolerances = truth["tolerances"]
    intervals = truth["intervals"]
    if tolerances:
        if len(intervals) != len(got):
            fail(f"{len(got)} results for {len(intervals)} intervals")
        worst = {"power": 0.0, "rel": 0.0, "phase": 0.0}
        for k, (interval, (cycle, result)) in enumerate(zip(intervals, got)):
            if interval is None:
                continue
            if tolerances["power_tol"] is not None:
                error = result["power_db"] / 256.0 - interval["power_db"]
                worst["power"] = max(worst["power"], abs(error))
                if abs(error) > tolerances["power_tol"]:
                    fail(f"interval {k}: power {error:+.4f} dB from {interval['power_db']} dBFS")
            for c in range(1, 4):
                if not (interval["active"] >> c) & 1:
                    continue
                error = result[f"rel_db{c}"] / 256.0 - interval["rel_db"][c - 1]
                phase = result[f"rel_phase{c}"] * 180.0 / 32768.0 - interval["rel_deg"][c - 1]
                phase = (phase + 180.0) % 360.0 - 180.0
                worst["rel"] = max(worst["rel"], abs(error))
                worst["phase"] = max(worst["phase"], abs(phase))
                if abs(error) > tolerances["rel_tol"] or abs(phase) > tolerances["phase_tol"]:
                    fail(f"interval {k} channel {c}: {error:+.4f} dB, {phase:+.4f} deg")
        print(f"largest errors against the input: power {worst['power']:.4f} dB, "
              f"relative {worst['rel']:.4f} dB, phase {worst['phase']:.4f} deg")
    print(f"{len(got)} results compared with the model")
    if errors:
        print(f"FAILED: {errors} mismatches")
        return 1
    print("checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
