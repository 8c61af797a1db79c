#!/usr/bin/env python3
"""Checks tracking bench results against the model."""

import argparse
import bisect
import json
import math
import statistics
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import track  # noqa: E402

# The target is on the RMS phase error, so 10% of the RMS is 0.81 to 1.21 of the variance
RMS_TOLERANCE = 0.10
MAX_SHOWN = 12
# TRACK_LATENCY less SUM_LATENCY: clocks from sum_o to the write of its update
WRITE_AFTER_SUM = 54
STATUS_FIELDS = 10
WRITE_FIELDS = 12


class Failure(Exception):
    pass


def read_rows(path, width, minimum=None):
    if not path.exists():
        raise Failure(f"missing {path.name}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != width and not (minimum and len(words) >= minimum):
            raise Failure(f"{path.name}:{number}: {len(words)} fields, expected {width}")
        rows.append([int(w) for w in words])
    return rows


def read_stats(path):
    if not path.exists():
        raise Failure(f"missing {path.name}")
    stats = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        stats[key] = float(value)
    return stats


class Schedule:
    """Mode, load, freeze and AGC reset events by loop sample."""

    def __init__(self, events):
        self.events = sorted(events, key=lambda e: e[0])
        self.position = 0
        self.mode = track.TRK_OFF
        self.frozen = False

    def advance(self, sample, loop, agc):
        """Apply every event with an index up to and including ``sample``."""
        changed = False
        while self.position < len(self.events) and self.events[self.position][0] <= sample:
            index, kind, value, extra = self.events[self.position]
            self.position += 1
            if kind == "mode":
                self.mode = int(value)
                if extra == "load":
                    loop.load()
                loop.mode_seen(self.mode)
                changed = True
            elif kind == "freeze":
                self.frozen = int(value) != 0
            elif kind == "agc_reset" and agc is not None:
                agc.reset()
        return changed


class LimitSchedule(Schedule):
    """Also hands register writes of the limits to the model's settings."""

    def __init__(self, events):
        super().__init__(events)
        self.writes = [e for e in self.events if e[1] == "setting"]
        self.applied = 0

    def advance(self, sample, loop, agc):
        while self.applied < len(self.writes) and self.writes[self.applied][0] <= sample:
            _, _, name, value = self.writes[self.applied]
            loop.cfg[name] = int(value)
            self.applied += 1
        return super().advance(sample, loop, agc)


def replay(out, expect):
    cfg = expect["cfg"]
    if not cfg.get("trace_sums", 1):
        print("replay not run: this run did not trace its sums")
        return []
    sums = read_rows(out / "sums.txt", 7)
    writes = read_rows(out / "writes.txt", WRITE_FIELDS)
    status = read_rows(out / "status.txt", STATUS_FIELDS)
    schedule = (LimitSchedule if expect["test"] == "track_limits" else Schedule)(expect["events"])
    # mode changes by clock: a change to off or hold, or a load, drops a write still on its way
    stops = [row[1] for row in read_rows(out / "mode_cycles.txt", 4)
             if row[2] in (track.TRK_OFF, track.TRK_HOLD) or row[3]]
    dropped = []
    loop = track.Loop(cfg)
    agc = track.Agc(cfg) if cfg.get("use_agc") else None
    gains = []
    expected_writes = []
    reports = []
    problems = []

    mode_changes = sorted(e[0] for e in expect["events"] if e[1] == "mode")
    for position, (cycle, sample, _, k, re, im, gain) in enumerate(sums):
        length = 1 << k
        start = sample - length + 1
        schedule.advance(start, loop, agc)
        start_mode = schedule.mode
        quiet = not schedule.advance(sample, loop, agc)
        end_mode = schedule.mode
        loop.mode_seen(end_mode)
        if agc is not None:
            gains.append([sample, agc.gain, gain, None])
        index = len(expected_writes)
        status_freq = writes[index][8] if index < len(writes) else 0
        status_rate = writes[index][9] if index < len(writes) else 0
        write, report = loop.sum_done(re, im, k, start_mode, end_mode, status_freq, status_rate)
        if agc is not None:
            agc.detect(re, im, k, schedule.frozen)
            gains[-1][3] = agc.gain
        if write is not None and any(cycle < stop <= cycle + WRITE_AFTER_SUM for stop in stops):
            dropped.append(sample)
            write = None
        if write is not None:
            expected_writes.append(write)
            following = sums[position + 1][1] if position + 1 < len(sums) else math.inf
            later = bisect.bisect_left(mode_changes, sample + 1)
            report["quiet"] = quiet and not (later < len(mode_changes) and mode_changes[later] <= following)
            report["sum_cycle"] = cycle
            report["next_sum_cycle"] = sums[position + 1][0] if position + 1 < len(sums) else math.inf
            report["mode"] = start_mode
            reports.append(report)

    # writes
    mismatches = 0
    for index, (want, got) in enumerate(zip(expected_writes, writes)):
        seen = (got[6], got[7])
        form = (got[3], got[4], got[5])
        if seen != want or form != (0, 1, 1):
            mismatches += 1
            if mismatches <= MAX_SHOWN:
                problems.append(f"write {index} at sample {got[1]}: freq {got[6]} rate {got[7]} "
                                f"mode/freq_en/rate_en {form}, model freq {want[0]} rate {want[1]}")
    if len(writes) != len(expected_writes):
        problems.append(f"{len(writes)} writes, model {len(expected_writes)}")
    print(f"writes: {min(len(writes), len(expected_writes))} compared, {mismatches} differ, "
          f"{len(dropped)} dropped at the port")
    if expect.get("drops") is not None and len(dropped) != expect["drops"]:
        problems.append(f"{len(dropped)} writes dropped, the test plans {expect['drops']}")

    # loop rate: pulsed with every third-order PLL write, with its rate
    rate_mismatches = 0
    pulses = 0
    for index, (report, got) in enumerate(zip(reports, writes)):
        want = (1, report["loop_rate"]) if "loop_rate" in report else (0, None)
        pulses += want[0]
        if got[10] != want[0] or (want[0] and got[11] != want[1]):
            rate_mismatches += 1
            if rate_mismatches <= MAX_SHOWN:
                problems.append(f"write {index} at sample {got[1]}: loop_rate_valid {got[10]} "
                                f"loop_rate {got[11]}, model {want[0]} {want[1]}")
    print(f"loop rate: {pulses} pulses expected with the writes, {rate_mismatches} writes differ")

    # status after each update, taken just before the next sum comes out
    status_cycles = [row[0] for row in status]
    status_mismatches = 0
    compared = 0
    held_rate = 0
    for index, report in enumerate(reports):
        if index >= len(writes):
            break
        held_rate = report.get("loop_rate", held_rate)
        first = bisect.bisect_left(status_cycles, report["sum_cycle"])
        last = bisect.bisect_left(status_cycles, report["next_sum_cycle"])
        if last == 0 or not report["quiet"]:
            continue
        row = status[last - 1]
        compared += 1
        fields = {"fll_converged": row[2], "handover_done": row[3], "pll_locked": row[4],
                  "lock_metric": row[6], "phase_error": row[7], "loop_rate": row[9]}
        wanted = {"fll_converged": int(report["fll_converged"]),
                  "handover_done": int(report["handover_done"] and report["mode"] == track.TRK_PLL),
                  "pll_locked": int(report["pll_locked"]), "lock_metric": report["lock_metric"],
                  "phase_error": report["phase_error"], "loop_rate": held_rate}
        wrong = [f"{key} {fields[key]} (model {wanted[key]})" for key in fields if fields[key] != wanted[key]]
        sat_seen = any(r[5] for r in status[first:last])
        if sat_seen != report["sat"]:
            wrong.append(f"integrator_sat {int(sat_seen)} (model {int(report['sat'])})")
        if wrong:
            status_mismatches += 1
            if status_mismatches <= MAX_SHOWN:
                problems.append(f"status after update {index}: " + ", ".join(wrong))
    print(f"status: {compared} updates compared, {status_mismatches} differ")

    # AGC: gain per sum and every lane of every set
    if agc is not None:
        problems += check_agc(out, expect, gains)
    return problems


def check_agc(out, expect, gains):
    cfg = expect["cfg"]
    problems = []
    gain_mismatch = [g for g in gains if g[1] != g[2]]
    print(f"agc: {len(gains)} gains at sum ends compared, {len(gain_mismatch)} differ")
    for sample, want, got, _ in gain_mismatch[:MAX_SHOWN]:
        problems.append(f"agc gain at the sum ending at sample {sample}: {got}, model {want}")

    rows = read_rows(out / "agc.txt", 5 + 16)
    model = track.Agc(cfg)
    lane_mismatch = 0
    position = 0
    for row in rows:
        sample, gain = row[1], row[2]
        while position < len(gains) and gains[position][0] < sample:
            position += 1
        g = gains[position][1] if position < len(gains) else gains[-1][3]
        if g != gain:
            lane_mismatch += 1
            if lane_mismatch <= MAX_SHOWN:
                problems.append(f"agc gain of set {sample}: {gain}, model {g}")
            continue
        flag = False
        for c in range(4):
            x_re, x_im, y_re, y_im = row[5 + 4 * c: 9 + 4 * c]
            want_re, limited_re = model.apply(x_re, g)
            want_im, limited_im = model.apply(x_im, g)
            flag |= limited_re or limited_im
            if (y_re, y_im) != (want_re, want_im):
                lane_mismatch += 1
                if lane_mismatch <= MAX_SHOWN:
                    problems.append(f"agc set {sample} channel {c}: {y_re} {y_im}, "
                                    f"model {want_re} {want_im} (gain {g})")
        if bool(row[4]) != flag:
            lane_mismatch += 1
            if lane_mismatch <= MAX_SHOWN:
                problems.append(f"agc set {sample}: flags.agc {row[4]}, model {int(flag)}")
    print(f"agc: {len(rows)} sets compared lane by lane, {lane_mismatch} differ")
    return problems


def hz(word):
    return track.freq_word_to_hz(word)


def outcome(out, expect):
    cfg = expect["cfg"]
    test = expect["test"]
    stats = read_stats(out / "phase_stats.txt")
    status = read_rows(out / "status.txt", STATUS_FIELDS)
    writes = read_rows(out / "writes.txt", WRITE_FIELDS)
    problems = []
    error_hz = hz(stats["nco_freq"] - stats["carrier_freq"])
    last = status[-1] if status else None
    print(f"{test}: final NCO {error_hz:+.4f} Hz from the carrier, "
          f"{int(stats['writes'])} writes, {int(stats['sums'])} sums")

    if "final_hz" in expect and abs(error_hz) > expect["final_hz"]:
        problems.append(f"final frequency error {error_hz:+.3f} Hz beyond {expect['final_hz']} Hz")
    if test == "fll_pullin":
        if last is None or not last[2]:
            problems.append("fll_converged is not set at the end")
        first = next((row for row in status if row[2]), None)
        if first:
            print(f"fll_pullin: fll_converged set at sample {first[1]}")
    if expect.get("locked") and (last is None or not last[4]):
        problems.append("pll_locked is not set at the end")
    if test == "handover" and (last is None or not last[3]):
        problems.append("handover_done is not set at the end")
    if test == "integrator_sat":
        pulses = sum(1 for row in status if row[5])
        print(f"integrator_sat: {pulses} clocks with the flag")
        if not pulses:
            problems.append("integrator_sat never pulsed")
        if any(row[6] > cfg["limit_hi"] or row[6] < cfg["limit_lo"] for row in writes):
            problems.append("a write lies outside the tracking limits")
    if test == "lock_detect":
        sequence = []
        for row in status:
            state = bool(row[4])
            if not sequence or sequence[-1] != state:
                sequence.append(state)
        if sequence and not sequence[0]:
            sequence = sequence[1:]
        print(f"lock_detect: pll_locked went {' -> '.join(str(int(s)) for s in sequence)}")
        if sequence[:3] != [True, False, True]:
            problems.append("pll_locked did not go locked, unlocked, locked")
    if test == "owner_load":
        loads = [e[0] for e in expect["events"] if e[1] == "mode" and e[3] == "load"]
        for load in loads[1:]:
            first = next((row for row in writes if row[1] >= load), None)
            if first is None:
                problems.append(f"no write after the load at sample {load}")
                continue
            jump = hz(first[6] - first[8])
            print(f"owner_load: first write after the load at {load} is {jump:+.4f} Hz from the NCO, "
                  f"rate {first[7]} (NCO {first[9]})")
    if test == "track_limits":
        problems += limit_checks(expect, writes, status)
    if "doppler" in expect:
        problems += doppler_checks(out, expect, stats, writes, status)
    if "entry" in expect:
        problems += entry_checks(out, expect, stats, writes, status)
    if test.startswith("agc"):
        agc_rows = read_rows(out / "agc.txt", 21)
        powers = []
        for row in read_rows(out / "sums.txt", 7)[-8:]:
            powers.append(track.agc_detector(row[4], row[5], row[3]) / 256.0)
        print(f"{test}: carrier power after the AGC over the last sums {min(powers):.2f} to "
              f"{max(powers):.2f} (target {cfg['agc_target'] / 256:.2f}), {len(agc_rows)} sets")
        if test == "agc_freeze":
            frozen = [row[2] for row in agc_rows if row[3]]
            if len(set(frozen)) > 1:
                problems.append("the gain moved while frozen")
    return problems


# Time after each handover in which the carrier is still well inside the limits
LIMIT_CLEAR_SAMPLES = 20_000


def limit_checks(expect, writes, status):
    problems = []
    for number, phase in enumerate(expect["phases"]):
        low, high, load, end = phase["limit_lo"], phase["limit_hi"], phase["load"], phase["end"]
        side = high if phase["side"] == "hi" else low
        name = f"phase {number} ({hz(low) / 1e6:+.1f} to {hz(high) / 1e6:+.1f} MHz)"
        ours = [row for row in writes if load <= row[1] < end]
        stray = [row for row in writes if phase["begin"] <= row[1] < load]
        pulses = [row for row in status if row[5] and load <= row[1] < end]
        outside = [row for row in ours if not low <= row[6] <= high]
        pinned = [row for row in ours if row[6] == side]
        early = load + LIMIT_CLEAR_SAMPLES
        print(f"track_limits {name}: {len(ours)} writes, {len(pinned)} at the "
              f"{'upper' if phase['side'] == 'hi' else 'lower'} limit, {len(pulses)} integrator_sat "
              f"pulses, last write {hz(ours[-1][6]) if ours else float('nan'):+.2f} Hz "
              f"rate {ours[-1][7] if ours else 0}")
        if not ours:
            problems.append(f"{name}: no writes")
            continue
        if stray:
            problems.append(f"{name}: {len(stray)} writes while the loop was off")
        for row in outside[:MAX_SHOWN]:
            problems.append(f"{name}: write at sample {row[1]} is {row[6]}, outside [{low}, {high}]")
        if not pinned:
            problems.append(f"{name}: no write reached the {phase['side']} limit")
        if not pulses:
            problems.append(f"{name}: integrator_sat never pulsed")
        if any(row[1] < early for row in pulses) or any(row[1] < early for row in pinned):
            problems.append(f"{name}: limited within {LIMIT_CLEAR_SAMPLES} samples of the handover, "
                            f"while the carrier was still 200 Hz or more inside")
        # with no proportional term the write is nu itself, and a limited nu clears the rate
        if phase["mode"] == track.TRK_FLL:
            moving = [row for row in pinned if row[7] != 0]
            if moving:
                problems.append(f"{name}: {len(moving)} writes at the limit with a nonzero rate, "
                                f"first at sample {moving[0][1]} rate {moving[0][7]}")
    return problems


# The mean of the loop phase error is taken as if sums 0.1 s apart were independent
CORRELATION_SUMS = 100

# phase_error is Q1.15 of pi, so a quarter turn is 2^14
QUARTER_TURN_Q15 = 1 << 14


def read_phase_sums(out):
    path = out / "phase_sums.txt"
    if not path.exists():
        raise Failure(f"missing {path.name}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 3:
            raise Failure(f"{path.name}:{number}: {len(words)} fields, expected 3")
        rows.append((int(words[0]), int(words[1]), float(words[2])))
    return rows


def slips(phase_sums, start):
    """Slips of the unwrapped phase error per sum from the first sum ending at or after start."""
    counted = [mean for sample, _, mean in phase_sums if sample >= start]
    if not counted:
        return None, 0
    turns = [round(mean) for mean in counted]
    return sum(1 for a, b in zip(turns, turns[1:]) if a != b), len(counted)


def handover_end(status, pll_start):
    done = next((row[1] for row in status if row[3] and row[1] >= pll_start), None)
    return done


def doppler_checks(out, expect, stats, writes, status):
    plan = expect["doppler"]
    test = expect["test"]
    problems = []
    hold_from = plan["hold_from"]

    # lock, and no unlock once locked
    locked_rows = [row for row in status if row[4] and row[1] >= plan["pll_start"]]
    first_lock = locked_rows[0][1] if locked_rows else None
    drops = []
    if first_lock is not None:
        drops = [row for row in status if row[1] > first_lock and not row[4]]
    print(f"{test}: PLL from sample {plan['pll_start']}, pll_locked first at "
          f"{first_lock}, {len(drops)} status rows unlocked after that")
    if first_lock is None:
        problems.append("pll_locked never set in PLL mode")
    elif not plan["step"] and first_lock > hold_from:
        problems.append(f"pll_locked first set at sample {first_lock}, after {hold_from}")
    if drops:
        problems.append(f"pll_locked cleared at sample {drops[0][1]} after locking")

    # rate step inside the handover
    if plan["step"]:
        handover_rows = [row for row in status if row[3] and row[1] >= plan["pll_start"]]
        done = handover_rows[0][1] if handover_rows else None
        print(f"{test}: rate step at sample {hold_from}, handover_done at {done}")
        if done is None or not plan["pll_start"] < hold_from < done:
            problems.append(f"the rate step at sample {hold_from} is not inside the handover "
                            f"(PLL from {plan['pll_start']}, handover_done at {done})")

    # cycle slips from the end of the handover, on the unwrapped error per sum
    end = handover_end(status, plan["pll_start"])
    if end is None:
        problems.append("handover_done never set, so no slip count")
    else:
        phase_sums = read_phase_sums(out)
        count, sums = slips(phase_sums, end)
        whole, _ = slips(phase_sums, plan["pll_start"])
        print(f"{test}: {count} slips over {sums} sums from the end of the handover at sample {end} "
              f"({whole} from the PLL start), slip criterion of the design "
              f"{plan['criterion_turn']:.3f} turn (below 0.25)")
        if count is None or count != 0:
            problems.append(f"{count} cycle slips after the end of the handover at sample {end}")

    # peak phase error from the hold start, from the carrier and NCO phases of the testbench
    if stats["count"] <= 0:
        problems.append("no phase error measured after the hold start")
    peak = stats["peak"]
    print(f"{test}: peak |phase error| {peak:.4f} rad from sample {hold_from} "
          f"(limit {plan['slip_limit_rad']:.4f} rad), RMS {math.sqrt(stats['mean_square']):.4f} rad")
    if not peak < plan["slip_limit_rad"]:
        problems.append(f"peak phase error {peak:.4f} rad after sample {hold_from}, "
                        f"limit {plan['slip_limit_rad']:.4f} rad")

    # the discriminator's own phase error from the first lock on
    watch_from = min(hold_from, first_lock) if first_lock is not None else hold_from
    late = [row for row in status if row[1] >= watch_from]
    worst = max((abs(row[7]) for row in late), default=None)
    print(f"{test}: largest |status phase_error| after sample {watch_from}: {worst} "
          f"(limit {QUARTER_TURN_Q15})")
    if worst is None:
        problems.append(f"no status after sample {watch_from}")
    elif worst >= QUARTER_TURN_Q15:
        problems.append(f"status phase_error reached {worst} after sample {watch_from}")

    # written rate against the carrier's
    tail = [row[7] for row in writes[-plan["rate_writes"]:]]
    if len(tail) < plan["rate_writes"]:
        problems.append(f"only {len(tail)} writes for the rate check")
    else:
        mean_rate = sum(tail) / len(tail)
        want = plan["rate_word"]
        allowed = plan["rate_tolerance"] * abs(want)
        print(f"{test}: mean written rate over the last {len(tail)} writes {mean_rate:.1f} "
              f"(carrier {want}, {plan['rate_hz_s']:.0f} Hz/s, allowed +/- {allowed:.0f})")
        if abs(mean_rate - want) > allowed:
            problems.append(f"mean written rate {mean_rate:.1f} differs from the carrier's {want} "
                            f"by more than {allowed:.0f}")
        if int(stats["carrier_rate"]) != want:
            problems.append(f"carrier rate {int(stats['carrier_rate'])} at the end, stimulus {want}")
    return problems


def coefficient_value(word):
    """Decoded register value m * 2^-s."""
    word &= 0xFFFFFFFF
    return track.wrap(word >> 6, 26) * 2.0 ** -(word & 63)


def entry_checks(out, expect, stats, writes, status):
    """PLL entered from the FLL without a load, at a given handover length."""
    cfg = expect["cfg"]
    plan = expect["entry"]
    test = expect["test"]
    problems = []
    pll_start = plan["pll_start"]
    k = cfg["pll_sum_log2"]
    fll_writes = [row for row in writes if row[1] < pll_start]
    pll_writes = [row for row in writes if row[1] >= pll_start]
    if not fll_writes or not pll_writes:
        return [f"{len(fll_writes)} FLL and {len(pll_writes)} PLL writes"]

    # the rate the FLL leaves, and the first PLL write
    sums = read_rows(out / "sums.txt", 7)
    first_sum = next((row for row in sums if row[1] >= pll_start + (1 << k) - 1), None)
    if first_sum is None:
        return ["no PLL sum"]
    z, _ = track.angle(first_sum[4], first_sum[5])
    last_fll, first_pll = fll_writes[-1], pll_writes[0]
    left_hz_s = track.rate_word_to_hz_s(last_fll[7])
    carried = last_fll[6] + last_fll[7] * cfg["ratio"] * (1 << k)
    step = first_pll[6] - carried
    want_step = track.coefficient(cfg["pll_c1"], z) + track.coefficient(cfg["pll_c2"], z)
    print(f"{test}: the FLL left {left_hz_s:+.2f} Hz/s (carrier {plan['rate_hz_s']:+.1f} Hz/s), "
          f"first PLL write {hz(step):+.4f} Hz from the FLL's ramp (terms of its sum "
          f"{hz(want_step):+.4f} Hz), rate {track.rate_word_to_hz_s(first_pll[7]):+.2f} Hz/s")
    if step != want_step:
        problems.append(f"first PLL write is {step} from the frequency the FLL ramp reached, "
                        f"not the PLL terms {want_step}")
    if cfg["pll_third_order"]:
        # rho carries over with its fraction, so the written rate is within one LSB
        want_rate = last_fll[7] + track.coefficient(cfg["pll_c3"], z) / 65536.0
        if abs(first_pll[7] - want_rate) > 1.0:
            problems.append(f"first PLL rate {first_pll[7]}, not the FLL's {last_fll[7]} "
                            f"plus the rate term ({want_rate:.1f})")
    else:
        moving = [row for row in pll_writes if row[7] != 0]
        print(f"{test}: {len(moving)} of {len(pll_writes)} second-order PLL writes with a nonzero rate")
        if moving:
            problems.append(f"{len(moving)} second-order PLL writes carry a rate, first at sample "
                            f"{moving[0][1]} rate {moving[0][7]}")

    # lock held from the settle point
    settle = plan["settle_from"]
    locked = [row for row in status if row[4] and row[1] >= pll_start]
    first_lock = locked[0][1] if locked else None
    drops = [row for row in status if first_lock is not None and row[1] > first_lock and not row[4]]
    print(f"{test}: PLL from sample {pll_start}, pll_locked first at {first_lock}, "
          f"{len(drops)} unlocked status rows after that")
    if first_lock is None or first_lock > settle:
        problems.append(f"pll_locked not set by sample {settle} (first at {first_lock})")
    if drops:
        problems.append(f"pll_locked cleared at sample {drops[0][1]} after locking")

    # slips from the end of the handover, or from the settle point while it lasts
    end = handover_end(status, pll_start)
    start = end if end is not None else settle
    phase_sums = read_phase_sums(out)
    count, counted = slips(phase_sums, start)
    print(f"{test}: {count} slips over {counted} sums from sample {start} "
          f"({'end of the handover' if end is not None else 'settle point, handover still on'})")
    if count is None or count != 0:
        problems.append(f"{count} cycle slips from sample {start}")

    # static phase error r / wn^2, which is r T / c2 with the register's c2
    tail = [mean for sample, mode, mean in phase_sums if sample >= settle and mode == track.TRK_PLL]
    if not tail:
        return problems + ["no PLL sums after the settle point"]
    mean = float(sum(tail)) / len(tail) - round(tail[0])
    c2 = coefficient_value(cfg["pll_c2"]) * (track.F_ADC / 2**24)
    period = (1 << k) / plan["loop_rate"]
    want = 0.0 if cfg["pll_third_order"] else plan["rate_hz_s"] * period / c2
    spread = statistics.pstdev(tail) * math.sqrt(CORRELATION_SUMS / len(tail))
    allowed = plan["static_tolerance"] * abs(want) + plan["static_floor_turn"] + 4.0 * spread
    print(f"{test}: mean phase error {mean:+.5f} turn over {len(tail)} sums from sample {settle}, "
          f"expected {want:+.5f} turn (allowed +/- {allowed:.5f})")
    if abs(mean - want) > allowed:
        problems.append(f"mean phase error {mean:+.5f} turn, expected {want:+.5f} +/- {allowed:.5f}")
    return problems


def phase_noise(out, expect):
    stats = read_stats(out / "phase_stats.txt")
    if stats["count"] <= 0:
        raise Failure("no phase error samples measured")
    variance_ratio = stats["mean_square"] / expect["theory"]
    rms_ratio = math.sqrt(variance_ratio)
    rms_deg = math.degrees(math.sqrt(stats["mean_square"]))
    theory_deg = math.degrees(math.sqrt(expect["theory"]))
    print(f"RESULT {expect['test']}: C/N0 {expect['cn0']} dB-Hz, loop rate "
          f"{expect['design']['loop_rate']:.0f} SPS, PLL order {2 + expect['cfg']['pll_third_order']}, "
          f"M = {1 << expect['cfg']['pll_sum_log2']}, "
          f"Bn T = {expect['bn_t']:.4f}, {int(stats['count'])} loop samples measured, "
          f"RMS {rms_deg:.3f} deg against theory {theory_deg:.3f} deg, "
          f"RMS ratio {rms_ratio:.3f} (target 1 +/- {RMS_TOLERANCE}), "
          f"variance ratio {variance_ratio:.3f}, "
          f"expected statistical spread of the variance ratio +/- {expect['spread']:.3f}, "
          f"mean {math.degrees(stats['mean']):+.3f} deg")
    if abs(rms_ratio - 1.0) > RMS_TOLERANCE:
        return [f"RMS ratio {rms_ratio:.3f} outside 1 +/- {RMS_TOLERANCE} "
                f"(variance ratio {variance_ratio:.3f})"]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    expect = json.loads((out / "expect.json").read_text())
    try:
        if opts.test.startswith(("pn_", "pn3_")):
            problems = replay(out, expect) + phase_noise(out, expect)
        else:
            problems = replay(out, expect)
            problems += outcome(out, expect)
    except Failure as problem:
        print(f"{opts.test}: {problem}")
        return 1
    for line in problems:
        print(line)
    print(f"{opts.test}: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
