#!/usr/bin/env python3
"""Rebuilds the expected records and time from the logged inputs and checks the stream."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import records as model  # noqa: E402

import admission  # noqa: E402

MAX_SHOWN = 12
REJECT_BIT = 1 << 26
AMBIGUOUS = 200


def read_inputs(path):
    events = defaultdict(list)
    resets = []
    for line in path.read_text().splitlines():
        words = line.split()
        cycle, kind, values = int(words[0]), words[1], [int(w) for w in words[2:]]
        if kind == "reset":
            resets.append((cycle, values[0]))
        else:
            events[cycle].append((kind, values))
    return events, resets


def read_records(path, resets):
    """Whole packets; beats cut off by a reset are dropped with their record."""
    cuts = sorted(c for c, level in resets if level == 0)
    records = []
    beats = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "R":
            continue
        if words[0] == "B":
            words = words[1:]
        cycle, last, data = words
        if beats and any(beats[-1][0] < c <= int(cycle) for c in cuts):
            beats = []
        beats.append((int(cycle), int(data, 16)))
        if last == "1":
            records.append(beats)
            beats = []
    return records, beats


def trigger_fields(kind, v):
    if kind == "acq":
        return {"event": v[0], "sweep_count": v[1], "peak_bin": v[2], "frac_bin": v[3],
                "peak_log2": v[4], "freq": v[5]}
    if kind == "meas":
        return {"active": v[0], "last_index": v[1], "power_db": v[2], "rel_db": v[3:6],
                "rel_phase": v[6:9], "flags": v[9], "sat": v[10]}
    return {"nco_freq": v[0], "nco_rate": v[1], "agc_gain": v[2], "cn0": v[3],
            "lock_metric": v[4], "phase_error": v[5], "agc_frozen": v[6], "pll_locked": v[7],
            "handover_done": v[8], "fll_converged": v[9]}


def simulate(events, start, stop, config):
    """Model from the clock after reset to stop; returns entries, pulses and times."""
    clock = model.Timestamp()
    builder = model.Builder()
    pulses = {}
    times = {}
    state = 0
    for cycle in range(start, stop):
        edge = rearm = load = False
        seconds = 0
        set_index = None
        triggers = {}
        for kind, values in events.get(cycle, ()):
            if kind == "config":
                config[:] = values
            elif kind == "edge":
                edge = True
            elif kind == "rearm":
                rearm = True
            elif kind == "load":
                load, seconds = True, values[0]
            elif kind == "set":
                set_index = values[0]
            elif kind == "state":
                state = values[0]
            else:
                triggers[kind] = trigger_fields(kind, values)
        now = clock.time()
        times[cycle] = now
        builder.clock(cycle, now, config[0], state, set_index, triggers)
        outcome = clock.step(edge, rearm, load, seconds, config[1], config[2])
        if outcome:
            pulses[cycle + 1] = outcome
    return builder.entries, pulses, times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    try:
        events, resets = read_inputs(out / "inputs.txt")
        records, partial = read_records(out / "beats.txt", resets)
        outputs = [line.split() for line in (out / "outputs.txt").read_text().splitlines()]
    except (OSError, ValueError) as error:
        print(f"ERROR: {error}")
        return 1

    errors = 0

    def fail(text):
        nonlocal errors
        errors += 1
        if errors <= MAX_SHOWN:
            print("ERROR:", text)

    last_cycle = max(list(events) + [r[-1][0] for r in records] + [0]) + 1
    epochs = []
    for k, (cycle, level) in enumerate(resets):
        if level == 1:
            stop = next((c for c, v in resets[k + 1:] if v == 0), last_cycle)
            epochs.append((cycle, stop))
    if not epochs:
        print("ERROR: no reset release in the log")
        return 1

    load_cycles = [c for c, items in events.items() if any(k == "load" for k, _ in items)]
    config = [0, 0, 0]
    headers = []
    totals = {"records": 0, "dropped": 0, "late": 0, "reject": 0, "free": 0, "missing": 0,
              "rejected": 0}
    exact = args.test.startswith("drop_")
    kept = []
    for number, (start, stop) in enumerate(epochs):
        entries, pulses, times = simulate(events, start, stop, config)
        final = number == len(epochs) - 1
        stream = [r for r in records if start <= r[0][0] < stop]
        kept.append((start, stop, entries, stream))

        # stream records against the model, in order
        position = 0
        sequence = 0
        previous_trigger = start
        rejects = sorted(c - 1 for c, o in pulses.items() if "reject" in o)
        reported = []
        skipped = []
        for index, record in enumerate(stream):
            data = [d for _, d in record]
            header = data[0]
            if (header >> 40) & 0xFFFF != sequence:
                fail(f"epoch {number} record {index}: sequence {(header >> 40) & 0xFFFF}, "
                     f"expected {sequence}")
            match = None
            for j in range(position, len(entries)):
                entry = entries[j]
                want = model.record(entry["kind"], entry["fields"], entry["state"], entry["time"],
                                    entry["late"], sequence, 0, False)
                if len(want) == len(data) and all(
                        (w ^ d) & ~(REJECT_BIT | 0xFFFF if k == 0 else 0) == 0
                        for k, (w, d) in enumerate(zip(want, data))):
                    match = j
                    break
            if match is None:
                entry = entries[position] if position < len(entries) else None
                fail(f"epoch {number} record {index} at cycle {record[0][0]} matches no triggered "
                     f"record; next expected {entry and entry['kind']} at "
                     f"{entry and entry['cycle']}: got {[hex(d) for d in data]}")
                break
            trigger = entries[match]["cycle"]
            headers.append((record[0][0], trigger, len(data)))
            reported.append(header & 0xFFFF)
            skipped.append(match - position)
            want_reject = any(previous_trigger < r <= trigger for r in rejects)
            unclear = any(previous_trigger <= r <= previous_trigger + AMBIGUOUS
                          or trigger <= r <= trigger + AMBIGUOUS for r in rejects)
            if not unclear and bool(header & REJECT_BIT) != want_reject:
                fail(f"epoch {number} record {index}: PPS_REJECT {bool(header & REJECT_BIT)}, "
                     f"expected {want_reject}")
            totals["records"] += 1
            totals["dropped"] += match - position
            totals["late"] += entries[match]["late"]
            totals["reject"] += bool(header & REJECT_BIT)
            totals["free"] += (data[1] >> 31) & 1
            position = match + 1
            previous_trigger = trigger
            sequence = (sequence + 1) & 0xFFFF
        trailing = len(entries) - position if final else 0

        # A trigger dropped at the queue is reported on the next admission, which can be up to
        # three records ahead of the place it would have had in the stream. A record refused by
        # the FIFO is reported on the very next record. Triggers after the last record on the
        # stream count as missing after it, since records that were queued ahead of them may
        # have reported them.
        total_reported = total_skipped = 0
        cumulative_skipped = []
        for count in skipped + [trailing]:
            total_skipped += count
            cumulative_skipped.append(total_skipped)
        saturated = model.DROP_MAX in reported
        if saturated and not exact:
            fail(f"epoch {number}: DROPPED saturated in a test without the drop model")
        elif saturated:
            # the sums no longer add up, and the drop model checks every header instead
            print(f"epoch {number}: DROPPED saturated, drop totals not compared")
        else:
            for index, count in enumerate(reported):
                total_reported += count
                ahead = cumulative_skipped[min(index + 3, len(cumulative_skipped) - 1)]
                if not cumulative_skipped[index] <= total_reported <= ahead:
                    fail(f"epoch {number} record {index}: {total_reported} drops reported so "
                         f"far, {cumulative_skipped[index]} records missing before it")
            if final and total_reported != total_skipped:
                fail(f"{total_reported} drops reported, {total_skipped} records missing, "
                     f"{trailing} of them after the last record")

        # pulses and sampled time
        seen = defaultdict(set)
        previous_time = None
        for words in outputs:
            cycle = int(words[0])
            if not start <= cycle < stop:
                continue
            if words[1] == "pulses":
                for name, bit in zip(("accept", "reject", "missing", "drop"), words[2:6]):
                    if bit == "1":
                        seen[name].add(cycle)
            elif words[1] == "time" and cycle in times:
                got = (int(words[2]), int(words[3]), words[4] == "1")
                loaded = any(start <= c < cycle for c in load_cycles)
                if previous_time and got[:2] <= previous_time[:2] and not loaded:
                    fail(f"time at cycle {cycle} {got} not after {previous_time}")
                previous_time = got
                if got != times[cycle]:
                    fail(f"time at cycle {cycle}: {got}, model {times[cycle]}")
        for name in ("accept", "reject", "missing"):
            want = {c for c, o in pulses.items() if name in o and c < stop}
            if want != seen[name]:
                fail(f"epoch {number}: {name} pulses at {sorted(seen[name])[:6]}, "
                     f"model {sorted(want)[:6]}")
        totals["missing"] += len(seen["missing"])
        totals["rejected"] += len(seen["reject"])

        # record_drop_o follows every clock with a drop, so there is a pulse exactly when
        # something was dropped and never more pulses than drops
        if final and not saturated:
            if total_skipped == 0 and seen["drop"]:
                fail(f"epoch {number}: record_drop_o high at {sorted(seen['drop'])[:6]} with "
                     f"nothing dropped")
            if total_skipped and not seen["drop"]:
                fail(f"epoch {number}: {total_skipped} records dropped, record_drop_o never high")
            if len(seen["drop"]) > total_skipped:
                fail(f"epoch {number}: record_drop_o high in {len(seen['drop'])} clocks, "
                     f"{total_skipped} records dropped")
        kept[-1] += (seen["drop"],)

    if partial and len(epochs) == 1:
        fail("stream ended inside a record")

    # Drop tests: every header and every record_drop_o clock against the clock-by-clock model
    cases = None
    if exact:
        if len(kept) != 1:
            fail(f"drop test with {len(kept)} resets")
        else:
            start, stop, entries, stream, drops = kept[0]
            levels = [(int(w[0]), int(w[2])) for w in outputs if w[1] == "ready"]
            report, problems, cases = admission.check(entries, levels, start, stop, stream, drops)
            for line in report:
                print(line)
            for problem in problems:
                fail(problem)
    print(f"{len(epochs)} resets, {totals['records']} records matched, {totals['dropped']} "
          f"dropped and reported, {totals['late']} with TIME_LATE, {totals['free']} free-running, "
          f"{totals['reject']} with PPS_REJECT, {totals['missing']} missing and "
          f"{totals['rejected']} rejected edges")

    # Stream rate: every window opened by a mark and closed by the next one
    beat_cycles = [cycle for record in records for cycle, _ in record]
    marks = [(int(words[0]), words[2]) for words in outputs if words[1] == "mark"]
    drains = 0
    for (begin, name), (finish, _) in zip(marks, marks[1:]):
        if name != "drain":
            continue
        inside = [c for c in beat_cycles if begin <= c < finish]
        gaps = [(a, b) for a, b in zip(inside, inside[1:]) if b != a + 1]
        span = inside[-1] - inside[0] + 1 if inside else 0
        print(f"STREAM drain from cycle {begin}: {len(inside)} beats in {span} clocks "
              f"with TREADY high, {len(inside) / max(span, 1):.3f} beats per clock")
        if len(inside) < 60:
            fail(f"drain from cycle {begin} carried only {len(inside)} beats")
        if gaps:
            fail(f"drain from cycle {begin}: {len(gaps)} clocks without a beat while TREADY was "
                 f"high and records were waiting, first after the beat of cycle {gaps[0][0]}")
        drains += 1

    # Latency of a lone record: one clock into the builder, one into the queue, one for
    # admission, n writes, two reads
    singles = 0
    for (begin, name), (finish, _) in zip(marks, marks[1:]):
        if name != "single":
            continue
        for header, trigger, beats in headers:
            if begin <= trigger < finish:
                singles += 1
                if header - trigger != beats + 5:
                    fail(f"record of {beats} beats triggered in cycle {trigger} has its header on "
                         f"the stream in cycle {header}, {header - trigger} clocks later, "
                         f"expected {beats + 5}")
        print(f"STREAM latency: {singles} lone records checked against n + 5 clocks")
        if singles < 20:
            fail(f"only {singles} lone records in the latency window")

    # With TREADY high all the time a record's beats are all committed before its header
    # leaves, so even while later records are written it gets a beat at least every other clock
    for (begin, name), (finish, _) in zip(marks, marks[1:]):
        if name != "live":
            continue
        inside = [[c for c, _ in record] for record in records if begin <= record[0][0] < finish]
        widest = max((b - a for beats in inside for a, b in zip(beats, beats[1:])), default=0)
        slow = [beats[0] for beats in inside if any(b - a > 2 for a, b in zip(beats, beats[1:]))]
        print(f"STREAM live from cycle {begin}: {len(inside)} records, widest gap inside a record "
              f"{widest} clocks")
        if len(inside) < 100:
            fail(f"live window from cycle {begin} carried only {len(inside)} records")
        if slow:
            fail(f"{len(slow)} records with more than one idle clock between beats while TREADY "
                 f"was high, first from cycle {slow[0]}")

    # what each test must have exercised
    needs = {
        "fifo_full": totals["dropped"] > 0,
        "pps_missing": totals["missing"] >= 5 and totals["free"] > 0,
        "pps_glitch": totals["rejected"] >= 2 and totals["reject"] > 0,
        "pps_late": totals["rejected"] >= 1,
        "reset_traffic": len(epochs) == 3,
        "stream_rate": drains == 3 and totals["dropped"] == 0,
    }
    for name in ("random_ready_1", "random_ready_2", "random_ready_3"):
        # the load is far below what the FIFO holds through the longest stall
        needs[name] = totals["records"] >= 1500 and totals["dropped"] == 0
    if cases is not None:
        raw = cases["raw_counts"]
        needs["drop_same_clock"] = cases["admission_clock"] >= 8 and cases["refusal_clock"] >= 8
        needs["drop_saturate"] = (all(n in raw for n in (65534, 65535, 65536))
                                  and raw[-1] > 70000 and cases["restarts"] >= 3)
        for name in ("drop_back_to_back_1", "drop_back_to_back_2"):
            needs[name] = (cases["back_to_back"] >= 40 and cases["clock_before"] >= 10
                           and cases["admission_clock"] >= 10 and cases["refusal_clock"] >= 10)
    elif exact:
        needs[args.test] = False
    if not needs.get(args.test, True):
        fail(f"{args.test} did not reach its case")
    if errors:
        print(f"FAILED: {errors} mismatches")
        return 1
    print("checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
