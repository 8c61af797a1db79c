#!/usr/bin/env python3
"""Front-end checks on the captured outputs: phase, status, flags and spurs."""

import argparse
import ast
import sys
from pathlib import Path

import numpy as np
from scipy.signal import windows

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import nco  # noqa: E402
from mbt_model import signals as sg  # noqa: E402

SPUR_TARGET_DBC = -110.0
KAISER_BETA = 30.0
CARRIER_GUARD_BINS = 16
IDLE_BEFORE_CLOCK_0 = 4
SAT_MIXER = 0
SAT_COMB = 1
SAT_GAIN = 2

failures = []


def fail(message):
    failures.append(message)
    print(f"FAIL: {message}")


def read_columns(path, columns):
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != columns:
                raise ValueError(f"{path.name}:{number}: {line.strip()!r}")
            rows.append(words)
    return rows


def spur_dbc(z, guard=CARRIER_GUARD_BINS, window=True):
    """Largest spur relative to the carrier, windowed FFT, carrier lobe excluded."""
    n = len(z)
    spectrum = np.abs(np.fft.fft(z * windows.kaiser(n, KAISER_BETA) if window else z))
    if np.isrealobj(z):
        # One-sided levels: a real tone splits into two halves but DC and fs/2 do not
        spectrum[1 : (n + 1) // 2] *= 2
        spectrum[n // 2 + 1 :] = 0
    carrier = int(np.argmax(spectrum))
    keep = np.ones(n, dtype=bool)
    keep[(carrier + np.arange(-guard, guard + 1)) % n] = False
    spur = int(np.argmax(np.where(keep, spectrum, 0)))
    level = 20 * np.log10(spectrum[spur] / spectrum[carrier])
    return level, carrier, spur


def check_phase(out, model, clocks):
    rows = read_columns(out / "phase_out.txt", 2)
    if not rows:
        return None
    theta = model["theta"]
    restarts = [int(start) for start in model["starts"] if start > 0] + [-IDLE_BEFORE_CLOCK_0]
    errors = 0
    checked = 0
    for cycle_text, value_text in rows:
        cycle = int(cycle_text)
        source = cycle - nco.PHASE_OUT_DELAY
        if source >= clocks:
            continue
        # No value is specified while the sample behind it was still in reset
        if any(start <= cycle < start + nco.PHASE_OUT_DELAY for start in restarts):
            continue
        expect = int(theta[source]) if source >= 0 else int(model["theta_before"])
        checked += 1
        if int(value_text, 16) != expect:
            if errors < 10:
                fail(f"nco_phase_o in cycle {cycle} is {value_text}, expected {expect:012x}")
            errors += 1
    print(f"nco_phase_o: {checked} cycles compared, {errors} differ")
    if errors:
        fail(f"{errors} phase mismatches")
    if checked == 0:
        fail("no phase compared")
    return rows


def check_status(out, model, clocks, dumped):
    rows = read_columns(out / "status_out.txt", 5)
    freq = model["freq"]
    rate = model["rate"]
    errors = 0
    checked = 0
    hits = []
    gaps = []
    for cycle_text, freq_text, rate_text, hit_text, gap_text in rows:
        cycle = int(cycle_text)
        if hit_text == "1":
            hits.append(cycle)
        if gap_text == "1":
            gaps.append(cycle)
        source = cycle - nco.STATUS_DELAY
        if not dumped or source >= clocks:
            continue
        expect_freq = int(freq[source]) if source >= 0 else 0
        expect_rate = int(rate[source]) if source >= 0 else 0
        checked += 1
        if int(freq_text, 16) != expect_freq or int(rate_text, 16) != expect_rate:
            if errors < 10:
                fail(f"nco_status_o in cycle {cycle} is freq {freq_text} rate {rate_text}, "
                     f"expected {expect_freq:016x} {expect_rate:08x}")
            errors += 1
    if dumped:
        print(f"nco_status_o: {checked} cycles compared, {errors} differ")
        if errors:
            fail(f"{errors} status mismatches")

    expect_hits = [int(c) for c in model["clamp_hits"] if c < clocks]
    seen_hits = [c for c in hits if c < clocks]
    print(f"clamp_hit: expected in cycles {expect_hits}, seen in {seen_hits}")
    if seen_hits != expect_hits:
        fail("clamp_hit pulses differ from the model")

    # Idle clocks between reset release and clock 0 pulse in cycles 0 and 1
    expect_gaps = sorted({0, 1} | {int(c) for c in model["gap_pulses"] if c < clocks})
    seen_gaps = sorted(c for c in gaps if c < clocks)
    print(f"valid_gap: {len(expect_gaps)} pulses expected, {len(seen_gaps)} seen")
    if seen_gaps != expect_gaps:
        missing = sorted(set(expect_gaps) - set(seen_gaps))[:10]
        extra = sorted(set(seen_gaps) - set(expect_gaps))[:10]
        fail(f"valid_gap pulses differ: missing {missing}, unexpected {extra}")


def check_sat(out, model):
    rows = read_columns(out / "sat_out.txt", 2)
    pulses = {SAT_MIXER: [], SAT_COMB: [], SAT_GAIN: []}
    for cycle_text, flags_text in rows:
        flags = int(flags_text, 16)
        if flags & ~0x7:
            fail(f"sat_o bits outside the front end in cycle {cycle_text}: {flags_text}")
        for bit in pulses:
            if flags >> bit & 1:
                pulses[bit].append(int(cycle_text))
    clocks = model["lane_clock"]
    for bit, name, expected in ((SAT_COMB, "cic_comb", model["comb_sat"]),
                                (SAT_GAIN, "cic_gain", model["gain_sat"])):
        events = clocks[expected]
        seen = np.array(pulses[bit], dtype=np.int64)
        print(f"sat_o.{name}: {len(events)} saturated lane samples in the model, "
              f"{len(seen)} pulse clocks")
        # Each saturated lane sample has a pulse close to its lane_o clock, and
        # each pulse is close to one, since the pulse timing is not specified.
        unexplained = [c for c in seen if not np.any(np.abs(events - c) <= 40)]
        unflagged = [c for c in events if not np.any(np.abs(seen - c) <= 40)]
        if unexplained:
            fail(f"sat_o.{name} pulses without a saturating sample: {unexplained[:10]}")
        if unflagged:
            fail(f"saturated {name} samples without a pulse near lane clocks {unflagged[:10]}")
    if pulses[SAT_MIXER] or np.any(model["mixer_sat"]):
        fail(f"sat_o.mixer raised in {pulses[SAT_MIXER][:10]}, which the specification excludes")
    return pulses


def read_probe(out, phase_rows):
    """Sine unit outputs on nco_phase_o, compared with the model. Returns (cycles, cos, nsin)."""
    rows = read_columns(out / "probe_out.txt", 2)
    if not rows or phase_rows is None:
        fail("no probe or phase capture for the spur test")
        return None
    count = min(len(rows), len(phase_rows))
    cycles = np.array([int(p[0]) for p in phase_rows[:count]], dtype=np.int64)
    theta = np.array([int(p[1], 16) for p in phase_rows[:count]], dtype=np.uint64)
    cos = np.array([sg.to_signed(int(r[0], 16), nco.SINE_W) for r in rows[:count]], dtype=np.int64)
    nsin = np.array([sg.to_signed(int(r[1], 16), nco.SINE_W) for r in rows[:count]], dtype=np.int64)
    expect_cos, expect_nsin = nco.sincos(theta)
    differ = int(np.count_nonzero((cos != expect_cos) | (nsin != expect_nsin)))
    print(f"sine unit: {count} phases compared with the model, {differ} differ")
    if differ:
        first = int(np.nonzero((cos != expect_cos) | (nsin != expect_nsin))[0][0])
        fail(f"sine unit differs at phase {int(theta[first]):012x}: "
             f"({cos[first]}, {nsin[first]}), expected ({expect_cos[first]}, {expect_nsin[first]})")
    return cycles, cos, nsin


def check_probe(out, phase_rows, frequency, phase_word):
    probe = read_probe(out, phase_rows)
    if probe is None:
        return
    _cycles, cos, nsin = probe
    count = len(cos)
    points = 65536
    if count < points + 16:
        fail(f"only {count} probe samples, {points + 16} needed")
        return
    z = cos[16 : 16 + points] + 1j * nsin[16 : 16 + points]
    level, carrier, spur = spur_dbc(z)
    real_level, _, _ = spur_dbc(cos[16 : 16 + points].astype(np.float64))
    print(f"SPUR NCO {frequency / 1e6:.6f} MHz phase word {phase_word:06x}: "
          f"{level:.1f} dBc complex "
          f"(carrier bin {carrier}, spur bin {spur}), {real_level:.1f} dBc cosine alone, "
          f"{points}-point FFT, Kaiser {KAISER_BETA:g}, target {SPUR_TARGET_DBC:.0f} dBc")
    if max(level, real_level) > SPUR_TARGET_DBC:
        fail(f"NCO spur {max(level, real_level):.1f} dBc is above the {SPUR_TARGET_DBC:.0f} dBc target")


SEARCH_POINTS = 960
SEARCH_SKIP = 16


def check_search(out, phase_rows, info):
    """Spur of every phase word of a short-period tone, one rectangular FFT each.

    The segment holds a whole number of periods, so every line falls on a bin.
    """
    probe = read_probe(out, phase_rows)
    if probe is None:
        return
    cycles, cos, nsin = probe
    period = info["period"]
    hold = info["hold"]
    if SEARCH_POINTS % period:
        fail(f"{SEARCH_POINTS} points do not hold whole periods of {period}")
        return
    source = cycles - nco.PHASE_OUT_DELAY
    worst = {"complex": (-999.0, 0), "cosine": (-999.0, 0)}
    for k, word in enumerate(info["words"]):
        first = k * hold + SEARCH_SKIP
        index = np.searchsorted(source, first)
        end = index + SEARCH_POINTS
        if end > len(source) or source[end - 1] != first + SEARCH_POINTS - 1:
            fail(f"phase word {word:06x}: probe samples missing")
            continue
        part = slice(index, index + SEARCH_POINTS)
        pair, _, _ = spur_dbc(cos[part] + 1j * nsin[part], guard=0, window=False)
        alone, _, _ = spur_dbc(cos[part].astype(np.float64), guard=0, window=False)
        for name, level in (("complex", pair), ("cosine", alone)):
            if level > worst[name][0]:
                worst[name] = (level, word)
    for name, (level, word) in worst.items():
        print(f"SPUR SEARCH fs/{period} {name}: worst {level:.1f} dBc at phase word {word:06x} "
              f"over {len(info['words'])} words, {SEARCH_POINTS}-point FFT, "
              f"target {SPUR_TARGET_DBC:.0f} dBc")
        if level > SPUR_TARGET_DBC:
            fail(f"fs/{period} {name} spur {level:.1f} dBc at phase word {word:06x} is above the "
                 f"{SPUR_TARGET_DBC:.0f} dBc target")


def check_cic_spur(out, frequency, phase_word):
    rows = read_columns(out / "lane_out.txt", 3)
    lanes = {}
    for _cycle, lane, data in rows:
        lanes.setdefault(int(lane), []).append(sg.to_signed(int(data, 16), 24))
    points = 8192
    skip = 16
    for channel in range(4):
        i_data = np.array(lanes.get(2 * channel, []), dtype=np.float64)
        q_data = np.array(lanes.get(2 * channel + 1, []), dtype=np.float64)
        if min(len(i_data), len(q_data)) < skip + points:
            fail(f"channel {channel}: only {len(i_data)} outputs")
            continue
        z = i_data[skip : skip + points] + 1j * q_data[skip : skip + points]
        level, carrier, spur = spur_dbc(z)
        peak = np.abs(z).max() / 2**23
        print(f"SPUR through CIC R = 16, channel {channel}, NCO {frequency / 1e6:.6f} MHz "
              f"phase word {phase_word:06x}: "
              f"{level:.1f} dBc (carrier bin {carrier}, spur bin {spur}, peak {peak:.3f} FS), "
              f"{points}-point FFT at 37.5 MS/s, target {SPUR_TARGET_DBC:.0f} dBc")
        if level > SPUR_TARGET_DBC:
            fail(f"channel {channel}: spur {level:.1f} dBc above target")


def check_saturation_reach(model):
    data = model["lane_data"]
    comb = model["comb_sat"]
    gain = model["gain_sat"]
    reached = {"cic_comb": np.any(comb), "cic_gain high": np.any(gain & (data > 0)),
               "cic_gain low": np.any(gain & (data < 0))}
    print("saturation reached in the model: "
          + ", ".join(f"{name} {int(np.count_nonzero(flag))}" for name, flag in
                      (("cic_comb", comb), ("cic_gain high", gain & (data > 0)),
                       ("cic_gain low", gain & (data < 0)))))
    for name, hit in reached.items():
        if not hit:
            fail(f"the saturation stimulus does not reach {name} in the model")


def check_reset(out, model, info):
    """Nothing from before the reset may show after it."""
    release = info["reset"] + info["hold"]
    lane_clock = model["lane_clock"]
    flagged = lane_clock[model["comb_sat"] | model["gain_sat"]]
    before = flagged[flagged < info["reset"]]
    after = flagged[flagged >= release]
    print(f"reset in cycles {info['reset']} to {release - 1}: {len(before)} saturated lane "
          f"samples before it, {len(after)} after it in the model")
    if len(before) == 0:
        fail("no saturation before the reset, so flags in flight are not exercised")
    rows = read_columns(out / "sat_out.txt", 2)
    late = [int(cycle) for cycle, _flags in rows if int(cycle) >= release]
    if late and len(after) == 0:
        fail(f"sat_o pulses after the reset, with none in the model: {late[:10]}")
    rows = read_columns(out / "lane_out.txt", 3)
    first = [int(cycle) for cycle, _lane, _data in rows if int(cycle) >= info["reset"]]
    expect_first = [int(c) for c in lane_clock if c >= info["reset"]]
    print(f"first lane after the reset in cycle {first[:1]}, model {expect_first[:1]}")
    if first[:1] != expect_first[:1]:
        fail("first lane sample after the reset differs from a fresh start")
    status = read_columns(out / "status_out.txt", 5)
    shown = {int(cycle): int(freq, 16) for cycle, freq, _rate, _hit, _gap in status}
    window = [shown.get(cycle) for cycle in range(release, release + nco.STATUS_DELAY + 1)]
    print(f"nco_status_o.freq from the release: {[f'{v:x}' if v is not None else None for v in window]}")
    if window[:nco.STATUS_DELAY + 1] != [0] * (nco.STATUS_DELAY + 1):
        fail("nco_status_o.freq is not zero in the first clocks after the reset")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    model = np.load(out / "model.npz")
    info = ast.literal_eval(str(model["info"]))
    clocks = int(model["clocks"])

    try:
        phase_rows = check_phase(out, model, clocks)
        status_dumped = opts.test in ("phase_continuity", "clamp_limits", "clamp_release",
                                      "valid_gaps", "reset_traffic")
        check_status(out, model, clocks, status_dumped)
        check_sat(out, model)
        phase_word = info.get("phase_word", 0)
        if opts.test.startswith("spur_search"):
            check_search(out, phase_rows, info)
        elif opts.test.startswith("spur_") and not opts.test.startswith("spur_cic"):
            check_probe(out, phase_rows, info["frequency"], phase_word)
        if opts.test.startswith("spur_cic"):
            check_cic_spur(out, info["frequency"], phase_word)
        if opts.test == "cic_saturation":
            check_saturation_reach(model)
        if opts.test == "reset_traffic":
            check_reset(out, model, info)
    except (OSError, ValueError) as error:
        fail(f"capture unreadable: {error}")

    if failures:
        print(f"{opts.test}: {len(failures)} check(s) failed")
        return 1
    print(f"{opts.test}: checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
