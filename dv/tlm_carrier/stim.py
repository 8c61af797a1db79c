#!/usr/bin/env python3
"""Settings and control schedules for the carrier bench."""

import argparse
import math
from pathlib import Path

SYMBOL_CLOCKS = 120
ESN0_SYMBOL_CLOCKS = 64
DELAY_SYMBOLS = 8
AMPLITUDE = 4096.0
ZETA = 0.7071
ROOT2 = 1.0 + math.sqrt(2.0)
BE_GAIN = 2.0**14  # e_be LSBs per unit of offset over Rs, near the S-curve at alpha = 0.35


def encode(value):
    """Coefficient register (m, s) with the largest s that keeps |m| < 2^25."""
    if value == 0:
        return 0
    for shift in range(63, -1, -1):
        mantissa = round(value * 2**shift)
        if abs(mantissa) < 2**25:
            return ((mantissa & (2**26 - 1)) << 6) | shift
    raise ValueError(f"coefficient {value} out of range")


def signed32(word):
    return word - 2**32 if word >= 2**31 else word


def costas_gains(bn_t, order):
    if order == 3:
        w = bn_t / 0.9053
        return ROOT2 * w - ROOT2 * w * w / 2 + w**3 / 4, ROOT2 * w * w, w**3
    w = bn_t / ((ZETA + 1 / (4 * ZETA)) / 2)
    return 2 * ZETA * w - w * w / 2, w * w, 0.0


def fll_gains(bn_t):
    w = bn_t / ((ZETA + 1 / (4 * ZETA)) / 2)
    return 2 * ZETA * w, w * w


def costas_registers(bn_t, order, symbol_clocks=SYMBOL_CLOCKS):
    k1, k2, k3 = costas_gains(bn_t, order)
    return {
        "costas_c1": signed32(encode(k1 * 2**24 / symbol_clocks)),
        "costas_c2": signed32(encode(k2 * 2**24 / symbol_clocks)),
        "costas_c3": signed32(encode(k3 * 2**40 / symbol_clocks**2)),
        "third_order": 1 if order == 3 else 0,
    }


def fll_registers(bn_t, be_clocks, symbol_clocks=SYMBOL_CLOCKS):
    g1, g2 = fll_gains(bn_t)
    return {
        "fll_c1": signed32(encode(g1 * 2**48 / (BE_GAIN * symbol_clocks))),
        "fll_c2": signed32(encode(g2 * 2**64 / (BE_GAIN * symbol_clocks * be_clocks))),
    }


def offset_freq(fraction_of_rs, symbol_clocks=SYMBOL_CLOCKS):
    """freq_t value of an offset given as a fraction of the symbol rate."""
    return round(fraction_of_rs / symbol_clocks * 2**64)


def sigma_for(esn0_db):
    return AMPLITUDE / math.sqrt(2 * 10 ** (esn0_db / 10))


def ctrl_line(symbol, run=1, fll=0, costas=0, handover=0, hold=0, load=0, clear=0):
    return f"{symbol} {run} {fll} {costas} {handover} {hold} {load} {clear}"


def base():
    return {
        "symbol_clocks": SYMBOL_CLOCKS,
        "be_clocks": SYMBOL_CLOCKS * 4,
        "delay_clocks": DELAY_SYMBOLS * SYMBOL_CLOCKS,
        "amplitude": AMPLITUDE,
        "sigma": sigma_for(20),
        "lock_thresh": round(0.8 * 32768),
        "unlock_thresh": round(0.5 * 32768),
        "lock_dwell": 64,
        "unlock_dwell": 32,
        "lock_avg_shift": 5,
        "esn0_block_log2": 0,
        "fll_avg_shift": 4,
        "conv_thresh": 4,
        "conv_dwell": 32,
        "alarm_thresh": 16,
        "alarm_dwell": 64,
        "jitter": 4,
    }


def costas_test(qpsk, order, symbols, offset, rate=0.0):
    cfg = base()
    cfg.update(costas_registers(0.01, order))
    cfg.update({"qpsk": qpsk, "symbols": symbols, "carrier_freq": offset_freq(offset),
                "carrier_rate": round(rate), "carrier_phase": 2**61})
    schedule = [ctrl_line(0, costas=1, handover=1, load=1), ctrl_line(1, costas=1)]
    return cfg, schedule


def esn0_test(symbols, sigma, amplitude=AMPLITUDE, block_log2=6):
    cfg = base()
    # Only the estimator runs, so the symbols can come closer together
    cfg.update({"qpsk": 1, "symbols": symbols, "sigma": sigma, "amplitude": amplitude,
                "esn0_block_log2": block_log2, "jitter": 0, "symbol_clocks": ESN0_SYMBOL_CLOCKS,
                "delay_clocks": 0, "carrier_freq": offset_freq(0.001, ESN0_SYMBOL_CLOCKS)})
    schedule = [ctrl_line(0, clear=1), ctrl_line(1)]
    return cfg, schedule


def test_settings(name):
    if name == "costas_bpsk":
        return costas_test(0, 2, 3000, 0.002)
    if name == "costas_qpsk":
        return costas_test(1, 3, 3000, 0.002)
    if name == "ramp_third":
        # Offset over Rs grows by 0.001 every 1,000 symbols, which keeps the
        # rate inside rate_t at 120 clocks a symbol
        rate = 0.001 / 1000 / SYMBOL_CLOCKS / SYMBOL_CLOCKS * 2**64
        cfg, schedule = costas_test(1, 3, 4000, 0.001, rate)
        return cfg, schedule
    if name == "fll_pullin":
        cfg = base()
        cfg.update(fll_registers(0.01, SYMBOL_CLOCKS * 4))
        cfg.update(costas_registers(0.01, 3))
        cfg.update({"qpsk": 1, "symbols": 4000, "carrier_freq": offset_freq(0.05),
                    "be_every": 4, "be_gain": BE_GAIN,
                    "be_sigma": 2.0**7, "be_delay_clocks": DELAY_SYMBOLS * SYMBOL_CLOCKS, "handover_updates": 200,
                    "conv_thresh": 8})
        schedule = [ctrl_line(0, fll=1, load=1), ctrl_line(1, fll=1),
                    ctrl_line(2500, fll=1, costas=1, handover=1), ctrl_line(2501, fll=1, costas=1)]
        return cfg, schedule
    if name == "handover_busy":
        # Band-edge errors 20 to 28 clocks after a symbol, around the start of
        # its Costas update, while the handover lets both loops steer
        cfg = base()
        cfg.update(fll_registers(0.01, SYMBOL_CLOCKS * 4))
        cfg.update(costas_registers(0.01, 3))
        cfg.update({"qpsk": 1, "symbols": 500, "carrier_freq": offset_freq(0.002),
                    "be_every": 4, "be_lead": 96, "be_gain": BE_GAIN, "be_sigma": 2.0**7,
                    "be_delay_clocks": DELAY_SYMBOLS * SYMBOL_CLOCKS, "handover_updates": 400})
        schedule = [ctrl_line(0, fll=1, costas=1, handover=1, load=1), ctrl_line(1, fll=1, costas=1)]
        return cfg, schedule
    if name == "lock_dwell":
        cfg, schedule = costas_test(0, 2, 3000, 0.0)
        cfg.update({"sigma_burst": sigma_for(-3), "sigma_from": 1500, "sigma_to": 2000})
        return cfg, schedule
    if name == "zero_symbols":
        # Symbols of I = Q = 0 from 1,500 to 2,000 feed the lock detector zeros
        cfg, schedule = costas_test(0, 2, 2500, 0.0)
        cfg.update({"amplitude_burst": 0.0, "sigma_burst": 0.0, "sigma_from": 1500,
                    "sigma_to": 2000})
        return cfg, schedule
    if name == "lock_restarts":
        # A load and a handover in lock restart the average and keep the state, a clear unlocks
        cfg, schedule = costas_test(0, 2, 3000, 0.0)
        schedule += [ctrl_line(1200, costas=1, load=1), ctrl_line(1201, costas=1),
                     ctrl_line(1600, costas=1, handover=1), ctrl_line(1601, costas=1),
                     ctrl_line(2200, costas=1, clear=1), ctrl_line(2201, costas=1)]
        return cfg, schedule
    if name == "lock_beat":
        # Clean QPSK 0.0028 Rs from a second-order loop at Bn T = 0.005, past its
        # lock-in range: the loop slips two to five cycles before it locks, and
        # on each slow beat the metric of a 16-symbol average stays at or above
        # 0.25 for 32 to 37 symbols, longer than LOCK_DWELL
        cfg = base()
        cfg.update(costas_registers(0.005, 2))
        cfg.update({"qpsk": 1, "symbols": 3000, "carrier_freq": offset_freq(0.0028),
                    "carrier_phase": 0, "sigma": 0.0, "lock_thresh": round(0.25 * 32768),
                    "unlock_thresh": round(0.125 * 32768), "lock_dwell": 24, "unlock_dwell": 32,
                    "lock_avg_shift": 4})
        schedule = [ctrl_line(0, costas=1, handover=1, load=1), ctrl_line(1, costas=1)]
        return cfg, schedule
    if name == "alarm":
        cfg, schedule = costas_test(1, 3, 2500, 0.0)
        cfg.update({"be_every": 4, "be_gain": BE_GAIN, "be_sigma": 2.0**8,
                    "be_bias": 2.0**10, "be_delay_clocks": DELAY_SYMBOLS * SYMBOL_CLOCKS})
        cfg.update(fll_registers(0.01, SYMBOL_CLOCKS * 4))
        return cfg, schedule
    if name == "esn0_floor":
        # Noise alone in blocks of 64 symbols puts x at 1 or more in about half of them
        return esn0_test(100 * 64 + 10, 1000.0, amplitude=0.0, block_log2=0)
    if name == "esn0_small":
        # The floor in S4 loses about a fifth of M4 at this amplitude, so x is negative
        return esn0_test(10 * 64 + 10, sigma_for(20) * 40 / AMPLITUDE, amplitude=40.0,
                         block_log2=0)
    if name.startswith("esn0_"):
        return esn0_test(3 * 4096 + 10, sigma_for(int(name.split("_")[1])))
    raise SystemExit(f"unknown test {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    cfg, schedule = test_settings(opts.test)
    cfg["seed"] = opts.seed
    out = Path(opts.out)
    lines = []
    for name, value in cfg.items():
        lines.append(f"{name} {value:.6f}" if isinstance(value, float) else f"{name} {value}")
    (out / "settings.txt").write_text("\n".join(lines) + "\n")
    (out / "ctrl.txt").write_text("\n".join(schedule) + "\n")


if __name__ == "__main__":
    main()
