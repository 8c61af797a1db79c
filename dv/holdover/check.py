#!/usr/bin/env python3
"""Replay the logged inputs through the model and check every result."""

import argparse
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import holdover as model  # noqa: E402

F_ADC = 600e6
HZ = 2.0**64 / F_ADC
HZ_PER_S = 2.0**64 / F_ADC**2
# NCO owners (track, holdover) in which the loss and recovery counts move
COUNTING_OWNERS = (2, 3)


def read_settings(out):
    cfg = {}
    for line in (out / "settings.txt").read_text().splitlines():
        key, value = line.split()
        try:
            cfg[key] = int(value)
        except ValueError:
            try:
                cfg[key] = float(value)
            except ValueError:
                cfg[key] = value
    return cfg


class Failures:
    def __init__(self):
        self.count = 0
        self.checks = 0

    def expect(self, ok, text):
        self.checks += 1
        if not ok:
            self.count += 1
            if self.count <= 20:
                print("MISMATCH:", text)


def replay(out, cfg, fail):
    cn0_model = model.Cn0Estimator(cfg["sub_log2"], cfg["interval_log2"], cfg["bw_db"])
    hold = model.Holdover(cfg)
    lines = (out / "events.txt").read_text().splitlines()
    loads = {}
    for line in lines:
        words = line.split()
        if words[0] == "L":
            loads[int(words[3])] = words
    expected_results = []
    rtl_results = []
    expected_updates = []
    rtl_updates = []
    load_checks = []
    ticks = []
    carrier = None
    tick = 0
    timeouts = []
    holds = []
    for line in lines:
        words = line.split()
        kind = words[0]
        if kind == "C":
            carrier = (int(words[1]), int(words[2]))
        elif kind == "S":
            hold.seed_pulse()
        elif kind == "H":
            hold.set_hold(words[1] == "1")
            holds.append((tick, words[1] == "1"))
        elif kind == "X":
            timeouts.append(int(words[2]))
        elif kind == "T":
            re, im, freq, rate, locked, owner = (int(w) for w in words[1:7])
            if tick in loads:
                if hold.pending is not None:
                    fail.expect(False, f"load at tick {tick} while an interval waits")
                want = hold.load(hold.tau)
                load_checks.append((tick, want, loads[tick]))
            last, interval_log2, result = cn0_model.sample(re, im)
            hold.tick(freq, rate, bool(locked), last, interval_log2, owner in COUNTING_OWNERS)
            if result is not None:
                expected_results.append(result)
            ticks.append((carrier[0], carrier[1], freq, rate, locked))
            tick += 1
        elif kind == "P":
            hold.loop_rate_pulse(int(words[1]))
        elif kind == "R":
            cn0, no_signal, sat, hold_level, owner = (int(w) for w in words[1:6])
            rtl_results.append((cn0, bool(no_signal), bool(sat)))
            if len(expected_results) < len(rtl_results):
                fail.expect(False, "C/N0 result without an interval end")
                continue
            want = expected_results[len(rtl_results) - 1]
            hold.hold = bool(hold_level)
            if not hold.hold:
                hold.held = 0
            bad = hold.cn0_result(want[0], want[1], owner in COUNTING_OWNERS)
            update = hold.process(bad)
            update["tick"] = tick
            update["cn0"] = want[0]
            expected_updates.append(update)
        elif kind == "U":
            values = [int(w) for w in words[1:10]]
            rtl_updates.append(values)
            # Status levels are compared as they stand when the update is shown
            if len(expected_updates) >= len(rtl_updates):
                expected_updates[len(rtl_updates) - 1].update(hold.levels())

    # C/N0 results
    fail.expect(len(rtl_results) > 0, "no C/N0 result")
    fail.expect(len(rtl_results) == len(expected_results),
                f"{len(rtl_results)} C/N0 results, model has {len(expected_results)}")
    for n, (got, want) in enumerate(zip(rtl_results, expected_results)):
        fail.expect(got == want, f"C/N0 interval {n}: {got}, model {want}")

    # Interval updates
    fail.expect(len(rtl_updates) == len(expected_updates),
                f"{len(rtl_updates)} updates, model has {len(expected_updates)}")
    names = ["freq", "rate", "fresh", "qualified", "sat", "low", "loss", "recovered", "timeout"]
    for n, (got, want) in enumerate(zip(rtl_updates, expected_updates)):
        want_values = [int(want[k]) for k in names]
        fail.expect(got == want_values, f"update {n}: {got}, model {want_values}")

    # Loads
    for tick_used, want, words in load_checks:
        got = (int(words[1]), int(words[2]))
        fail.expect(got == (want[0], want[1]), f"load at tick {tick_used}: {got}, model {want[:2]}")
        fail.expect(words[4:7] == ["0", "1", "1"], f"load at tick {tick_used}: mode and enables {words[4:7]}")
    fail.expect(len(load_checks) == len(loads), "load without a matching tick")
    return expected_updates, load_checks, ticks, timeouts, holds, expected_results


def sigma_db(cn0_dbhz, cfg):
    f_loop = F_ADC / cfg["loop_decim"]
    length = 1 << cfg["sub_log2"]
    pairs = 1 << (cfg["interval_log2"] - cfg["sub_log2"] - 1)
    r = 10 ** (cn0_dbhz / 10) * length / f_loop
    relative = math.sqrt((1 + 2 * r) ** 2 + 1) / (2 * r * math.sqrt(pairs))
    return 10 * math.log10(1 + relative)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    cfg = read_settings(out)
    fail = Failures()
    updates, loads, ticks, timeouts, holds, results = replay(out, cfg, fail)
    test = opts.test

    if test == "cn0_sweep":
        levels = [int(v) for v in str(cfg["levels"]).split(",")]
        for n, level in enumerate(levels):
            for k in range(3):
                got = results[3 * n + k][0] / 256
                tolerance = 4 * sigma_db(level, cfg) + 0.2
                print(f"{level} dB-Hz: interval {k} {got:.3f} dB-Hz, tolerance {tolerance:.2f}")
                fail.expect(abs(got - level) <= tolerance,
                            f"{level} dB-Hz estimated as {got:.3f}, tolerance {tolerance:.2f}")
    elif test in ("ramp_fade", "drift_beyond"):
        start, end = cfg["mark_fade_start"], cfg["mark_fade_end"]
        fail.expect(len(loads) == 1, f"{len(loads)} NCO loads, one expected")
        carrier, _, nco, _, _ = ticks[end - 1]
        error_hz = (nco - carrier) / HZ
        print(f"held-frequency error at the end of the fade: {error_hz:.4f} Hz")
        if test == "ramp_fade":
            bound = 0.52
            fail.expect(abs(error_hz) <= bound, f"held error {error_hz:.4f} Hz above {bound} Hz")
            recovered = [t for t, level in holds if not level and t > end]
            fail.expect(len(recovered) == 1 and not timeouts,
                        f"recovery after the fade: {recovered}, timeouts {timeouts}")
            if recovered:
                print(f"recovery declared {(recovered[0] - end) / 5000:.3f} s after the fade")
        else:
            fail.expect(abs(error_hz) > 1000, f"drift only {error_hz:.1f} Hz")
            fail.expect(len(timeouts) == 1, f"timeouts {timeouts}")
            fail.expect(not any(not level for t, level in holds if t < (timeouts[0] if timeouts else 0)),
                        "recovery declared for a carrier beyond the held frequency")
    elif test == "scintillation":
        rises = [t for t, level in holds if level]
        falls = [t for t, level in holds if not level]
        print(f"{len(rises)} holdover entries, {len(falls)} recoveries")
        fail.expect(len(rises) >= 3 and len(falls) >= 3, "too few loss and recovery cycles")
        qualified = sum(1 for u in updates if u["qualified"])
        print(f"{qualified} qualifying intervals of {len(updates)}")
        fail.expect(0 < qualified < len(updates), "qualification did not alternate")
    elif test == "verify_seed":
        seed2 = cfg["mark_seed2"]
        after = [u for u in updates if u["tick"] > seed2 and u["qualified"]]
        fail.expect(len(after) > 0, "no qualifying interval after the second seed")
        if after:
            first = after[0]
            rate_hz_s = first["rate"] / HZ_PER_S
            print(f"first qualifying interval after the second seed: rate {rate_hz_s:.2f} Hz/s")
            fail.expect(abs(rate_hz_s + 3000) < 20, f"rate {rate_hz_s:.2f} Hz/s, carrier -3000")
            fail.expect(not first["fresh"], "still fresh after a qualifying interval")
    print(f"{fail.checks} checks, {fail.count} mismatches")
    return 0 if fail.count == 0 and fail.checks > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
