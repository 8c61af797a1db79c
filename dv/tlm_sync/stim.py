#!/usr/bin/env python3
"""Settings, taps and input samples for the symbol-synchronization bench."""

import argparse
import json
from pathlib import Path

import numpy as np

SPACING = 76
E_TABLE = [int(np.floor(2**17 * 2 ** (j / 256) + 0.5)) for j in range(256)]


def round_away(value):
    return int(np.sign(value) * np.floor(abs(value) + 0.5))


def rrc(alpha, sps, taps):
    t = (np.arange(taps) - (taps - 1) / 2) / sps
    h = np.zeros(taps)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            h[i] = 1 - alpha + 4 * alpha / np.pi
        elif abs(abs(4 * alpha * x) - 1) < 1e-9:
            h[i] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                         + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha))) \
                / (np.pi * x * (1 - (4 * alpha * x) ** 2))
    return h


def mf_taps(alpha, sps):
    h = rrc(alpha, sps, 65)
    h = h / np.sqrt(np.sum(h**2))
    return [round_away(2**17 * v) for v in h[:33]]


def be_taps(alpha, sps):
    k = np.arange(33) - 16
    u = alpha * k / sps
    b = np.sinc(u - 0.5) + np.sinc(u + 0.5)
    g = b / np.sum(b)
    phi = np.pi * (1 + alpha) * k / sps
    return ([round_away(2**17 * v) for v in g * np.cos(phi)],
            [round_away(2**17 * v) for v in g * np.sin(phi)])


def coef_word(value, shift):
    return ((int(value) & ((1 << 26) - 1)) << 6) | shift


def pi_coefficient(value):
    """Largest shift that keeps |m| < 2^25, as the host writes it."""
    for shift in range(63, -1, -1):
        m = round_away(value * 2**shift)
        if abs(m) < 2**25:
            return coef_word(m, shift), m, shift
    raise ValueError(value)


def loop_gains(bn_ts, zeta, kd, step):
    theta = bn_ts / (zeta + 1 / (4 * zeta))
    denom = 1 + 2 * zeta * theta + theta**2
    kp_n = 4 * zeta * theta / denom
    ki_n = 4 * theta**2 / denom
    scale = step / kd
    return kp_n * scale, ki_n * scale


TESTS = {
    "open_loop_4sps": {"sps": 4, "closed": False, "samples": 700},
    "open_loop_8sps": {"sps": 8, "closed": False, "samples": 700},
    "open_loop_reset": {"sps": 4, "closed": False, "samples": 700, "clear": False},
    "open_loop_clears": {"sps": 4, "closed": False, "samples": 1400, "clears": 12},
    "pullin_4sps": {"sps": 4, "closed": True, "symbols": 3000, "ppm": 100.0, "level": 2.0**21},
    "pullin_8sps": {"sps": 8, "closed": True, "symbols": 2000, "ppm": 100.0, "level": 2.0**19},
    "pullin_4sps_wide": {"sps": 4, "closed": True, "symbols": 3000, "ppm": 100.0, "level": 2.0**21,
                         "bn_ts": 0.01},
}

ALPHA = 0.35
TARGET = 0x1A00


def clean_qpsk(rng, sps, symbols, ppm, level):
    """RRC-shaped QPSK sampled at fs_mf with symbols (1 + ppm) faster than nominal."""
    period = sps / (1 + ppm * 1e-6)
    count = int(symbols * period) + 1
    data = (rng.integers(0, 2, symbols + 40) * 2 - 1) + 1j * (rng.integers(0, 2, symbols + 40) * 2 - 1)
    n = np.arange(count)
    x = np.zeros(count, complex)
    span = 12
    centre = np.arange(symbols + 40) * period + 7.3
    for k, symbol in enumerate(data):
        lo = max(0, int(centre[k] - span * sps))
        hi = min(count, int(centre[k] + span * sps) + 1)
        if lo >= hi:
            continue
        t = (n[lo:hi] - centre[k]) / period
        x[lo:hi] += symbol * rrc_continuous(ALPHA, t)
    return x * level / np.sqrt(2)


def rrc_continuous(alpha, t):
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-9:
            out[i] = 1 - alpha + 4 * alpha / np.pi
        elif abs(abs(4 * alpha * x) - 1) < 1e-6:
            out[i] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                           + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
        else:
            out[i] = (np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha))) \
                / (np.pi * x * (1 - (4 * alpha * x) ** 2))
    return out


def settings_for(test, seed):
    spec = TESTS[test]
    sps = spec["sps"]
    step = int(round(2**32 * 2 / sps))
    recip = int(round(2**53 / step))
    rng = np.random.default_rng(seed)
    if spec["closed"]:
        x = clean_qpsk(rng, sps, spec["symbols"], spec["ppm"], spec["level"])
        re = np.clip(np.round(x.real), -2**23, 2**23 - 1).astype(np.int64)
        im = np.clip(np.round(x.imag), -2**23, 2**23 - 1).astype(np.int64)
        p_on = 2.0 ** (TARGET / 256) / (1 - ALPHA / 4)
        kd = 1.07 * p_on / 1024
        kp, ki = loop_gains(spec.get("bn_ts", 0.002), 0.707, kd, step)
        kp_word, _, _ = pi_coefficient(kp)
        ki_word, _, _ = pi_coefficient(ki)
        run, hold, gain_init = 1, 0, 0
    else:
        count = spec["samples"]
        sigma = 2.0**21
        re = np.clip(np.round(rng.normal(0, sigma, count)), -2**23, 2**23 - 1).astype(np.int64)
        im = np.clip(np.round(rng.normal(0, sigma, count)), -2**23, 2**23 - 1).astype(np.int64)
        re[100:110] = 2**23 - 1
        im[200:210] = -2**23
        kp_word = ki_word = 0
        run, hold, gain_init = 0, 1, 0x0123 if sps == 4 else 0x0080
    settings = {
        "spacing": SPACING,
        "samples": len(re),
        "run": run,
        "hold": hold,
        "gain_init": gain_init,
        "gain_max": 0x0C00,
        "target": TARGET,
        "block_log2": 6,
        "loop_shift": 1,
        "be_block_log2": 2,
        "step": step,
        "step_recip": recip,
        "kp": kp_word,
        "ki": ki_word,
        "int_limit": int(round(250e-6 * step)),
        "int_flag": int(round(200e-6 * step)),
        "prop_limit": int(round(2000e-6 * step)),
    }
    return settings, re, im


def clear_points(test, settings):
    """Samples after which a clear comes, each in the middle of a band-edge block.

    A block is 4 << be_block_log2 samples from the last clear, and the gap before
    every clear leaves the last complete block time to come out.
    """
    block = 4 << settings["be_block_log2"]
    points = []
    last = -1
    for k in range(TESTS[test].get("clears", 0)):
        last += block * (2 + k % 3) + block // 2 + k % 5
        points.append(last)
    return [n for n in points if n < settings["samples"] - block]


GARDNER_ERRORS = 3000


def gardner_value(rng):
    if rng.random() < 0.1:
        return int(rng.choice([-32768, -32767, 32767]))
    return int(rng.integers(-32768, 32768))


def gardner_sequence(seed):
    """On-time and mid-symbol interpolants for the Gardner detector alone, with a
    clear every 1,000 symbols. Every third error is steered so that the 34-bit
    sum ends in ten ones, the case where the dropped bits are all carries."""
    rng = np.random.default_rng(seed)
    lines = []
    previous = None
    for k in range(GARDNER_ERRORS):
        if k % 1000 == 999:
            lines.append((2, 0, 0))
            previous = None
        if previous is None:
            previous = (gardner_value(rng), gardner_value(rng))
            lines.append((1,) + previous)
            continue
        middle = [gardner_value(rng), gardner_value(rng)]
        on_time = [gardner_value(rng), gardner_value(rng)]
        if k % 3 == 0:
            middle[0] |= 1
            if middle[0] > 32767:
                middle[0] -= 2
            partial = middle[1] * (on_time[1] - previous[1])
            low = ((1023 - partial) * pow(middle[0], -1, 1024)) % 1024
            first = -((32768 + previous[0] + low) // 1024)
            last = (32767 - previous[0] - low) // 1024
            on_time[0] = previous[0] + low + 1024 * int(rng.integers(first, last + 1))
        lines.append((0, middle[0], middle[1]))
        lines.append((1, on_time[0], on_time[1]))
        previous = tuple(on_time)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    if args.test == "gardner_exact":
        lines = gardner_sequence(args.seed)
        (out / "gardner_in.txt").write_text("\n".join(" ".join(map(str, line)) for line in lines)
                                            + "\n")
        print(f"{args.test}: {len(lines)} lines")
        return
    settings, re, im = settings_for(args.test, args.seed)
    sps = TESTS[args.test]["sps"]
    (out / "settings.txt").write_text("\n".join(str(v & 0xFFFFFFFF if k in ("kp", "ki") else v)
                                                for k, v in settings.items()) + "\n")
    (out / "settings.json").write_text(json.dumps(settings, indent=1))
    mf = mf_taps(ALPHA, sps)
    be_re, be_im = be_taps(ALPHA, sps)
    lines = [str(v) for v in mf] + [f"{r} {i}" for r, i in zip(be_re, be_im)]
    (out / "coefs.txt").write_text("\n".join(lines) + "\n")
    (out / "input.txt").write_text("\n".join(f"{r} {i}" for r, i in zip(re, im)) + "\n")
    clears = clear_points(args.test, settings)
    (out / "clears.txt").write_text("".join(f"{n}\n" for n in clears))
    print(f"{args.test}: {len(re)} samples, step {settings['step']}")


if __name__ == "__main__":
    main()
