"""Acquisition model: block floating point FFT, power, peak search and sweep."""

import numpy as np

POINTS = 1024
DC_BIN = 512
SAMPLE_W = 18
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))
POWER_MAX = (1 << 36) - 1
TWIDDLE_ONE = 65536
ADC_RATE = 600e6
FREQ_FRAC = 16

EV_NONE, EV_CANDIDATE, EV_VERIFIED, EV_REJECTED, EV_SWEEP_END = range(5)
EV_SIDE_CANDIDATE, EV_LINE_HELD, EV_SIDE_REJECTED = 5, 6, 7
EVENT_NAMES = {EV_CANDIDATE: "CANDIDATE", EV_VERIFIED: "VERIFIED", EV_REJECTED: "REJECTED",
               EV_SWEEP_END: "SWEEP_END", EV_SIDE_CANDIDATE: "SIDE_CANDIDATE",
               EV_LINE_HELD: "LINE_HELD", EV_SIDE_REJECTED: "SIDE_REJECTED"}


def rne_shift(x, shift):
    """x / 2^shift rounded half to even, element-wise on integers."""
    x = np.asarray(x, dtype=np.int64)
    if shift == 0:
        return x.copy()
    q = x >> shift
    r = x - (q << shift)
    half = 1 << (shift - 1)
    up = (r > half) | ((r == half) & ((q & 1) == 1))
    return q + up.astype(np.int64)


def bitrev10(k):
    k = np.asarray(k, dtype=np.int64)
    out = np.zeros_like(k)
    for i in range(10):
        out |= ((k >> i) & 1) << (9 - i)
    return out


def capture_reduce(component):
    """24-bit loop sample component to the 18-bit FFT input."""
    return np.clip(rne_shift(component, 6), SAMPLE_MIN, SAMPLE_MAX)


TWIDDLE_TABLE = np.round(TWIDDLE_ONE * np.cos(2 * np.pi * np.arange(257) / POINTS)).astype(np.int64)


def twiddle(e):
    """(C, S) of W = cos t - j sin t, t = 2 pi e / 1024, from the quarter-wave table."""
    e = np.asarray(e, dtype=np.int64)
    q = e >> 8
    r = e & 255
    table = TWIDDLE_TABLE
    c = np.where(q == 0, table[r], np.where(q == 1, -table[256 - r], -table[r]))
    s = np.where(q == 0, table[256 - r], np.where(q == 1, table[r], -table[256 - r]))
    if np.any(q > 2):
        raise ValueError("twiddle exponent beyond three quarters")
    return c, s


def block_shift(largest):
    if largest < (1 << 14):
        return 0
    if largest < (1 << 15):
        return 1
    if largest < (1 << 16):
        return 2
    return 3


def fft_bfp(re, im):
    """Radix-2^2 DIF transform in place, as the engine does it.

    Returns (ram_re, ram_im, exponent, shifts) with X[k] at address bitrev10(k)
    and X = 2^exponent (ram_re + j ram_im) up to rounding.
    """
    ram_re = np.array(re, dtype=np.int64)
    ram_im = np.array(im, dtype=np.int64)
    largest = int(max(np.max(np.abs(ram_re)), np.max(np.abs(ram_im))))
    groups = np.arange(256, dtype=np.int64)
    order = np.array([0, 2, 1, 3], dtype=np.int64)
    shifts = []
    for s in range(5):
        quarter = 4 ** (4 - s)
        j = groups % quarter
        base = 4 * quarter * (groups // quarter) + j
        address = [base + p * quarter for p in range(4)]
        x_re = [ram_re[a] for a in address]
        x_im = [ram_im[a] for a in address]
        sh = block_shift(largest)
        shifts.append(sh)

        # butterfly
        a0 = (x_re[0] + x_re[2], x_im[0] + x_im[2])
        a2 = (x_re[0] - x_re[2], x_im[0] - x_im[2])
        a1 = (x_re[1] + x_re[3], x_im[1] + x_im[3])
        a3 = (x_re[1] - x_re[3], x_im[1] - x_im[3])
        b3 = (a3[1], -a3[0])
        y = [
            (a0[0] + a1[0], a0[1] + a1[1]),
            (a0[0] - a1[0], a0[1] - a1[1]),
            (a2[0] + b3[0], a2[1] + b3[1]),
            (a2[0] - b3[0], a2[1] - b3[1]),
        ]

        # twiddle and block shift
        largest = 0
        for p in range(4):
            e = order[p] * ((j * 4**s) % 256)
            c, sn = twiddle(e)
            z_re = rne_shift(y[p][0] * c + y[p][1] * sn, 16 + sh)
            z_im = rne_shift(y[p][1] * c - y[p][0] * sn, 16 + sh)
            ram_re[address[p]] = z_re
            ram_im[address[p]] = z_im
            largest = max(largest, int(np.max(np.abs(z_re))), int(np.max(np.abs(z_im))))
    if largest > SAMPLE_MAX + 1:
        raise OverflowError("FFT output beyond 18 bits")
    return ram_re, ram_im, int(sum(shifts)), shifts


def natural_order(ram_re, ram_im):
    """Spectrum in bin order: bin b holds X[(b + 512) mod 1024]."""
    k = (np.arange(POINTS) + DC_BIN) % POINTS
    address = bitrev10(k)
    return ram_re[address], ram_im[address]


def spectrum(re, im):
    """Scaled complex spectrum in bin order, as a float array, and the exponent."""
    ram_re, ram_im, exponent, _ = fft_bfp(re, im)
    b_re, b_im = natural_order(ram_re, ram_im)
    return (b_re + 1j * b_im) * 2.0**exponent, exponent


def reference_spectrum(re, im):
    """Double-precision spectrum of the same input, in bin order."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    return np.fft.fftshift(np.fft.fft(x))


def rounding_bound(shifts, mean_power, sigmas=6.0):
    """Largest expected deviation of one bin component from the exact DFT.

    Each rounding is uniform within half an LSB of its pass, so pass s adds
    variance 4^E_s / 12 per component, where E_s is the exponent reached
    after that pass. The remaining passes raise its power by 4^(4-s). The
    twiddle table adds a relative error under 2^-17 per pass, counted for
    four passes against ``mean_power``, the mean |X[k]|^2 of the spectrum.
    """
    variance = 0.0
    exponent = 0
    for s, sh in enumerate(shifts):
        exponent += sh
        variance += 4.0**exponent / 12.0 * 4.0 ** (4 - s)
    variance += 4.0 * 2.0**-34 * mean_power
    return sigmas * np.sqrt(variance)


# ---------------------------------------------------------------------------
# power, peak search and thresholds
# ---------------------------------------------------------------------------

def power_terms(ram_re, ram_im, exponent, reference_exponent):
    b_re, b_im = natural_order(ram_re, ram_im)
    power = b_re * b_re + b_im * b_im
    scale = exponent - reference_exponent
    if scale >= 0:
        return (power << (2 * scale)) >> 8
    return power >> (8 - 2 * scale)


def accumulate(spectra):
    """Sum of power terms over (ram_re, ram_im, exponent) tuples, saturated."""
    total = None
    reference = None
    for ram_re, ram_im, exponent in spectra:
        if reference is None:
            reference = exponent
        term = power_terms(ram_re, ram_im, exponent, reference)
        total = term if total is None else total + term
        total = np.minimum(total, POWER_MAX)
    return np.minimum(total, POWER_MAX)


LOG_TABLE = np.round(256 * np.log2(1 + np.arange(256) / 256)).astype(np.int64)


def log2_q8(x):
    x = int(x)
    if x <= 0:
        return 0
    p = x.bit_length() - 1
    m = (x >> (p - 8)) & 255 if p >= 8 else (x << (8 - p)) & 255
    return 256 * p + int(LOG_TABLE[m])


def excluded_centres(exclusions, offset, excl_bins):
    """Bins that the exclusion list blocks while the NCO offset is ``offset``."""
    blocked = np.zeros(POINTS, dtype=bool)
    for entry in exclusions:
        if entry is None:
            continue
        lo = entry["offset"] - excl_bins - offset + DC_BIN
        hi = entry["offset"] + excl_bins - offset + DC_BIN
        lo = max(lo, 0)
        hi = min(hi, POINTS - 1)
        if lo <= hi:
            blocked[lo : hi + 1] = True
    return blocked


def guard_sums(power, cfg):
    """Guard sum H_c of every centre c, zero where the guard bins leave the spectrum."""
    m = cfg["window_half"]
    gap = cfg.get("guard_gap", 0)
    bins = cfg.get("guard_bins", 0)
    power = np.asarray(power, dtype=np.int64)
    guard = np.zeros(POINTS, dtype=np.int64)
    reach = m + gap + bins
    for c in range(reach, POINTS - reach):
        guard[c] = (np.sum(power[c - reach : c - m - gap])
                    + np.sum(power[c + m + gap + 1 : c + reach + 1]))
    return guard


def line_test(window, guard, cfg):
    if cfg.get("guard_bins", 0) == 0:
        return True
    return 256 * window > cfg.get("line_ratio", 0) * guard


def peak_search(power, cfg, blocked=None):
    """Peak centre, window sum, guard sum, in-band sum and window values."""
    m = cfg["window_half"]
    lo = cfg["inband_lo"]
    hi = cfg["inband_hi"]
    power = np.asarray(power, dtype=np.int64)
    inband = int(np.sum(power[lo : hi + 1]))
    guard = guard_sums(power, cfg)
    best = None
    for c in range(lo + m, hi - m + 1):
        if blocked is not None and blocked[c]:
            continue
        window = int(np.sum(power[c - m : c + m + 1]))
        if not line_test(window, int(guard[c]), cfg):
            continue
        if best is None or window > best[1]:
            best = (c, window)
    if best is None:
        return None
    c, window = best
    return {
        "centre": c,
        "window": window,
        "guard": int(guard[c]),
        "inband": inband,
        "values": [int(v) for v in power[c - m : c + m + 1]],
    }


def metric(peak, cfg):
    m = cfg["window_half"]
    k = cfg["inband_hi"] - cfg["inband_lo"] + 1 - (2 * m + 1)
    return log2_q8(peak["window"]) - log2_q8(peak["inband"] - peak["window"]) + log2_q8(k)


def counts(peak):
    """Window power above the noise density, taken in the log domain."""
    return peak is not None and peak["window"] > 0 and peak["metric"] > 0


def fractional_bin(peak, cfg):
    """Weighted mean of the window bins after the noise density is taken out of each."""
    m = cfg["window_half"]
    if m == 0:
        return 0
    k = cfg["inband_hi"] - cfg["inband_lo"] + 1 - (2 * m + 1)
    rho = (peak["inband"] - peak["window"]) // k
    floored = [max(0, v - rho) for v in peak["values"]]
    den = sum(floored)
    if den == 0:
        return 0
    num = sum(i * v for i, v in zip(range(-m, m + 1), floored))
    sh = max(0, den.bit_length() - 20)
    a = (128 * abs(num)) >> sh
    b = den >> sh
    frac = ((a // b) + 1) // 2
    return -frac if num < 0 else frac


def freq_units(bins64, bin_freq):
    """Offset of bins64 sixty-fourths of a bin in freq_t units."""
    return bins64 * bin_freq * (1 << 10)


def bin_freq_word(decimation):
    """bin_freq for a loop rate of 600 MHz / decimation."""
    return int(round(2**38 / decimation))


def step_order(steps):
    order = [0]
    for i in range(1, steps + 1):
        order += [i, -i]
    return order


# ---------------------------------------------------------------------------
# helpers for stimulus at the loop rate
# ---------------------------------------------------------------------------

def hz_to_freq_word(hz):
    """Frequency in Hz to freq_t units (48.16 of 600 MHz / 2^48)."""
    return int(round(hz / ADC_RATE * 2.0**64))


def freq_word_to_hz(word):
    return word * ADC_RATE / 2.0**64


def rate_word(hz_per_s):
    """Doppler rate in Hz/s to NCO rate units (2^-16 frequency LSB per sample)."""
    return int(round(hz_per_s / ADC_RATE / ADC_RATE * 2.0**64))


# ---------------------------------------------------------------------------
# sweep decisions, replayed on the captures that followed each NCO write
# ---------------------------------------------------------------------------

NEXT_CAPTURE_GAP = 12_348


def decide(captures, cfg, offset, exclusions, extra=None):
    """Average the spectra of ``captures`` and search the peak at NCO offset ``offset``."""
    spectra = []
    for samples_re, samples_im in captures:
        re = capture_reduce(samples_re)
        im = capture_reduce(samples_im)
        ram_re, ram_im, exponent, _ = fft_bfp(re, im)
        spectra.append((ram_re, ram_im, exponent))
    power = accumulate(spectra)
    entries = list(exclusions) + ([extra] if extra is not None else [])
    blocked = excluded_centres(entries, offset, cfg["excl_bins"])
    peak = peak_search(power, cfg, blocked)
    if peak is not None:
        peak["metric"] = metric(peak, cfg)
        peak["exponent"] = spectra[0][2]
    return peak


def line_power(peak):
    """Rank of a verified line in a sideband search, its window power in Q8.8 log2."""
    return log2_q8(peak["window"]) + 512 * peak["exponent"]


class Sweep:
    """Wide-start sweep, as the specification describes it.

    ``capture(i, j)`` returns spectrum j of the average taken after the i-th
    NCO write as 1,024 channel-0 samples (24-bit re, im), and
    ``status_freq(i)`` the NCO frequency on the clock of that write. ``run``
    fills ``writes`` and ``events`` with what the unit must produce.
    """

    def __init__(self, cfg, capture, status_freq, max_writes):
        self.cfg = cfg
        self.capture = capture
        self.status_freq = status_freq
        self.max_writes = max_writes
        self.writes = []
        self.events = []
        self.exclusions = [None] * 4
        self.offset = 0
        self.sweep_best = 0

    def _write(self, mode, freq_en, rate_en, freq, rate):
        if len(self.writes) >= self.max_writes:
            raise IndexError
        self.writes.append({"mode": mode, "freq_en": freq_en, "rate_en": rate_en,
                            "freq": freq, "rate": rate})
        return len(self.writes) - 1

    def _move(self, bins):
        write = self._write(1, 1, 0, bins * (self.cfg["bin_freq"] << FREQ_FRAC), 0)
        self.offset += bins
        return write

    def _event(self, kind, **fields):
        fields["kind"] = kind
        self.events.append(fields)

    def _spectrum(self, write, count, extra=None):
        captures = [self.capture(write, j) for j in range(count)]
        return decide(captures, self.cfg, self.offset, self.exclusions, extra)

    def _candidate(self, write, extra=None, sweep_step=True):
        peak = self._spectrum(write, self.cfg["n_spectra_m1"] + 1, extra)
        if not counts(peak):
            return None
        if sweep_step:
            self.sweep_best = max(self.sweep_best, peak["metric"])
        if peak["metric"] >= self.cfg["cand_thresh"]:
            return peak
        return None

    def _verify(self, peak, kind, sweep_count, extra=None):
        """Move onto a candidate and verify it. Returns the held line or None."""
        cfg = self.cfg
        c = peak["centre"]
        line = self.offset + (c - DC_BIN)
        write = self._move(c - DC_BIN)
        freq = self.status_freq(write) + (c - DC_BIN) * (cfg["bin_freq"] << FREQ_FRAC)
        self._event(kind, freq=freq, frac=0, peak_bin=c, peak_log2=max(0, peak["metric"]),
                    line_offset=line, sweep_count=sweep_count)
        check = self._spectrum(write, cfg["n_verify_m1"] + 1, extra)
        passed = (counts(check) and abs(check["centre"] - DC_BIN) <= cfg["verify_window"]
                  and check["metric"] >= cfg["verify_thresh"])
        if not passed:
            rejected = EV_REJECTED if kind == EV_CANDIDATE else EV_SIDE_REJECTED
            self._event(rejected, freq=freq, frac=0,
                        peak_bin=None if check is None else check["centre"],
                        peak_log2=0 if check is None else max(0, check["metric"]),
                        line_offset=line, sweep_count=sweep_count)
            if cfg["excl_sweeps"] > 0:
                self._insert(line)
            return None
        return {"v": self.offset + (check["centre"] - DC_BIN), "frac": fractional_bin(check, cfg),
                "centre": check["centre"], "metric": check["metric"], "freq": freq,
                "power": line_power(check)}

    def _hand_over(self, line, sweep_count):
        cfg = self.cfg
        d = 64 * (line["v"] - self.offset) + line["frac"]
        write = self._write(1, 1, 0, freq_units(d, cfg["bin_freq"]), 0)
        self._event(EV_VERIFIED, freq=self.status_freq(write) + freq_units(d, cfg["bin_freq"]),
                    frac=line["frac"], peak_bin=line["centre"], peak_log2=max(0, line["metric"]),
                    line_offset=line["v"], sweep_count=sweep_count)

    def _held(self, line, sweep_count):
        self._event(EV_LINE_HELD, freq=line["freq"], frac=line["frac"], peak_bin=line["centre"],
                    peak_log2=max(0, line["metric"]), line_offset=line["v"],
                    sweep_count=sweep_count, power=line["power"])

    def _sideband(self, first, step_index, span, sweep_count):
        cfg = self.cfg
        best = first
        order = []
        for i in range(1, cfg["sideband_steps"] + 1):
            order += [step_index + i, step_index - i]
        for index in order:
            if index < -span or index > span:
                continue
            extra = {"offset": best["v"], "count": 1}
            write = self._move(index * cfg["step_bins"] - self.offset)
            peak = self._candidate(write, extra, sweep_step=False)
            if peak is None:
                continue
            line = self._verify(peak, EV_SIDE_CANDIDATE, sweep_count, extra)
            if line is None:
                continue
            self._held(line, sweep_count)
            if line["power"] > best["power"]:
                best = line
        return best

    def run(self, narrow=False):
        cfg = self.cfg
        span = cfg["narrow_steps"] if narrow else cfg["span_steps"]
        steps = step_order(span)
        sweep_count = 0
        step = 0
        self.offset = 0
        if narrow:
            write = self._write(1, 1, 0, 0, 0)
        else:
            write = self._write(0, 1, 1, cfg["centre"], cfg["search_rate"])
        while True:
            peak = self._candidate(write)
            if peak is not None:
                line = self._verify(peak, EV_CANDIDATE, sweep_count)
                if line is not None:
                    if cfg.get("sideband_steps", 0):
                        self._held(line, sweep_count)
                        line = self._sideband(line, steps[step], span, sweep_count)
                    self._hand_over(line, sweep_count)
                    return
            step += 1
            if step == len(steps):
                sweep_count += 1
                for i, entry in enumerate(self.exclusions):
                    if entry is not None:
                        entry["count"] -= 1
                        if entry["count"] == 0:
                            self.exclusions[i] = None
                self._event(EV_SWEEP_END, sweep_count=sweep_count, frac=0, peak_bin=0,
                            peak_log2=self.sweep_best, freq=None, line_offset=None)
                self.sweep_best = 0
                step = 0
            write = self._move(steps[step] * cfg["step_bins"] - self.offset)

    def _insert(self, line):
        entry = {"offset": line, "count": self.cfg["excl_sweeps"]}
        if None in self.exclusions:
            self.exclusions[self.exclusions.index(None)] = entry
            return
        lowest = min(range(4), key=lambda i: (self.exclusions[i]["count"], i))
        self.exclusions[lowest] = entry
