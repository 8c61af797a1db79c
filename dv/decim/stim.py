#!/usr/bin/env python3
"""Decimation-chain stimulus and model expectations for one test."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mbt_model import decim as dc  # noqa: E402
from mbt_model import signals as sg  # noqa: E402

FULL_SCALE = (1 << 23) - 1
PASS_THROUGH = np.array([(1 << 17) - 1] + [0] * 62, dtype=np.int64)


def legal_ratio(hb_count, fir_decim):
    """Smallest CIC ratio of 16 or more that keeps the loop rate at or below 1 MSPS."""
    per_ratio = 2 * (1 << hb_count) * fir_decim
    return max(16, -(-600 // per_ratio))


def pacing(generator, ratio, style):
    """Clock offsets of lanes 0..7 inside one CIC period."""
    if style == "burst":
        return list(range(8))
    if style == "spread":
        return [2 * lane for lane in range(8)]
    slots = np.sort(generator.choice(ratio, 8, replace=False))
    return [int(s) for s in slots]


def stream_from(instants, ratio, offsets, start=20):
    """Lane stream for (N, 8) instants, one instant every ``ratio`` clocks."""
    stream = []
    clock = 0
    for j, values in enumerate(instants):
        for lane in range(8):
            target = start + j * ratio + offsets[lane]
            stream.append(dc.LaneInput(target - clock, dc.KIND_SAMPLE, lane, int(values[lane])))
            clock = target + 1
    return stream


def random_instants(generator, count, sigma=2.0**20):
    x = generator.normal(0, sigma, (count, 8))
    return np.clip(np.round(x), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)


def tone_instants(count, rate, frequencies, amplitude):
    """Complex tone per channel (re on lane 2c, im on lane 2c+1) at the chain input rate."""
    n = np.arange(count)
    instants = np.zeros((count, 8), dtype=np.int64)
    for channel, f in enumerate(frequencies):
        z = amplitude * np.exp(2j * np.pi * f / rate * n)
        instants[:, 2 * channel] = np.round(z.real)
        instants[:, 2 * channel + 1] = np.round(z.imag)
    return instants


class Test:
    def __init__(self, hb_count, fir_decim, coef, ratio=None):
        self.hb_count = hb_count
        self.fir_decim = fir_decim
        self.coef = np.asarray(coef, dtype=np.int64)
        self.ratio = ratio or legal_ratio(hb_count, fir_decim)
        self.stream = []
        self.info = {"ratio": self.ratio, "hb_count": hb_count, "fir_decim": fir_decim}

    @property
    def decimation(self):
        return 2 * (1 << self.hb_count) * self.fir_decim


def bit_exact(generator, hb_count, fir_decim, sets=None):
    test = Test(hb_count, fir_decim, dc.design_fir(fir_decim, generator, skew=300))
    budget = 700_000
    sets = sets or max(20, min(150, budget // (test.ratio * test.decimation)))
    count = sets * test.decimation + 3
    style = ["burst", "spread", "random"][generator.integers(3)]
    if style == "spread" and test.ratio < 16:
        style = "burst"
    instants = random_instants(generator, count)
    test.stream = stream_from(instants, test.ratio, pacing(generator, test.ratio, style))
    test.info["pacing"] = style
    return test


def response(generator, hb_count, fir_decim, coef, fractions, ratio=None, sets=160):
    """Complex tones at fractions of the chain input rate, one per channel."""
    test = Test(hb_count, fir_decim, coef, ratio)
    rate = 600e6 / test.ratio
    frequencies = [f * rate for f in fractions]
    count = sets * test.decimation + 3
    test.stream = stream_from(tone_instants(count, rate, frequencies, 0.5 * FULL_SCALE), test.ratio,
                              pacing(generator, test.ratio, "burst"))
    test.info.update({"frequencies": frequencies, "amplitude": 0.5 * FULL_SCALE, "response": True})
    return test


def write_arbitration(generator, hb_count, fir_decim, sets):
    """Halfbands 2 to 6 at R = 16 with every instant in a burst.

    A pass of halfband 4 or above starts in the clock in which the last output word of the
    pass before it arrives, and a halfband 1 word for the same bank arrives inside its first
    reads, so both write buffers wait at once. With H = 3 this never happens.
    """
    test = Test(hb_count, fir_decim, dc.design_fir(fir_decim, generator, skew=300), ratio=16)
    instants = random_instants(generator, sets * test.decimation + 3, sigma=2.0**21)
    test.stream = stream_from(instants, test.ratio, pacing(generator, test.ratio, "burst"))
    test.info["pacing"] = "burst"
    return test


def make_tests():
    tests = {}
    for hb_count in (0, 1, 2, 6):
        for fir_decim in (1, 3, 8):
            tests[f"bit_h{hb_count}_d{fir_decim}"] = (
                lambda g, h=hb_count, d=fir_decim: bit_exact(g, h, d))

    # Responses: the comp FIR alone, with halfband 1, the programmable FIR, and the whole chain
    tests["resp_comp"] = lambda g: response(g, 0, 1, PASS_THROUGH, [0.013, -0.061, 0.097, 0.45],
                                            ratio=300)
    tests["resp_comp_stop"] = lambda g: response(g, 0, 1, PASS_THROUGH, [0.41, -0.43, 0.47, -0.3],
                                                 ratio=300)
    tests["resp_halfband"] = lambda g: response(g, 1, 1, PASS_THROUGH, [0.011, -0.048, 0.21, -0.235],
                                                ratio=150)
    tests["resp_prog"] = lambda g: response(g, 0, 4, dc.design_fir(4), [0.01, 0.03, -0.07, 0.16],
                                            ratio=80)
    tests["write_arbitration"] = lambda g: write_arbitration(g, 6, 1, 60)
    tests["write_arbitration_h4"] = lambda g: write_arbitration(g, 4, 2, 60)
    tests["resp_chain"] = lambda g: response(g, 6, 8, dc.design_fir(8), [0.0002, -0.0007, 0.0011,
                                                                         0.004], ratio=16, sets=70)
    return tests


TESTS = make_tests()


def square_instants(count, period, amplitude):
    square = np.where((np.arange(count) // (period // 2)) % 2 == 0, 1, -1)
    return np.outer(square, np.ones(8, dtype=np.int64)) * int(amplitude * FULL_SCALE)


def saturation(generator, stage):
    """Drive one stage into saturation while the stages before it stay inside."""
    if stage == "comp":
        # Full-scale tone near 0.1 f_C, where the compensation gain is +0.72 dB.
        # No halfband runs, because the clipped tone makes them ring over full scale.
        test = Test(0, 2, PASS_THROUGH)
        rate = 600e6 / test.ratio
        instants = tone_instants(60 * test.decimation, rate, [0.099 * rate, -0.099 * rate,
                                                             0.02 * rate, 0.0], 0.99 * FULL_SCALE)
    elif stage == "halfband1":
        # Square waves whose ringing overshoots in halfband 1 but not before it.
        # The amplitudes were chosen with the model.
        test = Test(6, 1, PASS_THROUGH)
        instants = square_instants(40 * test.decimation, 16, 0.766)
    elif stage == "halfband":
        test = Test(6, 1, PASS_THROUGH)
        instants = square_instants(40 * test.decimation, 32, 0.786)
    else:
        coef = np.zeros(63, dtype=np.int64)
        coef[0] = coef[1] = 129761
        test = Test(2, 2, coef)
        instants = np.full((60 * test.decimation, 8), FULL_SCALE // 2, dtype=np.int64)
        instants[:, 1::2] *= -1
    test.stream = stream_from(instants, test.ratio, pacing(generator, test.ratio, "random"))
    test.info["saturate"] = stage
    return test


def write_files(test, out):
    values = [test.hb_count, test.fir_decim] + [int(c) & 0x3FFFF for c in test.coef]
    sg.write_hex(out / "cfg.hex", values, 8)
    with open(out / "lane_in.txt", "w", encoding="ascii") as handle:
        for item in test.stream:
            handle.write(f"{item.gap} {item.kind} {item.lane:x} {item.data & 0xFFFFFF:06x} "
                         f"{item.sat:02x}\n")

    runs, clocks = dc.run_stream(test.stream, test.hb_count, test.fir_decim, test.coef)
    lines = []
    events = {}
    for result, _flush in runs:
        for index, values in enumerate(result.sets):
            lines.append(f"{index & 0xFFFF:04x} 00 " + " ".join(f"{int(v) & 0xFFFFFF:06x}"
                                                                 for v in values))
        run_number = len(events)
        events[run_number] = {bit: [int(i) for i in v] for bit, v in result.stage_events.items()}
    (out / "expect_set.hex").write_text("\n".join(lines) + "\n")
    (out / "expect_count.txt").write_text(f"{len(lines)}\n")
    sat_pulses = [(clock, item.sat) for clock, item in zip(clocks, test.stream) if item.sat]
    flushes = [clock for clock, item in zip(clocks, test.stream) if item.kind == dc.KIND_FLUSH]
    run_sets = [len(result.sets) for result, _ in runs]
    (out / "model.txt").write_text(repr({"info": test.info, "events": events, "sat": sat_pulses,
                                         "flushes": flushes, "run_sets": run_sets,
                                         "coef": [int(c) for c in test.coef]}) + "\n")
    return len(lines)


def cut_h6(generator, kind):
    """Halfbands 2 to 6 busy with their RAM passes when a flush or a reset cuts the stream.

    The cut comes 120 instants after the last instant of a set, so no set is in flight, and
    after lane 3 of an instant. The new run must not see any history the RAM still holds.
    """
    test = Test(6, 1, dc.design_fir(1, generator, skew=200))
    instants = random_instants(generator, 60 * test.decimation)
    offsets = pacing(generator, test.ratio, "random")
    sets = len(dc.run_chain(instants[: 20 * test.decimation], 6, 1, test.coef).sets)
    last = next(k for k in range(1, 20 * test.decimation + 1)
                if len(dc.run_chain(instants[:k], 6, 1, test.coef).sets) == sets)
    cut = last + 120
    if len(dc.run_chain(instants[:cut], 6, 1, test.coef).sets) != sets:
        raise ValueError("a set completes between the last set and the cut")
    first = stream_from(instants[:cut], test.ratio, offsets)
    partial = stream_from(instants[cut : cut + 1], test.ratio, offsets,
                          start=first[-1].gap + test.ratio)[:4]
    partial[0].gap = test.ratio - offsets[-1] + offsets[0] - 1
    cut_line = dc.LaneInput(0, kind, data=5 if kind == dc.KIND_RESET else 0)
    test.stream = first + partial + [cut_line]
    test.stream += stream_from(instants[30 * test.decimation :], test.ratio, offsets)
    test.info["cut"] = "reset" if kind == dc.KIND_RESET else "flush"
    return test


def build(name, generator):
    if name in TESTS:
        return TESTS[name](generator)
    if name.startswith("sat_") and name != "sat_merge":
        return saturation(generator, name[4:])
    if name == "round_ties":
        coef = np.zeros(63, dtype=np.int64)
        coef[0] = 1 << 16
        test = Test(1, 2, coef)
        levels = generator.integers(-(1 << 22), 1 << 22, 40) | 1
        levels[::3] -= 1
        instants = np.repeat(levels, 64)[:, None] * np.array([1, -1, 3, -3, 1, 1, -1, 5])
        instants = np.clip(instants, -FULL_SCALE - 1, FULL_SCALE)
        test.stream = stream_from(instants, test.ratio, pacing(generator, test.ratio, "burst"))
        return test
    if name == "flush_mid":
        test = Test(1, 3, dc.design_fir(3, generator, skew=200))
        instants = random_instants(generator, 60 * test.decimation)
        offsets = pacing(generator, test.ratio, "spread" if test.ratio >= 16 else "burst")
        first = stream_from(instants[: 20 * test.decimation + 5], test.ratio, offsets)
        # Cut an instant after lane 3, wait for the sets in flight, then flush
        partial = stream_from(instants[:1] + 7, test.ratio, offsets, start=test.ratio)[:4]
        test.stream = first + partial + [dc.LaneInput(4000, dc.KIND_FLUSH)]
        test.stream += stream_from(instants[20 * test.decimation:], test.ratio, offsets)
        test.stream.append(dc.LaneInput(3000, dc.KIND_FLUSH))
        test.stream.append(dc.LaneInput(0, dc.KIND_FLUSH))
        test.stream += stream_from(instants[: 10 * test.decimation], test.ratio, offsets)
        return test
    if name in ("flush_mid_h6", "reset_mid_h6"):
        return cut_h6(generator, dc.KIND_FLUSH if name == "flush_mid_h6" else dc.KIND_RESET)
    if name == "sat_merge":
        test = bit_exact(generator, 0, 8, sets=40)
        samples = [i for i, item in enumerate(test.stream) if item.kind == dc.KIND_SAMPLE]
        for position in generator.choice(samples, 12, replace=False):
            test.stream[position].sat = int(generator.choice([1, 2, 4, 3, 7]))
        return test
    raise KeyError(name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    try:
        test = build(opts.test, sg.rng(opts.seed))
    except KeyError:
        print(f"unknown test {opts.test}")
        return 1
    sets = write_files(test, out)
    print(f"{opts.test}: H {test.hb_count}, D {test.fir_decim}, R {test.ratio}, "
          f"{len(test.stream)} input lines, {sets} sets expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
