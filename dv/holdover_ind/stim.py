#!/usr/bin/env python3
"""Stimulus for the independent C/N0 and holdover bench."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import holdover_ind as model  # noqa: E402

CARRIER_AMPLITUDE = 2.0**15.5
CARRIER_START_HZ = 1.25e6


def base_settings(seed):
    return {
        "seed": seed,
        "loop_decim": 120000,
        "sub_log2": 0,
        "interval_log2": 10,
        "loss_thresh": 38 * 256,
        "recovery_thresh": 42 * 256,
        "qualify_thresh": 45 * 256,
        "loss_count": 2,
        "recovery_count": 2,
        "timeout": 40,
        "alpha_shift": 2,
        "beta_shift": 5,
        "gap_min": 8,
        "gap_max": 24,
        "fll_samples": 200,
        "phase_offset_mrad": 0,
        "limit_lo": -(1 << 63),
        "limit_hi": (1 << 63) - 1,
        "third_order": 1,
        "lock_dwell": 0,
        "handover_samples": 0,
        "loop_rate_every": 4,
        "stale_loop_rate": 0,
        "seed_rate_error": 0,
    }


class Scenario:
    """Per-sample carrier, noise and events at one loop rate."""

    def __init__(self, settings, seconds, rng):
        self.settings = settings
        self.f_loop = model.ADC_RATE / settings["loop_decim"]
        self.count = int(round(seconds * self.f_loop))
        self.rng = rng
        self.cn0_db = np.full(self.count, 55.0)
        self.fade_db = np.zeros(self.count)
        self.rate_hz = np.zeros(self.count)
        self.freq_noise_hz = 2.0
        self.rate_noise_hz = 10.0
        self.loop_rate_noise_hz = 0.5
        self.pll_min_db = 35.0
        self.events = np.zeros(self.count, dtype=int)
        self.start_hz = CARRIER_START_HZ
        self.jumps = {}

    def index(self, seconds):
        return int(round(seconds * self.f_loop))

    def build(self):
        decim = self.settings["loop_decim"]
        rates = [model.hz_to_rate(r) for r in self.rate_hz]
        freqs = []
        freq = model.hz_to_freq(self.start_hz)
        for n in range(self.count):
            if n in self.jumps:
                freq = model.hz_to_freq(self.jumps[n])
            freqs.append(freq)
            freq += rates[n] * decim
        amplitude = CARRIER_AMPLITUDE * 10.0 ** (self.fade_db / 20.0)
        variance = CARRIER_AMPLITUDE**2 * self.f_loop / 10.0 ** (self.cn0_db / 10.0)
        sigma = np.sqrt(variance / 2.0)
        noise = self.rng.standard_normal((self.count, 2)) * sigma[:, None]
        noise = np.rint(noise).astype(np.int64)
        fnoise = np.rint(self.rng.standard_normal(self.count) * self.freq_noise_hz
                         * model.FREQ_SCALE).astype(np.int64)
        rnoise = np.rint(self.rng.standard_normal(self.count) * self.rate_noise_hz
                         * model.RATE_SCALE).astype(np.int64)
        lnoise = np.rint(self.rng.standard_normal(self.count) * self.loop_rate_noise_hz
                         * model.RATE_SCALE).astype(np.int64)
        effective_db = self.cn0_db + self.fade_db
        lines = []
        for n in range(self.count):
            lines.append("%.6f %d %d %016x %d %d %d %d %d" % (
                amplitude[n], noise[n, 0], noise[n, 1], freqs[n] & ((1 << 64) - 1),
                rates[n] + rnoise[n], fnoise[n], int(effective_db[n] >= self.pll_min_db),
                self.events[n], rates[n] + lnoise[n]))
        truth = {
            "f_loop": self.f_loop,
            "freq": [int(f) for f in freqs],
            "rate": rates,
            "cn0_db": [float(x) for x in effective_db],
            "freq_noise_hz": self.freq_noise_hz,
        }
        return lines, truth


def cn0_levels(seed, rng):
    settings = base_settings(seed)
    settings.update(interval_log2=12, phase_offset_mrad=int(rng.integers(0, 6283)))
    settings["bw_db"] = model.bw_db_word(5000.0, 0)
    levels = [30.0, 35.0, 40.0, 45.0, 50.0, 55.0, 60.0, 65.0, 37.3, 52.8]
    per_level = 2 << 12
    scenario = Scenario(settings, len(levels) * per_level / 5000.0, rng)
    for k, level in enumerate(levels):
        scenario.cn0_db[k * per_level:(k + 1) * per_level] = level
    scenario.start_hz = CARRIER_START_HZ + 1.5
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ)
    return settings, scenario, {"levels": levels}


def cn0_fast(seed, rng):
    settings = base_settings(seed)
    settings.update(loop_decim=600, sub_log2=8, interval_log2=15, gap_min=8, gap_max=8)
    settings["bw_db"] = model.bw_db_word(1e6, 8)
    levels = [45.0, 55.0, 65.0]
    per_level = 2 << 15
    scenario = Scenario(settings, len(levels) * per_level / 1e6, rng)
    for k, level in enumerate(levels):
        scenario.cn0_db[k * per_level:(k + 1) * per_level] = level
    scenario.start_hz = CARRIER_START_HZ + 3.0
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ)
    return settings, scenario, {"levels": levels}


def cn0_offset(seed, rng):
    settings = base_settings(seed)
    settings.update(interval_log2=11)
    settings["bw_db"] = model.bw_db_word(5000.0, 0)
    offsets = [10.0, 100.0, 500.0]
    per_offset = 2 << 11
    scenario = Scenario(settings, len(offsets) * per_offset / 5000.0, rng)
    scenario.cn0_db[:] = 300.0
    for k, offset in enumerate(offsets):
        scenario.jumps[k * per_offset] = CARRIER_START_HZ + offset
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ)
    return settings, scenario, {"offsets": offsets}


def tracked(seed, rng, seconds, rate_hz):
    settings = base_settings(seed)
    settings["bw_db"] = model.bw_db_word(5000.0, 0)
    scenario = Scenario(settings, seconds, rng)
    scenario.rate_hz[:] = rate_hz
    scenario.events[20] = 1
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ - 300.0)
    return settings, scenario


def ramp_fade(seed, rng):
    settings, scenario = tracked(seed, rng, 23.0, 5000.0)
    start, end = scenario.index(14.0), scenario.index(19.0)
    scenario.fade_db[start:end] = -40.0
    return settings, scenario, {"fade": [start, end]}


def drift(seed, rng, rate_step, timeout):
    settings, scenario = tracked(seed, rng, 24.0, -2000.0)
    settings["timeout"] = timeout
    start, end = scenario.index(14.0), scenario.index(19.0)
    scenario.fade_db[start:end] = -40.0
    scenario.rate_hz[start:] += rate_step
    return settings, scenario, {"fade": [start, end], "rate_step": rate_step}


def drift_recover(seed, rng):
    return drift(seed, rng, 80.0, 40)


def drift_timeout(seed, rng):
    return drift(seed, rng, 320.0, 40)


def scintillation(seed, rng):
    settings, scenario = tracked(seed, rng, 30.0, 1000.0)
    n = scenario.index(6.0)
    interval = 1 << settings["interval_log2"]
    levels = [30.0, 36.0, 40.0, 44.0, 55.0]
    while n < scenario.count:
        length = int(rng.integers(1, 5)) * interval + int(rng.integers(-200, 200))
        scenario.cn0_db[n:n + length] = levels[int(rng.integers(0, len(levels)))]
        n += length
    ripple = np.convolve(rng.standard_normal(scenario.count), np.ones(2000) / np.sqrt(2000),
                         mode="same")
    scenario.fade_db[:] = 1.0 * ripple
    return settings, scenario, {}


def verify_seed(seed, rng):
    settings, scenario = tracked(seed, rng, 20.0, 3000.0)
    settings["timeout"] = 10
    interval = 1 << settings["interval_log2"]
    gone = scenario.index(8.0)
    second = 60 * interval - 1
    scenario.fade_db[gone:second] = -60.0
    scenario.jumps[second] = CARRIER_START_HZ + 20000.0
    scenario.rate_hz[second:] = -2000.0
    scenario.events[second] = 1
    return settings, scenario, {"second_seed": second}


def rate_saturation(seed, rng):
    # Frequency jumps of 250 MHz or less make the rate estimate overshoot the rate_t range.
    # The start and the jumps keep every prediction error within freq_t.
    settings = base_settings(seed)
    settings.update(beta_shift=3)
    settings["bw_db"] = model.bw_db_word(5000.0, 0)
    interval = 1 << settings["interval_log2"]
    scenario = Scenario(settings, 66 * interval / 5000.0, rng)
    scenario.start_hz = 299.6e6
    scenario.rate_hz[:30] = 5e6
    scenario.events[20] = 1
    jumps = {6: 50e6, 20: 299.99e6, 30: 50e6, 42: -200e6, 56: -299.99e6}
    for number, hz in jumps.items():
        scenario.jumps[number * interval + 300] = hz
    settings["nco_start"] = model.hz_to_freq(scenario.start_hz)
    return settings, scenario, {"jumps": sorted(scenario.jumps)}


def limit_hold(seed, rng, rate_hz, side):
    # The held ramp runs into a tracking limit during the fade. The high limit lies
    # 257 Hz above the estimate that the load extrapolates from (the middle of
    # interval 70, where the loss is declared), so the load is the first value
    # beyond it. At the low limit a prediction reaches it after the load.
    settings, scenario = tracked(seed, rng, 22.0, rate_hz)
    start, end = scenario.index(14.0), scenario.index(19.0)
    scenario.fade_db[start:end] = -40.0
    at_fade = CARRIER_START_HZ + rate_hz * 14.0
    if side == "hi":
        settings["limit_hi"] = model.hz_to_freq(at_fade + 2448.5)
    else:
        settings["limit_lo"] = model.hz_to_freq(at_fade - 4000.0)
    return settings, scenario, {"fade": [start, end], "side": side}


def limit_high(seed, rng):
    return limit_hold(seed, rng, 5000.0, "hi")


def limit_low(seed, rng):
    return limit_hold(seed, rng, -5000.0, "lo")


def reacquire_counts(seed, rng, same_clock):
    # A fade long enough for the timeout, a narrow search at low C/N0, then a new
    # seed on a strong carrier. The loss count left from the search must not reach FLL.
    settings, scenario = tracked(seed, rng, 26.0, 1000.0)
    settings["timeout"] = 6
    interval = 1 << settings["interval_log2"]
    start, end = scenario.index(10.0), scenario.index(20.0)
    scenario.fade_db[start:end] = -40.0
    reseed = 98 * interval - 1 if same_clock else scenario.index(20.5)
    scenario.events[reseed] = 2 if same_clock else 1
    return settings, scenario, {"fade": [start, end], "reseed": reseed}


def reacquire_seed(seed, rng):
    return reacquire_counts(seed, rng, False)


def seed_on_result(seed, rng):
    return reacquire_counts(seed, rng, True)


def rate_after_lock(seed, rng, third_order):
    # The FLL hands over a rate 300 Hz/s off, which stays in the NCO until the
    # handover ends. The first qualifying interval takes the loop's rate state
    # (third order) or keeps the seeded rate (second order).
    settings, scenario = tracked(seed, rng, 16.0, 3000.0)
    settings["third_order"] = third_order
    settings["lock_dwell"] = 1000
    settings["handover_samples"] = 400
    settings["seed_rate_error"] = model.hz_to_rate(300.0)
    settings["stale_loop_rate"] = model.hz_to_rate(-1234.0)
    return settings, scenario, {}


def rate_third(seed, rng):
    return rate_after_lock(seed, rng, 1)


def rate_second(seed, rng):
    return rate_after_lock(seed, rng, 0)


def stop_in_hold(seed, rng):
    # HOLDOVER lasts one loop sample and the sequencer stops, so the load that was
    # armed is never written. A new seed then starts over.
    settings, scenario = tracked(seed, rng, 12.0, 2000.0)
    stop = scenario.index(6.0) + 300
    scenario.events[stop] = 3
    scenario.events[stop + 1] = 4
    scenario.events[scenario.index(7.0)] = 1
    return settings, scenario, {"stop": stop}


def owner_interval(seed, rng):
    # Two faded intervals that start while the search or the host owns the NCO and
    # end in PLL after a seed. Their results come after the seed and must not count,
    # or a loss count of 1 would send the strong carrier to HOLDOVER.
    settings = base_settings(seed)
    settings.update(loss_count=1)
    settings["bw_db"] = model.bw_db_word(5000.0, 0)
    interval = 1 << settings["interval_log2"]
    scenario = Scenario(settings, 24 * interval / 5000.0, rng)
    scenario.rate_hz[:] = 1000.0
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ - 300.0)

    search_seed = 2 * interval + 700
    scenario.fade_db[:3 * interval] = -40.0
    scenario.events[search_seed] = 1

    # a faded interval spent wholly in the loops, with the host taking the NCO
    # before its result, must not count either
    stopped = 9 * interval
    scenario.fade_db[8 * interval:stopped] = -40.0
    scenario.events[stopped] = 4
    scenario.events[stopped + 300] = 1

    stop = 11 * interval + 500
    host_seed = 13 * interval + 800
    scenario.fade_db[stop:14 * interval] = -40.0
    scenario.events[stop] = 4
    scenario.events[host_seed] = 1
    return settings, scenario, {"mixed": [search_seed, host_seed], "stopped": stopped}


def seeded_fade(seed, rng, offset):
    # A faded interval spent wholly in the loops, with a seed event that takes PLL back to
    # FLL, so the owner never leaves the loops. The seed tick is the tick after the event.
    # It clears the owner flag of its interval, so with a loss count of 1 the faded
    # interval sends the strong carrier to HOLDOVER only if the seed tick lies after it.
    settings, scenario = tracked(seed, rng, 14 * 1024 / 5000.0, 1000.0)
    settings["loss_count"] = 1
    interval = 1 << settings["interval_log2"]
    faded = 8 * interval
    scenario.fade_db[faded:faded + interval] = -40.0
    scenario.events[faded + offset] = 1
    return settings, scenario, {"faded": faded, "reseed": faded + offset}


def seed_owned_interval(seed, rng):
    return seeded_fade(seed, rng, 512)


def seed_after_interval(seed, rng):
    return seeded_fade(seed, rng, 1023)


def cn0_bw_latch(seed, rng):
    # Settings written between loop samples at chosen positions of an interval.
    # Each entry is (interval, position, change); a change at position 0 is
    # written while the result of the interval before is still being formed.
    # The gaps keep eight-sample intervals longer than the holdover processing.
    settings = base_settings(seed)
    bw0 = model.bw_db_word(5000.0, 0)
    bw1 = model.bw_db_word(5000.0, 1)
    settings.update(sub_log2=0, interval_log2=3, bw_db=bw0, gap_min=60, gap_max=80)
    plan = [
        (4, 3, {"bw_db": bw0 + 2560}),
        (5, 1, {"bw_db": bw0 - 3000}),
        (6, 7, {"bw_db": bw0 + 1000}),
        (8, 0, {"bw_db": bw0 + 4000}),
        (9, 2, {"bw_db": bw0 - 500}),
        (9, 5, {"bw_db": bw0 + 6000}),
        (11, 4, {"sub_log2": 1, "interval_log2": 5, "bw_db": bw1}),
        (13, 17, {"bw_db": bw1 + 2000}),
        (14, 0, {"bw_db": bw1 - 1500}),
        (15, 9, {"sub_log2": 0, "interval_log2": 4, "bw_db": bw0}),
        (17, 8, {"bw_db": bw0 + 3000}),
        (18, 15, {"bw_db": bw0 - 2000}),
    ]
    live = {"sub_log2": 0, "interval_log2": 3, "bw_db": bw0}
    changes = []
    start = 0
    for interval in range(21):
        here = sorted((position, change) for k, position, change in plan if k == interval)
        latched = None
        for position, change in here:
            if position > 0 and latched is None:
                latched = live["interval_log2"]
            live = dict(live, **change)
            changes.append([start + position, live["sub_log2"], live["interval_log2"],
                            live["bw_db"]])
        if latched is None:
            latched = live["interval_log2"]
        start += 1 << latched
    scenario = Scenario(settings, (start + 4) / 5000.0, rng)
    settings["nco_start"] = model.hz_to_freq(CARRIER_START_HZ)
    return settings, scenario, {"cfg_changes": changes}


TESTS = {
    "cn0_levels": cn0_levels,
    "cn0_fast": cn0_fast,
    "cn0_offset": cn0_offset,
    "ramp_fade": ramp_fade,
    "drift_recover": drift_recover,
    "drift_timeout": drift_timeout,
    "scintillation": scintillation,
    "verify_seed": verify_seed,
    "rate_saturation": rate_saturation,
    "limit_high": limit_high,
    "limit_low": limit_low,
    "reacquire_seed": reacquire_seed,
    "seed_on_result": seed_on_result,
    "rate_third": rate_third,
    "rate_second": rate_second,
    "stop_in_hold": stop_in_hold,
    "owner_interval": owner_interval,
    "seed_owned_interval": seed_owned_interval,
    "seed_after_interval": seed_after_interval,
    "cn0_bw_latch": cn0_bw_latch,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.test not in TESTS:
        print(f"unknown test {args.test}")
        return 1
    rng = np.random.default_rng(args.seed)
    settings, scenario, extra = TESTS[args.test](args.seed, rng)
    settings.setdefault("nco_start_rate", 0)
    lines, truth = scenario.build()
    truth.update(extra)
    out = Path(args.out)
    (out / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in settings.items()))
    (out / "stim.txt").write_text("\n".join(lines) + "\n")
    if "cfg_changes" in extra:
        (out / "cfg.txt").write_text("".join(" ".join(str(v) for v in change) + "\n"
                                             for change in extra["cfg_changes"]))
    (out / "truth.json").write_text(json.dumps({"settings": settings, **truth}))
    print(f"{args.test}: {scenario.count} loop samples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
