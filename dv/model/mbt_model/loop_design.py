"""Loop coefficients from a requested noise bandwidth, and linear theory."""

import numpy as np
from scipy import optimize, signal

F_ADC = 600e6
TRACK_LATENCY = 75
DAMPING = 0.7071
THIRD_ORDER_A = 1.0 + np.sqrt(2.0)
THIRD_ORDER_BN = (THIRD_ORDER_A**3 + THIRD_ORDER_A**2 - THIRD_ORDER_A) / (4.0 * (THIRD_ORDER_A**2 - 1.0))
MIN_POLE_DAMPING = 0.5

# register units of m * 2^-s
FREQ_UNIT = F_ADC / 2**24  # Hz per turn
RATE_UNIT = F_ADC**2 / 2**40  # Hz/s per turn
MANTISSA_LIMIT = 1 << 25


# ---------------------------------------------------------------------------
# analog prototypes
# ---------------------------------------------------------------------------

def analog_wn(bn, order, zeta=DAMPING):
    """Natural frequency in rad/s of the analog loop with noise bandwidth bn."""
    if order == 3:
        return bn / THIRD_ORDER_BN
    return 2.0 * bn / (zeta + 1.0 / (4.0 * zeta))


def analog_gains(wn, order, zeta=DAMPING):
    if order == 3:
        return THIRD_ORDER_A * wn, THIRD_ORDER_A * wn**2, wn**3
    return 2.0 * zeta * wn, wn**2, 0.0


def pll_coefficients(wn, period, order, zeta=DAMPING):
    """c1, c2 (Hz per turn) and c3 (Hz/s per turn) of the bilinear PLL filter."""
    k1, k2, k3 = analog_gains(wn, order, zeta)
    c1 = k1 - k2 * period / 2.0 + k3 * period**2 / 4.0
    c2 = k2 * period
    c3 = k3 * period
    return c1, c2, c3


def fll_coefficients(wn, zeta=DAMPING):
    """cf1 (Hz per turn) and cf2 (Hz/s per turn), independent of T."""
    k1, k2, _ = analog_gains(wn, 2, zeta)
    return k1, k2


# ---------------------------------------------------------------------------
# rational functions in z^-1, coefficients in ascending powers
# ---------------------------------------------------------------------------

def _add(a, b):
    size = max(len(a), len(b))
    out = np.zeros(size)
    out[: len(a)] += a
    out[: len(b)] += b
    return out


def _delay(a, count):
    return np.concatenate((np.zeros(count), a))


class Rational:
    def __init__(self, num, den=(1.0,)):
        self.num = np.asarray(num, dtype=float)
        self.den = np.asarray(den, dtype=float)

    def __add__(self, other):
        return Rational(_add(np.convolve(self.num, other.den), np.convolve(other.num, self.den)),
                        np.convolve(self.den, other.den))

    def __sub__(self, other):
        return self + other.scale(-1.0)

    def __mul__(self, other):
        return Rational(np.convolve(self.num, other.num), np.convolve(self.den, other.den))

    def scale(self, value):
        return Rational(self.num * value, self.den)

    def delay(self, count):
        return Rational(_delay(self.num, count), self.den)


U = np.array([1.0, -1.0])
ONE = Rational([1.0])


def _deflate_unit_root(poly):
    """Divide by (1 - z^-1) if z = 1 is a root, else return None."""
    total = np.cumsum(poly)
    if abs(total[-1]) > 1e-9 * max(1.0, np.max(np.abs(poly))):
        return None
    return total[:-1]


def controller(c, period, fll):
    """Written frequency F and rate R per unit phase error E."""
    if fll:
        cf1, cf2 = c
        frequency = Rational(_add(cf1 * U, [0.0, period * cf2]), U)
        rate = Rational([cf2])
    else:
        c1, c2, c3 = c
        u2 = np.convolve(U, U)
        frequency = Rational(_add(_add(c1 * u2, c2 * U), [0.0, period * c3]), u2)
        rate = Rational([c3], U)
    return frequency, rate


def open_loop(c, period, tau, fll=False):
    """G = Phi / E from the discrete loop model with delay tau."""
    q = int(np.floor(tau / period + 1e-12))
    d = tau / period - q
    g = 1.0 - d
    frequency, rate = controller(c, period, fll)
    theta = (frequency.scale(period) + rate.scale(period**2 / 2.0)).delay(1) * Rational([1.0], U)
    now = frequency.scale(period * g**2 / 2.0) + rate.scale(period**2 * g**3 / 6.0)
    late = (frequency.scale(period * d**2 / 2.0)
            + rate.scale(period**2 * d**2 * (3.0 - d) / 6.0)).delay(1)
    phi = (theta + now - late).delay(1 + q)
    return phi


def closed_loop(c, period, tau, fll=False):
    g = open_loop(c, period, tau, fll)
    num, den = g.num, g.den
    while True:
        a = _deflate_unit_root(num)
        b = _deflate_unit_root(den)
        if a is None or b is None:
            break
        num, den = a, b
    den = _add(den, num)
    size = max(len(num), len(den))
    num = np.pad(num, (0, size - len(num)))
    den = np.pad(den, (0, size - len(den)))
    last = np.max(np.nonzero(np.abs(den) + np.abs(num) > 0))
    return num[: last + 1] / den[0], den[: last + 1] / den[0]


def is_stable(num, den):
    roots = np.roots(np.trim_zeros(den, "b"))
    return bool(np.all(np.abs(roots) < 1.0 - 1e-12))


def pole_damping(den, period):
    """Smallest damping -Re(s)/|s| over the complex pole pairs, s = ln(z) / T."""
    roots = np.roots(np.trim_zeros(den, "b"))
    worst = np.inf
    for z in roots:
        if abs(z.imag) < 1e-12 or z == 0:
            continue
        s = np.log(z) / period
        worst = min(worst, -s.real / abs(s))
    return worst


def peaking_db(num, den, points=20000):
    w = np.linspace(0.0, np.pi, points)
    h = signal.freqz(num, den, worN=w)[1]
    return 20.0 * np.log10(np.max(np.abs(h)))


def impulse_response(num, den):
    """Closed-loop impulse response, long enough for its tail to vanish."""
    length = 1 << 14
    while True:
        impulse = np.zeros(length)
        impulse[0] = 1.0
        h = signal.lfilter(num, den, impulse)
        if np.max(np.abs(h[-1024:])) < 1e-12 * np.max(np.abs(h)) or length >= 1 << 22:
            return h
        length *= 2


def realized_bn(c, period, tau, fll=False):
    """Bn = sum(h^2) / (2 T) of the closed loop, or inf when it is unstable."""
    num, den = closed_loop(c, period, tau, fll)
    if not is_stable(num, den):
        return np.inf
    h = impulse_response(num, den)
    return float(np.sum(h * h)) / (2.0 * period)


def design(bn, period, tau, order=2, fll=False, zeta=DAMPING):
    """Coefficients whose discrete loop realizes bn, as the specification asks.

    Returns a dict with wn, the analog wn, the coefficients in Hz per turn
    (and Hz/s per turn), the realized bandwidth and the closed-loop peaking.
    """
    wn0 = analog_wn(bn, 2 if fll else order, zeta)

    def coefficients(wn):
        if fll:
            return fll_coefficients(wn, zeta)
        return pll_coefficients(wn, period, order, zeta)

    def error(scale):
        value = realized_bn(coefficients(wn0 * scale), period, tau, fll)
        return (value if np.isfinite(value) else 1e6 * bn) - bn

    scale = optimize.brentq(error, 0.2, 1.5, xtol=1e-12, rtol=1e-12)
    c = coefficients(wn0 * scale)
    num, den = closed_loop(c, period, tau, fll)
    if not is_stable(num, den):
        raise ValueError("matched loop is unstable")
    damping = pole_damping(den, period)
    if damping < MIN_POLE_DAMPING:
        raise ValueError(f"matched loop has a pole pair with damping {damping:.3f}")
    return {
        "wn": wn0 * scale,
        "wn_analog": wn0,
        "c": c,
        "bn": realized_bn(c, period, tau, fll),
        "period": period,
        "tau": tau,
        "peaking_db": peaking_db(num, den),
        "damping": damping,
    }


# ---------------------------------------------------------------------------
# register encoding
# ---------------------------------------------------------------------------

def encode(value, unit):
    """Coefficient register (m << 6 | s) for value in the given unit."""
    x = value / unit
    if x == 0.0:
        return 0
    best = None
    for s in range(64):
        m = int(round(x * 2.0**s))
        if abs(m) < MANTISSA_LIMIT:
            best = (m, s)
        else:
            break
    if best is None:
        raise ValueError(f"coefficient {value} out of range")
    m, s = best
    return ((m & ((1 << 26) - 1)) << 6) | s



def signed32(word):
    return word - (1 << 32) if word >= 1 << 31 else word


def registers(result, fll=False):
    """Register words (as signed 32-bit integers) for a design result."""
    c = result["c"]
    if fll:
        return {"fll_c1": signed32(encode(c[0], FREQ_UNIT)),
                "fll_c2": signed32(encode(c[1], RATE_UNIT))}
    return {"pll_c1": signed32(encode(c[0], FREQ_UNIT)),
            "pll_c2": signed32(encode(c[1], FREQ_UNIT)),
            "pll_c3": signed32(encode(c[2], RATE_UNIT))}


# ---------------------------------------------------------------------------
# linear theory
# ---------------------------------------------------------------------------

def theory_variance(bn, cn0_dbhz):
    """Linear-theory phase error variance Bn/(C/N0) in rad^2."""
    return bn / 10.0 ** (cn0_dbhz / 10.0)


def relative_spread(c, period, tau, duration, fll=False):
    """Standard deviation of a measured phase error variance over its mean.

    The variance of a run of n updates scatters by 2 sum(rho[k]^2) / n, where
    rho is the autocorrelation of the loop phase error, the normalized
    autocorrelation of the closed-loop impulse response.
    """
    num, den = closed_loop(c, period, tau, fll)
    h = impulse_response(num, den)
    spectrum = np.abs(np.fft.rfft(h, 2 * h.size)) ** 2
    acf = np.fft.irfft(spectrum)[: h.size]
    rho = acf / acf[0]
    correlation = 2.0 * np.sum(rho[1:] ** 2) + 1.0
    updates = max(1.0, duration / period)
    return float(np.sqrt(2.0 * correlation / updates))
