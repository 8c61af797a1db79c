#!/usr/bin/env python3
"""Per-loop-sample carrier, noise and seed script for the holdover testbench."""

import argparse
import math
import sys
from pathlib import Path

F_ADC = 600e6
HZ = 2.0**64 / F_ADC                # freq_t units per hertz
HZ_PER_S = 2.0**64 / F_ADC**2       # rate_t units per hertz per second
AMPLITUDE = 2**15.5                 # AGC-levelled carrier
LOOP_DECIM = 120000                 # 5 kSPS
F_LOOP = F_ADC / LOOP_DECIM

COMMON = {
    "loop_decim": LOOP_DECIM,
    "sub_log2": 0,
    "bw_db": round(256 * 10 * math.log10(F_LOOP / 2)),
    "loss_thresh": 25 * 256,
    "recovery_thresh": 30 * 256,
    "qualify_thresh": 33 * 256,
    "loss_count": 2,
    "recovery_count": 2,
    "timeout": 40,
    "alpha_shift": 2,
    "beta_shift": 5,
    "spacing": 8,
    "nco_noise_hz": 2.0,
    "lock_ticks": 50,
    "relock_ticks": 200,
    "amp_lock": AMPLITUDE / 4,
}


def sigma_for(cn0_dbhz):
    snr = 10 ** (cn0_dbhz / 10) / F_LOOP
    return AMPLITUDE / math.sqrt(snr) / math.sqrt(2)


class Script:
    def __init__(self, f0_hz):
        self.rows = []
        self.freq = f0_hz * HZ
        self.marks = {}

    def run(self, ticks, cn0_dbhz, rate_hz_s, amplitude=AMPLITUDE, noise_cn0=None, seed_first=False,
            unlock_first=False):
        rate = round(rate_hz_s * HZ_PER_S)
        sigma = sigma_for(noise_cn0 if noise_cn0 is not None else cn0_dbhz)
        for n in range(ticks):
            seed = 1 if (seed_first and n == 0) else 0
            if unlock_first and n == 0:
                seed = 2
            self.rows.append((amplitude, sigma, int(round(self.freq)), rate, seed))
            self.freq += rate * LOOP_DECIM

    def jump(self, hz):
        self.freq += hz * HZ

    def mark(self, name):
        self.marks[name] = len(self.rows)


def build(test):
    cfg = dict(COMMON)
    s = Script(100e3)
    if test == "cn0_sweep":
        cfg["interval_log2"] = 12
        for level in range(30, 70, 5):
            s.run(3 * 4096, level, 0.0)
        cfg["levels"] = "30,35,40,45,50,55,60,65"
    elif test in ("ramp_fade", "drift_beyond"):
        cfg["interval_log2"] = 10
        fade_s = 5.0 if test == "ramp_fade" else 3.0
        s.run(100, 45, 5000.0)
        s.run(60000 - 100, 45, 5000.0, seed_first=True)
        s.mark("fade_start")
        extra = 0.0 if test == "ramp_fade" else 400.0
        s.run(int(fade_s * F_LOOP), 45, 5000.0 + extra, amplitude=0.0, noise_cn0=45)
        s.mark("fade_end")
        s.run(int(5.0 * F_LOOP), 45, 5000.0 + extra)
        if test == "drift_beyond":
            cfg["timeout"] = 20
    elif test == "scintillation":
        cfg["interval_log2"] = 8
        s.run(100, 45, 5000.0)
        s.run(4000, 45, 5000.0, seed_first=True)
        s.mark("scint_start")
        for _ in range(8):
            s.run(4 * 256, 45, 5000.0)
            s.run(4 * 256, 20, 5000.0, amplitude=AMPLITUDE * 10 ** (-25 / 20), noise_cn0=45)
        s.run(4096, 45, 5000.0)
    elif test == "verify_seed":
        cfg["interval_log2"] = 10
        s.run(100, 45, 5000.0)
        s.run(30000, 45, 5000.0, seed_first=True)
        s.mark("switch")
        s.jump(20e3)
        s.run(100, 45, -3000.0, unlock_first=True)
        s.mark("seed2")
        s.run(15000, 45, -3000.0, seed_first=True)
    else:
        raise SystemExit(f"unknown test {test}")
    cfg["ticks"] = len(s.rows)
    for name, value in s.marks.items():
        cfg["mark_" + name] = value
    return cfg, s.rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    cfg, rows = build(opts.test)
    cfg["seed"] = opts.seed
    with open(out / "settings.txt", "w") as f:
        for key, value in cfg.items():
            f.write(f"{key} {value}\n")
    with open(out / "script.txt", "w") as f:
        for amp, sigma, freq, rate, seed in rows:
            f.write(f"{amp:.6f} {sigma:.6f} {freq} {rate} {seed}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
