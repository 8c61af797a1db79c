"""IF samples for the demodulator's top level: a PSK carrier on one ADC channel, other signals beside it."""

from dataclasses import dataclass, field

import numpy as np

from . import tlm_signal as ts

F_CLOCK = 600e6
CHANNELS = 4
FULL = 8191
BASEBAND_STEP = 8  # clocks between computed baseband points, linear in between


@dataclass
class Carrier:
    """One PSK signal at IF and what the checks need to know about it."""

    modulation: int = ts.BPSK
    alpha: float = 0.35
    symbol_clocks: float = 600.0  # nominal clocks per symbol
    rate_ppm: float = 0.0
    freq_hz: float = 20.0e6
    rate_hz_s: float = 0.0
    phase: float = 0.0  # radians at sample 0
    amplitude: float = 800.0  # peak of a unit symbol, 14-bit LSBs
    esn0_db: float = 20.0
    timing: float = 0.0  # symbol time at sample 0, in symbols, past the pulse span
    fades: list = field(default_factory=list)  # (first sample, length, depth dB)
    bits: np.ndarray = None
    symbols: np.ndarray = None

    @property
    def step(self):
        """Symbols per clock."""
        return (1.0 + self.rate_ppm * 1e-6) / self.symbol_clocks

    def symbol_time(self, sample):
        """Transmitted symbol time at an ADC sample, 0 at the first symbol of `symbols`."""
        return self.timing + np.asarray(sample) * self.step

    def noise_sigma(self):
        """Real noise per ADC sample for the wanted Es/N0 in the complex baseband after the mixer."""
        return np.sqrt(self.amplitude**2 / 4.0 * self.symbol_clocks / 10.0 ** (self.esn0_db / 10.0))


def fade_gain(count, fades):
    gain = np.ones(count)
    for first, length, depth_db in fades:
        edge = max(1, length // 8)
        floor = 10.0 ** (-depth_db / 20.0)
        n = np.arange(length)
        ramp = np.minimum(1.0, np.minimum(n + 1, length - n) / edge)
        shape = 1.0 - (1.0 - floor) * 0.5 * (1.0 - np.cos(np.pi * ramp))
        last = min(count, first + length)
        if first < count:
            gain[first:last] = shape[: last - first]
    return gain


def modulated(carrier, count, rng):
    """Noiseless IF waveform of a carrier over `count` samples, drawing its bits."""
    needed = int(np.ceil(carrier.timing + count * carrier.step)) + 2
    frame = 256
    frames = -(-needed // frame)
    carrier.bits = ts.frame_bits(carrier.modulation, frame, frames, rng)[:needed]
    carrier.symbols = ts.map_symbols(carrier.bits, carrier.modulation)

    # Baseband on a coarse grid; the pulse is smooth at 75 points a symbol.
    # Symbols before the first one are drawn too, so sample 0 has no start
    # transient; they sit at negative indices and are kept apart.
    lead = ts.PULSE_SPAN + 1
    lead_bits = rng.integers(0, 2, size=(lead, ts.BITS[carrier.modulation]), dtype=np.int8)
    lead_symbols = ts.map_symbols(lead_bits, carrier.modulation)
    every = np.concatenate((lead_symbols, carrier.symbols))
    grid = np.arange(0, count + BASEBAND_STEP, BASEBAND_STEP)
    coarse = ts.shape(every, lead + carrier.symbol_time(grid), carrier.alpha)
    n = np.arange(count)
    baseband = np.interp(n, grid, coarse.real) + 1j * np.interp(n, grid, coarse.imag)
    if carrier.fades:
        baseband *= fade_gain(count, carrier.fades)

    turns = (carrier.freq_hz / F_CLOCK) * n
    turns += 0.5 * (carrier.rate_hz_s / F_CLOCK**2) * n.astype(float) ** 2
    angle = 2.0 * np.pi * (turns - np.floor(turns)) + carrier.phase
    return carrier.amplitude * (baseband.real * np.cos(angle) - baseband.imag * np.sin(angle))


def tone(count, freq_hz, amplitude, phase=0.0):
    n = np.arange(count)
    turns = (freq_hz / F_CLOCK) * n
    return amplitude * np.cos(2.0 * np.pi * (turns - np.floor(turns)) + phase)


def to_words(values):
    """14-bit codes, rounded half away from zero and limited, left-justified in 16 bits."""
    codes = np.sign(values) * np.floor(np.abs(values) + 0.5)
    codes = np.clip(codes, -FULL - 1, FULL).astype(np.int64)
    return (codes << 2) & 0xFFFF


def write_adc(path, words):
    """One line per sample set, channel 0 first, four hex digits a word."""
    words = np.asarray(words, dtype=np.uint16)
    count = words.shape[0]
    digits = np.empty((count, CHANNELS, 5), dtype=np.uint8)
    table = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    for k in range(4):
        digits[:, :, k] = table[(words >> (12 - 4 * k)) & 15]
    digits[:, :, 4] = ord(" ")
    digits[:, -1, 4] = ord("\n")
    digits.tofile(path)


# Pipeline of the chain from the last ADC sample of a window to the output
CHAIN_PIPELINE = {0: 68, 1: 88, 2: 110, 3: 132, 4: 154, 5: 176, 6: 198}
AGC_LATENCY = 9
MF_LATENCY = 76
TIMING_LATENCY = 20
WRAPPER_LATENCY = 1
MF_CENTRE = 32
FARROW_DELAY = 2


def chain_delay(ratio, halfbands):
    """Clocks from the ADC sample at the centre of a chain output to that output."""
    return (2.5 * (ratio - 1) + 9.5 * ratio + 18 * ratio * (2**halfbands - 1)
            + CHAIN_PIPELINE[halfbands])


def symbol_latency(ratio, halfbands, mu=0.5):
    """Clocks from the on-time instant at the ADC to the symbol on the wrapper's symbol_o."""
    spacing = 2 * ratio * 2**halfbands
    return (chain_delay(ratio, halfbands) + AGC_LATENCY + MF_LATENCY + TIMING_LATENCY
            + WRAPPER_LATENCY + (MF_CENTRE + FARROW_DELAY - mu) * spacing)


def cic_settings(ratio):
    shift = max(s for s in range(64) if (1 << s) * ratio**5 <= 1 << 50)
    gain = int(np.floor(2.0 ** (67 - shift) / ratio**5 + 0.5))
    return shift, gain
