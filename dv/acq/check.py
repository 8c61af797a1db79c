#!/usr/bin/env python3
"""Checks acquisition bench results against the model."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import acq  # noqa: E402

# Set count of the first set after a write, relative to the count logged with the write.
# The logged set shares the clock of the write, so "the set after the write" is the next one.
FIRST_AFTER_WRITE = 1


class Failure(Exception):
    pass


def read_rows(path, width):
    rows = []
    if not path.exists():
        raise Failure(f"missing {path.name}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != width:
            raise Failure(f"{path.name}:{number}: {len(words)} fields, expected {width}")
        rows.append([int(w) for w in words])
    return rows


def check_fft(out, expect):
    if not (out / "fft_out.txt").exists():
        raise Failure("missing fft_out.txt")
    data = np.load(out / "fft_in.npz")
    lines = (out / "fft_out.txt").read_text().splitlines()
    errors = 0
    vectors = data["re"].shape[0]
    position = 0
    for v in range(vectors):
        header = lines[position].split()
        position += 1
        if header[0] != "exponent":
            raise Failure("fft_out.txt: no exponent line")
        exponent = int(header[1])
        rows = np.array([[int(w) for w in line.split()] for line in lines[position:position + acq.POINTS]])
        position += acq.POINTS
        if rows.shape != (acq.POINTS, 2):
            raise Failure(f"fft_out.txt: vector {v} has {rows.shape[0]} bins")
        re, im = data["re"][v], data["im"][v]
        ram_re, ram_im, model_exponent, shifts = acq.fft_bfp(re, im)
        model_re, model_im = acq.natural_order(ram_re, ram_im)
        mismatches = int(np.count_nonzero((rows[:, 0] != model_re) | (rows[:, 1] != model_im)))
        reference = acq.reference_spectrum(re, im)
        design = (rows[:, 0] + 1j * rows[:, 1]) * 2.0**exponent
        deviation = np.maximum(np.abs((design - reference).real), np.abs((design - reference).imag))
        bound = acq.rounding_bound(shifts, float(np.mean(np.abs(reference) ** 2)))
        peak = float(np.max(np.abs(reference))) or 1.0
        print(f"vector {v}: exponent {exponent} (model {model_exponent}, shifts {shifts}), "
              f"{mismatches} bins differ from the model, largest deviation from NumPy "
              f"{deviation.max():.1f} against a bound of {bound:.1f}, "
              f"{deviation.max() / peak:.2e} of the peak")
        if exponent != model_exponent or mismatches:
            errors += 1
        if deviation.max() > bound:
            errors += 1
    return errors


def in_half_bin(freq, carrier, cfg):
    bin_units = cfg["bin_freq"] << acq.FREQ_FRAC
    return abs(freq - carrier) <= bin_units // 2, (freq - carrier) / bin_units


def check_outcomes(out, expect):
    cfg = expect["cfg"]
    events = read_rows(out / "events.txt", 13)
    results = read_rows(out / "trial_results.txt", 5)
    found = 0
    nco_found = 0
    failures = 0
    for trial, verified, sets, carrier, nco in results:
        verified_events = [e for e in events if e[0] == trial and e[2] == acq.EV_VERIFIED]
        rejected = sum(1 for e in events if e[0] == trial and e[2] == acq.EV_REJECTED)
        if not verified or not verified_events:
            print(f"trial {trial}: nothing verified in {sets} sets ({rejected} rejected)")
            failures += 1
            continue
        event = verified_events[-1]
        ok_report, report_bins = in_half_bin(event[3], event[10], cfg)
        ok_nco, nco_bins = in_half_bin(nco, carrier, cfg)
        nco_found += ok_nco
        if ok_report and ok_nco:
            found += 1
        else:
            failures += 1
        print(f"trial {trial}: verified after {sets} sets, reported line {report_bins:+.3f} bin, "
              f"NCO {nco_bins:+.3f} bin from the carrier, {rejected} rejected, "
              f"sweep {event[8]}")
    return found, nco_found, failures, events


def replay(out, expect, models=None):
    cfg = expect["cfg"]
    sets = np.array(read_rows(out / "sets.txt", 3), dtype=np.int64)
    writes = read_rows(out / "writes.txt", 8)
    events = read_rows(out / "events.txt", 13)
    errors = 0
    for trial in range(expect.get("replay_trials", cfg["trials"])):
        trial_writes = [w for w in writes if w[0] == trial]
        trial_events = [e for e in events if e[0] == trial]
        if expect["trials"][trial].get("restart_at", -1) >= 0:
            loads = [i for i, w in enumerate(trial_writes) if w[2] == 0]
            if len(loads) < 2:
                print(f"trial {trial}: {len(loads)} load writes, a cancel and restart should give 2")
                errors += 1
            else:
                restart_set = trial_writes[loads[-1]][1]
                trial_writes = trial_writes[loads[-1]:]
                trial_events = [e for e in trial_events if e[1] >= restart_set]

        starts = {}

        def capture(i, j):
            if i >= len(trial_writes):
                raise IndexError
            if j == 0:
                begin = trial_writes[i][1] + FIRST_AFTER_WRITE + cfg["settle"]
            else:
                begin = starts[(i, j - 1)] + acq.POINTS - 1 + acq.NEXT_CAPTURE_GAP
            starts[(i, j)] = begin
            rows = sets[(sets[:, 0] >= begin) & (sets[:, 0] < begin + acq.POINTS)]
            if rows.shape[0] != acq.POINTS:
                raise IndexError
            return rows[:, 1], rows[:, 2]

        def status_freq(i):
            if i >= len(trial_writes):
                raise IndexError
            return trial_writes[i][7]

        model = acq.Sweep(cfg, capture, status_freq, len(trial_writes) + 1)
        try:
            model.run(narrow=bool(expect["trials"][trial].get("narrow")))
        except IndexError:
            pass
        if models is not None:
            models.append(model)
        errors += compare_writes(trial, model.writes, trial_writes)
        errors += compare_events(trial, model.events, trial_events)
    return errors


def compare_writes(trial, expected, seen):
    errors = 0
    for i, (want, got) in enumerate(zip(expected, seen)):
        fields = [got[2], got[3], got[4], got[5], got[6] if got[4] else 0]
        wanted = [want["mode"], want["freq_en"], want["rate_en"], want["freq"],
                  want["rate"] if want["rate_en"] else 0]
        if fields != wanted:
            print(f"trial {trial} write {i} at set {got[1]}: mode/freq_en/rate_en/freq/rate "
                  f"{fields}, model {wanted}")
            errors += 1
    if len(seen) > len(expected):
        print(f"trial {trial}: {len(seen)} writes, the model stops after {len(expected)}")
        errors += 1
    elif len(seen) + 1 < len(expected):
        print(f"trial {trial}: {len(seen)} writes, the model made {len(expected)}")
        errors += 1
    print(f"trial {trial}: {min(len(seen), len(expected))} writes compared")
    return errors


def compare_events(trial, expected, seen):
    errors = 0
    names = acq.EVENT_NAMES
    count = min(len(expected), len(seen))
    for i in range(count):
        want, got = expected[i], seen[i]
        kind = got[2]
        problems = []
        if kind != want["kind"]:
            problems.append(f"kind {names.get(kind, kind)}, model {names[want['kind']]}")
        else:
            if got[8] != want["sweep_count"]:
                problems.append(f"sweep_count {got[8]}, model {want['sweep_count']}")
            if kind == acq.EV_SWEEP_END:
                summary = [got[4], got[5], got[6]]
                if summary != [0, 0, want["peak_log2"]]:
                    problems.append(f"frac_bin/peak_bin/peak_log2 {summary}, model "
                                    f"{[0, 0, want['peak_log2']]}")
            else:
                if got[3] != want["freq"]:
                    problems.append(f"freq {got[3]}, model {want['freq']}")
                if got[4] != want["frac"]:
                    problems.append(f"frac_bin {got[4]}, model {want['frac']}")
                if want["peak_bin"] is not None and got[5] != want["peak_bin"]:
                    problems.append(f"peak_bin {got[5]}, model {want['peak_bin']}")
                if got[6] != want["peak_log2"]:
                    problems.append(f"peak_log2 {got[6]}, model {want['peak_log2']}")
                if want["line_offset"] is not None and got[7] != want["line_offset"]:
                    problems.append(f"line_offset {got[7]}, model {want['line_offset']}")
        if problems:
            print(f"trial {trial} event {i} at set {got[1]}: " + ", ".join(problems))
            errors += 1
    # A trial that ends without a verified line stops the design mid-sweep, while the
    # model runs on to the end of the writes that it was given
    ended = bool(seen) and seen[-1][2] == acq.EV_VERIFIED
    if len(seen) > len(expected) or (ended and len(seen) != len(expected)):
        print(f"trial {trial}: {len(seen)} events, model {len(expected)}")
        errors += 1
    summary = " ".join(names.get(e[2], str(e[2])) for e in seen)
    print(f"trial {trial}: events {summary}")
    return errors


def check_sweep_ends(events):
    """SWEEP_END keeps freq, line_offset and verifying, and leaves busy high."""
    errors = 0
    for before, row in zip(events, events[1:]):
        if row[2] != acq.EV_SWEEP_END:
            continue
        if row[11] != 1:
            print(f"SWEEP_END at set {row[1]}: busy low")
            errors += 1
        if before[0] != row[0]:
            continue
        if (row[3], row[7], row[12]) != (before[3], before[7], before[12]):
            print(f"SWEEP_END at set {row[1]}: freq/line_offset/verifying {row[3]} {row[7]} "
                  f"{row[12]}, held from the event before {before[3]} {before[7]} {before[12]}")
            errors += 1
    return errors


def check_no_line(test, events):
    """No candidate and sweep ends whose summary tells silence from noise."""
    errors = 0
    ends = [e for e in events if e[2] == acq.EV_SWEEP_END]
    others = [acq.EVENT_NAMES.get(e[2], e[2]) for e in events if e[2] != acq.EV_SWEEP_END]
    summaries = [e[6] for e in ends]
    print(f"{test}: {len(ends)} sweep ends with peak_log2 {summaries}, other events {others}")
    if len(ends) < 2:
        print(f"{test}: fewer than two sweep ends")
        errors += 1
    if others:
        print(f"{test}: the input must give no candidate")
        errors += 1
    if [e[8] for e in ends] != list(range(1, len(ends) + 1)):
        print(f"{test}: sweep_count does not count up from 1")
        errors += 1
    if any(e[12] for e in ends):
        print(f"{test}: verifying high at a sweep end")
        errors += 1
    silent = test != "noise_only"
    if silent and any(summaries):
        print(f"{test}: a silent input must report peak_log2 0 at every sweep end")
        errors += 1
    if not silent and not all(summaries):
        print(f"{test}: noise alone must report a positive peak_log2 at every sweep end")
        errors += 1
    return errors


def check_edge(test, expect, events):
    """First decision on a synthetic spectrum at the edge of a rule."""
    edge = expect["edge"]
    candidates = [e for e in events if e[2] == acq.EV_CANDIDATE]
    print(f"{test}: model window {edge['centre']} with W {edge['window']}"
          + (f", H {edge['guard']}, line_ratio {edge['ratio']}" if "guard" in edge else "")
          + (f", metric {edge['metric']}" if "metric" in edge else "")
          + f"; {len(candidates)} candidates in {len(events)} events")
    if not edge["candidate"]:
        if candidates:
            print(f"{test}: a window on the edge of the rule must not give a candidate")
            return 1
        return 0
    if not events or events[0][2] != acq.EV_CANDIDATE or events[0][5] != edge["centre"]:
        print(f"{test}: the first event must be the candidate at bin {edge['centre']}")
        return 1
    return 0


def check_sideband_rank(test, events, model):
    """Event order of a two-line sideband search and the line that the power key hands over."""
    errors = 0
    names = acq.EVENT_NAMES
    order = [acq.EV_CANDIDATE, acq.EV_LINE_HELD, acq.EV_SIDE_CANDIDATE, acq.EV_LINE_HELD,
             acq.EV_VERIFIED]
    seen = [e[2] for e in events]
    wanted = [e["kind"] for e in model.events]
    print(f"{test}: events " + " ".join(names.get(k, str(k)) for k in seen))
    if wanted != order:
        print(f"{test}: the model gives " + " ".join(names.get(k, str(k)) for k in wanted)
              + ", so the case does not hold two lines")
        return 1
    if seen != order:
        print(f"{test}: events differ from the model's " + " ".join(names[k] for k in order))
        errors += 1

    held = [e for e in model.events if e["kind"] == acq.EV_LINE_HELD]
    first, second = held
    print(f"{test}: model lines at offsets {first['line_offset']} and {second['line_offset']}, "
          f"metrics {first['peak_log2']} and {second['peak_log2']}, power keys "
          f"{first['power']} and {second['power']}")
    if test == "sideband_power":
        # the later, stronger line must win on power although its metric is lower
        if not (second["power"] > first["power"] and second["peak_log2"] < first["peak_log2"]):
            print(f"{test}: the lines do not set power against metric")
            errors += 1
        keep = second
    else:
        if not (second["power"] == first["power"] and second["peak_log2"] > first["peak_log2"]):
            print(f"{test}: the power keys do not tie with the later line ahead on metric")
            errors += 1
        keep = first
    if model.events[-1]["line_offset"] != keep["line_offset"]:
        print(f"{test}: the model hands over offset {model.events[-1]['line_offset']}, "
              f"not {keep['line_offset']}")
        errors += 1
    handed = [e for e in events if e[2] == acq.EV_VERIFIED]
    if not handed or handed[-1][7] != keep["line_offset"]:
        got = handed[-1][7] if handed else None
        print(f"{test}: VERIFIED at line offset {got}, the model keeps {keep['line_offset']}")
        errors += 1
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    expect = json.loads((out / "expect.json").read_text())
    cfg = expect["cfg"]

    try:
        if opts.test == "fft_numpy":
            errors = check_fft(out, expect)
            print(f"{opts.test}: {errors} errors")
            return 1 if errors else 0

        found, nco_found, failures, events = check_outcomes(out, expect)
        errors = 0
        if opts.test in ("stat40", "stat40_1m"):
            trials = cfg["trials"]
            required = expect["required"]
            print(f"STAT found within half a bin: {found} of {trials} (required {required}); "
                  f"NCO left within half a bin: {nco_found} of {trials}; "
                  f"40 dB-Hz, loop rate {600e6 / cfg['ratio']:.0f} SPS, N = {cfg['n_spectra_m1'] + 1}, "
                  f"verification N = {cfg['n_verify_m1'] + 1}, window 2M+1 = {2 * cfg['window_half'] + 1}, "
                  f"in-band bins {cfg['inband_lo']}..{cfg['inband_hi']}, step {cfg['step_bins']} bins, "
                  f"{cfg['span_steps']} steps each side, line_ratio {cfg['line_ratio'] / 256:.2f}, "
                  f"guard_gap {cfg['guard_gap']}, guard_bins {cfg['guard_bins']}")
            if found < required:
                errors += 1
        elif failures and not any("no_line" in t or "block" in t for t in expect["trials"]):
            errors += failures

        errors += check_sweep_ends(events)
        if any("no_line" in t for t in expect["trials"]):
            errors += check_no_line(opts.test, events)
        if "edge" in expect:
            errors += check_edge(opts.test, expect, events)

        if opts.test == "hump_exclusion":
            rejected = [e for e in events if e[2] == acq.EV_REJECTED]
            print(f"hump: {len(rejected)} candidates rejected before the beacon")
            if not rejected:
                print("hump: the hump never won a step, so the exclusion path was not exercised")
                errors += 1

        if opts.test == "doppler_ramp":
            verified = [e for e in events if e[2] == acq.EV_VERIFIED]
            if verified:
                print(f"doppler_ramp: verified in sweep {verified[-1][8]}")

        if expect.get("replay"):
            models = []
            errors += replay(out, expect, models)
            if opts.test in ("sideband_power", "sideband_tie"):
                errors += check_sideband_rank(opts.test, events, models[0])
    except Failure as problem:
        print(f"{opts.test}: {problem}")
        return 1
    print(f"{opts.test}: {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
