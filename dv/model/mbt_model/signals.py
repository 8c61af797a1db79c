"""Stimulus helpers: IF tones, Doppler ramps, fades, noise and ADC words.

Every generator works at the ADC sample rate and returns float arrays in
units of ADC full scale (1.0 is the largest positive 14-bit code). Pass the
result through ``adc_codes`` or ``adc_words`` to get what the ADC model plays.

Example, an 85 dB-Hz carrier at 75 MHz with a 5 kHz/s ramp on channel 0
and the same carrier 35 dB down on channel 1::

    from mbt_model import signals as sg
    rng = sg.rng(7)
    carrier = sg.doppler_ramp(200_000, 75e6, 5e3, amplitude=0.25)
    ch0 = carrier + sg.noise_for_cn0(carrier.size, 85.0, 0.25, rng)
    ch1 = 10 ** (-35 / 20) * carrier
    bus = sg.pack_adc_bus(sg.stack_channels(sg.adc_words(ch0), sg.adc_words(ch1)))
    sg.write_hex("adc.hex", bus, 16)

Note that C/N0 is set against the 600 MHz input rate, so a weak carrier
(40 dB-Hz) needs noise far above full scale and cannot be played through
the ADC. Such cases are run at a unit bench fed at the loop rate.
"""

import numpy as np

FS = 600e6
ADC_BITS = 14
ADC_MAX = (1 << (ADC_BITS - 1)) - 1
ADC_MIN = -(1 << (ADC_BITS - 1))
WORD_BITS = 16
CHANNELS = 4


def rng(seed):
    """NumPy generator for a test seed, so every helper draws reproducibly."""
    return np.random.default_rng(seed)


def sample_times(n, start=0, fs=FS):
    """Times in seconds of samples start .. start + n - 1."""
    return (start + np.arange(n, dtype=np.float64)) / fs


def tone(n, freq_hz, amplitude=1.0, phase=0.0, start=0, fs=FS):
    """Real cosine a cos(2 pi f t + phase)."""
    t = sample_times(n, start, fs)
    return amplitude * np.cos(2.0 * np.pi * freq_hz * t + phase)


def complex_tone(n, freq_hz, amplitude=1.0, phase=0.0, start=0, fs=FS):
    """Complex exponential a exp(j(2 pi f t + phase)), for baseband checks."""
    t = sample_times(n, start, fs)
    return amplitude * np.exp(1j * (2.0 * np.pi * freq_hz * t + phase))


def doppler_phase(n, freq_hz, rate_hz_per_s=0.0, phase=0.0, start=0, fs=FS):
    """Carrier phase in radians of a tone whose frequency moves linearly.

    The frequency is freq_hz at sample 0 (not at ``start``) and changes by
    rate_hz_per_s every second.
    """
    t = sample_times(n, start, fs)
    return phase + 2.0 * np.pi * (freq_hz * t + 0.5 * rate_hz_per_s * t * t)


def doppler_ramp(n, freq_hz, rate_hz_per_s, amplitude=1.0, phase=0.0, start=0, fs=FS):
    """Real carrier with a linear frequency ramp (constant Doppler rate)."""
    return amplitude * np.cos(doppler_phase(n, freq_hz, rate_hz_per_s, phase, start, fs))


def fade(n, depth_db, begin, length, edge=0, start=0):
    """Amplitude envelope: 1.0 outside, 10^(-depth_db/20) inside the fade.

    The fade covers samples [begin, begin + length). ``edge`` samples of
    linear-in-dB transition are placed at each side, inside that span.
    Multiply a carrier by the envelope before adding noise.
    """
    index = start + np.arange(n)
    attenuation_db = np.zeros(n)
    inside = (index >= begin) & (index < begin + length)
    attenuation_db[inside] = depth_db
    if edge > 0:
        rising = (index >= begin) & (index < begin + edge)
        attenuation_db[rising] = depth_db * (index[rising] - begin + 1) / edge
        falling = (index >= begin + length - edge) & (index < begin + length)
        attenuation_db[falling] = depth_db * (begin + length - index[falling]) / edge
    return 10.0 ** (-attenuation_db / 20.0)


def gaussian_noise(n, sigma, generator, complex_valued=False):
    """White Gaussian noise of standard deviation sigma (per real part)."""
    if complex_valued:
        return sigma * (generator.standard_normal(n) + 1j * generator.standard_normal(n))
    return sigma * generator.standard_normal(n)


def cn0_sigma(cn0_dbhz, amplitude, fs=FS):
    """Noise sigma on a real IF input for a carrier of the given C/N0.

    A real carrier of amplitude a has power a^2/2 and real white noise of
    variance s^2 has one-sided density 2 s^2 / fs, so s^2 = a^2 fs / (4 C/N0).
    """
    return np.sqrt(amplitude * amplitude * fs / (4.0 * 10.0 ** (cn0_dbhz / 10.0)))


def noise_for_cn0(n, cn0_dbhz, amplitude, generator, fs=FS):
    """Real white noise that sets a carrier of this amplitude to cn0_dbhz."""
    return gaussian_noise(n, cn0_sigma(cn0_dbhz, amplitude, fs), generator)


def adc_codes(x, dither=None):
    """Round full-scale-normalized samples to signed 14-bit codes.

    Values are scaled by 2^13, rounded to nearest and clipped to the code
    range. ``dither`` is an optional generator for uniform +/-0.5 LSB dither.
    Returns int64 codes and the number of samples that clipped.
    """
    scaled = np.asarray(x, dtype=np.float64) * (1 << (ADC_BITS - 1))
    if dither is not None:
        scaled = scaled + dither.uniform(-0.5, 0.5, scaled.shape)
    codes = np.rint(scaled)
    clipped = int(np.count_nonzero((codes > ADC_MAX) | (codes < ADC_MIN)))
    return np.clip(codes, ADC_MIN, ADC_MAX).astype(np.int64), clipped


def codes_to_words(codes, low_bits=None):
    """Left-justify 14-bit codes into 16-bit ADC words (uint16).

    The two LSBs are zero unless ``low_bits`` is a generator, in which case
    they are random, to show that the design ignores them.
    """
    words = (np.asarray(codes, dtype=np.int64) << (WORD_BITS - ADC_BITS)) & 0xFFFF
    if low_bits is not None:
        words |= low_bits.integers(0, 1 << (WORD_BITS - ADC_BITS), words.shape)
    return words.astype(np.uint16)


def words_to_codes(words):
    """Signed 14-bit codes from 16-bit left-justified words."""
    w = np.asarray(words, dtype=np.int64) & 0xFFFF
    w = np.where(w >= 0x8000, w - 0x10000, w)
    return w >> (WORD_BITS - ADC_BITS)


def adc_words(x, dither=None, low_bits=None):
    """Full-scale-normalized samples straight to 16-bit ADC words."""
    codes, _ = adc_codes(x, dither)
    return codes_to_words(codes, low_bits)


def stack_channels(*channels):
    """Join up to four per-channel arrays into an (n, 4) array.

    Missing channels are zero. Shorter arrays are padded with zeros.
    """
    if len(channels) > CHANNELS:
        raise ValueError("at most four channels")
    n = max(len(c) for c in channels)
    out = np.zeros((n, CHANNELS), dtype=np.asarray(channels[0]).dtype)
    for index, c in enumerate(channels):
        out[: len(c), index] = c
    return out


def pack_adc_bus(words):
    """Pack an (n, 4) array of 16-bit words into 64-bit bus values.

    Channel c occupies bits [16c+15:16c], as on adc_data_i.
    """
    w = np.asarray(words, dtype=np.uint64).reshape(-1, CHANNELS)
    bus = np.zeros(w.shape[0], dtype=np.uint64)
    for c in range(CHANNELS):
        bus |= (w[:, c] & np.uint64(0xFFFF)) << np.uint64(WORD_BITS * c)
    return bus


def write_hex(path, values, digits):
    """Write one unsigned hex value per line, for $readmemh or $fscanf %h.

    Negative Python integers are written in two's complement on 4*digits bits.
    """
    mask = (1 << (4 * digits)) - 1
    with open(path, "w", encoding="ascii") as handle:
        for v in values:
            handle.write(f"{int(v) & mask:0{digits}x}\n")


def to_signed(value, bits):
    """Interpret the low ``bits`` of an integer as two's complement."""
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def read_hex(path, bits=None):
    """Read one hex value per line; signed on ``bits`` if given.

    Lines that do not parse raise ValueError, so a malformed capture fails.
    """
    values = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            try:
                v = int(text, 16)
            except ValueError as error:
                raise ValueError(f"{path}:{number}: not hex: {text!r}") from error
            values.append(to_signed(v, bits) if bits else v)
    return values


# Scrambled passes of the ADC model

MASK64 = (1 << 64) - 1


class NoisePasses:
    """Offset and sign of every pass through a looped noise file.

    The ADC model draws one splitmix64 word from the test seed at the first
    sample of each pass: the word modulo the file length is the offset of
    the pass, and bit 63 negates it. All channels share the draw.
    """

    def __init__(self, seed):
        self.state = int(seed) & MASK64

    def next_word(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
        return z ^ (z >> 31)

    def draw(self, length):
        word = self.next_word()
        return word % length, word >> 63


def scrambled_codes(codes, seed, count):
    """The first ``count`` sample sets that the ADC model plays from ``codes``.

    ``codes`` is an (n, 4) array of signed 14-bit codes as in the file. A
    negated -8192 saturates to 8191. The added carrier is not included.
    """
    codes = np.asarray(codes, dtype=np.int64)
    length = codes.shape[0]
    passes = NoisePasses(seed)
    out = []
    done = 0
    while done < count:
        offset, negate = passes.draw(length)
        block = np.roll(codes, -offset, axis=0)[: count - done]
        if negate:
            block = np.minimum(-block, ADC_MAX)
        out.append(block)
        done += block.shape[0]
    return np.concatenate(out)
