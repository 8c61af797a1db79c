"""C/N0 estimator and holdover tracker, bit-exact, for the independent holdover bench."""

import math

ADC_RATE = 600e6
FREQ_SCALE = 2.0**64 / ADC_RATE          # freq_t LSB per Hz
RATE_SCALE = 2.0**64 / ADC_RATE**2       # rate_t LSB per Hz/s
TIME_MASK = (1 << 48) - 1
FREQ_MIN = -(1 << 63)
FREQ_MAX = (1 << 63) - 1
RATE_MIN = -(1 << 31)
RATE_MAX = (1 << 31) - 1
CN0_MIN = -(1 << 15)
CN0_MAX = (1 << 15) - 1
DB_PER_LOG2 = 197283
CN0_LATENCY = 34
HOLD_LATENCY = 29
LOAD_LEAD = 36
PROCESS_CLOCKS = 400

LOG_TABLE = [int(math.floor(65536.0 * math.log2(1.0 + j / 64.0) + 0.5)) for j in range(65)]


def hz_to_freq(hz):
    return int(round(hz * FREQ_SCALE))


def freq_to_hz(value):
    return value / FREQ_SCALE


def rate_to_hz(value):
    return value / RATE_SCALE


def hz_to_rate(hz_per_s):
    return int(round(hz_per_s * RATE_SCALE))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def limit(value, low, high):
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def log2_fixed(value):
    """Shared log2 unit as one integer, int * 2^16 + frac."""
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    if lead >= 16:
        rest = (value >> (lead - 16)) & 0xFFFF
    else:
        rest = (value << (16 - lead)) & 0xFFFF
    index = rest >> 10
    step = rest & 0x3FF
    frac = LOG_TABLE[index] + (((LOG_TABLE[index + 1] - LOG_TABLE[index]) * step) >> 10)
    return (lead << 16) + frac


def cn0_from_sums(s_sum, d_sum, bw_db):
    """Result word, no_signal and sat from the interval's S and D."""
    if d_sum == 0:
        return CN0_MAX, False, True
    if s_sum <= d_sum:
        return CN0_MIN, True, False
    diff = log2_fixed(s_sum - d_sum) - log2_fixed(d_sum)
    db = (diff * DB_PER_LOG2) >> 24
    value, hit = limit(db + signed(bw_db, 16), CN0_MIN, CN0_MAX)
    return value, False, hit


def bw_db_word(f_loop, sub_log2):
    return int(round(256.0 * 10.0 * math.log10(f_loop / 2 ** (sub_log2 + 1))))


def offset_ceiling_db(df, f_loop, sub_log2):
    phi = 2.0 * math.pi * df * 2**sub_log2 / f_loop
    c = math.cos(phi)
    return 10.0 * math.log10(c / (1.0 - c) * f_loop / 2**sub_log2)


def cn0_sigma_rel(cn0_db, f_loop, sub_log2, interval_log2):
    r = 10.0 ** (cn0_db / 10.0) * 2**sub_log2 / f_loop
    pairs = 2 ** (interval_log2 - sub_log2 - 1)
    return math.sqrt((1.0 + 2.0 * r) ** 2 + 1.0) / (2.0 * r * math.sqrt(pairs))


class Cn0Estimator:
    """One call per loop sample; returns a result dict at the end of an interval."""

    def __init__(self):
        self.position = 0
        self.sub_log2 = 0
        self.interval_log2 = 1
        self.bw_db = 0
        self.s_sum = 0
        self.d_sum = 0
        self.first = [0, 0]
        self.second = [0, 0]

    def step(self, re, im, sub_log2, interval_log2, bw_db):
        if self.position == 0:
            b = min(sub_log2, 10)
            self.sub_log2 = b
            self.interval_log2 = min(max(interval_log2, b + 1), 24)
            self.bw_db = bw_db
            self.s_sum = 0
            self.d_sum = 0
        b = self.sub_log2
        p = self.position
        half = self.second if (p >> b) & 1 else self.first
        half[0] += re
        half[1] += im
        result = {"interval_log2": self.interval_log2, "last": False}
        if (p & ((2 << b) - 1)) == (2 << b) - 1:
            for part in range(2):
                u = (self.first[part] + self.second[part]) >> (b + 5)
                w = (self.first[part] - self.second[part]) >> (b + 5)
                self.s_sum += u * u
                self.d_sum += w * w
            self.first = [0, 0]
            self.second = [0, 0]
        self.position += 1
        if self.position == 1 << self.interval_log2:
            self.position = 0
            cn0, no_signal, sat = cn0_from_sums(self.s_sum, self.d_sum, self.bw_db)
            result.update(last=True, cn0=cn0, no_signal=no_signal, sat=sat,
                          s_sum=self.s_sum, d_sum=self.d_sum)
        return result


def reciprocal(samples):
    width = samples.bit_length()
    return width, ((1 << (31 + width)) - 1) // samples


def convert_rate(v, samples):
    width, recip = reciprocal(samples)
    high = v >> 32
    low = v & 0xFFFFFFFF
    value = ((high * recip) >> (width - 1)) + ((low * recip) >> (31 + width))
    return limit(value, RATE_MIN, RATE_MAX)


class Holdover:
    """Estimates, counts and loads of the holdover unit, advanced tick by tick."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.f = 0
        self.v = 0
        self.r_out = 0
        self.t_ref = 0
        self.fresh = False
        self.seeded = False
        self.freq_sum = 0
        self.lock_flag = True
        self.owner_flag = True
        self.owned_interval = False
        self.in_interval = 0
        self.below = 0
        self.above = 0
        self.held = 0
        self.loop_rate = 0

    def status(self):
        cfg = self.cfg
        return {
            "low": self.below >= 1,
            "loss": self.below >= cfg["loss_count"],
            "recovered": self.above >= cfg["recovery_count"],
            "timeout": self.held >= cfg["timeout"],
        }

    def seed(self, freq, rate, label):
        self.f = freq
        self.r_out = rate
        self.t_ref = label
        self.fresh = True
        self.seeded = True
        self.lock_flag = False
        self.owner_flag = False

    def tick(self, label, freq, rate, locked, loop_rate=None, owned=True):
        """One tick. loop_rate is the value of the last loop_rate_valid pulse up to this tick,
        owned is true while a loop or the holdover unit owns the NCO."""
        if self.in_interval == 0:
            self.freq_sum = 0
            self.lock_flag = True
            self.owner_flag = True
        self.freq_sum += freq
        self.lock_flag = self.lock_flag and locked
        self.owner_flag = self.owner_flag and owned
        if loop_rate is not None:
            self.loop_rate = loop_rate
        self.in_interval += 1

    def clear_counts(self):
        self.below = 0
        self.above = 0

    def count(self, result, hold, owned_now=True, owned_interval=True, seed_same_clock=False):
        """Counts of one C/N0 result. A result counts only when a loop or the holdover unit
        owned the NCO on every tick of its interval and in its valid clock, and a seed in the
        same clock clears the counts instead."""
        cfg = self.cfg
        if seed_same_clock:
            self.clear_counts()
        elif owned_now and owned_interval:
            bad = result["no_signal"] or result["cn0"] < signed(cfg["loss_thresh"], 16)
            good = (not result["no_signal"]) and result["cn0"] >= signed(cfg["recovery_thresh"], 16)
            self.below = min(self.below + 1, 255) if bad else 0
            self.above = min(self.above + 1, 255) if good else 0
        self.held = min(self.held + 1, 0xFFFF) if hold else 0

    def end_interval(self, interval_log2, tau_last, result):
        """Process one interval; returns the update record."""
        cfg = self.cfg
        decim = cfg["loop_decim"]
        samples = decim << interval_log2
        z = self.freq_sum >> interval_log2
        r1 = self.loop_rate if cfg["third_order"] else self.r_out
        t_mid = (tau_last - ((samples - decim) >> 1)) & TIME_MASK
        self.in_interval = 0
        self.owned_interval = self.owner_flag
        sat = False

        qualifies = (self.lock_flag and self.seeded and not result["no_signal"]
                     and result["cn0"] >= signed(cfg["qualify_thresh"], 16))
        if self.fresh:
            span = signed((t_mid - self.t_ref) & TIME_MASK, 33)
            predicted, hit = limit(self.f + self.r_out * span, FREQ_MIN, FREQ_MAX)
        else:
            predicted, hit = limit(self.f + self.v, FREQ_MIN, FREQ_MAX)
        sat |= hit
        first = qualifies and self.fresh
        if first:
            new_f = z
            self.v, hit = limit(r1 * samples, FREQ_MIN, FREQ_MAX)
            sat |= hit
            self.fresh = False
        elif qualifies:
            error = z - predicted
            new_f, hit = limit(predicted + (error >> cfg["alpha_shift"]), FREQ_MIN, FREQ_MAX)
            sat |= hit
            self.v, hit = limit(self.v + (error >> cfg["beta_shift"]), FREQ_MIN, FREQ_MAX)
            sat |= hit
        else:
            new_f = predicted
        low, high = signed(cfg["limit_lo"], 64), signed(cfg["limit_hi"], 64)
        self.f, at_limit = limit(new_f, low, high)
        self.t_ref = t_mid
        if at_limit:
            self.v = 0
            self.r_out = 0
            sat = True
        elif not self.fresh:
            self.r_out, hit = convert_rate(self.v, samples)
            sat |= hit
        record = {"qualified": qualifies, "owned": self.owned_interval, "freq": self.f, "rate": self.r_out, "v": self.v,
                  "t_ref": self.t_ref, "fresh": self.fresh, "seeded": self.seeded, "sat": sat,
                  "cn0": result["cn0"], "z": z, "r1": r1, "first": first,
                  "at_limit": at_limit}
        record.update(self.status())
        return record

    def load(self, label):
        """Frequency and rate of the NCO load taken on the tick with this label."""
        span = signed((label + LOAD_LEAD - self.t_ref) & TIME_MASK, 48)
        freq, _ = limit(self.f + self.r_out * span, FREQ_MIN, FREQ_MAX)
        low, high = signed(self.cfg["limit_lo"], 64), signed(self.cfg["limit_hi"], 64)
        freq, at_limit = limit(freq, low, high)
        return freq, 0 if at_limit else self.r_out


def rate_gain(alpha, beta, steps=2000):
    """G, the largest |A^n[1,0]| of the alpha-beta error recursion."""
    a = [[1.0 - alpha, 1.0 - alpha], [-beta, 1.0 - beta]]
    power = [[1.0, 0.0], [0.0, 1.0]]
    best = 0.0
    for _ in range(steps):
        best = max(best, abs(power[1][0]))
        power = [[sum(power[i][k] * a[k][j] for k in range(2)) for j in range(2)] for i in range(2)]
    return best


def held_rate_bound(start_error_hz_s, sz_hz, alpha, beta, interval_s):
    """Bound on |r_out - rho| after the first qualifying interval, in Hz/s."""
    denominator = alpha * (4.0 - 2.0 * alpha - beta)
    sr = sz_hz * math.sqrt(2.0 * beta**2 / interval_s**2 / denominator)
    gain = rate_gain(alpha, beta)
    return abs(start_error_hz_s) + 4.0 * (gain * sz_hz / interval_s + sr) + rate_to_hz(1)


def held_error_bound(sz_hz, alpha, beta, interval_s, span_s):
    """Bound on the open-loop NCO error span_s after the reference time."""
    denominator = alpha * (4.0 - 2.0 * alpha - beta)
    sf = sz_hz * math.sqrt((2.0 * alpha**2 + beta * (2.0 - 3.0 * alpha)) / denominator)
    sr = sz_hz * math.sqrt(2.0 * beta**2 / interval_s**2 / denominator)
    return 4.0 * (sf + sr * span_s) + rate_to_hz(1) * span_s, sf, sr
