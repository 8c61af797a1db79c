"""Host design procedures of the demodulator: filter taps, loop coefficients and thresholds."""

import math

import numpy as np
from scipy import optimize

from . import loop_design as ld
from . import tlm_signal as ts

ZETA = 0.7071
THIRD_A = 1.0 + math.sqrt(2.0)
THIRD_BN = 0.9053
MF_TAPS = 65
BE_TAPS = 33
BE_DECIM = 4
AGC_TARGET = 0x1A00  # 26.0, rms 2^12.5 per component
COEF_LIMIT = (1 << 17) - 1


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


def encode(value):
    """Register word (m << 6 | s) of a value m 2^-s, as a signed 32-bit integer."""
    return ld.signed32(ld.encode(value, 1.0))


def decode(word):
    word &= 0xFFFFFFFF
    m = word >> 6
    if m >> 25:
        m -= 1 << 26
    return m * 2.0 ** -(word & 63)


# ---------------------------------------------------------------------------
# steps and filters
# ---------------------------------------------------------------------------

def step_words(samples_per_symbol):
    """Nominal timing step W = 2 / sps (Q0.32) and its reciprocal (Q3.21)."""
    step = int(round(2.0 / samples_per_symbol * 2.0**32))
    return step, int(round(2.0**53 / step))


def timing_limits(step, int_ppm=250.0, flag_ppm=200.0, prop_ppm=2000.0):
    return {"int_limit": int(round(int_ppm * 1e-6 * step)),
            "int_flag": int(round(flag_ppm * 1e-6 * step)),
            "prop_limit": int(round(prop_ppm * 1e-6 * step))}


def mf_taps(alpha, samples_per_symbol):
    """h[0] to h[32] in Q1.17: the root-raised cosine truncated to 65 taps, unit energy."""
    t = (np.arange(MF_TAPS) - MF_TAPS // 2) / samples_per_symbol
    h = ts.rrc(t, alpha)
    h /= np.sqrt(np.sum(h * h))
    return [round_away(2.0**17 * value) for value in h[: MF_TAPS // 2 + 1]]


def mf_full(taps):
    half = np.array(taps, dtype=float)
    return np.concatenate((half, half[-2::-1])) / 2.0**17


def be_taps(alpha, samples_per_symbol):
    """Upper band-edge taps (be_re, be_im) in Q1.17."""
    k = np.arange(BE_TAPS)
    u = alpha * (k - 16) / samples_per_symbol
    b = np.sinc(u - 0.5) + np.sinc(u + 0.5)
    g = b / np.sum(b)
    phi = np.pi * (1.0 + alpha) * (k - 16) / samples_per_symbol
    return ([round_away(2.0**17 * x) for x in g * np.cos(phi)],
            [round_away(2.0**17 * x) for x in g * np.sin(phi)])


# ---------------------------------------------------------------------------
# detector gains
# ---------------------------------------------------------------------------

def raised_cosine(t, alpha):
    t = np.asarray(t, dtype=float)
    den = 1.0 - (2.0 * alpha * t) ** 2
    edge = np.abs(den) < 1e-10
    out = np.sinc(t) * np.cos(np.pi * alpha * t) / np.where(edge, 1.0, den)
    out[edge] = np.pi / 4.0 * np.sinc(1.0 / (2.0 * alpha))
    return out


def gardner_curve(tau, alpha):
    """Mean Gardner error over the on-time power for unit-power symbols, tau in symbols (late > 0)."""
    j = np.arange(-400, 401)
    g = lambda t: raised_cosine(t, alpha)  # noqa: E731
    return float(np.sum(g(-0.5 + tau - j) * (g(tau - j) - g(tau - 1.0 - j))))


def gardner_slope(alpha):
    d = 1e-4
    return (gardner_curve(d, alpha) - gardner_curve(-d, alpha)) / (2.0 * d)


def signal_fraction(esn0_db):
    """Share of the matched-filter output power that is signal, Es / (Es + N0)."""
    if esn0_db is None:
        return 1.0
    snr = 10.0 ** (esn0_db / 10.0)
    return snr / (1.0 + snr)


def on_time_power(alpha, target=AGC_TARGET):
    return 2.0 ** (target / 256.0) / (1.0 - alpha / 4.0)


def band_edge_stats(alpha, samples_per_symbol, offsets, esn0_db=None, symbols=4000, block_log2=0,
                    seed=7):
    """Band-edge power difference |U|^2 - |L|^2 over the input signal power, by carrier offset.

    Computed on the model waveform with the quantized taps. Returns the mean
    S(df) for each offset (in Rs) and the standard deviation of the mean over
    blocks of 2^block_log2 outputs.
    """
    rng = np.random.default_rng(seed)
    wave = ts.make_waveform(ts.QPSK, samples_per_symbol, symbols, rng, alpha=alpha, esn0_db=esn0_db)
    be_re, be_im = be_taps(alpha, samples_per_symbol)
    taps = (np.array(be_re) + 1j * np.array(be_im)) / 2.0**17
    n = np.arange(len(wave.total))
    signal_power = np.mean(np.abs(wave.signal) ** 2)
    block = 1 << block_log2
    means, spreads = [], []
    for offset in offsets:
        x = wave.total * np.exp(2j * np.pi * offset / samples_per_symbol * n)
        upper = np.convolve(x, taps)[BE_TAPS:len(x)][::BE_DECIM]
        lower = np.convolve(x, np.conj(taps))[BE_TAPS:len(x)][::BE_DECIM]
        d = (np.abs(upper) ** 2 - np.abs(lower) ** 2) / signal_power
        blocks = d[: len(d) // block * block].reshape(-1, block).mean(axis=1)
        means.append(float(np.mean(d)))
        spreads.append(float(np.std(blocks)))
    return np.array(means), np.array(spreads)


def band_edge_slope(alpha, samples_per_symbol):
    """Slope of S(df) at zero per unit df/Rs, noiseless."""
    d = 0.01
    means, _ = band_edge_stats(alpha, samples_per_symbol, (-d, d))
    return (means[1] - means[0]) / (2.0 * d)


# ---------------------------------------------------------------------------
# timing loop
# ---------------------------------------------------------------------------

def timing_gains(bn_ts, zeta=ZETA):
    theta = bn_ts / (zeta + 1.0 / (4.0 * zeta))
    den = 1.0 + 2.0 * zeta * theta + theta * theta
    return 4.0 * zeta * theta / den, 4.0 * theta * theta / den


def timing_coefficients(alpha, samples_per_symbol, bn_ts, zeta=ZETA, target=AGC_TARGET, esn0_db=None):
    """kp and ki for the requested Bn Ts; the detector gain counts the signal share at esn0_db."""
    w = 2.0 / samples_per_symbol
    kd = gardner_slope(alpha) * on_time_power(alpha, target) * signal_fraction(esn0_db) / 2.0**10
    kp_norm, ki_norm = timing_gains(bn_ts, zeta)
    kp = kp_norm * w * 2.0**32 / kd
    ki = ki_norm * w * 2.0**32 / kd
    return {"kp": encode(kp), "ki": encode(ki), "kd": kd, "kp_value": kp, "ki_value": ki}


# ---------------------------------------------------------------------------
# carrier loops with the loop delay
# ---------------------------------------------------------------------------

def _split_delay(tau):
    q = int(math.floor(tau + 1e-12))
    return q, tau - q


U = ld.Rational([1.0, -1.0])
ONE = ld.Rational([1.0])
Z1 = ld.Rational([0.0, 1.0])


def _over_u(r, count=1):
    for _ in range(count):
        r = r * ld.Rational([1.0], [1.0, -1.0])
    return r


def costas_open_loop(k1, k2, k3, tau):
    q, d = _split_delay(tau)
    g = 1.0 - d
    tf = ONE.scale(k1) + _over_u(ONE.scale(k2)) + _over_u(Z1.scale(k3), 2)
    t2r = _over_u(ONE.scale(k3))
    theta = _over_u((tf + t2r.scale(0.5)).delay(1))
    return (theta + tf.scale(g) + t2r.scale(g * g / 2.0)).delay(q + 1)


def fll_open_loop(g1, g2, tau):
    q, d = _split_delay(tau)
    g = 1.0 - d
    f = _over_u(ld.Rational([g1, -g1]) + Z1.scale(g2), 2)
    r = _over_u(ONE.scale(g2))
    average = f.scale(g) + f.delay(1).scale(d) + r.scale(g * g / 2.0) + r.delay(1).scale((1.0 - g * g) / 2.0)
    return average.delay(q + 1)


def closed_loop(open_loop):
    num, den = open_loop.num, open_loop.den
    while True:
        a = ld._deflate_unit_root(num)
        b = ld._deflate_unit_root(den)
        if a is None or b is None:
            break
        num, den = a, b
    size = max(len(num), len(den))
    num = np.pad(num, (0, size - len(num)))
    den = np.pad(den, (0, size - len(den))) + num
    last = np.max(np.nonzero(np.abs(den) + np.abs(num) > 1e-300))
    return num[: last + 1] / den[0], den[: last + 1] / den[0]


def realized_bn_t(open_loop):
    num, den = closed_loop(open_loop)
    if not ld.is_stable(num, den):
        return np.inf
    h = ld.impulse_response(num, den)
    return float(np.sum(h * h)) / 2.0


def _gains(kind, w, zeta=ZETA):
    if kind == "costas2":
        return (2.0 * zeta * w - w * w / 2.0, w * w, 0.0)
    if kind == "costas3":
        return (THIRD_A * w - THIRD_A * w * w / 2.0 + w**3 / 4.0, THIRD_A * w * w, w**3)
    return (2.0 * zeta * w, w * w)


def _open(kind, gains, tau):
    if kind == "fll":
        return fll_open_loop(gains[0], gains[1], tau)
    return costas_open_loop(*gains, tau)


def design_loop(kind, bn_t, tau, zeta=ZETA):
    """Gains of a Costas ('costas2', 'costas3') or FLL ('fll') loop whose discrete Bn T is bn_t.

    tau is the loop delay in updates. Returns the gains, the wn ratio to the
    analog design and the closed-loop peaking.
    """
    if kind == "costas3":
        w0 = bn_t / THIRD_BN
    else:
        w0 = 2.0 * bn_t / (zeta + 1.0 / (4.0 * zeta))

    def error(scale):
        value = realized_bn_t(_open(kind, _gains(kind, w0 * scale, zeta), tau))
        return (value if np.isfinite(value) else 1e6 * bn_t) - bn_t

    scale = optimize.brentq(error, 0.2, 1.5, xtol=1e-12, rtol=1e-12)
    gains = _gains(kind, w0 * scale, zeta)
    num, den = closed_loop(_open(kind, gains, tau))
    if not ld.is_stable(num, den):
        raise ValueError("matched loop is unstable")
    return {"gains": gains, "ratio": scale, "peaking_db": ld.peaking_db(num, den)}


def carrier_registers(costas, fll, symbol_clocks, be_clocks, k_be):
    k1, k2, k3 = costas["gains"]
    g1, g2 = fll["gains"]
    return {
        "costas_c1": encode(k1 * 2.0**24 / symbol_clocks),
        "costas_c2": encode(k2 * 2.0**24 / symbol_clocks),
        "costas_c3": encode(k3 * 2.0**40 / symbol_clocks**2),
        "fll_c1": encode(g1 * 2.0**48 / (k_be * symbol_clocks)),
        "fll_c2": encode(g2 * 2.0**64 / (k_be * symbol_clocks * be_clocks)),
    }


# ---------------------------------------------------------------------------
# lock detector and band-edge alarm
# ---------------------------------------------------------------------------

def cos_m_stats(modulation, esn0_db, count=200000, seed=3):
    """Mean and standard deviation of cos(M phi) per symbol for ideal symbols."""
    rng = np.random.default_rng(seed)
    order = ts.ORDER[modulation]
    bits = rng.integers(0, 2, size=(count, ts.BITS[modulation])).astype(np.int8)
    a = ts.map_symbols(bits, modulation)
    sigma = math.sqrt(0.5 / 10.0 ** (esn0_db / 10.0))
    z = a + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    phi = np.angle(z) - (np.pi / 4.0 if modulation == ts.QPSK else 0.0)
    c = np.cos(order * phi)
    return float(np.mean(c)), float(np.std(c))


def q15(value):
    return int(round(value * 32768.0))


# ---------------------------------------------------------------------------
# timing pull-in at the symbol rate
# ---------------------------------------------------------------------------

def gardner_noise(alpha, samples_per_symbol, esn0_db, symbols=20000, seed=11):
    """Standard deviation of one Gardner error at zero timing error, over K_g P_on."""
    rng = np.random.default_rng(seed)
    wave = ts.make_waveform(ts.QPSK, samples_per_symbol, symbols, rng, alpha=alpha, esn0_db=esn0_db,
                            timing_start=0.0)
    h = mf_full(mf_taps(alpha, samples_per_symbol))
    y = np.convolve(wave.total, h)
    t0 = wave.times[0]
    k = np.arange(40, symbols - 40)
    position = (k - t0) * samples_per_symbol + MF_TAPS // 2
    grid = np.arange(len(y))
    on = np.interp(position, grid, y.real) + 1j * np.interp(position, grid, y.imag)
    mid = np.interp(position - samples_per_symbol / 2, grid, y.real) \
        + 1j * np.interp(position - samples_per_symbol / 2, grid, y.imag)
    e = np.real(np.conj(mid[1:]) * (on[1:] - on[:-1]))
    signal_on = samples_per_symbol
    return float(np.std(e) / (gardner_slope(alpha) * signal_on))


def timing_pullin(alpha, samples_per_symbol, esn0_db, bn_ts, start=0.5, trials=200, limit=0.05,
                  symbols=20000, seed=5):
    """Symbols until the timing error first falls under `limit` from `start`, for each trial.

    The loop runs on the normalized S-curve with Gaussian detector noise, and
    its gains are those of the design at the same Es/N0.
    """
    rng = np.random.default_rng(seed)
    kp, ki = timing_gains(bn_ts)
    sigma = gardner_noise(alpha, samples_per_symbol, esn0_db)
    slope = gardner_slope(alpha)
    grid = np.linspace(-0.5, 0.5, 1001)
    curve = np.array([gardner_curve(t, alpha) for t in grid]) / slope
    times = []
    for _ in range(trials):
        tau = start + rng.normal(0.0, 1e-3)
        integrator = 0.0
        found = symbols
        for k in range(symbols):
            wrapped = (tau + 0.5) % 1.0 - 0.5
            if abs(wrapped) < limit:
                found = k
                break
            error = np.interp(wrapped, grid, curve) + sigma * rng.standard_normal()
            integrator += ki * error
            tau -= kp * error + integrator
        times.append(found)
    return np.array(times)


def floor_average(sigma, shift, steps=40000, seed=9):
    """Mean and spread of A = A + ((x - A) >>> shift) for zero-mean Gaussian x of the given spread.

    The shift rounds towards minus infinity, so A settles below the mean of x.
    """
    rng = np.random.default_rng(seed)
    x = np.floor(rng.normal(0.0, sigma, steps)).astype(np.int64)
    average = 0
    trace = np.empty(steps, dtype=np.int64)
    for k in range(steps):
        average += (int(x[k]) - average) >> shift
        trace[k] = average
    settled = trace[steps // 4:]
    return float(np.mean(settled)), float(np.std(settled))
