"""Mixer and CIC front end, bit-exact to the specification, clock by clock."""

from dataclasses import dataclass, field

import numpy as np

from . import nco

CIC_STAGES = 5
LANES = 8
CHANNELS = 4
DATA_W = 24
LANE_LATENCY = 36

# (LSB, width) of the five integrators and five combs
INTEGRATORS = [(0, 68), (7, 61), (17, 51), (25, 43), (34, 34)]
COMBS = [(38, 30), (39, 29), (40, 28), (41, 27), (41, 27)]
OUTPUT_LSB = 44
GAIN_SHIFT = 17


@dataclass
class FrontendCfg:
    """One value of cfg_i."""

    cic_ratio: int = 16
    cic_shift: int = 30
    cic_gain: int = 1 << 17
    phase_word: int = 0
    limit_lo: int = -(1 << 63) & nco.FREQ_MASK
    limit_hi: int = (1 << 63) - 1


def cic_settings(ratio):
    """Host CIC shift and gain for a ratio."""
    shift = 0
    while (1 << (shift + 1)) * ratio**5 <= 1 << 50:
        shift += 1
    gain = int(round(2.0 ** (67 - shift) / ratio**5))
    return shift, gain


def default_cfg(ratio=16, **kw):
    shift, gain = cic_settings(ratio)
    return FrontendCfg(cic_ratio=ratio, cic_shift=shift, cic_gain=gain, **kw)


@dataclass
class Stimulus:
    """Everything the front-end testbench drives, clock by clock from clock 0."""

    valid: np.ndarray  # 0/1 per clock
    words: np.ndarray  # (clocks, 4) 16-bit ADC words
    writes: dict = field(default_factory=dict)  # clock -> nco.NcoWrite
    cfg: list = field(default_factory=list)  # (clock, FrontendCfg), sorted, first at 0
    flushes: list = field(default_factory=list)  # clocks with flush_i high
    resets: list = field(default_factory=list)  # (first clock, clocks held) with rst_ni low

    @property
    def clocks(self):
        return len(self.valid)

    def cfg_at(self):
        """FrontendCfg of every clock as a list."""
        table = [None] * self.clocks
        events = sorted(self.cfg, key=lambda e: e[0])
        current = events[0][1]
        pointer = 0
        for n in range(self.clocks):
            while pointer < len(events) and events[pointer][0] <= n:
                current = events[pointer][1]
                pointer += 1
            table[n] = current
        return table


@dataclass
class LaneSample:
    clock: int
    lane: int
    data: int
    comb_sat: bool
    gain_sat: bool


@dataclass
class Result:
    trace: nco.NcoTrace
    lanes: list  # LaneSample in output order
    mixer_i: np.ndarray  # (valid samples, 4)
    mixer_q: np.ndarray
    mixer_sat: np.ndarray
    valid_clocks: np.ndarray
    starts: list = field(default_factory=lambda: [0])  # first clock of every run out of reset


def _integrate(values, width):
    return np.cumsum(values) % (1 << width)


def _signed(values, width):
    half = 1 << (width - 1)
    return np.array([v - (1 << width) if v >= half else v for v in values], dtype=object)


def cic_lane(x, shift, ratio, gain):
    """One lane of one run: outputs (data, comb flag, gain flag) for 18-bit inputs x."""
    outputs = len(x) // ratio
    if outputs == 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, bool), np.zeros(0, bool)
    value = np.asarray(x, dtype=object) * (1 << shift) % (1 << 68)
    previous_lsb = 0
    for lsb, width in INTEGRATORS:
        value = _integrate((value >> (lsb - previous_lsb)) % (1 << width), width)
        previous_lsb = lsb
    taken = value[ratio - 1 : outputs * ratio : ratio]
    for lsb, width in COMBS:
        shifted = (taken >> (lsb - previous_lsb)) % (1 << width)
        delayed = np.concatenate(([0], shifted[:-1])).astype(object)
        taken = (shifted - delayed) % (1 << width)
        previous_lsb = lsb
    comb = _signed(taken, COMBS[-1][1])
    rounded, comb_flag = nco.round_sat(comb, OUTPUT_LSB - previous_lsb, DATA_W)
    product = np.asarray(rounded, dtype=np.int64) * int(gain)
    lane, gain_flag = nco.round_sat(product, GAIN_SHIFT, DATA_W)
    return lane, np.asarray(comb_flag, bool), np.asarray(gain_flag, bool)


def _segment(stimulus, first, end):
    """The part of a stimulus from clock ``first`` to ``end``, renumbered from 0."""
    table = stimulus.cfg_at()
    cfg = [(0, table[first])] + [(n - first, c) for n, c in stimulus.cfg if first < n < end]
    writes = {n - first: w for n, w in stimulus.writes.items() if first <= n < end}
    flushes = [n - first for n in stimulus.flushes if first <= n < end]
    return Stimulus(np.asarray(stimulus.valid)[first:end], np.asarray(stimulus.words)[first:end],
                    writes, cfg, flushes)


def _simulate_resets(stimulus):
    """A reset clears every register, so each run out of reset starts like clock 0.

    In the clocks held in reset the trace reads zero. Whatever a run had in
    flight when its reset came (lanes, clamp loads, status and gap pulses) is
    lost.
    """
    clocks = stimulus.clocks
    bounds = []
    first = 0
    for clock, hold in sorted(stimulus.resets):
        bounds.append((first, clock))
        first = clock + hold
    bounds.append((first, clocks))

    zeros = [np.zeros(clocks, dtype=object) for _ in range(4)]
    for array in zeros:
        array[:] = 0
    phi, freq, rate, theta = zeros
    lanes, loads, hits, gaps = [], [], [], []
    mixer = {"i": [], "q": [], "sat": [], "clocks": []}
    theta_before = 0
    for first, end in bounds:
        if end <= first:
            continue
        part = simulate(_segment(stimulus, first, end))
        trace = part.trace
        if first == 0:
            theta_before = trace.theta_before
        phi[first:end] = trace.phi
        freq[first:end] = trace.freq
        rate[first:end] = trace.rate
        theta[first:end] = trace.theta
        loads += [(n + first, side, trip + first) for n, side, trip in trace.clamp_loads]
        hits += [n + first for n in trace.clamp_hits if n + first < end]
        gaps += [n + first for n in trace.gap_pulses if n + first < end]
        for sample in part.lanes:
            if sample.clock + first < end:
                sample.clock += first
                lanes.append(sample)
        mixer["i"].append(part.mixer_i)
        mixer["q"].append(part.mixer_q)
        mixer["sat"].append(part.mixer_sat)
        mixer["clocks"].append(part.valid_clocks + first)
    trace = nco.NcoTrace(phi, freq, rate, theta, loads, hits, gaps, theta_before)
    return Result(trace, lanes, np.concatenate(mixer["i"]), np.concatenate(mixer["q"]),
                  np.concatenate(mixer["sat"]), np.concatenate(mixer["clocks"]),
                  [first for first, end in bounds if end > first])


def simulate(stimulus, start=None):
    """Run the front end; returns the NCO trace and every lane sample on lane_o."""
    if stimulus.resets:
        return _simulate_resets(stimulus)
    clocks = stimulus.clocks
    cfg = stimulus.cfg_at()
    phase_words = np.array([c.phase_word for c in cfg] + [cfg[-1].phase_word] * 4, dtype=np.int64)
    trace = nco.run_nco(
        clocks,
        stimulus.valid,
        stimulus.writes,
        phase_words,
        lambda n: (cfg[n].limit_lo, cfg[n].limit_hi),
        start,
    )

    valid_clocks = np.nonzero(np.asarray(stimulus.valid))[0]
    theta = np.array([int(t) for t in trace.theta[valid_clocks]], dtype=np.uint64)
    cos, nsin = nco.sincos(theta)
    samples = nco.adc_sample(np.asarray(stimulus.words)[valid_clocks])
    mixer_i = np.zeros((len(valid_clocks), CHANNELS), dtype=np.int64)
    mixer_q = np.zeros_like(mixer_i)
    mixer_sat = np.zeros(len(valid_clocks), dtype=bool)
    for c in range(CHANNELS):
        i_out, q_out, flag = nco.mix(samples[:, c], cos, nsin)
        mixer_i[:, c] = i_out
        mixer_q[:, c] = q_out
        mixer_sat |= flag

    # Runs between flushes
    flushes = sorted(stimulus.flushes)
    boundaries = [-1] + flushes + [clocks]
    lanes = []
    for run in range(len(boundaries) - 1):
        first, end = boundaries[run], boundaries[run + 1]
        chosen = (valid_clocks > first) & (valid_clocks <= end) & (valid_clocks < clocks)
        run_clocks = valid_clocks[chosen]
        if len(run_clocks) == 0:
            continue
        settings = cfg[run_clocks[0]]
        ratio = settings.cic_ratio
        outputs = len(run_clocks) // ratio
        if outputs == 0:
            continue
        window_end = run_clocks[ratio - 1 : outputs * ratio : ratio]
        per_lane = []
        for lane in range(LANES):
            source = mixer_i if lane % 2 == 0 else mixer_q
            per_lane.append(cic_lane(source[chosen, lane // 2], settings.cic_shift, ratio,
                                     settings.cic_gain))
        for j in range(outputs):
            for lane in range(LANES):
                clock = int(window_end[j]) + LANE_LATENCY + lane
                if run + 1 < len(boundaries) - 1 and clock > end:
                    continue
                data, comb_flag, gain_flag = per_lane[lane]
                lanes.append(LaneSample(clock, lane, int(data[j]), bool(comb_flag[j]),
                                        bool(gain_flag[j])))
    return Result(trace, lanes, mixer_i, mixer_q, mixer_sat, valid_clocks)
