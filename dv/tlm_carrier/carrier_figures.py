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


COS_TABLE = np.round(32767 * np.cos(2 * np.pi * (np.arange(1024) + 0.5) / 1024)).astype(np.int64)


def pull_in(k1, k2, tau, m, offsets, phases, symbols, shifts, thresholds):
    """Second-order Costas loop in the phase domain, one trace per offset and start phase.

    The error is linear over the whole 1/M turn, the NCO phase is delayed as in
    the loop model, and the lock metric is the detector's running average. For
    each shift and threshold it returns the longest run of metrics at or above
    the threshold that a trace had reached before its last cycle slip, with
    traces still slipping at the end counted in full.
    """
    offset = np.repeat(offsets, len(phases))
    start = np.tile(phases, len(offsets))
    count = len(offset)
    q = int(tau)
    g = 1.0 - (tau - q)
    theta_at = np.zeros((q + 2, count))
    freq_at = np.zeros((q + 2, count))
    theta = np.zeros(count)
    nu = np.zeros(count)
    average = {s: np.zeros(count, dtype=np.int64) for s in shifts}
    keys = [(s, t) for s in shifts for t in thresholds]
    run = {key: np.zeros(count, dtype=np.int64) for key in keys}
    pending = {key: np.zeros(count, dtype=np.int64) for key in keys}
    longest = {key: np.zeros(count, dtype=np.int64) for key in keys}
    slips = np.zeros(count, dtype=np.int64)
    last = np.full(count, -1)
    point = None
    for k in range(symbols):
        slot = (k - q - 1) % (q + 2)
        phase = start + offset * k - (theta_at[slot] + g * freq_at[slot])
        nearest = np.round(phase * m)
        error = phase - nearest / m
        slip = np.zeros(count, bool) if point is None else nearest != point
        point = nearest
        slips += slip
        last = np.where(slip, k, last)
        c = COS_TABLE[np.floor(m * error * 1024).astype(np.int64) & 1023]
        for s in shifts:
            average[s] += (c * 128 - average[s]) >> s
            metric = average[s] >> 7
            for t in thresholds:
                key = (s, t)
                longest[key] = np.where(slip, np.maximum(longest[key], pending[key]), longest[key])
                pending[key] = np.where(slip, run[key], pending[key])
                run[key] = np.where(metric >= t, run[key] + 1, 0)
                pending[key] = np.maximum(pending[key], run[key])
        nu = nu + k2 * error
        write = nu + k1 * error
        theta_at[k % (q + 2)] = theta
        freq_at[k % (q + 2)] = write
        theta = theta + write
    beating = last > symbols * 7 // 8
    for key in keys:
        longest[key] = np.where(beating, np.maximum(longest[key], pending[key]), longest[key])
    return offset, start, slips, longest


def lock_in(offset, start, slips, m):
    """Largest offset of the grid up to which no start phase within a quarter of the range slips."""
    central = np.abs(start) <= 0.25 / m
    first = offset[central & (slips > 0)].min(initial=np.inf)
    return offset[offset < first].max(initial=0.0)


def pull_in_table(m=4, bn_ts=(0.005, 0.01), taus=(4, 8, 10), shifts=(2, 4, 6),
                  thresholds=(0.25, 0.5, 0.75), phases=24):
    """Lock-in range in Rs and the longest beat runs in symbols, per Bn T and tau."""
    levels = tuple(round(t * 32768) for t in thresholds)
    rows = []
    for bn_t in bn_ts:
        for q in taus:
            _, k, _, _ = design(2, bn_t, q)
            top = 4.0 * bn_t / m
            offsets = np.linspace(top / 160, top, 160)
            starts = (np.arange(phases) + 0.5) / phases / m - 0.5 / m
            offset, start, slips, longest = pull_in(k[0], k[1], q, m, offsets, starts,
                                                    int(60 / bn_t), shifts, levels)
            runs = {(s, t): int(longest[(s, v)].max()) for s in shifts
                    for t, v in zip(thresholds, levels)}
            rows.append((bn_t, q, lock_in(offset, start, slips, m), runs))
    return rows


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

    print("Costas pull-in, second order: M, Bn T, tau/T, lock-in (Rs), longest run before the last slip "
          "(shift: thresholds 0.25 0.5 0.75)")
    for m, bn_ts, taus in ((4, (0.005, 0.01), (4, 8, 10)), (4, (0.0025,), (8,)), (2, (0.005,), (8,))):
        for bn_t, q, edge, runs in pull_in_table(m, bn_ts, taus):
            cells = "  ".join(f"{s}: " + " ".join(f"{runs[(s, t)]:3d}" for t in (0.25, 0.5, 0.75))
                              for s in (2, 4, 6))
            print(f"  {m} {bn_t} {q:2d} {edge:.5f}  {cells}")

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
