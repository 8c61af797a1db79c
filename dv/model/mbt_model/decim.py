"""Decimation chain, bit-exact to the specification: compensating FIR,
halfbands and the programmable FIR, per lane, with their saturation events."""

from dataclasses import dataclass, field

import numpy as np

from .nco import round_sat

LANES = 8
CHANNELS = 4
DATA_W = 24
COEF_SHIFT = 17
FIR_TAPS = 63
HB_MAX = 6
FIR_DECIM_MAX = 8

COMP_HALF = [94, 102, -728, -880, 2903, 4076, -8044, -14763, 17361, 65415]
COMP = np.array(COMP_HALF + COMP_HALF[::-1], dtype=np.int64)

HB_EVEN = {0: 87, 2: -692, 4: 2968, 6: -9707, 8: 40112}
HALFBAND = np.zeros(19, dtype=np.int64)
for _k, _c in HB_EVEN.items():
    HALFBAND[_k] = _c
    HALFBAND[18 - _k] = _c
HALFBAND[9] = 65536

# Saturation flag bits of sat_flags_t
FLAG_MIXER = 0
FLAG_CIC_COMB = 1
FLAG_CIC_GAIN = 2
FLAG_COMP_FIR = 3
FLAG_HALFBAND1 = 4
FLAG_HALFBAND = 5
FLAG_PROG_FIR = 6
FLAG_AGC = 7


def effective(hb_count, fir_decim):
    """H and D as the chain applies them (H above 6 is 6, D of 0 is 1, above 8 is 8)."""
    return min(hb_count, HB_MAX), min(max(fir_decim, 1), FIR_DECIM_MAX)


def fir_stage(x, coefs, decimation, phase):
    """One stage on one lane: y_m = sat(round(sum c_k x[m*dec + phase - k] / 2^17)).

    Returns outputs and their saturation flags.
    """
    x = np.asarray(x, dtype=np.int64)
    if x.size == 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=bool)
    full = np.convolve(x, np.asarray(coefs, dtype=np.int64))[: len(x)]
    count = (len(x) - phase + decimation - 1) // decimation if len(x) > phase else 0
    picked = full[phase : phase + count * decimation : decimation]
    y, flag = round_sat(picked, COEF_SHIFT, DATA_W)
    return np.asarray(y, dtype=np.int64), np.asarray(flag, dtype=bool)


@dataclass
class ChainResult:
    sets: np.ndarray  # (sets, 8) lane values, lanes 2c re and 2c+1 im
    stage_events: dict = field(default_factory=dict)  # flag bit -> set indices the events belong to


def _first_set(index, decimations, prog_decim):
    """Set that first uses sample ``index`` at the output of the first stage in decimations.

    decimations lists the decimate-by-2 stages after it, then the prog FIR is applied.
    """
    r = np.asarray(index, dtype=np.int64)
    for _ in range(decimations):
        r = np.maximum(0, -((1 - r) // 2))  # smallest q with 2q + 1 >= r
    return np.maximum(0, -((prog_decim - 1 - r) // prog_decim))


def run_chain(instants, hb_count, fir_decim, fir_coef):
    """Chain on complete input instants (N, 8) of one run from a cleared state."""
    hb, d = effective(hb_count, fir_decim)
    coef = np.array([int(c) for c in fir_coef], dtype=np.int64)
    instants = np.asarray(instants, dtype=np.int64).reshape(-1, LANES)
    outputs = []
    events = {FLAG_COMP_FIR: [], FLAG_HALFBAND1: [], FLAG_HALFBAND: [], FLAG_PROG_FIR: []}
    for lane in range(LANES):
        x, flag = fir_stage(instants[:, lane], COMP, 2, 1)
        events[FLAG_COMP_FIR].append(_first_set(np.nonzero(flag)[0], hb, d))
        for stage in range(hb):
            x, flag = fir_stage(x, HALFBAND, 2, 1)
            bit = FLAG_HALFBAND1 if stage == 0 else FLAG_HALFBAND
            events[bit].append(_first_set(np.nonzero(flag)[0], hb - stage - 1, d))
        x, flag = fir_stage(x, coef, d, d - 1)
        events[FLAG_PROG_FIR].append(np.nonzero(flag)[0])
        outputs.append(x)
    sets = np.stack(outputs, axis=1) if outputs[0].size else np.zeros((0, LANES), np.int64)
    merged = {bit: np.unique(np.concatenate(v)) if v else np.zeros(0, np.int64)
              for bit, v in events.items()}
    return ChainResult(sets, merged)


@dataclass
class LaneInput:
    """One line of the lane stream: idle clocks, then a sample, flush or flag pulse."""

    gap: int
    kind: int  # 0 sample, 1 flush, 2 sat pulse only, 3 reset held for data clocks
    lane: int = 0
    data: int = 0
    sat: int = 0


KIND_SAMPLE = 0
KIND_FLUSH = 1
KIND_SAT = 2
KIND_RESET = 3


def run_stream(stream, hb_count, fir_decim, fir_coef):
    """Chain on a lane stream with flushes.

    Returns a list of runs, each (ChainResult, clock of the flush that ends it
    or None), plus the clock of every line.
    """
    runs = []
    clock = 0
    clocks = []
    current = []
    staging = {}
    for item in stream:
        clock += item.gap
        clocks.append(clock)
        # A reset in mid-traffic acts as a flush
        if item.kind in (KIND_FLUSH, KIND_RESET):
            runs.append((run_chain(np.array(current).reshape(-1, LANES), hb_count, fir_decim,
                                   fir_coef), clock))
            current = []
            staging = {}
        elif item.kind == KIND_SAMPLE:
            staging[item.lane] = item.data
            if item.lane == LANES - 1:
                if len(staging) != LANES:
                    raise ValueError(f"instant ending at clock {clock} misses lanes")
                current.append([staging[lane] for lane in range(LANES)])
                staging = {}
        clock += 1
    runs.append((run_chain(np.array(current).reshape(-1, LANES), hb_count, fir_decim, fir_coef),
                 None))
    return runs, clocks


def chain_response(frequencies, ratio, hb_count, fir_decim, fir_coef, include_cic=False):
    """Complex gain of the rounded-coefficient chain at frequencies in Hz (floating point).

    Frequencies are at the chain input (CIC output rate 600 MHz / ratio).
    """
    # SciPy's signal package takes seconds to load, and most tests never need it
    from scipy import signal

    hb, d = effective(hb_count, fir_decim)
    rate = 600e6 / ratio
    f = np.asarray(frequencies, dtype=np.float64)
    gain = signal.freqz(COMP / 2.0**COEF_SHIFT, worN=f, fs=rate)[1]
    rate /= 2
    for _ in range(hb):
        gain = gain * signal.freqz(HALFBAND / 2.0**COEF_SHIFT, worN=f, fs=rate)[1]
        rate /= 2
    coef = np.array([int(c) for c in fir_coef], dtype=np.float64)
    gain = gain * signal.freqz(coef / 2.0**COEF_SHIFT, worN=f, fs=rate)[1]
    if include_cic:
        w = np.pi * f / 600e6
        with np.errstate(invalid="ignore", divide="ignore"):
            cic = np.where(w == 0, 1.0, np.sin(ratio * w) / (ratio * np.sin(w)))
        gain = gain * cic**5
    return gain


def design_fir(decimation, generator=None, taps=FIR_TAPS, skew=0):
    """Lowpass for the programmable FIR at its input rate, 18-bit, DC gain near 1.

    ``skew`` adds random integer offsets so the taps are not symmetric.
    """
    from scipy import signal

    cutoff = 0.8 / (2 * decimation) if decimation > 1 else 0.4
    h = signal.firwin(taps, cutoff * 2, window=("kaiser", 8.0))
    coef = np.round(h / h.sum() * 2**COEF_SHIFT).astype(np.int64)
    if skew and generator is not None:
        coef += generator.integers(-skew, skew + 1, taps)
    return np.clip(coef, -(1 << 17), (1 << 17) - 1)
