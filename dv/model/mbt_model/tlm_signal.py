"""PSK telemetry stimulus at the matched-filter input: symbols, shaping, timing, noise."""

from dataclasses import dataclass, field

import numpy as np

BPSK, QPSK = 0, 1
BITS = {BPSK: 1, QPSK: 2}
ORDER = {BPSK: 2, QPSK: 4}

# Attached sync marker at the head of every frame, 32 bits
SYNC_MARKER = 0x1ACFFC1D
SYNC_BITS = 32

PULSE_SPAN = 16  # symbols on each side of the transmit pulse
PULSE_GRID = 4096  # table points per symbol
DATA_MAX = (1 << 23) - 1


# ---------------------------------------------------------------------------
# pulse
# ---------------------------------------------------------------------------

def rrc(t, alpha):
    """Root-raised-cosine pulse at t symbols, unit energy per symbol period."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4.0 * alpha * t) - 1.0) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1.0 - alpha + 4.0 * alpha / np.pi
    out[edge] = alpha / np.sqrt(2.0) * ((1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * alpha))
                                        + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * alpha)))
    x = t[rest]
    out[rest] = ((np.sin(np.pi * x * (1.0 - alpha)) + 4.0 * alpha * x * np.cos(np.pi * x * (1.0 + alpha)))
                 / (np.pi * x * (1.0 - (4.0 * alpha * x) ** 2)))
    return out


def pulse_table(alpha):
    grid = np.arange(-PULSE_SPAN * PULSE_GRID, PULSE_SPAN * PULSE_GRID + 2) / PULSE_GRID
    return rrc(grid, alpha)


# ---------------------------------------------------------------------------
# data
# ---------------------------------------------------------------------------

def sync_bits():
    return np.array([(SYNC_MARKER >> (SYNC_BITS - 1 - i)) & 1 for i in range(SYNC_BITS)], dtype=np.int8)


def frame_bits(modulation, frame_symbols, frames, rng):
    """Bits of `frames` frames, each opening with the sync marker.

    For QPSK the marker goes on both I and Q, so every rotation of the
    constellation gives a distinct pattern.
    """
    per_symbol = BITS[modulation]
    bits = rng.integers(0, 2, size=(frames, frame_symbols, per_symbol), dtype=np.int8)
    marker = sync_bits()
    bits[:, :SYNC_BITS, 0] = marker
    if per_symbol == 2:
        bits[:, :SYNC_BITS, 1] = marker[::-1]
    return bits.reshape(frames * frame_symbols, per_symbol)


def map_symbols(bits, modulation):
    """Bit 0 to +, bit 1 to -; QPSK has I the first bit and Q the second."""
    levels = 1.0 - 2.0 * bits.astype(float)
    if modulation == BPSK:
        return levels[:, 0].astype(complex)
    return (levels[:, 0] + 1j * levels[:, 1]) / np.sqrt(2.0)


# ---------------------------------------------------------------------------
# waveform
# ---------------------------------------------------------------------------

@dataclass
class Waveform:
    """Baseband samples at fs_mf before the carrier is applied."""

    modulation: int
    samples_per_symbol: float  # fs_mf / Rs, nominal
    rate_ppm: float
    alpha: float
    symbols: np.ndarray  # complex, transmitted
    bits: np.ndarray  # (count, bits per symbol)
    signal: np.ndarray  # complex, noiseless, unit symbol energy scale
    noise: np.ndarray  # complex
    times: np.ndarray  # transmitted symbol time at each sample, in symbols
    sigma: float = 0.0
    fade: np.ndarray = field(default=None)

    @property
    def total(self):
        return self.signal + self.noise


def symbol_times(count, samples_per_symbol, rate_ppm=0.0, start=0.0, jumps=()):
    """Transmitted symbol time, in symbols, at each of `count` samples.

    A positive offset shortens the symbol period. Each (sample, symbols) jump
    moves the time from that sample on, as a timing step.
    """
    step = (1.0 + rate_ppm * 1e-6) / samples_per_symbol
    t = start + np.arange(count) * step
    for sample, amount in jumps:
        t[sample:] += amount
    return t


def shape(symbols, times, alpha):
    """Sum of a_k p(t - k) at each time t, in symbols."""
    table = pulse_table(alpha)
    count = len(times)
    out = np.zeros(count, dtype=complex)
    chunk = 1 << 16
    for first in range(0, count, chunk):
        t = times[first:first + chunk]
        part = np.zeros(len(t), dtype=complex)
        nearest = np.floor(t).astype(np.int64)
        for offset in range(-PULSE_SPAN, PULSE_SPAN + 1):
            k = nearest - offset
            position = (t - k + PULSE_SPAN) * PULSE_GRID
            index = np.clip(np.floor(position).astype(np.int64), 0, len(table) - 2)
            frac = position - index
            inside = (k >= 0) & (k < len(symbols)) & (position >= 0) & (position < len(table) - 1)
            p = table[index] * (1.0 - frac) + table[index + 1] * frac
            part += np.where(inside, symbols[np.clip(k, 0, len(symbols) - 1)] * p, 0.0)
        out[first:first + chunk] = part
    return out


def noise_sigma(esn0_db, samples_per_symbol):
    """Standard deviation per component for unit symbol energy.

    With the pulse at unit energy per symbol, Es/N0 = sps / (2 sigma^2).
    """
    return np.sqrt(samples_per_symbol / (2.0 * 10.0 ** (esn0_db / 10.0)))


def esn0_from_ebn0(ebn0_db, modulation):
    return ebn0_db + 10.0 * np.log10(BITS[modulation])


def fade_profile(count, fades):
    """Amplitude per sample from (first, length, depth_db) fades with cosine edges."""
    gain = np.ones(count)
    for first, length, depth_db in fades:
        edge = max(1, length // 8)
        floor = 10.0 ** (-depth_db / 20.0)
        n = np.arange(length)
        ramp = np.minimum(1.0, np.minimum(n + 1, length - n) / edge)
        shape_ = 1.0 - (1.0 - floor) * 0.5 * (1.0 - np.cos(np.pi * ramp))
        last = min(count, first + length)
        gain[first:last] = shape_[: last - first]
    return gain


def make_waveform(modulation, samples_per_symbol, symbols_count, rng, alpha=0.35, rate_ppm=0.0,
                  esn0_db=None, timing_start=None, frame_symbols=256, fades=(), jumps=(),
                  noise_only=False):
    frames = -(-symbols_count // frame_symbols)
    bits = frame_bits(modulation, frame_symbols, frames, rng)[:symbols_count]
    symbols = map_symbols(bits, modulation)

    # Sample 0 sees the whole pulse of every symbol around it, so there is no start transient
    if timing_start is None:
        timing_start = float(rng.uniform(0.0, 1.0))
    timing_start += PULSE_SPAN
    step = (1.0 + rate_ppm * 1e-6) / samples_per_symbol
    span = symbols_count - 2 * PULSE_SPAN - 1 - sum(max(0.0, amount) for _, amount in jumps)
    count = int(span / step)
    times = symbol_times(count, samples_per_symbol, rate_ppm, timing_start, jumps)
    signal = shape(symbols, times, alpha)

    fade = fade_profile(count, fades) if fades else None
    if fade is not None:
        signal = signal * fade
    if noise_only:
        signal = np.zeros(count, dtype=complex)
    sigma = 0.0 if esn0_db is None else noise_sigma(esn0_db, samples_per_symbol)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return Waveform(modulation, samples_per_symbol, rate_ppm, alpha, symbols, bits, signal, noise,
                    times, sigma, fade)


def quantize(z, level):
    """Round half away from zero and saturate to 24-bit I and Q at `level` times z."""
    def part(x):
        x = np.asarray(x) * level
        r = np.sign(x) * np.floor(np.abs(x) + 0.5)
        return np.clip(r, -DATA_MAX - 1, DATA_MAX).astype(np.int64)
    return part(np.real(z)), part(np.imag(z))


def chain_level(waveform, rms):
    """Scale that puts the unfaded signal plus noise at `rms` per component."""
    signal_power = np.mean(np.abs(waveform.signal[waveform.signal != 0]) ** 2) if np.any(waveform.signal) else 0.0
    total = signal_power + 2.0 * waveform.sigma**2
    return rms / np.sqrt(total / 2.0)
