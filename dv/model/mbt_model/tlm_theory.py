"""PSK theory for the demodulator checks: bit error rate, Es/N0 and the M2M4 estimator."""

import numpy as np
from scipy import special, stats


def ber(ebn0_db):
    """Bit error rate of coherent BPSK, and of Gray QPSK per bit."""
    return 0.5 * special.erfc(np.sqrt(10.0 ** (np.asarray(ebn0_db) / 10.0)))


def ebn0_for_ber(rate):
    """Eb/N0 in dB at which ideal coherent detection gives this bit error rate."""
    return 10.0 * np.log10(special.erfcinv(2.0 * np.asarray(rate)) ** 2)


def ber_interval(errors, bits, confidence=0.95):
    """Two-sided Clopper-Pearson interval of a counted error rate."""
    tail = (1.0 - confidence) / 2.0
    low = stats.beta.ppf(tail, errors, bits - errors + 1) if errors > 0 else 0.0
    high = stats.beta.ppf(1.0 - tail, errors + 1, bits - errors) if errors < bits else 1.0
    return float(low), float(high)


def loss_db(ebn0_db, errors, bits):
    """Implementation loss: the set Eb/N0 less the Eb/N0 that theory needs for the counted rate.

    Returns the estimate and its 95% interval (low, high) in dB.
    """
    rate = errors / bits
    low, high = ber_interval(errors, bits)
    estimate = ebn0_db - float(ebn0_for_ber(rate)) if errors > 0 else -np.inf
    # a higher error rate means a larger loss
    lower = ebn0_db - float(ebn0_for_ber(low)) if low > 0 else -np.inf
    upper = ebn0_db - float(ebn0_for_ber(high))
    return estimate, (lower, upper)


def m2m4(z):
    """M2M4 Es/N0 in dB of complex PSK samples, or nan when the moments allow no estimate."""
    z = np.asarray(z)
    m2 = np.mean(np.abs(z) ** 2)
    m4 = np.mean(np.abs(z) ** 4)
    radicand = 2.0 * m2 * m2 - m4
    if radicand <= 0:
        return float("nan")
    signal = np.sqrt(radicand)
    noise = m2 - signal
    if noise <= 0:
        return float("inf")
    return float(10.0 * np.log10(signal / noise))


def m2m4_bias(esn0_db, block, trials=2000, seed=1):
    """Mean and standard deviation of the M2M4 estimate over blocks of ideal BPSK symbols."""
    rng = np.random.default_rng(seed)
    snr = 10.0 ** (esn0_db / 10.0)
    sigma = np.sqrt(0.5 / snr)
    values = []
    for _ in range(trials):
        a = 1.0 - 2.0 * rng.integers(0, 2, block)
        z = a + sigma * (rng.standard_normal(block) + 1j * rng.standard_normal(block))
        values.append(m2m4(z))
    values = np.array(values)
    values = values[np.isfinite(values)]
    return float(np.mean(values) - esn0_db), float(np.std(values))
