#!/usr/bin/env python3
"""Compares the bench logs with the formulas of the symbol-synchronization page."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np
from scipy.signal import lfilter

sys.path.insert(0, str(Path(__file__).resolve().parent))
from stim import ALPHA, E_TABLE, TARGET, TESTS  # noqa: E402


def rhe(value, shift):
    if shift == 0:
        return value
    q = value >> shift
    r = value - (q << shift)
    half = 1 << (shift - 1)
    if r > half or (r == half and (q & 1)):
        q += 1
    return q


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value)), not (-top - 1 <= value <= top)


def agc_apply(x, gain):
    gm = E_TABLE[gain & 0xFF]
    gs = gain >> 8
    return sat(rhe(int(x) * gm << (gs + 8), 33), 16)


def mf_model(x, taps):
    h = np.array(taps + taps[-2::-1], dtype=float)
    acc = lfilter(h, [1.0], np.asarray(x, dtype=float))
    return [sat(rhe(int(v), 17), 16) for v in acc]


def be_differences(re, im, be_re, be_im):
    sums = [lfilter(np.array(c, float), [1.0], np.asarray(x, float))
            for c in (be_re, be_im) for x in (re, im)]
    d = []
    for n in range(3, len(re), 4):
        a_re, a_im, b_re, b_im = (sat(rhe(int(s[n]), 17), 16)[0] for s in sums)
        d.append(a_im * b_re - a_re * b_im)
    return d


def be_model(re, im, be_re, be_im, block_log2):
    d = be_differences(re, im, be_re, be_im)
    errors = []
    size = 1 << block_log2
    for start in range(0, len(d) - size + 1, size):
        total = sum(d[start:start + size])
        errors.append(sat((total + (1 << (block_log2 + 7))) >> (block_log2 + 8), 24)[0])
    return errors


def segments(count, clears):
    """Sample ranges between the clears; a clear after sample n starts a range at n + 1."""
    starts = [0] + [n + 1 for n in clears]
    ends = [n + 1 for n in clears] + [count]
    return list(zip(starts, ends))


def upper_half_left(re, im, be_re, be_im, block_log2, span):
    """Whether a clear at the end of the span aborts a block sum whose upper 24 bits are not zero.

    The outputs of the last four samples may still be in the unit at the clear,
    so the sum counts both with and without them.
    """
    d = be_differences(re[span[0]:span[1]], im[span[0]:span[1]], be_re, be_im)
    size = 1 << block_log2
    partial = d[len(d) // size * size:]
    done = d[len(d) // size * size:(span[1] - span[0] - 4) // 4]
    return all(not 0 <= sum(p) < 1 << 24 for p in (partial, done)) and len(done) > 0


def farrow(x, mu):
    v3 = -x[0] + 3 * x[1] - 3 * x[2] + x[3]
    v2 = 3 * x[0] - 6 * x[1] + 3 * x[2]
    v1 = -2 * x[0] - 3 * x[1] + 6 * x[2] - x[3]
    v0 = 6 * x[1]
    t2 = v2 + ((mu * v3) >> 16)
    t1 = v1 + ((mu * t2) >> 16)
    y = v0 + ((mu * t1) >> 16)
    return sat(rhe(y * 43691, 18), 16)[0]


def open_loop_interpolants(mf, step, recip):
    eta = 0
    out = []
    history = [(0, 0)] * 3
    for sample in mf:
        history = history[-3:] + [sample]
        if eta < step:
            mu = min(65535, ((eta >> 8) * recip) >> 29)
            re = farrow([h[0] for h in history], mu)
            im = farrow([h[1] for h in history], mu)
            out.append((re, im))
        eta = (eta - step) % 2**32
    return out


def read_rows(path):
    text = path.read_text().split("\n")
    return [[int(v) for v in line.split()] for line in text if line.strip()]


def compare(name, got, want, failures):
    if len(got) != len(want):
        failures.append(f"{name}: {len(got)} values, model {len(want)}")
    bad = [i for i, (g, w) in enumerate(zip(got, want)) if g != w]
    if bad:
        i = bad[0]
        failures.append(f"{name}: {len(bad)} mismatches, first at {i}: {got[i]} against {want[i]}")
    print(f"{name}: {min(len(got), len(want))} compared, {len(bad)} mismatches")


def check_open_loop(test, out, settings, failures):
    inputs = read_rows(out / "input.txt")
    coefs = read_rows(out / "coefs.txt")
    mf_taps = [c[0] for c in coefs[:33]]
    be_re = [c[0] for c in coefs[33:]]
    be_im = [c[1] for c in coefs[33:]]
    # A clear loads gain_init, and reset leaves the gain at 0
    gain = settings["gain_init"] if TESTS[test].get("clear", True) else 0

    agc = [(agc_apply(r, gain), agc_apply(i, gain)) for r, i in inputs]
    agc_values = [(a[0][0], a[1][0]) for a in agc]
    agc_sats = [int(a[0][1] or a[1][1]) for a in agc]
    got = read_rows(out / "agc_out.txt")
    compare("AGC output", [tuple(g[:2]) for g in got], agc_values, failures)
    compare("AGC saturation", [g[2] for g in got], agc_sats, failures)
    if sum(agc_sats) == 0:
        failures.append("AGC saturation never exercised")

    # A clear between samples empties every history, so each span between
    # clears is modelled from zero
    re = [a[0] for a in agc_values]
    im = [a[1] for a in agc_values]
    clears_path = out / "clears.txt"
    clears = [row[0] for row in read_rows(clears_path)] if clears_path.exists() else []
    spans = segments(len(re), clears)
    mf_re, mf_im = [], []
    errors = []
    for first, last in spans:
        mf_re += mf_model(re[first:last], mf_taps)
        mf_im += mf_model(im[first:last], mf_taps)
        errors += be_model(re[first:last], im[first:last], be_re, be_im, settings["be_block_log2"])
    mf = [(a[0], b[0]) for a, b in zip(mf_re, mf_im)]
    got = read_rows(out / "mf_out.txt")
    # The output of the sample before a clear is in the filter at the clear.
    # It still leaves, but the page gives no value for it.
    keep = [n for n in range(len(got)) if n not in set(clears)]
    if len(got) != len(mf):
        failures.append(f"matched filter: {len(got)} outputs, model {len(mf)}")
    compare("matched filter", [tuple(got[n][:2]) for n in keep if n < len(mf)],
            [mf[n] for n in keep if n < len(got)], failures)
    compare("matched-filter saturation", [got[n][2] for n in keep if n < len(mf)],
            [int(mf_re[n][1] or mf_im[n][1]) for n in keep if n < len(got)], failures)

    got = [g[0] for g in read_rows(out / "be_out.txt")]
    compare("band-edge error", got, errors, failures)
    if clears:
        hits = sum(upper_half_left(re, im, be_re, be_im, settings["be_block_log2"], span)
                   for span in spans[:-1])
        print(f"clears inside a block sum whose upper half is not zero: {hits} of {len(clears)}")
        if hits == 0:
            failures.append("no clear came inside a block sum whose upper half is not zero")
        # The timing unit takes the matched-filter output still in flight at a
        # clear as its first sample after it, which the span model leaves out
        print("interpolants not compared across clears")
        return

    interp = open_loop_interpolants(mf, settings["step"], settings["step_recip"])
    got = read_rows(out / "interp_out.txt")
    compare("interpolants", [tuple(g[1:3]) for g in got], interp, failures)
    compare("on-time flags", [g[0] for g in got], [1 - (i % 2) for i in range(len(interp))],
            failures)


def check_gardner(out, failures):
    """Gardner errors from the interpolants as the page defines them"""
    expected = []
    all_ones = 0
    previous = middle = None
    for kind, re, im in read_rows(out / "gardner_in.txt"):
        if kind == 2:
            previous = middle = None
        elif kind == 0:
            middle = (re, im) if previous is not None else None
        else:
            if previous is not None and middle is not None:
                raw = middle[0] * (re - previous[0]) + middle[1] * (im - previous[1])
                all_ones += (raw & 1023) == 1023
                expected.append(raw >> 10)
            previous = (re, im)
            middle = None
    got = [row[0] for row in read_rows(out / "gardner_out.txt")]
    compare("Gardner errors", got, expected, failures)
    print(f"Gardner errors whose dropped bits are all ones: {all_ones}")
    if all_ones < 500:
        failures.append(f"only {all_ones} errors with the dropped bits all ones")


def check_closed_loop(test, out, settings, failures):
    spec = TESTS[test]
    sps = spec["sps"]
    step = settings["step"]
    rows = read_rows(out / "interp_out.txt")
    on_time = np.array([r[1] + 1j * r[2] for r in rows if r[0] == 1])
    offsets = np.array([r[3] for r in rows if r[0] == 1])
    symbols = len(on_time)
    tail = slice(symbols - 500, symbols)

    expected = spec["ppm"] * 1e-6 * step
    measured = offsets[tail].mean()
    ppm = measured / step * 1e6
    print(f"rate offset: {ppm:.1f} ppm over the last 500 symbols, expected {spec['ppm']:.1f}")
    if abs(measured - expected) > 0.15 * expected:
        failures.append(f"rate offset {ppm:.1f} ppm, expected {spec['ppm']:.1f} ppm +-15%")

    # QPSK on-time points: the spread of |re| and |im| against their mean
    points = np.concatenate([np.abs(on_time[tail].real), np.abs(on_time[tail].imag)])
    evm = points.std() / points.mean()
    print(f"on-time spread: {20 * np.log10(evm):.1f} dB (limit -20 dB)")
    if evm > 0.1:
        failures.append(f"on-time spread {20 * np.log10(evm):.1f} dB above -20 dB")

    # AGC: block power of the matched filter near the target, and the gain
    # near the value that the input level calls for
    mf = np.array(read_rows(out / "mf_out.txt"))
    power = np.log2(np.mean(mf[-2000:, 0].astype(float) ** 2 + mf[-2000:, 1].astype(float) ** 2))
    print(f"matched-filter power: {power:.3f} log2, target {TARGET / 256:.3f}")
    if abs(power - TARGET / 256) > 0.25:
        failures.append(f"matched-filter power {power:.3f}, target {TARGET / 256:.3f} +-0.25")
    inputs = np.array(read_rows(out / "input.txt"), dtype=float)
    coefs = read_rows(out / "coefs.txt")
    taps = np.array([c[0] for c in coefs[:33]] + [c[0] for c in coefs[:32]][::-1], float) / 2**17
    unity = [lfilter(taps, [1.0], inputs[:, k] / 256) for k in (0, 1)]
    p0 = np.log2(np.mean(unity[0][-4000:] ** 2 + unity[1][-4000:] ** 2))
    want_gain = (TARGET / 256 - p0) / 2
    summary = dict(line.split() for line in (out / "summary.txt").read_text().splitlines())
    gain = int(summary["gain"]) / 256
    print(f"AGC gain: {gain:.3f}, model {want_gain:.3f}")
    if abs(gain - want_gain) > 0.125:
        failures.append(f"AGC gain {gain:.3f}, model {want_gain:.3f} +-0.125")
    late_slips = int(summary["slips"])
    print(f"slip pulses: {late_slips}, symbols {symbols}, samples {len(mf)} at {sps} sps")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    failures = []
    if args.test == "gardner_exact":
        check_gardner(out, failures)
        for failure in failures:
            print("FAIL", failure)
        sys.exit(1 if failures else 0)
    settings = json.loads((out / "settings.json").read_text())
    if TESTS[args.test]["closed"]:
        check_closed_loop(args.test, out, settings, failures)
    else:
        check_open_loop(args.test, out, settings, failures)
    for failure in failures:
        print("FAIL", failure)
    if failures:
        sys.exit(1)
    print(f"{args.test}: pass, roll-off {ALPHA}")


if __name__ == "__main__":
    main()
