#!/usr/bin/env python3
"""Loop-design and M2M4 figures of the carrier page, from its formulas."""

import numpy as np
from scipy.optimize import brentq
from scipy.signal import freqz, lfilter

ROOT2 = 1 + np.sqrt(2)
ZETA = 0.7071
PEAK_LIMIT = {2: 2.1 + 1, 3: 2.95 + 1}
U = np.array([1.0, -1.0])


def padd(a, b):
    out = np.zeros(max(len(a), len(b)))
    out[:len(a)] += a
    out[:len(b)] += b
    return out


def costas_open(k1, k2, k3, q, d):
    g = 1 - d
    freq = padd(padd(k1 * np.convolve(U, U), k2 * U), [0, k3])
    rate = k3 * U
    theta = np.convolve([0, 1], padd(freq, 0.5 * rate))
    inner = padd(theta, np.convolve(U, padd(g * freq, 0.5 * g * g * rate)))
    return np.concatenate([np.zeros(q + 1), inner]), np.convolve(np.convolve(U, U), U)


def fll_open(g1, g2, q, d):
    g = 1 - d
    freq = padd(g1 * U, [0, g2])
    rate = g2 * U
    inner = padd(np.convolve([g, d], freq), np.convolve([g * g / 2, (1 - g * g) / 2], rate))
    return np.concatenate([np.zeros(q + 1), inner]), np.convolve(U, U)


def closed(num, den):
    size = max(len(num), len(den))
    num = np.pad(num, (0, size - len(num)))
    return num, np.pad(den, (0, size - len(den))) + num


def noise_bandwidth(num, den, length=20000):
    impulse = np.zeros(length)
    impulse[0] = 1
    h = lfilter(num, den, impulse)
    return np.sum(h * h) / 2


def stable(num, den):
    impulse = np.zeros(200000)
    impulse[0] = 1
    h = lfilter(num, den, impulse)
    return np.max(np.abs(h[-20000:])) < 1e-6 * np.max(np.abs(h))


def peak_db(num, den):
    grid = np.concatenate([np.linspace(1e-5, 0.05, 20000), np.linspace(0.05, np.pi, 20000)])
    _, response = freqz(num, den, worN=grid)
    return 20 * np.log10(np.max(np.abs(response)))


def gains(loop, w):
    if loop == 3:
        return ROOT2 * w - ROOT2 * w * w / 2 + w**3 / 4, ROOT2 * w * w, w**3
    if loop == 2:
        return 2 * ZETA * w - w * w / 2, w * w, 0.0
    return 2 * ZETA * w, w * w


def model(loop, k, q, d):
    if loop == "fll":
        return closed(*fll_open(*k, q, d))
    return closed(*costas_open(*k, q, d))


def design(loop, bn_t, q, d=0.0):
    analog = bn_t / 0.9053 if loop == 3 else bn_t / ((ZETA + 1 / (4 * ZETA)) / 2)
    order = 2 if loop == "fll" else loop

    def error(w):
        return noise_bandwidth(*model(loop, gains(order if loop != "fll" else "fll", w), q, d)) - bn_t

    w = brentq(error, 0.2 * analog, 1.5 * analog)
    k = gains(order if loop != "fll" else "fll", w)
    num, den = model(loop, k, q, d)
    return w / analog, k, stable(num, den), peak_db(num, den)


def largest_bn_t(loop, q):
    limit = PEAK_LIMIT[2 if loop == "fll" else loop]
    best = None
    for bn_t in np.arange(0.001, 0.08, 0.001):
        _, _, ok, peak = design(loop, bn_t, q)
        if not ok or peak > limit:
            break
        best = bn_t
    return best


def main():
    print("Bn T = 0.01: loop, tau/T, wn ratio, gains, peak dB")
    for loop in (2, 3, "fll"):
        for q in (0, 8):
            ratio, k, ok, peak = design(loop, 0.01, q)
            print(f"  {loop} {q} {ratio:.3f} {[float(f'{x:.4g}') for x in k]} {peak:.2f} {ok}")
    print("largest Bn T within the peaking rule: loop, tau/T, Bn T")
    for loop in (2, 3, "fll"):
        for q in (4, 8):
            print(f"  {loop} {q} {largest_bn_t(loop, q):.3f}")
    print("all gains at their bounds: tau/T, peak dB (third-order Costas)")
    bounds = (2.0**-5, 2.0**-11, 2.0**-19)
    for q in (0, 4, 8, 10):
        num, den = closed(*costas_open(*bounds, q, 0.0))
        print(f"  {q} {peak_db(num, den):.2f} {stable(num, den)}")

    print("M2M4 over N QPSK symbols, 400 blocks: N, Es/N0, mean error, 95th percentile")
    rng = np.random.default_rng(1)
    for n in (1024, 4096, 16384):
        for esn0 in (3, 8, 15):
            noise = np.sqrt(10 ** (-esn0 / 10) / 2)
            x = np.exp(1j * np.pi / 2 * rng.integers(0, 4, (400, n)))
            x = x + noise * (rng.standard_normal((400, n)) + 1j * rng.standard_normal((400, n)))
            p = np.abs(x) ** 2
            a = (p * p).mean(axis=1) / p.mean(axis=1) ** 2
            root = np.sqrt(np.clip(2 - a, 1e-12, None))
            est = 10 * np.log10(root / np.clip(1 - root, 1e-12, None))
            print(f"  {n} {esn0} {est.mean() - esn0:.2f} {np.percentile(np.abs(est - esn0), 95):.2f}")


if __name__ == "__main__":
    main()
