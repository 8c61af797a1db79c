"""C/N0 estimator and holdover model, bit exact, event driven."""

import math

TIME_MASK = (1 << 48) - 1
TEN_LOG10_TWO = 197283
PRE_SHIFT = 5
LOAD_LEAD = 36
HOLD_LATENCY = 29
FREQ_LOW = -(1 << 63)
FREQ_HIGH = (1 << 63) - 1


def round_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


LOG_TABLE = [round_away(65536 * math.log2(1 + j / 64)) for j in range(65)]


def log2_fixed(value):
    """Integer part times 2^16 plus the interpolated fraction, 0 for 0."""
    if value <= 0:
        return 0
    n = value.bit_length() - 1
    below = value - (1 << n)
    r = (below << 16) >> n
    i, t = r >> 10, r & 1023
    return (n << 16) + LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * t) >> 10)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def limit(value, bits):
    top = (1 << (bits - 1)) - 1
    if value > top:
        return top, True
    if value < -top - 1:
        return -top - 1, True
    return value, False


def settings_of(sub_log2, interval_log2):
    b = min(sub_log2, 10)
    i = min(interval_log2, 24)
    return b, max(i, b + 1)


def cn0_of(s, d, bw_db):
    """Result of one interval: (cn0, no_signal, sat)."""
    if d == 0:
        return 0x7FFF, False, True
    if s <= d:
        return -0x8000, True, False
    diff = log2_fixed(s - d) - log2_fixed(d)
    total = ((diff * TEN_LOG10_TWO) >> 24) + bw_db
    value, hit = limit(total, 16)
    return value, False, hit


class Cn0Estimator:
    def __init__(self, sub_log2, interval_log2, bw_db):
        self.cfg = (sub_log2, interval_log2, bw_db)
        self.pos = 0
        self.b, self.i = settings_of(sub_log2, interval_log2)
        self.first = None
        self.block = [0, 0]
        self.s = 0
        self.d = 0

    def sample(self, re, im):
        """One loop sample. Returns (last, interval_log2, result or None)."""
        if self.pos == 0:
            self.b, self.i = settings_of(self.cfg[0], self.cfg[1])
            self.s = 0
            self.d = 0
        b, i = self.b, self.i
        if self.pos & ((1 << b) - 1) == 0:
            self.block = [0, 0]
        self.block[0] += re
        self.block[1] += im
        result = None
        if self.pos & ((1 << b) - 1) == (1 << b) - 1:
            if (self.pos >> b) & 1 == 0:
                self.first = list(self.block)
            else:
                shift = b + PRE_SHIFT
                u = [(self.first[k] + self.block[k]) >> shift for k in range(2)]
                w = [(self.first[k] - self.block[k]) >> shift for k in range(2)]
                self.s += u[0] ** 2 + u[1] ** 2
                self.d += w[0] ** 2 + w[1] ** 2
        last = self.pos == (1 << i) - 1
        if last:
            result = cn0_of(self.s, self.d, self.cfg[2])
            self.pos = 0
        else:
            self.pos += 1
        return last, i, result


def convert_rate(v, span):
    bits = span.bit_length()
    recip = ((1 << (31 + bits)) - 1) // span
    high = v >> 32
    low = v & 0xFFFFFFFF
    a = (high * recip) >> (bits - 1) if bits >= 1 else high * recip * 2
    b = (low * recip) >> (31 + bits)
    return limit(a + b, 32)


class Holdover:
    """Holdover unit, fed the same ticks and events as the RTL."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.tau = 0
        self.first_tick = True
        self.lock_all = False
        self.owned_all = False
        self.freq_sum = 0
        self.loop_rate = 0
        self.freq = 0
        self.step = 0
        self.rate = 0
        self.ref = 0
        self.fresh = False
        self.seeded = False
        self.seed_armed = False
        self.below = 0
        self.above = 0
        self.held = 0
        self.hold = False
        self.last_cn0 = 0
        self.sat = False
        self.pending = None
        self.seed_pending = None

    # status levels
    def levels(self):
        c = self.cfg
        return {
            "low": self.below >= 1,
            "loss": self.below >= c["loss_count"],
            "recovered": self.above >= c["recovery_count"],
            "timeout": self.hold and self.held >= c["timeout"],
        }

    def seed_pulse(self):
        """The seed clears the loss and recovery counts at once and seeds on the next tick."""
        self.seed_armed = True
        self.below = 0
        self.above = 0

    def loop_rate_pulse(self, value):
        self.loop_rate = value

    def set_hold(self, level):
        self.hold = level
        if not level:
            self.held = 0

    def tick(self, freq, rate, locked, last, interval_log2, owned=True):
        """One loop sample, owned while a loop or the holdover unit has the NCO. Returns its
        label."""
        label = self.tau
        seed_here = self.seed_armed
        if seed_here:
            self.seed_armed = False
            self.seed_pending = (freq, rate, label)
            if self.pending is None:
                self.apply_seed()
        if self.first_tick:
            self.freq_sum = 0
        self.freq_sum += freq
        self.lock_all = (self.first_tick or self.lock_all) and locked and not seed_here
        self.owned_all = (self.first_tick or self.owned_all) and owned and not seed_here
        self.first_tick = last
        if last:
            assert self.pending is None, "interval ended before the previous one was processed"
            self.pending = (self.freq_sum, self.loop_rate, self.lock_all, label, interval_log2,
                            self.cfg["loop_decim"], self.owned_all)
        self.tau = (self.tau + self.cfg["loop_decim"]) & TIME_MASK
        return label

    def apply_seed(self):
        self.freq, self.rate, self.ref = self.seed_pending
        self.seed_pending = None
        self.fresh = True
        self.seeded = True

    def limits(self):
        return self.cfg.get("limit_lo", FREQ_LOW), self.cfg.get("limit_hi", FREQ_HIGH)

    def load(self, label):
        dt = signed((label + LOAD_LEAD - self.ref) & TIME_MASK, 33)
        value, hit = limit(self.freq + self.rate * dt, 64)
        low, high = self.limits()
        held = min(max(value, low), high)
        return held, (self.rate if held == value else 0), hit

    def cn0_result(self, cn0, no_signal, owned=True):
        """The counts move only when the owner in the valid clock (owned) and on every tick
        of the waiting interval was a loop or the holdover unit."""
        c = self.cfg
        self.last_cn0 = cn0
        below = no_signal or cn0 < c["loss_thresh"]
        above = (not no_signal) and cn0 >= c["recovery_thresh"]
        if owned and self.pending is not None and self.pending[6]:
            self.below = min(self.below + 1, 255) if below else 0
            self.above = min(self.above + 1, 255) if above else 0
        if self.hold:
            self.held = min(self.held + 1, 65535)
        return no_signal or cn0 < c["qualify_thresh"]

    def process(self, cn0_bad):
        """Process the interval waiting for its C/N0 result, then a waiting seed."""
        result = self.interval_end(cn0_bad)
        if self.seed_pending is not None:
            self.apply_seed()
        return result

    def interval_end(self, cn0_bad):
        c = self.cfg
        freq_sum, loop_rate, lock_all, label_last, interval_log2, decim, _ = self.pending
        self.pending = None
        qualify = lock_all and not cn0_bad and self.seeded
        span = decim << interval_log2
        assert span < (1 << 32), "interval longer than 2^32 samples"
        mean_freq = signed(freq_sum >> interval_log2, 64)
        start_rate = loop_rate if self.cfg.get("third_order", 1) else self.rate
        mid = (label_last - ((span - decim) >> 1)) & TIME_MASK
        sat = False
        if self.fresh:
            dt = signed((mid - self.ref) & TIME_MASK, 33)
            predict, hit = limit(self.freq + self.rate * dt, 64)
        else:
            predict, hit = limit(self.freq + self.step, 64)
        sat |= hit
        if qualify and self.fresh:
            self.step, hit = limit(start_rate * span, 64)
            sat |= hit
            estimate = mean_freq
            self.fresh = False
        elif qualify:
            error = mean_freq - predict
            estimate, hit = limit(predict + (error >> c["alpha_shift"]), 64)
            sat |= hit
            self.step, hit = limit(self.step + (error >> c["beta_shift"]), 64)
            sat |= hit
        else:
            estimate = predict
        low, high = self.limits()
        self.freq = min(max(estimate, low), high)
        self.ref = mid
        if self.freq != estimate:
            self.step = 0
            self.rate = 0
            sat = True
        elif not self.fresh:
            self.rate, hit = convert_rate(self.step, span)
            sat |= hit
        self.sat = sat
        return {
            "freq": self.freq,
            "rate": self.rate,
            "fresh": self.fresh,
            "qualified": qualify,
            "sat": sat,
        }
