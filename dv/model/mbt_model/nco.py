"""NCO, quarter-wave sine and mixer, bit-exact to the front-end specification.

Everything is indexed by clock. ``f[n]``, ``r[n]`` and ``phi[n]`` belong to
the ADC sample of clock n, as in the specification. Frequencies and rates are
kept as Python integers modulo their widths (unsigned), and ``signed`` turns
them back into two's complement values.
"""

from dataclasses import dataclass

import numpy as np

FS = 600e6
PHASE_W = 48
FREQ_W = 64
FREQ_FRAC_W = 16
RATE_W = 32
PHASE_WORD_W = 24
SINE_W = 22
SINE_PHASE_W = 24
TABLE_SIZE = 512
SINE_AMPLITUDE = (1 << 21) - 20
TABLE_GUARD = 3
RESIDUAL_W = 13
MIX_W = 18
MIX_SHIFT = 17

PHASE_MASK = (1 << PHASE_W) - 1
FREQ_MASK = (1 << FREQ_W) - 1
RATE_MASK = (1 << RATE_W) - 1

CLAMP_GUARD = 36
CLAMP_DELAY = 4
STATUS_DELAY = 4
CLAMP_HIT_DELAY = CLAMP_DELAY + 1 + STATUS_DELAY
GAP_DELAY = 2
PHASE_WORD_SAMPLE = 2
PHASE_OUT_DELAY = 10

LOAD = 0
ADD = 1


def signed(value, bits):
    """Two's complement reading of the low ``bits`` of an integer."""
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def freq_word(hz):
    """48.16 frequency word for a frequency in Hz, modulo 2^64."""
    return int(round(hz / FS * 2.0**PHASE_W * 2.0**FREQ_FRAC_W)) & FREQ_MASK


def freq_hz(word):
    """Frequency in Hz of a 48.16 word (signed reading)."""
    return signed(word, FREQ_W) / 2.0**FREQ_FRAC_W * FS / 2.0**PHASE_W


def rate_word(hz_per_s):
    """Rate word (2^-16 frequency LSB per sample) for a ramp in Hz/s."""
    per_sample = hz_per_s / FS
    return int(round(per_sample / FS * 2.0**PHASE_W * 2.0**FREQ_FRAC_W)) & RATE_MASK


def rate_hz_per_s(word):
    """Ramp in Hz/s of a rate word."""
    return signed(word, RATE_W) / 2.0**FREQ_FRAC_W * FS * FS / 2.0**PHASE_W


@dataclass
class NcoWrite:
    """One steering write as presented on nco_cmd_i."""

    mode: int = LOAD
    freq_en: bool = False
    rate_en: bool = False
    freq: int = 0
    rate: int = 0


@dataclass
class NcoTrace:
    """Per-clock NCO values of one run (numpy object arrays of Python ints)."""

    phi: np.ndarray
    freq: np.ndarray
    rate: np.ndarray
    theta: np.ndarray
    clamp_loads: list  # (clock the load was applied, side, trip clock)
    clamp_hits: list  # clocks where nco_status_o.clamp_hit pulses
    gap_pulses: list  # clocks where nco_status_o.valid_gap pulses
    theta_before: int = 0  # theta of the idle clocks before clock 0

    def status(self, clock):
        """(freq, rate) shown on nco_status_o in this clock."""
        m = clock - STATUS_DELAY
        if m < 0:
            return self.freq[0], self.rate[0]
        return self.freq[m], self.rate[m]

    def phase_out(self, clock):
        """nco_phase_o in this clock: theta of the sample now entering the mixers."""
        m = clock - PHASE_OUT_DELAY
        return self.theta[m] if m >= 0 else self.theta_before


def clamp_trip(freq, limit_lo, limit_hi):
    """Side that f trips ('hi', 'lo' or None) and the value the clamp loads."""
    f = signed(freq, FREQ_W)
    high = signed(limit_hi, FREQ_W)
    low = signed(limit_lo, FREQ_W)
    if f >= high - (1 << CLAMP_GUARD):
        return "hi", (high - (2 << CLAMP_GUARD)) & FREQ_MASK
    if f <= low + (1 << CLAMP_GUARD):
        return "lo", (low + (2 << CLAMP_GUARD)) & FREQ_MASK
    return None, 0


def steering_load(write, limit_lo, limit_hi):
    """A load-mode write after the steering clamp, and whether it was clamped.

    The frequency is held to [limit_lo, limit_hi], and a clamped write carries
    a zero rate so that the NCO stops at the limit.
    """
    if write.mode != LOAD or not write.freq_en:
        return write, False
    f = signed(write.freq, FREQ_W)
    low = signed(limit_lo, FREQ_W)
    high = signed(limit_hi, FREQ_W)
    if low <= f <= high:
        return write, False
    limited = min(max(f, low), high) & FREQ_MASK
    return NcoWrite(LOAD, True, True, limited, 0), True


def run_nco(clocks, valid, writes=None, phase_words=None, limits=None, start=None):
    """Clock-by-clock NCO from reset (or from ``start`` = (phi, f, r)).

    valid       array of 0/1, adc_valid_i per clock
    writes      dict clock -> NcoWrite on nco_cmd_i
    phase_words array of cfg_i.phase_word per clock, or one int
    limits      (lo, hi) for every clock, or a callable clock -> (lo, hi)
    """
    writes = writes or {}
    valid = np.asarray(valid, dtype=np.int64)
    if phase_words is None:
        phase_words = 0
    if np.isscalar(phase_words):
        phase_words = np.full(clocks + PHASE_WORD_SAMPLE + 1, int(phase_words), dtype=np.int64)
    if limits is None:
        limits = (-(1 << 63) & FREQ_MASK, (1 << 63) - 1)
    limit_at = limits if callable(limits) else (lambda _clock: limits)

    phi_trace = np.empty(clocks, dtype=object)
    freq_trace = np.empty(clocks, dtype=object)
    rate_trace = np.empty(clocks, dtype=object)
    phi, freq, rate = start if start else (0, 0, 0)

    pending = {}  # clock the load is applied -> (trip clock, side, value)
    last_freq_write = -(1 << 40)
    clamp_loads = []
    gap_pulses = []

    for n in range(clocks):
        phi_trace[n] = phi
        freq_trace[n] = freq
        rate_trace[n] = rate
        v = int(valid[n])
        if not v:
            gap_pulses.append(n + GAP_DELAY)

        lo, hi = limit_at(n)
        side, value = clamp_trip(freq, lo, hi)
        if side:
            pending[n + CLAMP_DELAY] = (n, side, value)

        command = writes.get(n)
        base = (freq + v * signed(rate, RATE_W)) & FREQ_MASK
        next_freq = base
        next_rate = rate

        clamp = pending.pop(n, None)
        if clamp is not None:
            trip_clock = clamp[0]
            port_freq = command is not None and command.freq_en
            if port_freq or last_freq_write >= trip_clock:
                clamp = None

        if clamp is not None:
            next_freq = clamp[2]
            next_rate = 0
            last_freq_write = n
            clamp_loads.append((n, clamp[1], clamp[0]))
        elif command is not None:
            if command.freq_en:
                if command.mode == LOAD:
                    next_freq = command.freq & FREQ_MASK
                else:
                    next_freq = (base + command.freq) & FREQ_MASK
                last_freq_write = n
            if command.rate_en:
                if command.mode == LOAD:
                    next_rate = command.rate & RATE_MASK
                else:
                    next_rate = (rate + command.rate) & RATE_MASK

        phi = (phi + v * (freq >> FREQ_FRAC_W)) & PHASE_MASK
        freq = next_freq
        rate = next_rate

    theta = np.empty(clocks, dtype=object)
    for n in range(clocks):
        word = int(phase_words[min(n + PHASE_WORD_SAMPLE, len(phase_words) - 1)])
        theta[n] = (phi_trace[n] + (word << (PHASE_W - PHASE_WORD_W))) & PHASE_MASK

    clamp_hits = [applied + 1 + STATUS_DELAY for applied, _side, _trip in clamp_loads]
    before = (int(phase_words[0]) << (PHASE_W - PHASE_WORD_W)) & PHASE_MASK
    return NcoTrace(phi_trace, freq_trace, rate_trace, theta, clamp_loads, clamp_hits, gap_pulses,
                    before)


def steady_theta(clocks, freq, phi0=0, phase_word=0, valid=None):
    """Theta per clock for a constant frequency and no writes, vectorized.

    The caller must make sure no clamp can trip at this frequency.
    """
    increment = np.uint64((freq & FREQ_MASK) >> FREQ_FRAC_W)
    if valid is None:
        steps = np.full(clocks, increment, dtype=np.uint64)
    else:
        steps = np.asarray(valid, dtype=np.uint64) * increment
    phi = np.empty(clocks, dtype=np.uint64)
    phi[0] = np.uint64(phi0)
    if clocks > 1:
        phi[1:] = np.uint64(phi0) + np.cumsum(steps[:-1], dtype=np.uint64)
    offset = np.uint64((phase_word << (PHASE_W - PHASE_WORD_W)) & PHASE_MASK)
    return (phi + offset) & np.uint64(PHASE_MASK)


def sine_table():
    """Quarter-wave table T[k], 24-bit magnitudes with three guard bits, at interval middles."""
    k = np.arange(TABLE_SIZE, dtype=np.float64)
    scale = (1 << TABLE_GUARD) * SINE_AMPLITUDE
    return np.round(scale * np.sin(np.pi / 2 * (k + 0.5) / TABLE_SIZE)).astype(np.int64)


TABLE = sine_table()


def sincos(theta):
    """(cos, -sin) as 22-bit signed integers for an array of 48-bit phases."""
    theta = np.asarray(theta, dtype=np.uint64)
    quadrant = (theta >> np.uint64(46)).astype(np.int64) & 3
    address = (theta >> np.uint64(37)).astype(np.int64) & 511
    residual = ((theta >> np.uint64(24)).astype(np.int64) & 8191) - 4096
    dr = (residual * 3217 + 256) >> 9
    s = TABLE[address]
    c = TABLE[511 - address]

    # One rounding, half up, of the exact sum
    s1 = ((s << 24) + dr * c + (1 << 26)) >> 27
    c1 = ((c << 24) - dr * s + (1 << 26)) >> 27
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c1, -s1, -c1], s1)
    nsin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-s1, -c1, s1], c1)
    return cos, nsin


def round_sat(value, shift, width):
    """Shared rounding unit: convergent rounding of ``shift`` bits, then saturation.

    Works on int64 arrays (or Python ints). Returns (result, flag).
    """
    value = np.asarray(value, dtype=object if _needs_object(value) else np.int64)
    top = (1 << (width - 1)) - 1
    bottom = -(1 << (width - 1))
    if shift == 0:
        k = value
        up = 0 * value
    else:
        k = value >> shift
        remainder = value - (k << shift)
        half = 1 << (shift - 1)
        up = ((remainder > half) | ((remainder == half) & ((k & 1) == 1))).astype(np.int64)
    high = (k > top) | ((k == top) & (up == 1))
    low = k < bottom
    result = np.where(high, top, np.where(low, bottom, k + up))
    flag = high | low
    if result.dtype == object:
        result = result.astype(np.int64)
    return result, flag


def _needs_object(value):
    if isinstance(value, np.ndarray):
        return value.dtype == object
    if isinstance(value, int):
        return abs(value) >= (1 << 62)
    return False


def adc_sample(words):
    """14-bit sample x = adc_data_i >>> 2 from 16-bit words."""
    w = np.asarray(words, dtype=np.int64) & 0xFFFF
    w = np.where(w >= 0x8000, w - 0x10000, w)
    return w >> 2


def mix(samples, cos, nsin):
    """Mixer outputs (I, Q, saturation flag) for 14-bit samples and the sine pair."""
    samples = np.asarray(samples, dtype=np.int64)
    i_out, i_flag = round_sat(samples * cos, MIX_SHIFT, MIX_W)
    q_out, q_flag = round_sat(samples * nsin, MIX_SHIFT, MIX_W)
    return i_out, q_out, i_flag | q_flag
