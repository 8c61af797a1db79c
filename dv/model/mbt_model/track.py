"""Tracking unit and AGC model: sums, discriminators, loop filter, lock, gain."""

import math

import numpy as np

TRK_OFF, TRK_FLL, TRK_PLL, TRK_HOLD = range(4)
F_ADC = 600e6
ANGLE_W = 24
SUM_W = 40
LOAD_LEAD = 34
RHO_MAX = (1 << 47) - 1
RHO_MIN = -(1 << 47)
COUNT_MAX = 65535


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


ATAN_TABLE = [round_away(math.atan(2.0**-i) / (2 * math.pi) * 2**24) for i in range(22)]
COS_TABLE = [round_away(32767 * math.cos(2 * math.pi * (j + 0.5) / 1024)) for j in range(256)]
LOG_TABLE = [round_away(65536 * math.log2(1 + j / 64)) for j in range(65)]
EXP_TABLE = [round_away(2**17 * 2 ** (j / 256)) for j in range(256)]


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return min(max(value, low), high)


# ---------------------------------------------------------------------------
# discriminators
# ---------------------------------------------------------------------------

def leading_position(re, im):
    """Highest bit set in (x ^ (x >> 1)) over both parts, or -1."""
    marks = (re ^ (re >> 1)) | (im ^ (im >> 1))
    marks &= (1 << SUM_W) - 1
    return marks.bit_length() - 1


def normalize(re, im):
    p = leading_position(re, im)
    if p < 0:
        return None
    if p >= 20:
        return re >> (p - 20), im >> (p - 20)
    return re << (20 - p), im << (20 - p)


def cordic(x0, y0):
    if x0 < 0:
        x, y, z = -x0, -y0, -(1 << 23)
    else:
        x, y, z = x0, y0, 0
    for i in range(22):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN_TABLE[i]
        z = wrap(z, ANGLE_W)
    return z


def angle(re, im):
    """CORDIC angle of a sum, 24-bit turns, and False for an empty sum."""
    scaled = normalize(re, im)
    if scaled is None:
        return 0, False
    return cordic(*scaled), True


def cosine(z):
    a = (z >> 14) & 1023
    quadrant, j = a >> 8, a & 255
    return (COS_TABLE[j], -COS_TABLE[255 - j], -COS_TABLE[j], COS_TABLE[255 - j])[quadrant]


def coefficient(word, error):
    """P(c, e) = floor(m e 2^16 / 2^s)."""
    word &= 0xFFFFFFFF
    m = wrap(word >> 6, 26)
    s = word & 63
    return (m * error * (1 << 16)) >> s


# ---------------------------------------------------------------------------
# loop
# ---------------------------------------------------------------------------

class Loop:
    """Loop states and the per-update equations of the specification."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.nu = 0
        self.rho = 0
        self.rho_w = 0
        self.reload = False
        self.handover = 0
        self.fll_average = 0
        self.fll_first = True
        self.fll_dwell = 0
        self.lock = 0
        self.locked = False
        self.previous = None  # (z, k) of the last sum since the restart

    def load(self):
        self.reload = True
        self.previous = None
        self.handover = 0
        self.clear_fll()
        self.clear_lock()

    def clear_fll(self):
        self.fll_average = 0
        self.fll_first = True
        self.fll_dwell = 0

    def clear_lock(self):
        self.lock = 0
        self.locked = False

    def mode_seen(self, mode):
        """Level-sensitive clears, applied whenever the mode is held."""
        if mode != TRK_PLL:
            self.handover = 0
            self.clear_lock()
        if mode != TRK_FLL:
            self.clear_fll()

    def sum_done(self, re, im, k, start_mode, end_mode, status_freq, status_rate):
        """One completed sum. Returns the write (freq, rate) or None and the report."""
        cfg = self.cfg
        z, _ = angle(re, im)
        e_f = None
        if self.previous is not None and self.previous[1] == k:
            e_f = wrap(z - self.previous[0], ANGLE_W)
        self.previous = (z, k)
        report = {"z": z, "e_f": e_f, "sat": False}
        if start_mode not in (TRK_FLL, TRK_PLL) or end_mode not in (TRK_FLL, TRK_PLL):
            return None, report

        p = dnu = drho = 0
        if start_mode == TRK_PLL:
            p = coefficient(cfg["pll_c1"], z)
            dnu += coefficient(cfg["pll_c2"], z)
            if cfg["pll_third_order"]:
                drho += coefficient(cfg["pll_c3"], z)
            with_fll = self.handover < cfg["handover_updates"]
            self.handover = min(self.handover + 1, COUNT_MAX)
        else:
            with_fll = True
        third_order = bool(cfg["pll_third_order"])
        if with_fll and e_f is not None:
            dnu += coefficient(cfg["fll_c1"], e_f)
            if start_mode == TRK_FLL or third_order:
                drho += coefficient(cfg["fll_c2"], e_f)

        if self.reload:
            self.reload = False
            self.rho = status_rate << 16
            self.rho_w = status_rate
            base = status_freq + status_rate * LOAD_LEAD
        else:
            base = self.nu + self.rho_w * cfg["ratio"] * (1 << k)

        rho = self.rho + drho
        self.rho = clamp(rho, RHO_MIN, RHO_MAX)
        nu = base + dnu
        self.nu = clamp(nu, cfg["limit_lo"], cfg["limit_hi"])
        report["sat"] = rho != self.rho or nu != self.nu
        if nu != self.nu:
            self.rho = 0
        if start_mode == TRK_PLL and not third_order:
            self.rho = 0
        self.rho_w = self.rho >> 16
        write = (clamp(self.nu + p, cfg["limit_lo"], cfg["limit_hi"]), wrap(self.rho_w, 32))
        if start_mode == TRK_PLL and third_order:
            report["loop_rate"] = write[1]

        if start_mode == TRK_FLL and e_f is not None:
            x = e_f >> 1
            if self.fll_first:
                self.fll_average = x
                self.fll_first = False
            else:
                self.fll_average = wrap(self.fll_average + ((x - self.fll_average) >> cfg["fll_avg_shift"]), 24)
            if abs(self.fll_average) < cfg["fll_conv_thresh"] * 8:
                self.fll_dwell = min(self.fll_dwell + 1, COUNT_MAX)
            else:
                self.fll_dwell = 0
        if start_mode == TRK_PLL:
            self.lock = wrap(self.lock + ((cosine(z) * 128 - self.lock) >> cfg["lock_avg_shift"]), 24)
            metric = self.lock >> 7
            if metric >= wrap(cfg["lock_thresh"], 16):
                self.locked = True
            elif metric < wrap(cfg["unlock_thresh"], 16):
                self.locked = False
        report["lock_metric"] = self.lock >> 7
        report["pll_locked"] = self.locked
        report["fll_converged"] = start_mode == TRK_FLL and self.fll_dwell >= cfg["fll_conv_dwell"]
        report["handover_done"] = self.handover >= cfg["handover_updates"]
        report["phase_error"] = z >> 8
        return write, report


# ---------------------------------------------------------------------------
# AGC
# ---------------------------------------------------------------------------

def log2_fixed(value):
    """mbt_log2: 6 integer and 16 fraction bits, 0 for 0."""
    if value <= 0:
        return 0
    n = value.bit_length() - 1
    below = value - (1 << n)
    r = (below << 16) >> n if n <= 16 else below >> (n - 16)
    i, t = r >> 10, r & 1023
    frac = LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * t) >> 10)
    return (n << 16) + frac


def log2_q8(value):
    """log2 rounded to Q8.8, half up."""
    return (log2_fixed(value) + 128) >> 8


def agc_detector(re, im, k):
    p = leading_position(re, im)
    b = max(0, p - 14)
    q = (re >> b) ** 2 + (im >> b) ** 2
    if q == 0:
        return 0
    return log2_q8(q) + 256 * (2 * b - 2 * k)


class Agc:
    GAIN_MIN = -24 * 256
    GAIN_TOP = 24 * 256 - 1

    def __init__(self, cfg):
        self.cfg = cfg
        self.gain = self.limit(wrap(cfg["agc_gain_init"], 16))

    def gain_hi(self):
        """Upper gain bound: GAIN_MAX, at most 23.996 and at least -24.0."""
        return max(min(wrap(self.cfg["agc_gain_max"], 16), self.GAIN_TOP), self.GAIN_MIN)

    def limit(self, value):
        return clamp(value, self.GAIN_MIN, self.gain_hi())

    def reset(self):
        """GAIN_INIT load, limited like an update but never flagged."""
        self.gain = self.limit(wrap(self.cfg["agc_gain_init"], 16))

    def detect(self, re, im, k, frozen):
        """One detector value. Returns whether the gain was limited, and the power."""
        power = agc_detector(re, im, k)
        if frozen:
            return False, power
        step = (self.cfg["agc_target"] - power) >> (self.cfg["agc_loop_shift"] + 1)
        value = self.gain + step
        self.gain = self.limit(value)
        return value != self.gain, power

    def apply(self, sample, gain=None):
        """Scale one 24-bit lane sample by the gain, with its limit flag."""
        g = self.gain if gain is None else gain
        mantissa = EXP_TABLE[g & 255]
        shift = g >> 8
        product = sample * mantissa
        exponent = shift - 17
        if exponent >= 0:
            value = product << exponent
        else:
            value = round_half_even(product, -exponent)
        limited = clamp(value, -(1 << 23), (1 << 23) - 1)
        return limited, limited != value


def round_half_even(value, shift):
    q = value >> shift
    r = value - (q << shift)
    half = 1 << (shift - 1)
    if r > half or (r == half and q & 1):
        q += 1
    return q



# ---------------------------------------------------------------------------
# helpers for stimulus at the loop rate
# ---------------------------------------------------------------------------

def hz_to_freq_word(hz):
    return int(round(hz / 600e6 * 2.0**64))


def freq_word_to_hz(word):
    return word * 600e6 / 2.0**64


def rate_word(hz_per_s):
    return int(round(hz_per_s / 600e6 / 600e6 * 2.0**64))


def rate_word_to_hz_s(word):
    return word * 600e6 * 600e6 / 2.0**64


def noise_sigma(cn0_dbhz, amplitude, loop_rate):
    """Sigma per component of complex noise that sets a carrier to cn0_dbhz."""
    return float(np.sqrt(amplitude * amplitude * loop_rate / (2.0 * 10.0 ** (cn0_dbhz / 10.0))))
