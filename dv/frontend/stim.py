#!/usr/bin/env python3
"""Front-end stimulus and model expectations for one test."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import frontend as fe  # noqa: E402
from mbt_model import nco  # noqa: E402
from mbt_model import signals as sg  # noqa: E402

EVENT_CFG = 0
EVENT_NCO = 1
EVENT_FLUSH = 2
EVENT_RESET = 3

FULL_SCALE = sg.ADC_MAX
SPUR_POINTS = 65536
CIC_SPUR_POINTS = 8192


def constant_words(clocks, codes):
    codes = np.asarray(codes, dtype=np.int64)
    return np.tile(sg.codes_to_words(codes)[None, :], (clocks, 1))


def tone_words(clocks, generator, amplitude=0.7, noise=0.01):
    """A different IF tone on each channel, with a little noise and random low bits."""
    channels = []
    for c in range(sg.CHANNELS):
        f = generator.uniform(0.5e6, 150e6)
        x = sg.tone(clocks, f, amplitude * (1.0 - 0.2 * c), generator.uniform(0, 2 * np.pi))
        x += sg.gaussian_noise(clocks, noise, generator)
        channels.append(sg.adc_words(x, low_bits=generator))
    return sg.stack_channels(*channels)


def write(n, mode=nco.LOAD, freq=None, rate=None):
    return nco.NcoWrite(mode, freq is not None, rate is not None,
                        (freq or 0) & nco.FREQ_MASK, (rate or 0) & nco.RATE_MASK)


# Tests


def spur_direct(generator, frequency, phase_word=0):
    clocks = SPUR_POINTS + 64
    words = constant_words(clocks, [FULL_SCALE, -FULL_SCALE - 1, FULL_SCALE, 0])
    settings = fe.default_cfg(16, phase_word=phase_word)
    stim = fe.Stimulus(np.ones(clocks, int), words, cfg=[(0, settings)])
    stim.writes[0] = write(0, freq=nco.freq_word(frequency))
    return stim, {"frequency": frequency, "phase_word": phase_word}


# A tone of period N samples visits the same N phases over and over, so the
# sine errors pile up in N lines instead of spreading. The level then depends
# only on N and on where the phases fall in the table, not on which m/N it is.
# spur_search.py over every phase word at N = 3, 5, 8 and 12, and over 65,536
# random words for every N from 2 to 64, gives these as the worst (model -123.4
# and -123.0 dBc).
WORST_COMPLEX = (3, 0xD109FC)
WORST_COSINE = (5, 0xBA1319)


def test_spur_typical(generator):
    return spur_direct(generator, 0.1234567 * sg.FS)


def test_spur_worst(generator):
    period, phase_word = WORST_COMPLEX
    return spur_direct(generator, sg.FS / period, phase_word)


def test_spur_worst_cos(generator):
    period, phase_word = WORST_COSINE
    return spur_direct(generator, sg.FS / period, phase_word)


def test_spur_fs12(generator):
    # 30 and 60 degrees, where an odd table amplitude would leave exact halves
    return spur_direct(generator, sg.FS / 12)


# Model's worst words of each short period, from spur_search.py, complex pair then cosine
SEARCH_WORST = {
    3: (0xD109FC, 0xB54A91),
    5: (0xD64CA2, 0xBA1319),
    8: (0xF7FC95, 0xC8036B),
    12: (0xF8B49F, 0xDEA040),
}
SEARCH_WORDS = 160
SEARCH_HOLD = 1100


def spur_search(generator, period):
    """One tone of period N with the phase word changed every SEARCH_HOLD clocks."""
    words = list(dict.fromkeys(SEARCH_WORST[period]))
    words += [int(w) for w in generator.integers(0, 1 << nco.PHASE_WORD_W, SEARCH_WORDS)]
    clocks = SEARCH_HOLD * len(words) + 64
    codes = constant_words(clocks, [FULL_SCALE, -FULL_SCALE - 1, FULL_SCALE, 0])
    cfg = [(SEARCH_HOLD * k, fe.default_cfg(16, phase_word=w)) for k, w in enumerate(words)]
    stim = fe.Stimulus(np.ones(clocks, int), codes, cfg=cfg)
    stim.writes[0] = write(0, freq=nco.freq_word(sg.FS / period))
    return stim, {"frequency": sg.FS / period, "period": period, "words": words,
                  "hold": SEARCH_HOLD}


def test_spur_search_fs3(generator):
    return spur_search(generator, 3)


def test_spur_search_fs5(generator):
    return spur_search(generator, 5)


def test_spur_search_fs8(generator):
    return spur_search(generator, 8)


def test_spur_search_fs12(generator):
    return spur_search(generator, 12)


def test_spur_cic(generator):
    ratio = 16
    clocks = (CIC_SPUR_POINTS + 16) * ratio
    words = constant_words(clocks, [FULL_SCALE, FULL_SCALE, FULL_SCALE, FULL_SCALE])
    stim = fe.Stimulus(np.ones(clocks, int), words, cfg=[(0, fe.default_cfg(ratio))])
    frequency = 1.2345678e6
    stim.writes[0] = write(0, freq=nco.freq_word(frequency))
    return stim, {"frequency": frequency, "ratio": ratio}


def test_spur_cic_worst(generator):
    # NCO at the worst spur frequency and phase, each channel a near-full-scale
    # tone a little off the NCO so the carrier lands inside the CIC band. The
    # ADC codes carry half an LSB of dither, because a bare 14-bit tone has
    # harmonics that alias into the band near -108 dBc and would hide the NCO.
    ratio = 16
    period, phase_word = WORST_COMPLEX
    clocks = (CIC_SPUR_POINTS + 16) * ratio
    frequency = sg.FS / period
    offsets = [1.2345678e6, -2.3456789e6, 0.3141593e6, 3.3e6]
    channels = [sg.adc_words(sg.tone(clocks, frequency + offset, 0.99, 0.1 * c), dither=generator)
                for c, offset in enumerate(offsets)]
    stim = fe.Stimulus(np.ones(clocks, int), sg.stack_channels(*channels),
                       cfg=[(0, fe.default_cfg(ratio, phase_word=phase_word))])
    stim.writes[0] = write(0, freq=nco.freq_word(frequency))
    return stim, {"frequency": frequency, "ratio": ratio, "phase_word": phase_word,
                  "offsets": offsets}


def test_phase_continuity(generator):
    clocks = 24000
    stim = fe.Stimulus(np.ones(clocks, int), tone_words(clocks, generator),
                       cfg=[(0, fe.default_cfg(16))])
    stim.writes[0] = write(0, freq=nco.freq_word(12.5e6), rate=nco.rate_word(4e9))
    clock = 200
    kinds = ["load", "add", "rate", "rate_add", "both", "phase", "back_to_back"]
    phase_word = 0
    while clock < clocks - 400:
        kind = kinds[generator.integers(len(kinds))]
        hz = generator.uniform(-20e6, 20e6)
        if kind == "load":
            stim.writes[clock] = write(0, freq=nco.freq_word(hz))
        elif kind == "add":
            stim.writes[clock] = write(0, nco.ADD, freq=nco.freq_word(hz / 50))
        elif kind == "rate":
            stim.writes[clock] = write(0, rate=int(generator.integers(-(1 << 31), 1 << 31)))
        elif kind == "rate_add":
            stim.writes[clock] = write(0, nco.ADD, rate=int(generator.integers(-(1 << 28), 1 << 28)))
        elif kind == "both":
            mode = int(generator.integers(2))
            stim.writes[clock] = write(0, mode, freq=nco.freq_word(hz / (1 + 49 * mode)),
                                       rate=int(generator.integers(-(1 << 28), 1 << 28)))
        elif kind == "phase":
            phase_word = int(generator.integers(1 << 24))
            settings = fe.default_cfg(16, phase_word=phase_word)
            stim.cfg.append((clock, settings))
        else:
            for step in range(int(generator.integers(2, 6))):
                stim.writes[clock + step] = write(0, int(generator.integers(2)),
                                                  freq=nco.freq_word(hz / 64),
                                                  rate=int(generator.integers(-(1 << 24), 1 << 24)))
            clock += 6
        clock += int(generator.integers(3, 400))
    return stim, {}


GRID = 1 << nco.CLAMP_GUARD
STEEP = (1 << 31) - 1


def limits_cfg(ratio, low, high, **kw):
    return fe.default_cfg(ratio, limit_lo=low & nco.FREQ_MASK, limit_hi=high, **kw)


def clamp_stim(generator, clocks):
    """Wide limits until the NCO is mid-range, since zero after reset lies outside the tight ones."""
    high = nco.freq_word(11e6) & ~(GRID - 1)
    low = nco.freq_word(9e6) & ~(GRID - 1)
    stim = fe.Stimulus(np.ones(clocks, int), tone_words(clocks, generator),
                       cfg=[(0, fe.default_cfg(16)), (100, limits_cfg(16, low, high))])
    stim.writes[0] = write(0, freq=nco.freq_word(10e6), rate=0)
    return stim, low, high


def loads(stim):
    return [load[0] for load in fe.simulate(stim).trace.clamp_loads]


def test_clamp_limits(generator):
    clocks = 30000
    stim, low, high = clamp_stim(generator, clocks)

    # Ramps into each limit at the largest rates
    stim.writes[200] = write(0, freq=high - 40 * GRID, rate=STEEP)
    stim.writes[6000] = write(0, freq=low + 40 * GRID, rate=-(1 << 31))

    # Add write that jumps past the high limit, pulled back five samples later
    stim.writes[12000] = write(0, freq=high - 20 * GRID, rate=0)
    stim.writes[12100] = write(0, nco.ADD, freq=50 * GRID)

    # Rate-only write in the clock of a clamp load is discarded
    stim.writes[18000] = write(0, freq=high - 30 * GRID, rate=STEEP)
    applied = [clock for clock in loads(stim) if clock > 18000][0]
    stim.writes[applied] = write(0, rate=-STEEP)

    # Limits moved while the NCO rests mid-range, then a ramp into the new low limit
    stim.writes[23000] = write(0, freq=nco.freq_word(10e6), rate=0)
    moved = limits_cfg(16, low + 1000 * GRID, high - 1000 * GRID)
    stim.cfg.append((24000, moved))
    stim.writes[24100] = write(0, freq=low + 1040 * GRID, rate=-STEEP)
    return stim, {"low": low, "high": high}


def test_clamp_release(generator):
    clocks = 40000
    stim, low, high = clamp_stim(generator, clocks)
    stim.writes[200] = write(0, freq=high - 40 * GRID, rate=STEEP)
    first = loads(stim)[0]

    # Host write of an in-range frequency while the trip is in flight: kept
    stim.writes[first - 2] = write(0, freq=high - 100 * GRID, rate=0)

    # Outward rate again: clamped again
    stim.writes[first + 2000] = write(0, rate=STEEP // 2)

    # Same on the low side, with the in-range write in the clock of the load
    stim.writes[20000] = write(0, freq=low + 40 * GRID, rate=-STEEP)
    low_first = [clock for clock in loads(stim) if clock > 20000][0]
    stim.writes[low_first] = write(0, freq=low + 100 * GRID, rate=-(STEEP // 2))
    return stim, {"low": low, "high": high}


def cic_random(generator, ratio, outputs, retune=False):
    clocks = ratio * outputs + 64
    stim = fe.Stimulus(np.ones(clocks, int), tone_words(clocks, generator, amplitude=0.9),
                       cfg=[(0, fe.default_cfg(ratio))])
    stim.writes[0] = write(0, freq=nco.freq_word(generator.uniform(-150e6, 150e6)),
                           rate=int(generator.integers(-(1 << 20), 1 << 20)))
    if retune:
        for window in (5, 9, 13):
            inside = window * ratio + int(generator.integers(1, ratio - 1))
            stim.writes[inside] = write(0, int(generator.integers(2)),
                                        freq=nco.freq_word(generator.uniform(-5e6, 5e6)),
                                        rate=int(generator.integers(-(1 << 24), 1 << 24)))
        inside = 11 * ratio + ratio // 2
        stim.cfg.append((inside, fe.default_cfg(ratio, phase_word=int(generator.integers(1 << 24)))))
    return stim, {"ratio": ratio}


def test_cic_r16(generator):
    return cic_random(generator, 16, 1500)


def test_cic_r75(generator):
    return cic_random(generator, 75, 600)


def test_cic_r1000(generator):
    return cic_random(generator, 1000, 120)


def test_cic_retune(generator):
    return cic_random(generator, 75, 40, retune=True)


def test_cic_saturation(generator):
    # The host rule keeps the last comb below 2^26 - 2^9, so the comb flag
    # needs a shift one above it (31 at R = 16), where a DC mixer output of
    # exactly 65536 lands on 2^26 and wraps. The phase word 0xe240 gives
    # cos = 2096640, so the codes 4097 and 4096 mix to exactly 65536 and 65520.
    # Single-sample dips to 4096 then leave comb values just under 2^26, and
    # some of them round up into the saturation limit.
    ratio = 16
    clocks = ratio * 600
    half = clocks // 2
    phase_word = 0xE240
    codes = np.full(clocks, 4097)
    codes[generator.choice(half, 120, replace=False)] = 4096
    codes[half:] = FULL_SCALE
    words = np.tile(sg.codes_to_words(codes)[:, None], (1, 4))
    words[:, 3] = sg.codes_to_words(np.full(clocks, -2000))
    words[half:, 3] = sg.codes_to_words(np.full(clocks - half, -FULL_SCALE - 1))
    over = fe.FrontendCfg(cic_ratio=ratio, cic_shift=31, cic_gain=1 << 17, phase_word=phase_word)
    stim = fe.Stimulus(np.ones(clocks, int), words, cfg=[(0, over)])

    # Gain stage: a gain near 2 saturates both signs
    stim.flushes.append(half)
    gained = fe.default_cfg(ratio, phase_word=phase_word)
    gained.cic_gain = (1 << 18) - 1
    stim.cfg.append((half, gained))
    return stim, {"ratio": ratio}


def test_reset_traffic(generator):
    # Before the reset: full-scale DC on channel 0 with a gain near 2, so the
    # cic_gain flag pulses, and the NCO ramps into the high limit so that a
    # clamp trip is in flight. The reset comes in the middle of a lane burst,
    # two clocks after the trip and with writes in the three clocks before it
    # (none of them a frequency write after the trip, which would cancel it).
    # After it: a smaller tone, a load in the first clock, valid gaps.
    ratio = 16
    hold = 7
    reset = 150 * ratio - 1 + fe.LANE_LATENCY + 3
    clocks = reset + hold + 300 * ratio
    after = reset + hold

    words = tone_words(clocks, generator)
    words[:reset, 0] = sg.codes_to_words(np.full(reset, FULL_SCALE))
    words[after:] = tone_words(clocks - after, generator, amplitude=0.3)
    valid = np.ones(clocks, int)
    valid[reset - 3] = 0
    valid[reset - 1] = 0
    for clock in generator.choice(np.arange(after + 40, clocks), 30, replace=False):
        valid[int(clock)] = 0

    high = nco.freq_word(3e6) & ~(GRID - 1)
    low = -nco.freq_word(3e6) & ~(GRID - 1)
    settings = limits_cfg(ratio, low, high)
    settings.cic_gain = (1 << 18) - 1
    settings.phase_word = 0x3A5C21
    stim = fe.Stimulus(valid, words, cfg=[(0, settings)])
    stim.writes[0] = write(0, freq=nco.freq_word(1e6), rate=0)

    # Place the ramp so that the trip comes two clocks before the reset
    trial = fe.Stimulus(valid[:reset], words[:reset], cfg=[(0, settings)],
                        writes={0: stim.writes[0], 1000: write(0, freq=high - 40 * GRID,
                                                               rate=STEEP)})
    trip = fe.simulate(trial).trace.clamp_loads[0][2]
    ramp = 1000 + (reset - 2) - trip
    stim.writes[ramp] = write(0, freq=high - 40 * GRID, rate=STEEP)
    stim.writes[reset - 3] = write(0, nco.ADD, freq=nco.freq_word(1e5), rate=12345)
    stim.writes[reset - 2] = write(0, rate=-(1 << 20))
    stim.writes[reset - 1] = write(0, nco.ADD, rate=-(1 << 22))

    # Requests while in reset are ignored
    stim.writes[after - 1] = write(0, freq=nco.freq_word(2e6), rate=1 << 24)
    stim.flushes.append(after - 2)

    stim.resets.append((reset, hold))
    stim.writes[after] = write(0, freq=nco.freq_word(2.5e6), rate=nco.rate_word(1e9))
    stim.writes[after + 3000] = write(0, nco.ADD, freq=nco.freq_word(-2e5))
    return stim, {"ratio": ratio, "reset": reset, "hold": hold, "trip": reset - 2}


def test_flush(generator):
    ratio = 75
    clocks = ratio * 200
    stim = fe.Stimulus(np.ones(clocks, int), tone_words(clocks, generator),
                       cfg=[(0, fe.default_cfg(ratio))])
    stim.writes[0] = write(0, freq=nco.freq_word(3e6), rate=1 << 20)
    # Mid window, during a lane burst, and back to back
    stim.flushes += [ratio * 20 + 30, ratio * 60 - 1 + 36 + 3, ratio * 100 + 7, ratio * 100 + 8]
    ratio_b = 16
    stim.flushes.append(ratio * 150 + 11)
    stim.cfg.append((ratio * 150 + 11, fe.default_cfg(ratio_b)))
    return stim, {"ratio": ratio}


def test_valid_gaps(generator):
    ratio = 16
    clocks = 40000
    valid = (generator.random(clocks) > 0.2).astype(int)
    valid[5000:5100] = 0
    valid[9000::7] = 0
    stim = fe.Stimulus(valid, tone_words(clocks, generator), cfg=[(0, fe.default_cfg(ratio))])
    stim.writes[0] = write(0, freq=nco.freq_word(7.7e6), rate=nco.rate_word(1e9))
    for clock in generator.choice(np.nonzero(valid == 0)[0], 20, replace=False):
        stim.writes[int(clock)] = write(0, nco.ADD, freq=nco.freq_word(1e5), rate=12345)
    return stim, {"ratio": ratio}


TESTS = {name[5:]: function for name, function in globals().items() if name.startswith("test_")}


# Files


def write_files(stim, result, info, out):
    with open(out / "adc.hex", "w", encoding="ascii") as handle:
        bus = sg.pack_adc_bus(stim.words)
        for v, b in zip(stim.valid, bus):
            handle.write(f"{int(v):x}{int(b):016x}\n")

    events = []
    for clock, settings in stim.cfg:
        events.append((clock, EVENT_CFG, settings.cic_ratio, settings.cic_shift, settings.cic_gain,
                       settings.phase_word, settings.limit_lo & nco.FREQ_MASK,
                       settings.limit_hi & nco.FREQ_MASK))
    for clock, command in stim.writes.items():
        events.append((clock, EVENT_NCO, command.mode, int(command.freq_en), int(command.rate_en),
                       command.freq, command.rate, 0))
    for clock in stim.flushes:
        events.append((clock, EVENT_FLUSH, 0, 0, 0, 0, 0, 0))
    for clock, hold in stim.resets:
        events.append((clock, EVENT_RESET, hold, 0, 0, 0, 0, 0))
    events.sort(key=lambda e: (e[0], e[1]))
    with open(out / "events.txt", "w", encoding="ascii") as handle:
        for e in events:
            handle.write(f"{e[0]} {e[1]} " + " ".join(f"{v:x}" for v in e[2:]) + "\n")

    with open(out / "expect_lane.hex", "w", encoding="ascii") as handle:
        for sample in result.lanes:
            handle.write(f"{sample.clock} {sample.lane:x} {sample.data & 0xFFFFFF:06x}\n")
    (out / "expect_count.txt").write_text(f"{len(result.lanes)}\n")

    trace = result.trace
    np.savez_compressed(
        out / "model.npz",
        theta=np.array([int(t) for t in trace.theta], dtype=np.uint64),
        theta_before=np.uint64(trace.theta_before),
        freq=np.array([int(f) for f in trace.freq], dtype=np.uint64),
        rate=np.array([int(r) for r in trace.rate], dtype=np.uint64),
        clamp_hits=np.array(trace.clamp_hits, dtype=np.int64),
        clamp_loads=np.array([c[0] for c in trace.clamp_loads], dtype=np.int64),
        gap_pulses=np.array(trace.gap_pulses, dtype=np.int64),
        lane_clock=np.array([s.clock for s in result.lanes], dtype=np.int64),
        lane_lane=np.array([s.lane for s in result.lanes], dtype=np.int64),
        lane_data=np.array([s.data for s in result.lanes], dtype=np.int64),
        comb_sat=np.array([s.comb_sat for s in result.lanes], dtype=bool),
        gain_sat=np.array([s.gain_sat for s in result.lanes], dtype=bool),
        mixer_sat=np.array(result.mixer_sat, dtype=bool),
        clocks=np.int64(stim.clocks),
        starts=np.array(result.starts, dtype=np.int64),
        info=np.array(repr(info)),
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    if opts.test not in TESTS:
        print(f"unknown test {opts.test}")
        return 1
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    stim, info = TESTS[opts.test](sg.rng(opts.seed))
    result = fe.simulate(stim)
    write_files(stim, result, info, out)
    print(f"{opts.test}: {stim.clocks} clocks, {len(stim.writes)} NCO writes, "
          f"{len(result.lanes)} lane samples, {len(result.trace.clamp_loads)} clamp loads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
