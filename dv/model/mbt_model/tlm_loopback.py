"""Carrier and behavioural NCO of the demodulator bench, one step per matched-filter sample."""

# Phases are in 2^-64 turn, frequencies in the NCO's 48.16 word (2^-64 turn a clock) and rates
# in its rate word (2^-64 turn a clock per clock), all as Python integers.

import math
from dataclasses import dataclass

F_CLOCK = 600e6
MASK = (1 << 64) - 1
LOAD, ADD = 0, 1


def signed(value, bits=64):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def freq_word(hz):
    return int(round(hz / F_CLOCK * 2.0**64))


def freq_hz(word):
    return signed(word) / 2.0**64 * F_CLOCK


def rate_word(hz_per_s):
    return int(round(hz_per_s / F_CLOCK**2 * 2.0**64))


def rate_hz_per_s(word):
    return signed(word, 32) / 2.0**64 * F_CLOCK**2


def chain_delay_clocks(ratio, halfbands):
    """ADC sample to chain output, in clocks, with the halfband engine idle."""
    pipeline = {0: 68, 1: 88}.get(halfbands, 110 + 22 * (halfbands - 2))
    return 2.5 * (ratio - 1) + 9.5 * ratio + 18 * ratio * (2**halfbands - 1) + pipeline


def chain_delay_samples(ratio, halfbands):
    """Whole matched-filter samples between an NCO write and the first sample it turns."""
    return int(math.floor(chain_delay_clocks(ratio, halfbands) / (2 * ratio * 2**halfbands)))


@dataclass
class Write:
    mode: int
    freq_en: bool
    rate_en: bool
    freq: int
    rate: int


class Loopback:
    """Carrier minus NCO phase for each sample, with a fixed chain delay.

    A write changes the NCO's frequency and rate at once, as nco_status_i
    shows them, and the phase from the next sample boundary on. Sample n is
    turned by the NCO phase of `delay` samples earlier, and the NCO ramps over
    the `clocks` clocks of every sample interval.
    """

    def __init__(self, clocks, delay, carrier_freq=0, carrier_rate=0, carrier_phase=0,
                 nco_freq=0, nco_rate=0):
        self.clocks = clocks
        self.delay = delay
        self.carrier_phase = carrier_phase & MASK
        self.carrier_freq = carrier_freq
        self.carrier_rate = carrier_rate
        self.nco_freq = nco_freq
        self.nco_rate = nco_rate
        self.history = [0] * (delay + 1)
        self.index = 0

        # the NCO ran at its start values through the first delay samples
        ramp = clocks * (clocks - 1) // 2
        for slot in range(1, delay + 1):
            self.history[slot] = (self.history[slot - 1] + clocks * self.nco_freq + ramp * self.nco_rate) & MASK
            self.nco_freq = signed(self.nco_freq + clocks * self.nco_rate)

    def phase(self):
        """Carrier minus NCO phase of the current sample, 2^-64 turn, two's complement."""
        return signed(self.carrier_phase - self.history[self.index % len(self.history)])

    def turns(self):
        return self.phase() / 2.0**64

    def step(self):
        k = self.clocks
        ramp = k * (k - 1) // 2
        newest = self.history[(self.index + self.delay) % len(self.history)]
        self.carrier_phase = (self.carrier_phase + k * self.carrier_freq + ramp * self.carrier_rate) & MASK
        self.carrier_freq = signed(self.carrier_freq + k * self.carrier_rate)
        self.index += 1
        self.history[(self.index + self.delay) % len(self.history)] = \
            (newest + k * self.nco_freq + ramp * self.nco_rate) & MASK
        self.nco_freq = signed(self.nco_freq + k * self.nco_rate)

    def write(self, command):
        if command.mode == LOAD:
            if command.freq_en:
                self.nco_freq = signed(command.freq)
            if command.rate_en:
                self.nco_rate = signed(command.rate, 32)
        else:
            if command.freq_en:
                self.nco_freq = signed(self.nco_freq + command.freq)
            if command.rate_en:
                self.nco_rate += signed(command.rate, 32)
