#!/usr/bin/env python3
"""Settings, events and chain samples for the demodulator bench."""

import argparse
import dataclasses
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import tlm_config as tc  # noqa: E402
from mbt_model import tlm_signal as ts  # noqa: E402
from mbt_model import tlm_theory as tt  # noqa: E402

NOMINAL = 10.7e6 / 600e6  # predicted carrier, turns a clock
EBN0_BER_1E3 = float(tt.ebn0_for_ber(1e-3))
EBN0_BER_1E5 = float(tt.ebn0_for_ber(1e-5))
DOPPLER = 5000.0  # Hz/s
FORCE_AFTER = 1500  # symbols

# Links: 1 Msym/s at R = 38 (7.89 samples a symbol) and R = 47 (6.38), and 1 ksym/s at
# R = 587, H = 6 (7.99). At 1 ksym/s the bench runs 1,000 clocks a sample instead of 75,136,
# and the ramp keeps its value per symbol squared (5e-3 Rs a symbol), which then just fits the
# 32-bit rate word.
FAST_BPSK = dict(modulation=ts.BPSK, ratio=38)
FAST_QPSK = dict(modulation=ts.QPSK, ratio=47)
SLOW = dict(symbol_rate=1e3, ratio=587, halfbands=6, clocks=1000)


def case(kind, link, symbols, ebn0=None, esn0=None, **extra):
    return dict(kind=kind, link=link, symbols=symbols, ebn0=ebn0, esn0=esn0, **extra)


CASES = {
    # bit error rate at the Eb/N0 where theory gives 1e-3 (and 1e-5); the short runs are for CI
    "ber_qpsk_1e3": case("ber", FAST_QPSK, 10_000, EBN0_BER_1E3, ppm=100, offset=1 / 32),
    "ber_qpsk_1e3_40k": case("ber", FAST_QPSK, 40_000, EBN0_BER_1E3, ppm=100, offset=1 / 32),
    "ber_bpsk_1e3_150k": case("ber", FAST_BPSK, 150_000, EBN0_BER_1E3, ppm=100, offset=1 / 32),
    "ber_qpsk_1e3_75k": case("ber", FAST_QPSK, 75_000, EBN0_BER_1E3, ppm=100, offset=1 / 32),
    "ber_bpsk_1e5_1m": case("ber", FAST_BPSK, 1_000_000, EBN0_BER_1E5, ppm=100, offset=1 / 32),
    "ber_qpsk_1e5_500k": case("ber", FAST_QPSK, 500_000, EBN0_BER_1E5, ppm=100, offset=1 / 32),

    # acquisition from offsets uniform over +-Rs/16, random timing and carrier phase, 4 dB
    "acq_1_run": case("acq", FAST_BPSK, 6_500, 4.0, runs=1),
    "acq_20_runs": case("acq", FAST_BPSK, 6_500, 4.0, runs=20),
    "acq_100_runs": case("acq", FAST_BPSK, 6_500, 4.0, runs=100),

    # a carrier half a sweep step from two steps, the steps a quarter of the FLL's +-Rs range
    "acq_between_steps": case("ber", FAST_BPSK, 24_000, 4.0, offset=1.25, sweep=(0.5, 4),
                              fll_timeout=1500, lock_by=20_000),

    # carriers Rs/M and Rs/2M away, through the FLL and with the Costas loop started there
    "false_bpsk_rs2": case("false", FAST_BPSK, 12_000, esn0=15.0, offset=1 / 2),
    "false_bpsk_rs4": case("false", FAST_BPSK, 12_000, esn0=15.0, offset=1 / 4),
    "false_qpsk_rs4": case("false", FAST_QPSK, 12_000, esn0=15.0, offset=1 / 4),
    "false_qpsk_rs8": case("false", FAST_QPSK, 12_000, esn0=15.0, offset=1 / 8),
    "false_bpsk_rs2_forced": case("false", FAST_BPSK, 6_000, esn0=15.0, offset=1 / 2, forced=True),
    "false_bpsk_rs4_forced": case("false", FAST_BPSK, 12_000, esn0=15.0, offset=1 / 4, forced=True),
    "false_qpsk_rs4_forced": case("false", FAST_QPSK, 12_000, esn0=15.0, offset=1 / 4, forced=True),
    "false_qpsk_rs8_forced": case("false", FAST_QPSK, 12_000, esn0=15.0, offset=1 / 8, forced=True),

    # 200 ppm and a 5 kHz/s ramp at 4 dB, with the Costas loop started on the carrier so that
    # the runs measure tracking alone; the host predicts the ramp at 1 ksym/s only
    "track_1m": case("track", FAST_QPSK, 8_000, 4.0, ppm=200, doppler=DOPPLER, forced=True),
    "track_1m_1e6": case("track", FAST_QPSK, 1_000_000, 4.0, ppm=200, doppler=DOPPLER, forced=True),
    "track_1k_10k": case("track", dict(SLOW, modulation=ts.QPSK), 10_000, 4.0, ppm=200, doppler=DOPPLER,
                         predicted=True, forced=True),
    "track_1k_1e6": case("track", dict(SLOW, modulation=ts.QPSK), 1_000_000, 4.0, ppm=200,
                         doppler=DOPPLER, predicted=True, forced=True),

    # timing step of half a symbol once the loops are locked, the Costas loop started on the carrier
    "timing_pullin": case("pullin", FAST_BPSK, 14_000, 4.0, ppm=200, jump_at=6_000, forced=True),

    # Es/N0 estimate over blocks of 4,096 symbols after the loops settle (2,048 in CI)
    "esn0_9_short": case("esn0", FAST_BPSK, 8_200, esn0=9.0, offset=1 / 32, block_log2=5),
    "esn0_3": case("esn0", FAST_BPSK, 20_500, esn0=3.0, offset=1 / 32),
    "esn0_6": case("esn0", FAST_QPSK, 20_500, esn0=6.0, offset=1 / 32),
    "esn0_9": case("esn0", FAST_BPSK, 20_500, esn0=9.0, offset=1 / 32),
    "esn0_12": case("esn0", FAST_QPSK, 20_500, esn0=12.0, offset=1 / 32),
    "esn0_15": case("esn0", FAST_BPSK, 20_500, esn0=15.0, offset=1 / 32),

    # a restart onto another carrier while the lock detector reads locked, with short waits
    "restart_lock": case("restart", FAST_BPSK, 3_000, esn0=15.0, runs=2, offsets=(0.0, 1 / 8),
                         settle=100, cfg=dict(conv_dwell=16, handover_updates=8)),
    # the same restart with the host's convergence dwell, and long enough after it to relock
    "restart_relock": case("relock", FAST_BPSK, (3_000, 5_200), esn0=15.0, runs=2, offsets=(0.0, 1 / 8),
                           settle=100, cfg=dict(handover_updates=8)),

    # noise alone
    "noise_only": case("noise", FAST_QPSK, 4_000, 4.0),
    "noise_only_1e6": case("noise", FAST_QPSK, 1_000_000, 4.0),
}


def esn0_of(spec):
    link = spec["link"]
    if spec["esn0"] is not None:
        return spec["esn0"]
    return ts.esn0_from_ebn0(spec["ebn0"], link["modulation"])


def write_samples(path, re, im):
    text = "\n".join(f"{a} {b}" for a, b in zip(re.tolist(), im.tolist()))
    path.write_text(text + "\n", encoding="ascii")


def build(test, seed, out):
    spec = CASES[test]
    rng = np.random.default_rng(seed)
    esn0 = esn0_of(spec)
    link = tc.Link(esn0_db=esn0, **spec["link"])
    if spec["kind"] == "esn0":
        link.esn0_block_log2 = spec.get("block_log2", 6)
    settings, design = tc.settings(link)
    sweep_rs, sweep_steps = spec.get("sweep", (0.0, 0))
    settings.update(tc.sequencer(link, fll_timeout=spec.get("fll_timeout", 4000),
                                 timing_settle=spec.get("settle", 1000),
                                 sweep_step_rs=sweep_rs, sweep_steps=sweep_steps))
    settings.update(spec.get("cfg", {}))
    sps = link.samples_per_symbol
    nominal = int(round(NOMINAL * 2.0**64))
    doppler = spec.get("doppler", 0.0)
    carrier_rate = tc.scaled_rate(link, doppler) if doppler else 0
    if abs(carrier_rate) >= 1 << 31:
        raise SystemExit(f"{test}: ramp of {carrier_rate} outside the rate word")
    runs = spec.get("runs", 1)
    events = []
    segments = []
    re_parts, im_parts, bits_parts = [], [], []
    first_sample = 0
    first_symbol = 0
    for run in range(runs):
        if spec["kind"] == "acq":
            offset = float(rng.uniform(-1.0 / 16, 1.0 / 16))
        elif "offsets" in spec:
            offset = spec["offsets"][run]
        else:
            offset = spec.get("offset", 0.0)
        jumps = ()
        if spec["kind"] == "pullin":
            jump_sample = int(spec["jump_at"] * sps)
            jumps = ((jump_sample, 0.5),)
        symbols = spec["symbols"][run] if isinstance(spec["symbols"], tuple) else spec["symbols"]
        wave = ts.make_waveform(link.modulation, sps, symbols, rng, alpha=link.alpha,
                                rate_ppm=spec.get("ppm", 0.0), esn0_db=esn0, jumps=jumps,
                                noise_only=spec["kind"] == "noise")
        level = tc.LEVEL / np.sqrt(np.mean(np.abs(wave.total) ** 2) / 2.0)
        re, im = ts.quantize(wave.total, level)
        re_parts.append(re)
        im_parts.append(im)
        bits_parts.append(wave.bits)
        carrier_freq = nominal + tc.offset_word(link, offset)
        phase = int(rng.integers(-(1 << 63), (1 << 63) - 1))
        nco_rate = carrier_rate if spec.get("predicted") else 0
        at = first_sample
        if run:
            events.append((at, "enable", 0))
        events += [(at, "carrier_freq", carrier_freq), (at, "carrier_rate", carrier_rate),
                   (at, "carrier_phase", phase), (at, "nco_freq", nominal), (at, "nco_rate", nco_rate),
                   (at, "enable", 1)]
        if spec.get("forced"):
            # Nobody steers the NCO until the timing loop has settled, and then the bench starts
            # the Costas loop at once, wherever the carrier is
            settle = at + int(FORCE_AFTER * sps)
            events += [(at, "run_only", 1), (settle, "run_only", 0), (settle, "force_lock", 1)]
        segments.append({
            "first_sample": first_sample, "samples": len(re), "first_symbol": first_symbol,
            "symbols": len(wave.bits), "times_start": float(wave.times[0]),
            "times_step": (1.0 + spec.get("ppm", 0.0) * 1e-6) / sps,
            "jumps": [list(j) for j in jumps], "offset_rs": offset,
            "carrier_freq": carrier_freq, "level": level,
        })
        first_sample += len(re)
        first_symbol += len(wave.bits)

    settings.update(samples=first_sample, nco_freq=nominal, nco_rate=0, carrier_freq=nominal,
                    carrier_rate=0, phase_every=64)
    events.sort(key=lambda e: e[0])
    write_samples(out / "samples.txt", np.concatenate(re_parts), np.concatenate(im_parts))
    np.save(out / "bits.npy", np.concatenate(bits_parts))
    with open(out / "settings.txt", "w", encoding="ascii") as handle:
        for key, value in settings.items():
            handle.write(f"{key} {int(value)}\n")
    with open(out / "events.txt", "w", encoding="ascii") as handle:
        for sample, kind, value in events:
            handle.write(f"{sample} {kind} {int(value)}\n")
    link_fields = dataclasses.asdict(link)
    expect = {"test": test, "seed": seed, "spec": {k: v for k, v in spec.items() if k != "link"},
              "link": link_fields, "samples_per_symbol": sps, "esn0_db": esn0,
              "ebn0_db": esn0 - 10 * np.log10(ts.BITS[link.modulation]), "segments": segments,
              "design": design, "symbol_clocks": settings["symbol_clocks"]}
    (out / "expect.json").write_text(json.dumps(expect, indent=1, default=float))
    return settings, design


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    if opts.test not in CASES:
        print(f"unknown test {opts.test}")
        return 1
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    settings, design = build(opts.test, opts.seed, out)
    print(f"{opts.test}: {settings['samples']} samples at {design['samples_per_symbol']:.3f} a symbol, "
          f"{settings['clocks_per_sample']} clocks a sample, delay {settings['delay']} samples, "
          f"Costas tau {design['tau_costas']:.2f} T, FLL tau {design['tau_fll']:.2f} T_f, "
          f"alarm rule 2 {'met' if design['alarm_rule_2'] else 'NOT met'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
