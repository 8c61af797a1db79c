#!/usr/bin/env python3
"""Decimation-chain checks on the captured sets: flags and tone responses."""

import argparse
import ast
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import decim as dc  # noqa: E402
from mbt_model import signals as sg  # noqa: E402

STAGE_BITS = {dc.FLAG_COMP_FIR: "comp_fir", dc.FLAG_HALFBAND1: "halfband1",
              dc.FLAG_HALFBAND: "halfband", dc.FLAG_PROG_FIR: "prog_fir"}
FRONT_MASK = 0x07
EARLY_SETS = 2
RESPONSE_ABS_TOL = 1e-5
PASSBAND_DB_TOL = 0.001

# Stage latencies (lane 7 in to lane 0 out), output lane spacing, set output
COMP_LATENCY = 13
COMP_SPACING = 3
HALFBAND_LATENCY = 14
HALFBAND_SPACING = 6
HALFBAND_PASS = 49
SET_LATENCY = 260

failures = []


def fail(message):
    failures.append(message)
    print(f"FAIL: {message}")


def read_sets(path):
    sets = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 11:
                raise ValueError(f"{path.name}:{number}: {line.strip()!r}")
            sets.append({
                "cycle": int(words[0]),
                "index": int(words[1], 16),
                "flags": int(words[2], 16),
                "lanes": [sg.to_signed(int(w, 16), 24) for w in words[3:]],
            })
    return sets


def check_flags(sets, model):
    run_sets = model["run_sets"]
    if len(sets) != sum(run_sets):
        fail(f"{len(sets)} sets captured, {sum(run_sets)} expected")
        return
    cycles = [s["cycle"] for s in sets]

    # Front-end pulses: reported in the first set whose valid clock is t + 2 or later
    expect_front = [0] * len(sets)
    for clock, bits in model["sat"]:
        later = [i for i, c in enumerate(cycles) if c >= clock + 2]
        if later:
            expect_front[later[0]] |= bits & FRONT_MASK
    for i, s in enumerate(sets):
        if s["flags"] & FRONT_MASK != expect_front[i]:
            fail(f"set {i} (cycle {s['cycle']}): front-end flags {s['flags'] & FRONT_MASK:x}, "
                 f"expected {expect_front[i]:x}")
        if s["flags"] & 0x80:
            fail(f"set {i}: agc flag raised by the chain")

    # Stage flags: an event belonging to set e is reported in one of the sets
    # e - 2 .. e, and every reported flag has such an event.
    start = 0
    for run, count in enumerate(run_sets):
        events = model["events"].get(run, {})
        for bit, name in STAGE_BITS.items():
            belongs = [e for e in events.get(bit, [])]
            flagged = [i for i in range(count) if sets[start + i]["flags"] >> bit & 1]
            for e in belongs:
                if e < count and not any(e - EARLY_SETS <= f <= e for f in flagged):
                    fail(f"run {run}: {name} saturation of set {e} not reported")
            for f in flagged:
                explained = any(f <= e <= f + EARLY_SETS for e in belongs)
                carried = f == 0 and run > 0 and any(
                    e >= run_sets[run - 1] - EARLY_SETS
                    for e in model["events"].get(run - 1, {}).get(bit, []))
                if not explained and not carried:
                    fail(f"run {run}: set {f} reports {name} saturation without a cause")
            print(f"{name}: run {run}, {len(belongs)} saturated sets in the model, "
                  f"{len(flagged)} sets flagged")
        start += count


def output_instants(sets, hb_count, fir_decim):
    """Input instant of the newest sample behind each output set."""
    hb, d = dc.effective(hb_count, fir_decim)
    n = np.arange(sets) * d + d - 1
    for _ in range(hb + 1):
        n = 2 * n + 1
    return n


def input_completions(path):
    """Clock of the lane 7 that completes each chain input instant, per run."""
    runs = [[]]
    clock = 0
    staged = set()
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            clock += int(words[0])
            kind = int(words[1])
            if kind in (dc.KIND_FLUSH, dc.KIND_RESET):
                runs.append([])
                staged = set()
                if kind == dc.KIND_RESET:
                    clock += int(words[3], 16)
            elif kind == dc.KIND_SAMPLE:
                lane = int(words[2], 16)
                staged.add(lane)
                if lane == dc.LANES - 1:
                    if len(staged) == dc.LANES:
                        runs[-1].append(clock)
                    staged = set()
            clock += 1
    return runs


def check_latency(sets, model, out):
    """set_o.valid against the lane 7 behind each set, from the stage latencies.

    With H = 0 or 1 every stage runs on its own, so the latency is exact. The
    engine of halfbands 2 to 6 adds up to one pass per halfband waiting ahead
    of the one in question, so with H of 2 or more only bounds are checked.
    """
    info = model["info"]
    hb, d = dc.effective(info["hb_count"], info["fir_decim"])
    exact = COMP_LATENCY + 7 * COMP_SPACING
    exact += hb * (HALFBAND_LATENCY + 7 * HALFBAND_SPACING)
    exact += SET_LATENCY
    slack = HALFBAND_PASS * sum(stage - 1 for stage in range(2, hb + 1))
    completions = input_completions(out / "lane_in.txt")
    start = 0
    seen = []
    for run, count in enumerate(model["run_sets"]):
        instants = output_instants(count, info["hb_count"], info["fir_decim"])
        for m in range(count):
            if instants[m] >= len(completions[run]):
                fail(f"run {run}: set {m} has no complete input instant {instants[m]}")
                return
            seen.append(sets[start + m]["cycle"] - completions[run][instants[m]])
        start += count
    if not seen:
        return
    low, high = min(seen), max(seen)
    print(f"LATENCY H {hb} D {d}: lane 7 in to set_o.valid {low} to {high} clocks over "
          f"{len(seen)} sets, specification {exact}" + (f" to {exact + slack}" if slack else ""))
    if low < exact or high > exact + slack:
        fail(f"set latency {low} to {high} clocks outside {exact} to {exact + slack}")


def check_response(sets, info, coef):
    ratio = info["ratio"]
    rate = 600e6 / ratio
    hb_count, fir_decim = info["hb_count"], info["fir_decim"]
    amplitude = info["amplitude"]
    lanes = np.array([s["lanes"] for s in sets], dtype=np.float64)
    instants = output_instants(len(sets), hb_count, fir_decim)
    keep = slice(len(sets) // 2, len(sets))
    expected = dc.chain_response(info["frequencies"], ratio, hb_count, fir_decim, coef)
    for channel, f in enumerate(info["frequencies"]):
        y = lanes[keep, 2 * channel] + 1j * lanes[keep, 2 * channel + 1]
        reference = np.exp(2j * np.pi * f / rate * instants[keep])
        measured = np.mean(y * np.conj(reference)) / amplitude
        error = abs(measured - expected[channel])
        measured_db = 20 * np.log10(max(abs(measured), 1e-12))
        expected_db = 20 * np.log10(max(abs(expected[channel]), 1e-12))
        print(f"RESPONSE H {hb_count} D {fir_decim} R {ratio}: {f / 1e6:+.5f} MHz "
              f"({f / rate:+.4f} of input rate): measured {measured_db:+.5f} dB, "
              f"scipy.signal {expected_db:+.5f} dB, complex difference {error:.2e}")
        if error > RESPONSE_ABS_TOL:
            fail(f"channel {channel}: gain differs from scipy.signal by {error:.2e}")
        if abs(expected[channel]) > 0.5 and abs(measured_db - expected_db) > PASSBAND_DB_TOL:
            fail(f"channel {channel}: passband gain off by {measured_db - expected_db:.5f} dB")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    try:
        model = ast.literal_eval((out / "model.txt").read_text())
        sets = read_sets(out / "set_out.txt")
        check_flags(sets, model)
        if len(sets) == sum(model["run_sets"]):
            check_latency(sets, model, out)
        info = model["info"]
        if info.get("response"):
            check_response(sets, info, model["coef"])
        if "saturate" in info:
            bit = {"comp": dc.FLAG_COMP_FIR, "halfband1": dc.FLAG_HALFBAND1,
                   "halfband": dc.FLAG_HALFBAND, "prog": dc.FLAG_PROG_FIR}[info["saturate"]]
            events = model["events"][0]
            if not events.get(bit):
                fail(f"the stimulus does not saturate {info['saturate']} in the model")
            others = [STAGE_BITS[b] for b, e in events.items() if e and b != bit]
            if others:
                fail(f"the stimulus also saturates {others} in the model")
            if not any(s["flags"] >> bit & 1 for s in sets):
                fail(f"no set reports the {info['saturate']} saturation")
    except (OSError, ValueError, SyntaxError) as error:
        fail(f"capture unreadable: {error}")
    if failures:
        print(f"{opts.test}: {len(failures)} check(s) failed")
        return 1
    print(f"{opts.test}: checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
