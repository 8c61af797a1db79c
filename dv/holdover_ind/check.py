#!/usr/bin/env python3
"""Replays the logged inputs through the model and checks the bench's results."""

import argparse
import json
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import holdover_ind as model  # noqa: E402

MAX_SHOWN = 10
STATE_NAMES = ["ACQ", "FLL", "PLL", "HOLD", "REACQ", "IDLE"]


class Failure(Exception):
    pass


class Report:
    def __init__(self):
        self.errors = 0
        self.shown = 0

    def fail(self, text):
        self.errors += 1
        if self.shown < MAX_SHOWN:
            print("ERROR:", text)
            self.shown += 1

    def expect(self, condition, text):
        if not condition:
            self.fail(text)


def rows(path):
    if not path.exists():
        raise Failure(f"missing {path.name}")
    result = []
    for line in path.read_text().splitlines():
        if line.strip():
            result.append(line.split())
    return result


def read_logs(out):
    samples = []
    transitions = []
    seeds = []
    loop_rates = []
    cfg_changes = []
    for words in rows(out / "samples.txt"):
        if words[0] == "#":
            if words[1] == "state":
                transitions.append((int(words[2]), int(words[3]), int(words[4])))
            elif words[1] == "seed":
                seeds.append(int(words[2]))
            elif words[1] == "rate":
                loop_rates.append((int(words[2]), int(words[3])))
            elif words[1] == "cfg":
                cfg_changes.append({"sample": int(words[2]), "cycle": int(words[3]),
                                    "sub_log2": int(words[4]), "interval_log2": int(words[5]),
                                    "bw_db": int(words[6])})
            else:
                raise Failure(f"unknown marker {words[1]} in samples.txt")
            continue
        samples.append({
            "cycle": int(words[1]), "re": int(words[2]), "im": int(words[3]),
            "freq": model.signed(int(words[4], 16), 64), "rate": int(words[5]),
            "locked": words[6] == "1", "hold": words[7] == "1", "seed": words[8] == "1",
            "state": int(words[9]),
        })
    ticks = [{"cycle": int(w[1]), "last": w[2] == "1", "interval_log2": int(w[3])}
             for w in rows(out / "ticks.txt")]
    results = [{"cycle": int(w[0]), "cn0": int(w[1]), "no_signal": w[2] == "1",
                "sat": w[3] == "1", "hold": w[4] == "1", "owner": int(w[5])}
               for w in rows(out / "cn0.txt")]
    updates = []
    for w in rows(out / "updates.txt"):
        names = ["qualified", "fresh", "seeded", "low", "loss", "recovered", "timeout", "loaded"]
        update = {"cycle": int(w[0]), "freq": model.signed(int(w[1], 16), 64),
                  "rate": int(w[2]), "sat": int(w[11]) > 0, "cn0": int(w[12]),
                  "hold": w[13] == "1"}
        update.update({name: w[3 + k] == "1" for k, name in enumerate(names)})
        updates.append(update)
    loads = [{"cycle": int(w[0]), "tick": int(w[1]), "freq": model.signed(int(w[2], 16), 64),
              "rate": int(w[3])} for w in rows(out / "loads.txt")]
    return samples, transitions, ticks, results, updates, loads, seeds, loop_rates, cfg_changes


# NCO owners in which the C/N0 counts move, and the bench states that give them
COUNTING_OWNERS = (2, 3)
OWNING_STATES = (1, 2, 3)


def count_timeline(settings, results, seeds, owned_intervals):
    """Loss and recovery counts in clock order: (cycle, below, above, held) after each event.

    A seed clears both counts and wins over a result in the same clock."""
    counter = model.Holdover(settings)
    events = [(cycle, 0, None, False) for cycle in seeds]
    events += [(result["cycle"], 1, result, owned)
               for result, owned in zip(results, owned_intervals)]
    timeline = []
    seed_cycles = set(seeds)
    for cycle, kind, result, owned in sorted(events, key=lambda e: (e[0], e[1])):
        if kind == 0:
            counter.clear_counts()
        else:
            counter.count(result, result["hold"], result["owner"] in COUNTING_OWNERS, owned,
                          cycle in seed_cycles)
        timeline.append((cycle, counter.below, counter.above, counter.held))
    return timeline


def counts_before(timeline, cycle):
    below = above = held = 0
    for when, b, a, h in timeline:
        if when >= cycle - 1:
            break
        below, above, held = b, a, h
    return below, above, held


def replay(settings, samples, ticks, results, seeds, loop_rates, report, cfg_changes=()):
    """Runs the model over the logged ticks; returns its results, updates and snapshots."""
    estimator = model.Cn0Estimator()
    holdover = model.Holdover(settings)
    decim = settings["loop_decim"]
    expected_results = []
    expected_updates = []
    interval_ends = []
    snapshots = []
    pending_seeds = sorted(seeds)
    pending_rates = sorted(loop_rates)
    cfg = {name: settings[name] for name in ("sub_log2", "interval_log2", "bw_db")}
    pending_cfg = sorted(cfg_changes, key=lambda change: change["sample"])
    for n, (sample, tick) in enumerate(zip(samples, ticks)):
        while pending_cfg and pending_cfg[0]["sample"] <= n:
            change = pending_cfg.pop(0)
            cfg = {name: change[name] for name in cfg}
        snapshots.append((holdover.f, holdover.r_out, holdover.t_ref, holdover.fresh))
        label = (n * decim) & model.TIME_MASK
        out = estimator.step(sample["re"], sample["im"], cfg["sub_log2"], cfg["interval_log2"],
                             cfg["bw_db"])
        report.expect(tick["last"] == out["last"], f"tick {n}: last {tick['last']}")
        report.expect(tick["interval_log2"] == out["interval_log2"],
                      f"tick {n}: interval_log2 {tick['interval_log2']}")
        loop_rate = None
        while pending_rates and pending_rates[0][0] <= tick["cycle"]:
            loop_rate = pending_rates.pop(0)[1]
        holdover.tick(label, sample["freq"], sample["rate"], sample["locked"], loop_rate,
                      sample["state"] in OWNING_STATES)
        if pending_seeds and pending_seeds[0] <= tick["cycle"]:
            pending_seeds.pop(0)
            holdover.seed(sample["freq"], sample["rate"], label)
        if out["last"]:
            expected_results.append(out)
            expected_updates.append(holdover.end_interval(out["interval_log2"], label, out))
            interval_ends.append(n)
    return expected_results, expected_updates, interval_ends, snapshots


def compare(settings, expected_results, expected_updates, results, updates, timeline, report):
    report.expect(len(results) == len(expected_results),
                  f"{len(results)} C/N0 results, model {len(expected_results)}")
    for k, (got, want) in enumerate(zip(results, expected_results)):
        for field in ("cn0", "no_signal", "sat"):
            report.expect(got[field] == want[field],
                          f"C/N0 result {k}: {field} {got[field]}, model {want[field]}")
    report.expect(len(updates) == len(expected_updates),
                  f"{len(updates)} updates, model {len(expected_updates)}")
    for k, (got, want) in enumerate(zip(updates, expected_updates)):
        fields = ["qualified", "fresh", "seeded", "low", "loss", "recovered", "timeout", "sat",
                  "cn0"]
        if want["seeded"]:
            fields += ["freq", "rate"]
        below, above, held = counts_before(timeline, got["cycle"])
        want.update(low=below >= 1, loss=below >= settings["loss_count"],
                    recovered=above >= settings["recovery_count"])
        # The bench leaves HOLDOVER as soon as it sees the timeout, which clears the count
        # before the end of processing.
        want = dict(want, timeout=held >= settings["timeout"] and got["hold"])
        for field in fields:
            report.expect(got[field] == want[field],
                          f"update {k}: {field} {got[field]}, model {want[field]}")


def check_latency(ticks, interval_ends, results, report):
    for k, (end, result) in enumerate(zip(interval_ends, results)):
        latency = result["cycle"] - ticks[end]["cycle"]
        report.expect(latency == model.CN0_LATENCY,
                      f"C/N0 result {k} {latency} clocks after its last tick, "
                      f"specified {model.CN0_LATENCY}")


def check_loads(settings, samples, ticks, updates, interval_ends, loads, snapshots, report):
    rises = [n for n in range(1, len(samples)) if samples[n]["hold"] and not samples[n - 1]["hold"]]
    windows = []
    for k, end in enumerate(interval_ends):
        if k < len(updates):
            windows.append((ticks[end]["cycle"], updates[k]["cycle"]))

    def first_free(start, slack):
        n = start
        while n < len(ticks) and any(begin < ticks[n]["cycle"] < stop + slack
                                     for begin, stop in windows):
            n += 1
        return n

    # a hold that falls before its load can leave drops the load
    stopped = []
    for rise in rises:
        fall = next((n for n in range(rise, len(samples)) if not samples[n]["hold"]), None)
        write = first_free(rise, 0)
        if fall is not None and write < len(ticks) and \
                samples[fall]["cycle"] <= ticks[write]["cycle"] + model.HOLD_LATENCY:
            stopped.append(rise)
    rises = [rise for rise in rises if rise not in stopped]
    if stopped:
        print(f"{len(stopped)} HOLDOVER visits end before their load can be written")
    report.expect(len(loads) == len(rises), f"{len(loads)} loads for {len(rises)} hold rises")

    for load, rise in zip(loads, rises):
        k = load["tick"]
        earliest, latest = first_free(rise, 0), first_free(rise, 2)
        report.expect(earliest <= k <= latest,
                      f"load taken on tick {k}, first free tick after the rise {earliest}")
        if k < 0 or k >= len(snapshots) - 1:
            report.fail(f"load tick {k} outside the run")
            continue
        holdover = model.Holdover(settings)
        holdover.f, holdover.r_out, holdover.t_ref, _ = snapshots[k]
        if k in interval_ends:
            report.fail(f"load tick {k} is the last tick of an interval")
        freq, rate = holdover.load((k * settings["loop_decim"]) & model.TIME_MASK)
        report.expect(load["freq"] == freq and load["rate"] == rate,
                      f"load at tick {k}: {load['freq']} {load['rate']}, model {freq} {rate}")
        yield load, rise, holdover.t_ref


def interval_truth(truth, ends, interval_log2):
    levels = truth["cn0_db"]
    for k, end in enumerate(ends):
        start = end + 1 - (1 << interval_log2)
        span = levels[start:end + 1]
        if min(span) == max(span):
            yield k, span[0]


def unlimited_rate(v, samples):
    width, recip = model.reciprocal(samples)
    return ((v >> 32) * recip >> (width - 1)) + ((v & 0xFFFFFFFF) * recip >> (31 + width))


def limits_hit(settings, state, record):
    """Which results of one interval leave their format, recomputed without limits."""
    f, v, r_out, t_ref, fresh = state
    samples = settings["loop_decim"] << settings["interval_log2"]
    t_mid = record["t_ref"]
    if fresh:
        predicted = f + r_out * model.signed((t_mid - t_ref) & model.TIME_MASK, 33)
    else:
        predicted = f + v
    hits = set()
    if not model.FREQ_MIN <= predicted <= model.FREQ_MAX:
        hits.add("prediction high" if predicted > 0 else "prediction low")
    predicted = min(max(predicted, model.FREQ_MIN), model.FREQ_MAX)
    frequency = predicted
    if record["qualified"] and fresh:
        frequency, v = record["z"], record["r1"] * samples
    elif record["qualified"]:
        error = record["z"] - predicted
        frequency = predicted + (error >> settings["alpha_shift"])
        v = v + (error >> settings["beta_shift"])
    if not model.FREQ_MIN <= frequency <= model.FREQ_MAX:
        hits.add("frequency")
    frequency = min(max(frequency, model.FREQ_MIN), model.FREQ_MAX)
    at_limit = not settings["limit_lo"] <= frequency <= settings["limit_hi"]
    if at_limit:
        hits.add("tracking limit")
    if not model.FREQ_MIN <= v <= model.FREQ_MAX:
        hits.add("v")
    v = min(max(v, model.FREQ_MIN), model.FREQ_MAX)
    if not record["fresh"] and not at_limit:
        rate = unlimited_rate(v, samples)
        if rate > model.RATE_MAX:
            hits.add("rate high")
        elif rate < model.RATE_MIN:
            hits.add("rate low")
    return hits


def check_saturation(settings, samples, expected, updates, out, report):
    seed = next(n for n, sample in enumerate(samples) if sample["seed"]) + 1
    state = (samples[seed]["freq"], 0, samples[seed]["rate"],
             (seed * settings["loop_decim"]) & model.TIME_MASK, True)
    pulses = [int(words[11]) for words in rows(out / "updates.txt")]
    seen = {}
    cleared = 0
    for k, (record, got) in enumerate(zip(expected, updates)):
        hits = limits_hit(settings, state, record)
        state = (record["freq"], record["v"], record["rate"], record["t_ref"], record["fresh"])
        for name in hits:
            seen[name] = seen.get(name, 0) + 1
        report.expect(got["sat"] == bool(hits),
                      f"update {k}: sat {got['sat']} ({pulses[k]} clocks), limits hit {sorted(hits)}")
        if "rate high" in hits:
            report.expect(got["rate"] == model.RATE_MAX, f"update {k}: rate {got['rate']}, not the top")
        if "rate low" in hits:
            report.expect(got["rate"] == model.RATE_MIN,
                          f"update {k}: rate {got['rate']}, not the bottom")
        if k and updates[k - 1]["sat"] and not got["sat"]:
            cleared += 1
        if k == 0:
            report.expect("prediction high" in hits and got["freq"] == model.FREQ_MAX,
                          f"interval of the seed: frequency {got['freq']}, limits hit {sorted(hits)}")
    print(f"limits hit over {len(updates)} updates: "
          + ", ".join(f"{name} {count}" for name, count in sorted(seen.items())))
    print(f"sat high on {sum(u['sat'] for u in updates)} updates, at most {max(pulses)} clocks "
          f"per update, low again after {cleared} of its runs")
    for name, least in (("rate high", 3), ("rate low", 3), ("prediction high", 2),
                        ("prediction low", 1)):
        report.expect(seen.get(name, 0) >= least, f"{name} hit {seen.get(name, 0)} times")
    report.expect(cleared >= 2, f"sat fell back only {cleared} times")


def check_limits(test, settings, truth, samples, ends, updates, loads, report):
    """The held frequency stops at the tracking limit and the rate reads zero from there."""
    side = truth["side"]
    limit = settings["limit_hi"] if side == "hi" else settings["limit_lo"]
    held = [k for k, u in enumerate(updates) if u["hold"]]
    first = next((k for k, u in enumerate(updates) if u["freq"] == limit), None)
    print(f"{test}: {len(held)} updates in HOLDOVER from update {held[0] if held else None}, "
          f"first at the {side} limit: update {first}, {len(loads)} loads")
    report.expect(first is not None, f"the held frequency never reached the {side} limit")
    if first is not None:
        report.expect(updates[first]["sat"], f"update {first}: no sat at the limit")
        report.expect(not updates[first]["qualified"], f"update {first} qualified")
        later = next((k for k in range(first, len(updates)) if updates[k]["qualified"]),
                     len(updates))
        stuck = updates[first:later]
        print(f"{test}: {len(stuck)} updates at the limit with zero rate expected")
        report.expect(all(u["freq"] == limit and u["rate"] == 0 for u in stuck),
                      "the estimate left the limit, or the rate was not zero, before a qualifying interval")
        report.expect(any(k >= first for k in held), "no HOLDOVER update at the limit")
    for load in loads:
        print(f"{test}: load {model.freq_to_hz(load['freq']):.1f} Hz rate "
              f"{model.rate_to_hz(load['rate']):.1f} Hz/s (limit {model.freq_to_hz(limit):.1f} Hz)")
    if side == "hi" and loads:
        before = [u for u in updates if u["cycle"] < loads[0]["cycle"]]
        report.expect(bool(before) and before[-1]["freq"] < limit and before[-1]["rate"] > 0,
                      "the estimate had reached the limit before the load")
        report.expect(loads[0]["freq"] == limit and loads[0]["rate"] == 0,
                      "the first load, which lies beyond the limit, is not at the limit with zero rate")
    elif side == "lo":
        report.expect(len(loads) >= 1 and loads[0]["freq"] != limit and loads[0]["rate"] != 0,
                      "the first load should lie inside the limit and ramp")
    else:
        report.fail("no load")


def check_reseed(test, settings, truth, transitions, results, seeds, ends, updates, timeline,
                 report):
    """Counts hold outside FLL, PLL and HOLDOVER and clear on the seed."""
    reseed = truth["reseed"]
    reacquire = [t for t in transitions if t[2] == 4]
    report.expect(len(reacquire) == 1 and reacquire[0][0] < reseed,
                  f"{len(reacquire)} entries to REACQUIRE before the new seed")
    if not reacquire:
        return
    searching = [r for r in results if r["owner"] not in COUNTING_OWNERS]
    print(f"{test}: {len(searching)} C/N0 results while the acquisition unit owned the NCO")
    report.expect(len(searching) >= 3, "too few results during the search")
    below_at_search = counts_before(timeline, searching[0]["cycle"])[0] if searching else 0
    print(f"{test}: below count {below_at_search} when the search began")
    report.expect(below_at_search >= settings["loss_count"], "no loss left from the fade")
    # updates during the search keep the loss of the fade
    for k, update in enumerate(updates):
        if searching and searching[0]["cycle"] < update["cycle"] < seeds[-1]:
            report.expect(update["loss"], f"update {k}: loss dropped during the search")
    if test == "seed_on_result":
        report.expect(any(r["cycle"] == seeds[-1] for r in results),
                      "the seed did not land in the clock of a C/N0 result")
    after = [t for t in transitions if t[0] > reseed and t[2] == 3]
    first_after = next((u for u in updates if u["cycle"] > seeds[-1]), None)
    print(f"{test}: {len(after)} HOLDOVER entries after the new seed; first update after it: "
          f"low {first_after['low'] if first_after else None}")
    report.expect(not after, "HOLDOVER entered after the new seed on a strong carrier")
    report.expect(first_after is not None and not first_after["loss"],
                  "loss still set after the new seed")


def check_held_rate(settings, truth, samples, ends, expected, updates, report):
    """First qualifying interval after the lock dwell, and the held-rate bound after it."""
    f_loop = truth["f_loop"]
    interval_log2 = settings["interval_log2"]
    interval_s = (1 << interval_log2) / f_loop
    alpha = 2.0 ** -settings["alpha_shift"]
    beta = 2.0 ** -settings["beta_shift"]
    sz = truth["freq_noise_hz"] / math.sqrt(1 << interval_log2)
    locked_from = next((n for n, s in enumerate(samples) if s["locked"]), None)
    first = next((k for k, u in enumerate(expected) if u["qualified"]), None)
    if first is None or locked_from is None or first >= len(updates):
        report.fail(f"no qualifying interval (lock from sample {locked_from})")
        return
    begins = ends[first] + 1 - (1 << interval_log2)
    print(f"lock reported from sample {locked_from}, first qualifying interval from sample {begins}")
    report.expect(begins >= locked_from, "an interval qualified before the lock dwell ended")
    rho_word = truth["rate"][ends[first]]
    rho = model.rate_to_hz(rho_word)
    r1 = model.rate_to_hz(expected[first]["r1"])
    if settings["third_order"]:
        source = "loop rate state"
    else:
        seeded = samples[next(n for n, s in enumerate(samples) if s["seed"]) + 1]["rate"]
        source = "seeded rate"
        report.expect(expected[first]["r1"] == updates[first - 1]["rate"] if first else False,
                      "r1 is not the rate held before the first qualifying interval")
        report.expect(abs(model.rate_to_hz(seeded) - r1) < 1.0, "r1 is not the seeded rate")
    got_first = model.rate_to_hz(updates[first]["rate"])
    print(f"first qualifying interval {first}: r1 {r1:.2f} Hz/s from the {source}, r_out "
          f"{got_first:.2f} Hz/s, carrier {rho:.2f} Hz/s")
    report.expect(abs(got_first - r1) <= 2 * model.rate_to_hz(1), "r_out is not r1 after loading")
    bound = model.held_rate_bound(r1 - rho, sz, alpha, beta, interval_s)
    worst = 0.0
    for k in range(first, min(len(updates), len(ends))):
        error = model.rate_to_hz(updates[k]["rate"]) - model.rate_to_hz(truth["rate"][ends[k]])
        worst = max(worst, abs(error))
        report.expect(abs(error) <= bound, f"update {k}: held rate {error:+.3f} Hz/s off, "
                      f"bound {bound:.3f}")
    last = model.rate_to_hz(updates[-1]["rate"]) - model.rate_to_hz(truth["rate"][ends[len(updates) - 1]])
    print(f"held rate from the first qualifying interval on: worst {worst:.3f} Hz/s, last "
          f"{last:+.3f} Hz/s, bound |r1 - rho| + noise = {bound:.3f} Hz/s")


def check_bw_latch(settings, truth, cfg_changes, ends, expected_results, results, report):
    """Every result against the bw_db of its own interval, where the live one differs."""
    asked = [list(change) for change in truth["cfg_changes"]]
    written = [[c["sample"], c["sub_log2"], c["interval_log2"], model.signed(c["bw_db"], 16)]
               for c in cfg_changes]
    report.expect(written == asked, f"settings written {written}, asked for {asked}")

    def live(n=None, cycle=None):
        cfg = {name: settings[name] for name in ("sub_log2", "interval_log2", "bw_db")}
        for change in cfg_changes:
            if (n is not None and change["sample"] <= n) or \
                    (cycle is not None and change["cycle"] < cycle):
                cfg = {name: change[name] for name in cfg}
        return cfg

    differ = 0
    for k, (end, want) in enumerate(zip(ends, expected_results)):
        begin = end + 1 - (1 << want["interval_log2"])
        latched = live(n=begin)
        inside = [c for c in cfg_changes if begin < c["sample"] <= end]
        now = live(cycle=results[k]["cycle"]) if k < len(results) else latched
        got = results[k]["cn0"] if k < len(results) else None
        if now["bw_db"] != latched["bw_db"]:
            differ += 1
        if inside or now != latched:
            print(f"interval {k} (samples {begin} to {end}): b {latched['sub_log2']}, "
                  f"bw_db {latched['bw_db']} latched, {now['bw_db']} live at the result, "
                  f"{len(inside)} changes inside; C/N0 {got}, model {want['cn0']}")
    sub_changes = sum(1 for a, b in zip([settings["sub_log2"]] + [c["sub_log2"] for c in cfg_changes],
                                        [c["sub_log2"] for c in cfg_changes]) if a != b)
    print(f"cn0_bw_latch: {len(cfg_changes)} settings written, {sub_changes} with a new "
          f"sub_log2, {differ} results whose live bw_db differs from the latched one")
    report.expect(differ >= 5, f"only {differ} results would tell live from latched bw_db")
    report.expect(sub_changes >= 2, "sub_log2 does not change in the run")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    report = Report()
    try:
        truth = json.loads((out / "truth.json").read_text())
        settings = truth["settings"]
        (samples, transitions, ticks, results, updates, loads, seeds, loop_rates,
         cfg_changes) = read_logs(out)
    except (Failure, OSError, ValueError, IndexError, KeyError) as error:
        print(f"ERROR: {error}")
        return 1
    if len(samples) != len(truth["freq"]) or len(ticks) != len(samples):
        print(f"ERROR: {len(samples)} samples and {len(ticks)} ticks for {len(truth['freq'])}")
        return 1
    for n, (sample, tick) in enumerate(zip(samples, ticks)):
        report.expect(tick["cycle"] == sample["cycle"] + 1, f"tick {n} not one clock after its set")

    expected_results, expected_updates, ends, snapshots = replay(settings, samples, ticks,
                                                                 results, seeds, loop_rates,
                                                                 report, cfg_changes)
    timeline = count_timeline(settings, results, seeds,
                              [update["owned"] for update in expected_updates])
    compare(settings, expected_results, expected_updates, results, updates, timeline, report)
    check_latency(ticks, ends, results, report)
    load_info = list(check_loads(settings, samples, ticks, updates, ends, loads, snapshots,
                                 report))
    print(f"{len(results)} C/N0 results, {len(updates)} updates, {len(loads)} loads compared")

    f_loop = truth["f_loop"]
    decim = settings["loop_decim"]
    interval_log2 = settings["interval_log2"]
    interval_s = (1 << interval_log2) / f_loop
    entered = [t for t in transitions if t[2] == 3]
    recovered = [t for t in transitions if t[1] == 3 and t[2] == 1]
    timed_out = [t for t in transitions if t[1] == 3 and t[2] == 4]

    def offset_hz(n):
        return model.freq_to_hz(samples[n]["freq"] - truth["freq"][n])

    if args.test in ("cn0_levels", "cn0_fast"):
        worst = 0.0
        for k, level in interval_truth(truth, ends, interval_log2):
            sigma = model.cn0_sigma_rel(level, f_loop, settings["sub_log2"], interval_log2)
            allowed = 4.0 * 10.0 * math.log10(1.0 + sigma) + 0.2
            error = expected_results[k]["cn0"] / 256.0 - level
            worst = max(worst, abs(error))
            report.expect(abs(error) <= allowed,
                          f"interval {k}: {level} dB-Hz estimated {error:+.2f} dB off, "
                          f"allowed {allowed:.2f}")
            print(f"interval {k}: {level:5.1f} dB-Hz, error {error:+.3f} dB, allowed {allowed:.2f}")
        print(f"largest error {worst:.3f} dB")
    elif args.test == "cn0_offset":
        per = 2 << interval_log2
        for k, end in enumerate(ends):
            offset = truth["offsets"][(end + 1 - (1 << interval_log2)) // per]
            ceiling = model.offset_ceiling_db(offset, f_loop, settings["sub_log2"])
            value = expected_results[k]["cn0"] / 256.0
            report.expect(abs(value - ceiling) <= 0.3,
                          f"{offset} Hz: {value:.2f} dB-Hz against the ceiling {ceiling:.2f}")
            print(f"offset {offset:5.0f} Hz: {value:.2f} dB-Hz, ceiling {ceiling:.2f}")
    elif args.test == "ramp_fade":
        end = truth["fade"][1]
        report.expect(len(entered) == 1 and len(load_info) == 1,
                      f"{len(entered)} HOLDOVER entries, {len(load_info)} loads")
        report.expect(len(recovered) == 1 and not timed_out, "no recovery, or a timeout")
        if load_info and samples[end]["state"] == 3:
            t_ref = load_info[0][2]
            span = (end * decim - t_ref) / model.ADC_RATE
            sz = truth["freq_noise_hz"] / math.sqrt(1 << interval_log2)
            bound, sf, sr = model.held_error_bound(sz, 2.0 ** -settings["alpha_shift"],
                                                   2.0 ** -settings["beta_shift"], interval_s,
                                                   span)
            error = offset_hz(end)
            print(f"held-frequency error {error:+.3f} Hz at the end of the fade, "
                  f"t - t_ref {span:.2f} s, bound {bound:.3f} Hz (sf {sf:.4f}, sr {sr:.4f})")
            report.expect(abs(error) <= bound, f"held-frequency error {error:.3f} Hz")
        else:
            report.fail("not in HOLDOVER at the end of the fade")
        if recovered:
            delay = (recovered[0][0] - end) / f_loop
            print(f"recovery {delay:.2f} s after the fade")
            report.expect(0 < delay <= (settings["recovery_count"] + 2) * interval_s,
                          f"recovery {delay:.2f} s after the fade")
    elif args.test in ("drift_recover", "drift_timeout"):
        end = truth["fade"][1]
        error = offset_hz(end)
        print(f"NCO {error:+.1f} Hz from the carrier at the end of the fade")
        report.expect(samples[end]["state"] == 3, "not in HOLDOVER at the end of the fade")
        if args.test == "drift_recover":
            report.expect(len(recovered) == 1 and not timed_out, "no recovery, or a timeout")
            amplitude = 2.0**15.5
            noise = amplitude**2 * f_loop / 10.0 ** (55.0 / 10.0)
            for k, n in enumerate(ends):
                if n > end + (1 << interval_log2) and samples[n]["state"] == 3:
                    phi = 2.0 * math.pi * offset_hz(n) * (1 << settings["sub_log2"]) / f_loop
                    ratio = amplitude**2 * math.cos(phi) / (amplitude**2 * (1 - math.cos(phi))
                                                            + noise)
                    want = 10.0 * math.log10(ratio * f_loop / (1 << settings["sub_log2"]))
                    got = expected_results[k]["cn0"] / 256.0
                    print(f"interval {k}: {offset_hz(n):+.1f} Hz off, {got:.2f} dB-Hz, "
                          f"expected {want:.2f}")
                    report.expect(abs(got - want) <= 1.5, f"interval {k}: {got:.2f} dB-Hz")
        else:
            report.expect(not recovered and len(timed_out) == 1, "recovery, or no timeout")
            report.expect(all(not u["recovered"] for u, n in zip(expected_updates, ends)
                              if n > end), "recovery declared while 1.6 kHz off")
    elif args.test == "scintillation":
        qualified = sum(u["qualified"] for u in expected_updates)
        print(f"{len(entered)} HOLDOVER entries, {len(recovered)} recoveries, "
              f"{len(timed_out)} timeouts, {qualified} of {len(expected_updates)} qualified")
        report.expect(len(entered) >= 3 and len(recovered) >= 3, "too few loss and recovery")
    elif args.test == "verify_seed":
        second = truth["second_seed"]
        position = ends.index(second) if second in ends else -1
        report.expect(position >= 0 and position < len(updates)
                      and ticks[second + 1]["cycle"] < updates[position]["cycle"],
                      "second seed not applied while its interval was being processed")
        after = [(k, u) for k, (u, n) in enumerate(zip(expected_updates, ends)) if n > second]
        first = next(((k, u) for k, u in after if u["qualified"]), None)
        if first is None:
            report.fail("no qualifying interval after the second seed")
        else:
            k, update = first
            rate = model.rate_to_hz(updates[k]["rate"]) if k < len(updates) else float("nan")
            label = update["t_ref"] // decim
            freq_error = model.freq_to_hz(updates[k]["freq"] - truth["freq"][label]) \
                if k < len(updates) else float("nan")
            print(f"first qualifying interval after the second seed: rate {rate:.2f} Hz/s, "
                  f"frequency {freq_error:+.3f} Hz from the carrier at t_ref")
            report.expect(abs(rate + 2000.0) <= 2.0, f"rate {rate:.2f} Hz/s")
            report.expect(abs(freq_error) <= 1.0, f"frequency {freq_error:.3f} Hz off")
            report.expect(all(u["fresh"] for j, u in after if j < k), "not fresh before loading")
    elif args.test == "rate_saturation":
        check_saturation(settings, samples, expected_updates, updates, out, report)
    elif args.test in ("limit_high", "limit_low"):
        check_limits(args.test, settings, truth, samples, ends, updates, loads, report)
    elif args.test in ("reacquire_seed", "seed_on_result"):
        check_reseed(args.test, settings, truth, transitions, results, seeds, ends, updates,
                     timeline, report)
    elif args.test == "stop_in_hold":
        stop = truth["stop"]
        visit = [t for t in transitions if t[0] == stop and t[2] == 3]
        report.expect(bool(visit), "no HOLDOVER visit at the stop")
        report.expect(not any(l["tick"] >= stop for l in loads),
                      "a load was written after the stop")
        print(f"stop_in_hold: HOLDOVER at sample {stop} for one sample, "
              f"{sum(1 for l in loads if l['tick'] >= stop)} loads after it")
    elif args.test == "owner_interval":
        size = 1 << interval_log2
        loss_thresh = model.signed(settings["loss_thresh"], 16)
        print(f"owner_interval: {len(entered)} HOLDOVER entries")
        report.expect(not entered, "HOLDOVER entered after a seed on a strong carrier")
        for mixed in truth["mixed"]:
            k = next((k for k, end in enumerate(ends) if end >= mixed), None)
            if k is None or k >= len(updates):
                report.fail(f"no update for the interval that holds sample {mixed}")
                continue
            begin = ends[k] + 1 - size
            first_state = samples[begin]["state"]
            last_state = samples[ends[k]]["state"]
            weak = expected_results[k]["no_signal"] or expected_results[k]["cn0"] < loss_thresh
            print(f"interval {k}: {STATE_NAMES[first_state]} to {STATE_NAMES[last_state]}, "
                  f"C/N0 {expected_results[k]['cn0'] / 256:.1f} dB-Hz, owned {expected_updates[k]['owned']}, low {updates[k]['low']}")
            report.expect(first_state not in OWNING_STATES and last_state in OWNING_STATES,
                          f"interval {k} does not start outside the loops and end in one")
            report.expect(weak, f"interval {k} is not below the loss threshold")
            report.expect(not expected_updates[k]["owned"], f"interval {k} owned in the model")
            report.expect(not updates[k]["low"] and not updates[k]["loss"],
                          f"update {k}: the interval counted toward loss")
        k = truth["stopped"] // size - 1
        result = next((r for r in results if r["cycle"] > ticks[ends[k]]["cycle"]), None)
        if k >= len(updates) or result is None:
            report.fail("no result for the interval before the stop")
        else:
            weak = expected_results[k]["no_signal"] or expected_results[k]["cn0"] < loss_thresh
            print(f"interval {k}: owned {expected_updates[k]['owned']}, result under owner "
                  f"{result['owner']}, low {updates[k]['low']}")
            report.expect(weak and expected_updates[k]["owned"]
                          and result["owner"] not in COUNTING_OWNERS,
                          f"interval {k} is not a weak loop interval with its result after the stop")
            report.expect(not updates[k]["low"], f"update {k}: a result after the stop counted")
    elif args.test in ("seed_owned_interval", "seed_after_interval"):
        size = 1 << interval_log2
        k = truth["faded"] // size
        reseed = truth["reseed"]
        loss_thresh = model.signed(settings["loss_thresh"], 16)
        if k >= len(updates) or k >= len(expected_updates):
            report.fail(f"no update for interval {k}")
        else:
            states = {samples[n]["state"] for n in range(k * size, (k + 1) * size)}
            weak = expected_results[k]["no_signal"] or expected_results[k]["cn0"] < loss_thresh
            counts = expected_updates[k]["owned"]
            print(f"{args.test}: interval {k} in states "
                  f"{sorted(STATE_NAMES[state] for state in states)}, seed at sample {reseed}, "
                  f"C/N0 {expected_results[k]['cn0'] / 256:.1f} dB-Hz, counts in the model "
                  f"{counts}, low {updates[k]['low']}, loss {updates[k]['loss']}, "
                  f"{len(entered)} HOLDOVER entries")
            report.expect(states <= set(OWNING_STATES[:2]),
                          f"interval {k} leaves FLL and PLL")
            report.expect(samples[reseed]["seed"], f"no seed at sample {reseed}")
            report.expect(weak, f"interval {k} is not below the loss threshold")
            report.expect(updates[k]["low"] == counts and updates[k]["loss"] == counts,
                          f"update {k}: low {updates[k]['low']}, loss {updates[k]['loss']}, "
                          f"model {counts}")
            report.expect(bool(entered) == counts,
                          f"{len(entered)} HOLDOVER entries, model {int(counts)} or more")
    elif args.test == "cn0_bw_latch":
        check_bw_latch(settings, truth, cfg_changes, ends, expected_results, results, report)
    elif args.test in ("rate_third", "rate_second"):
        check_held_rate(settings, truth, samples, ends, expected_updates, updates, report)
    else:
        print(f"ERROR: no checks for {args.test}")
        return 1

    if report.errors:
        print(f"FAILED: {report.errors} mismatches")
        return 1
    print("checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
