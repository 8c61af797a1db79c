#!/usr/bin/env python3
"""Stimulus and settings for the acquisition bench."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import acq  # noqa: E402

DECIMATION = 4800
LOOP_RATE = acq.ADC_RATE / DECIMATION
BIN_HZ = LOOP_RATE / acq.POINTS
NOISE_SIGMA = 65536.0
CENTRE_HZ = 70e6

BASE = {
    "ratio": DECIMATION,
    "bin_freq": acq.bin_freq_word(DECIMATION),
    "step_bins": 780,
    "span_steps": 2,
    "narrow_steps": 1,
    "search_rate": 0,
    "n_spectra_m1": 0,
    "n_verify_m1": 0,
    "window_half": 1,
    "inband_lo": 112,
    "inband_hi": 911,
    "settle": 16,
    "cand_thresh": 0x0452,
    "verify_thresh": 0x0452,
    "verify_window": 4,
    "excl_bins": 8,
    "excl_sweeps": 2,
    "sideband_steps": 0,
    "line_ratio": 0,
    "guard_gap": 0,
    "guard_bins": 0,
    "centre": acq.hz_to_freq_word(CENTRE_HZ),
    "trial_sets": 400_000,
    "trace_sets": 1,
    "trials": 1,
}


# Recommended line tests for one spectrum per step at 125 kSPS and 8 spectra at 1 MSPS
LINE = {"line_ratio": 0x0400, "guard_gap": 1, "guard_bins": 3}
LINE_AVERAGED = {"line_ratio": 0x0140, "guard_gap": 1, "guard_bins": 3}


def span_limits(cfg, steps):
    """Lowest and highest line offset in bins that some step can see."""
    m = cfg["window_half"]
    low = -steps * cfg["step_bins"] - (acq.DC_BIN - cfg["inband_lo"] - m)
    high = steps * cfg["step_bins"] + (cfg["inband_hi"] - m - acq.DC_BIN)
    return low, high


def trial_line(seed, offset_bins, cn0, rate_hz=0.0, phase=0.0, hump=None, cancel_at=-1,
               restart_at=-1, narrow=0, centre_hz=CENTRE_HZ, loop_rate=LOOP_RATE,
               noise=NOISE_SIGMA):
    bin_hz = loop_rate / acq.POINTS
    amplitude = noise * np.sqrt(2.0 * 10.0 ** (cn0 / 10.0) / loop_rate)
    freq = acq.hz_to_freq_word(centre_hz + offset_bins * bin_hz)
    rate = acq.rate_word(rate_hz)
    phase_word = int(phase * 2**64) % 2**64
    phase_word -= 2**64 if phase_word >= 2**63 else 0
    hump_offset, hump_gain = 0, 0.0
    if hump is not None:
        hump_offset = acq.hz_to_freq_word(hump["offset_bins"] * bin_hz)
        hump_gain = NOISE_SIGMA * np.sqrt(2.0 * 10.0 ** (hump["cn0"] / 10.0) / loop_rate)
    return (f"{seed} {freq} {rate} {phase_word} {hump_offset} {cancel_at} {restart_at} {narrow} "
            f"{amplitude:.6f} {noise:.6f} {hump_gain:.6f}")


def hump_waveform(width_hz, generator, length=1 << 16):
    """Periodic complex noise of unit power, flat over width_hz around 0."""
    freqs = np.fft.fftfreq(length, 1.0 / LOOP_RATE)
    shape = (np.abs(freqs) <= width_hz / 2).astype(float)
    spectrum = shape * (generator.standard_normal(length) + 1j * generator.standard_normal(length))
    wave = np.fft.ifft(spectrum)
    return wave / np.sqrt(np.mean(np.abs(wave) ** 2))


def tone_block(tones):
    """Integer 18-bit samples of lines on bin centres, as (bin, amplitude, phase) in cycles."""
    n = np.arange(acq.POINTS)
    x = np.zeros(acq.POINTS, dtype=complex)
    for bin_number, amplitude, phase in tones:
        x += amplitude * np.exp(2j * np.pi * ((bin_number - acq.DC_BIN) * n / acq.POINTS + phase))
    return np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)


def block_power(re, im):
    ram_re, ram_im, exponent, _ = acq.fft_bfp(re, im)
    return acq.accumulate([(ram_re, ram_im, exponent)])


def line_edge_block(cfg, centre, rng):
    """Block whose window at ``centre`` meets the guard threshold exactly, and that ratio.

    A full-scale line out of band sets the block exponent, so that the window
    and guard lines come out of the transform small. Each guard bin is aimed at
    the middle of the power step 4 (|X| of 33.9), where a rounding error of
    an LSB leaves it unchanged, so that H is 8 G and 256 W is a multiple of it.
    The gap bins hold lines of their own, which the guard sum must leave out.
    """
    m = cfg["window_half"]
    gap = cfg["guard_gap"]
    guard = cfg["guard_bins"]
    loud = [(50, 100000, rng.uniform())]
    _, _, exponent, _ = acq.fft_bfp(*tone_block(loud))
    scale = 2.0**exponent / acq.POINTS
    for _ in range(50):
        tones = loud + [(centre, 128 * scale, rng.uniform())]
        for j in range(1, gap + 1):
            tones += [(centre - m - j, 80 * scale, rng.uniform()),
                      (centre + m + j, 80 * scale, rng.uniform())]
        for j in range(1, guard + 1):
            tones += [(centre - m - gap - j, 33.9 * scale, rng.uniform()),
                      (centre + m + gap + j, 33.9 * scale, rng.uniform())]
        re, im = tone_block(tones)
        power = block_power(re, im)
        window = int(np.sum(power[centre - m : centre + m + 1]))
        guard_sum = int(acq.guard_sums(power, cfg)[centre])
        if guard_sum == 8 * guard and window > guard_sum:
            return re, im, 256 * window // guard_sum, window, guard_sum
    raise SystemExit("no block meets the guard threshold exactly")


def count_edge_block(above):
    """Impulse, whose spectrum is flat at 2^16 per bin, so that the metric of every
    window is exactly 0. With ``above`` a second sample of 8 lifts the bins near
    DC to 4104^2 / 256, one step of the log table."""
    re = np.zeros(acq.POINTS, dtype=np.int64)
    im = np.zeros(acq.POINTS, dtype=np.int64)
    re[0] = 4096
    if above:
        re[1] = 8
    return re, im


def one_msps(cfg):
    cfg.update(ratio=600, bin_freq=acq.bin_freq_word(600), step_bins=350, span_steps=1,
               sideband_steps=1, window_half=1, inband_lo=312, inband_hi=712,
               n_spectra_m1=0, n_verify_m1=0, cand_thresh=0x0400, verify_thresh=0x0400)


def rotated(re, im, offset):
    """Block as the bench plays it with the NCO ``offset`` bins from the frame."""
    n = np.arange(acq.POINTS)
    z = (re + 1j * im) * np.exp(-2j * np.pi * offset * n / acq.POINTS)
    return np.rint(z.real).astype(np.int64), np.rint(z.imag).astype(np.int64)


def tie_block(cfg, rng):
    """Two equal lines a step apart whose power keys tie, the first with the lower metric.

    Line A sits on the frame and line B one step above it. Weak tones around A,
    outside every other band, raise its noise density only. The step is 256
    bins, so that every NCO offset turns the block by a multiple of a quarter
    turn and the played samples stay exact integers.
    """
    step = cfg["step_bins"]
    for _ in range(50):
        tones = []
        for centre in (acq.DC_BIN, acq.DC_BIN + step):
            tones += [(centre, 8000.0, rng.uniform()), (centre - 1, 2000.0, rng.uniform()),
                      (centre + 1, 2000.0, rng.uniform())]
        for distance in range(12, 56):
            tones += [(acq.DC_BIN - distance, 1000.0, rng.uniform()),
                      (acq.DC_BIN + distance, 1000.0, rng.uniform())]
        re, im = tone_block(tones)
        sweep = acq.Sweep(cfg, None, lambda i: 0, 40)
        sweep.capture = lambda i, j: tuple(v << 6 for v in rotated(re, im, sweep.offset))
        try:
            sweep.run()
        except IndexError:
            continue
        kinds = [e["kind"] for e in sweep.events]
        if kinds != [acq.EV_CANDIDATE, acq.EV_LINE_HELD, acq.EV_SIDE_CANDIDATE,
                     acq.EV_LINE_HELD, acq.EV_VERIFIED]:
            continue

        # verification spectra of the two lines, with the NCO on each
        first = acq.decide([tuple(v << 6 for v in rotated(re, im, 0))], cfg, 0, [])
        second = acq.decide([tuple(v << 6 for v in rotated(re, im, step))], cfg, step, [],
                            {"offset": 0, "count": 1})
        keys = [acq.line_power(first), acq.line_power(second)]
        held = [e["peak_log2"] for e in sweep.events if e["kind"] == acq.EV_LINE_HELD]
        if keys[0] == keys[1] and second["metric"] > first["metric"] \
                and sweep.events[-1]["line_offset"] == 0:
            return re, im, keys, held
    raise SystemExit("no block gives two lines with equal power keys")


def build(test, seed):
    cfg = dict(BASE)
    rng = np.random.default_rng(seed)
    trials = []
    expect = {"test": test, "bin_hz": BIN_HZ, "replay": True, "trials": []}

    if test == "fft_numpy":
        vectors = []
        n = np.arange(acq.POINTS)
        cases = [(30000, 1000, 37.3), (131071, 0, 100.0), (100, 50, -3.5), (5000, 20000, 250.25),
                 (0, 30000, 0.0), (131071, 131071, 7.0), (1, 0, 0.0), (65536, 0, 512.0)]
        for amplitude, noise, cycles in cases:
            x = amplitude * np.exp(2j * np.pi * (cycles * n / acq.POINTS + rng.uniform()))
            x = x + noise * (rng.standard_normal(acq.POINTS) + 1j * rng.standard_normal(acq.POINTS))
            re = np.clip(np.round(x.real), acq.SAMPLE_MIN, acq.SAMPLE_MAX).astype(np.int64)
            im = np.clip(np.round(x.imag), acq.SAMPLE_MIN, acq.SAMPLE_MAX).astype(np.int64)
            vectors.append((re, im))
        cfg["trials"] = 0
        return cfg, [], expect, vectors

    low, high = span_limits(cfg, cfg["span_steps"])
    if test == "found_half_bin":
        trials.append(trial_line(seed, 300.37, 50.0, phase=rng.uniform()))
        expect["trials"].append({"offset_bins": 300.37})
    elif test == "between_steps":
        offset = 1.5 * cfg["step_bins"]
        trials.append(trial_line(seed, offset, 45.0, phase=rng.uniform()))
        expect["trials"].append({"offset_bins": offset})
    elif test == "span_edge":
        trials.append(trial_line(seed, high - 0.25, 45.0, phase=rng.uniform()))
        trials.append(trial_line(seed + 1, low + 0.25, 45.0, phase=rng.uniform()))
        expect["trials"] += [{"offset_bins": high - 0.25}, {"offset_bins": low + 0.25}]
    elif test == "doppler_ramp":
        true_rate = 5000.0
        cfg["search_rate"] = acq.rate_word(0.99 * true_rate)
        trials.append(trial_line(seed, -905.6, 45.0, rate_hz=true_rate, phase=rng.uniform()))
        expect["trials"].append({"offset_bins": -905.6, "rate_hz": true_rate})
    elif test in ("hump", "hump_edge", "hump_exclusion"):
        if test != "hump_exclusion":
            cfg.update(LINE)
        cfg["excl_bins"] = 60
        cfg["excl_sweeps"] = 3
        cfg["verify_window"] = 1
        cfg["cand_thresh"] = 0x0396
        cfg["verify_thresh"] = 0x0396
        hump = {"offset_bins": -150.0, "cn0": 58.0, "width_hz": 10000.0}
        wave = hump_waveform(hump["width_hz"], rng)
        trials.append(trial_line(seed, 120.2, 42.0, phase=rng.uniform(), hump=hump))
        expect["trials"].append({"offset_bins": 120.2, "hump": hump})
        expect["hump_wave"] = wave
    elif test == "cancel_mid_fft":
        cancel_at = 1 + cfg["settle"] + acq.POINTS + 3000
        trials.append(trial_line(seed, 410.8, 50.0, phase=rng.uniform(), cancel_at=cancel_at,
                                 restart_at=cancel_at + 500))
        expect["trials"].append({"offset_bins": 410.8, "cancel_at": cancel_at,
                                 "restart_at": cancel_at + 500})
    elif test in ("stat40", "stat40_1m"):
        loop_rate = LOOP_RATE
        if test == "stat40_1m":
            loop_rate = 1e6
            cfg["ratio"] = 600
            cfg["bin_freq"] = acq.bin_freq_word(600)
            cfg["n_spectra_m1"] = 7
            cfg["n_verify_m1"] = 7
            cfg["cand_thresh"] = 0x0300
            cfg["verify_thresh"] = 0x0300
            cfg["trial_sets"] = 2_000_000
        cfg.update(LINE_AVERAGED if test == "stat40_1m" else LINE)
        cfg["trace_sets"] = 0
        cfg["trace_trials"] = 1
        expect["replay_trials"] = 1
        expect["bin_hz"] = loop_rate / acq.POINTS
        for index in range(100):
            offset = rng.uniform(low + 0.5, high - 0.5)
            trials.append(trial_line(seed * 1000 + index, offset, 40.0, phase=rng.uniform(),
                                     loop_rate=loop_rate))
            expect["trials"].append({"offset_bins": offset})
        expect["required"] = 95
    elif test == "average4":
        cfg["n_spectra_m1"] = 3
        cfg["n_verify_m1"] = 3
        trials.append(trial_line(seed, -77.7, 40.0, phase=rng.uniform()))
        expect["trials"].append({"offset_bins": -77.7})
    elif test == "sideband":
        cfg["sideband_steps"] = 1
        hump = {"offset_bins": 102.0 - 614.0, "cn0": 50.0}
        expect["hump_wave"] = np.ones(1, dtype=complex)
        trials.append(trial_line(seed, 614.0, 60.0, phase=rng.uniform(), hump=hump))
        expect["trials"].append({"offset_bins": 614.0, "hump": hump})
    elif test == "sideband_power":
        # A strong carrier half a bin off a bin centre leaks out of its window, so
        # its metric falls below that of a sideband 10 dB weaker on a bin centre
        one_msps(cfg)
        cfg["trial_sets"] = 120_000
        carrier, sideband = -399.5, 24.0
        hump = {"offset_bins": sideband - carrier, "cn0": 70.0}
        expect["hump_wave"] = np.ones(1, dtype=complex)
        expect["bin_hz"] = 1e6 / acq.POINTS
        trials.append(trial_line(seed, carrier, 80.0, phase=rng.uniform(), hump=hump,
                                 loop_rate=1e6))
        expect["trials"].append({"offset_bins": carrier, "hump": hump})
    elif test == "sideband_tie":
        one_msps(cfg)
        cfg.update(step_bins=256, trial_sets=100_000)
        re, im, keys, metrics = tie_block(cfg, rng)
        expect["block"] = (re + 1j * im) * 64
        expect["bin_hz"] = 1e6 / acq.POINTS
        expect["tie"] = {"keys": keys, "metrics": metrics}
        trials.append(trial_line(seed, 0.0, 0.0, noise=0.0, loop_rate=1e6))
        expect["trials"].append({"offset_bins": 0.0})
    elif test in ("silent", "silent_line", "noise_only"):
        if test != "silent":
            cfg.update(LINE)
        cfg["trial_sets"] = 220_000
        trials.append(trial_line(seed, 0.0, 0.0, noise=NOISE_SIGMA if test == "noise_only" else 0.0))
        expect["trials"].append({"offset_bins": 0.0, "no_line": 1})
    elif test in ("line_equal", "line_above"):
        cfg.update(span_steps=0, window_half=0, guard_gap=1, guard_bins=2, trial_sets=60_000)
        re, im, ratio, window, guard_sum = line_edge_block(cfg, 600, rng)
        cfg["line_ratio"] = ratio if test == "line_equal" else ratio - 1
        peak = acq.decide([(re << 6, im << 6)], cfg, 0, [])
        found = acq.counts(peak) and peak["metric"] >= cfg["cand_thresh"]
        if test == "line_equal" and found and peak["centre"] == 600:
            raise SystemExit("line_equal: the model takes the window on the threshold")
        if test == "line_above" and not (found and peak["centre"] == 600):
            raise SystemExit("line_above: the model does not take the window above the threshold")
        expect["block"] = (re + 1j * im) * 64
        expect["edge"] = {"centre": 600, "window": window, "guard": guard_sum,
                          "ratio": cfg["line_ratio"], "candidate": test == "line_above"}
        trials.append(trial_line(seed, 0.0, 0.0, noise=0.0))
        expect["trials"].append({"offset_bins": 0.0, "block": 1})
    elif test in ("count_equal", "count_above"):
        cfg.update(span_steps=0, window_half=0, cand_thresh=0, verify_thresh=0, trial_sets=60_000)
        re, im = count_edge_block(test == "count_above")
        peak = acq.decide([(re << 6, im << 6)], cfg, 0, [])
        if test == "count_equal" and not (peak["window"] > 0 and peak["metric"] == 0):
            raise SystemExit("count_equal: the model's peak is not on the noise density")
        if test == "count_above" and not 0 < peak["metric"] <= 16:
            raise SystemExit(f"count_above: model metric {peak['metric']}, not just above 0")
        expect["block"] = (re + 1j * im) * 64
        expect["edge"] = {"centre": peak["centre"], "window": peak["window"],
                          "metric": peak["metric"], "candidate": test == "count_above"}
        trials.append(trial_line(seed, 0.0, 0.0, noise=0.0))
        expect["trials"].append({"offset_bins": 0.0, "block": 1})
    elif test == "narrow":
        rate = acq.rate_word(2000.0)
        nco_hz = CENTRE_HZ + 3000.0
        cfg["nco_freq"] = acq.hz_to_freq_word(nco_hz)
        cfg["nco_rate"] = rate
        trials.append(trial_line(seed, -830.4, 45.0, rate_hz=2000.0, phase=rng.uniform(),
                                 narrow=1, centre_hz=nco_hz))
        expect["trials"].append({"offset_bins": -830.4, "narrow": 1})
    else:
        raise SystemExit(f"unknown test {test}")
    cfg["trials"] = len(trials)
    return cfg, trials, expect, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)

    cfg, trials, expect, vectors = build(opts.test, opts.seed)
    block = expect.pop("block", None)
    if block is not None:
        with open(out / "block.txt", "w", encoding="ascii") as handle:
            for value in block:
                handle.write(f"{value.real:.0f} {value.imag:.0f}\n")
    wave = expect.pop("hump_wave", None)
    if wave is not None:
        with open(out / "hump.txt", "w", encoding="ascii") as handle:
            for value in wave:
                handle.write(f"{value.real:.9f} {value.imag:.9f}\n")
    if vectors is not None:
        cfg["fft_vectors"] = len(vectors)
        with open(out / "fft_in.txt", "w", encoding="ascii") as handle:
            for re, im in vectors:
                for a, b in zip(re, im):
                    handle.write(f"{a} {b}\n")
        np.savez(out / "fft_in.npz", re=np.array([v[0] for v in vectors]),
                 im=np.array([v[1] for v in vectors]))
    with open(out / "settings.txt", "w", encoding="ascii") as handle:
        for key, value in cfg.items():
            handle.write(f"{key} {value}\n")
    with open(out / "trials.txt", "w", encoding="ascii") as handle:
        for line in trials:
            handle.write(line + "\n")
    expect["cfg"] = cfg
    (out / "expect.json").write_text(json.dumps(expect, indent=1))
    print(f"{opts.test}: {len(trials)} trials, loop rate {LOOP_RATE:.0f} SPS, bin {BIN_HZ:.3f} Hz")
    return 0


if __name__ == "__main__":
    sys.exit(main())
