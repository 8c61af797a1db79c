#!/usr/bin/env python3
"""Compares what a top-level run observed over APB and on the stream with the model."""

import argparse
import bisect
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from mbt_model import records as record_model  # noqa: E402
from mbt_model import regs  # noqa: E402
from mbt_model import signals  # noqa: E402
from mbt_model import top  # noqa: E402

MEAS, EVENT, STATUS = 1, 2, 3


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_stream(path):
    """Records per reset epoch, as dicts of decoded fields."""
    epochs = [[]]
    beats = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            try:
                if words[0] == "R":
                    if beats:
                        epochs[-1].append({"cut": True, "cycle": beats[0][0], "beats": len(beats)})
                    beats = []
                    epochs.append([])
                elif words[0] == "B":
                    beats.append((int(words[1]), int(words[3], 16)))
                    if words[2] == "1":
                        epochs[-1].append(decode(beats))
                        beats = []
                else:
                    raise ValueError(words[0])
            except (IndexError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}") from error
    if beats:
        raise SystemExit(f"{path}: stream ends inside a record")
    return epochs


def decode(beats):
    cycle = beats[0][0]
    words = [b for _, b in beats]
    h = words[0]
    r = {
        "cut": False, "cycle": cycle, "words": words,
        "type": h >> 60, "beats": (h >> 56) & 15, "sequence": (h >> 40) & 0xFFFF,
        "state": (h >> 32) & 7, "pps_reject": (h >> 26) & 1, "time_late": (h >> 25) & 1,
        "meas_sat": (h >> 24) & 1, "sat": (h >> 16) & 0xFF, "dropped": h & 0xFFFF,
    }
    if len(words) > 1:
        t = words[1]
        r.update(seconds=t >> 32, free=(t >> 31) & 1, ticks=t & ((1 << 30) - 1))
    if len(words) > 2:
        b = words[2]
        if r["type"] == MEAS:
            r.update(active=b >> 60, last_index=(b >> 44) & 0xFFFF, power=signed(b, 16) / 256.0,
                     channels={})
            for w in words[3:]:
                r["channels"][w >> 62] = (signed(w, 16) / 256.0, signed(w >> 16, 16) * 180.0 / 32768)
        elif r["type"] == EVENT:
            r["source"] = b >> 62
            if r["source"] == 1:
                r.update(src=(b >> 3) & 7, dst=b & 7)
            else:
                r.update(event=(b >> 59) & 7, sweep=(b >> 43) & 0xFFFF, peak=(b >> 33) & 0x3FF,
                         freq=signed(words[3], 64) if len(words) > 3 else None)
        elif r["type"] == STATUS:
            r.update(nco_freq=signed(b, 64), frozen=(words[4] >> 3) & 1 if len(words) > 4 else None)
    return r


def check_structure(epochs):
    """Rules every record obeys, whatever the test."""
    failures = []
    for e, epoch in enumerate(epochs):
        whole = [r for r in epoch if not r["cut"]]
        cut = [i for i, r in enumerate(epoch) if r["cut"]]
        if cut and cut != [len(epoch) - 1]:
            failures.append(f"epoch {e}: a record cut other than by the reset")
        for i, r in enumerate(whole):
            if r["sequence"] != i & 0xFFFF:
                failures.append(f"epoch {e}: record {i} has sequence {r['sequence']}")
            if len(r["words"]) != r["beats"]:
                failures.append(f"epoch {e}: record {i} has {len(r['words'])} beats, header says {r['beats']}")
                continue
            if r["type"] == MEAS:
                mask = r["active"]
                wanted = [k for k in (1, 2, 3) if mask >> k & 1]
                if not mask & 1 or sorted(r["channels"]) != wanted or r["beats"] != 3 + len(wanted):
                    failures.append(f"epoch {e}: measurement record {i} active {mask:x} "
                                    f"channels {sorted(r['channels'])}")
                if [w >> 62 for w in r["words"][3:]] != wanted:
                    failures.append(f"epoch {e}: measurement record {i} channels out of order")
            elif r["type"] == EVENT:
                if r["source"] == 1 and (r["beats"] != 3 or r["state"] != r["dst"]):
                    failures.append(f"epoch {e}: transition record {i} beats {r['beats']} "
                                    f"state {r['state']} to {r['dst']}")
                if r["source"] == 2 and (r["beats"] != 4 or r["event"] == 0):
                    failures.append(f"epoch {e}: acquisition record {i} beats {r['beats']} event {r['event']}")
                if r["source"] not in (1, 2):
                    failures.append(f"epoch {e}: event record {i} source {r['source']}")
        # transitions chain from IDLE, and time never steps back without a load
        previous = 0
        for r in whole:
            if r["type"] == EVENT and r["source"] == 1:
                if r["src"] != previous:
                    failures.append(f"epoch {e}: transition from {r['src']} after one to {previous}")
                previous = r["dst"]
    return failures


def transitions(epoch):
    return [(r["src"], r["dst"]) for r in epoch
            if not r["cut"] and r["type"] == EVENT and r["source"] == 1]


def meas_records(epoch):
    return [r for r in epoch if not r["cut"] and r["type"] == MEAS]


def check_spacing(expected, records, restarts=()):
    """Consecutive measurement records one interval apart in sets and in time."""
    failures = []
    dump = expected["dump_length"]
    spacing = expected["meas_spacing_ticks"]
    for a, b in zip(records, records[1:]):
        if any(a["cycle"] < c < b["cycle"] for c in restarts):
            continue
        if (b["last_index"] - a["last_index"]) & 0xFFFF != dump & 0xFFFF:
            failures.append(f"measurement records {a['sequence']} and {b['sequence']}: set index "
                            f"{a['last_index']} then {b['last_index']}, expected {dump} apart")
        if a["seconds"] == b["seconds"] and b["ticks"] - a["ticks"] != spacing:
            failures.append(f"measurement records {a['sequence']} and {b['sequence']}: "
                            f"{b['ticks'] - a['ticks']} clocks apart, expected {spacing}")
        if b["time_late"] or a["time_late"]:
            failures.append(f"measurement record {b['sequence']} has TIME_LATE")
    return failures


def check_acquisition(expected, epoch):
    """Candidate before every VERIFY entry, verified line before every FLL entry."""
    failures = []
    bin_units = expected["bin_hz"] * top.FREQ_UNITS_PER_HZ
    last_acq = None
    for r in epoch:
        if r["cut"] or r["type"] != EVENT:
            continue
        if r["source"] == 2:
            if r["state"] not in (1, 2, 6):
                failures.append(f"acquisition event {r['event']} in state {r['state']}")
            last_acq = r
            continue
        if (r["src"], r["dst"]) in ((1, 2), (6, 2)):
            if last_acq is None or last_acq["event"] != 1:
                failures.append(f"VERIFY entered at record {r['sequence']} without a candidate record")
        if (r["src"], r["dst"]) == (2, 3):
            if last_acq is None or last_acq["event"] != 2:
                failures.append(f"FLL entered at record {r['sequence']} without a verified record")
            else:
                error = (last_acq["freq"] - expected["carrier_freq"]) / bin_units
                print(f"verified record {error:+.3f} bins from the carrier")
                if abs(error) > expected["acq_tolerance_bins"]:
                    failures.append(f"verified record {error:+.3f} bins off, limit 0.5")
        last_acq = None if r["dst"] not in (1, 2, 6) else last_acq
    return failures


def check_levels(expected, epoch, locked_cycle):
    """Channel-0 power and relative amplitude and phase in lock."""
    failures = []
    start = locked_cycle + 2 * expected["meas_spacing_ticks"]
    later = [r["cycle"] for r in epoch if not r["cut"] and r["type"] == EVENT and r["source"] == 1
             and r["cycle"] > locked_cycle]
    stop = min(later) if later else float("inf")
    used = [r for r in meas_records(epoch) if start < r["cycle"] < stop and r["state"] == 4]
    if len(used) < expected["meas_records"] - 2:
        failures.append(f"{len(used)} measurement records in lock, expected at least "
                        f"{expected['meas_records'] - 2}")
    for r in used:
        error = r["power"] - expected["power_db"]
        print(f"record {r['sequence']}: power {r['power']:+.4f} dB, model {expected['power_db']:+.4f}")
        if abs(error) > expected["power_tolerance_db"]:
            failures.append(f"record {r['sequence']}: power {error:+.4f} dB off the model")
        if r["active"] != expected["active"] | 1:
            failures.append(f"record {r['sequence']}: active {r['active']:x}")
        for k, (gain_db, phase_deg) in enumerate(expected["channels"], 1):
            if not expected["active"] >> k & 1:
                continue
            rel_db, rel_deg = r["channels"].get(k, (None, None))
            if rel_db is None:
                failures.append(f"record {r['sequence']}: no channel {k}")
                continue
            db_error = rel_db - gain_db
            deg_error = (rel_deg - phase_deg + 180.0) % 360.0 - 180.0
            print(f"  channel {k}: {rel_db:+.4f} dB {rel_deg:+.3f} deg, "
                  f"errors {db_error:+.4f} dB {deg_error:+.3f} deg")
            if abs(db_error) > expected["rel_tolerance_db"]:
                failures.append(f"record {r['sequence']} channel {k}: {db_error:+.4f} dB off")
            if abs(deg_error) > expected["rel_tolerance_deg"]:
                failures.append(f"record {r['sequence']} channel {k}: {deg_error:+.3f} deg off")
    return failures


def read_marks(path):
    """Other observed lines, by kind: lists of (cycle, words)."""
    marks = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                marks.setdefault(words[1], []).append((int(words[0]), words[2:]))
    return marks


def read_observed(path):
    states = []
    acq = []
    nco = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) < 2:
                continue
            kind = words[1]
            try:
                if kind == "state":
                    states.append(words[2])
                elif kind == "acq":
                    acq.append((int(words[2]), int(words[3], 16), int(words[4], 16)))
                elif kind == "nco":
                    nco.setdefault(words[2], []).append((int(words[3]), int(words[4])))
            except (IndexError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}") from error
    return states, acq, nco


def check_lock(expected, states, acq, nco):
    failures = []
    wanted = expected["states"][1:]
    if states != wanted:
        failures.append(f"state sequence {states}, expected {wanted}")

    carrier = expected["carrier_freq"]
    bin_units = expected["bin_hz"] * top.FREQ_UNITS_PER_HZ
    if not acq:
        failures.append("no acquisition result was read")
    else:
        freq, peak, _ = acq[0]
        event = (peak >> 12) & 7
        error_bins = (freq - carrier) / bin_units
        print(f"verified line {error_bins:+.3f} bins from the carrier, event {event}")
        if event != 2:
            failures.append(f"last acquisition event {event} at handover, expected 2 (verified)")
        if abs(error_bins) > expected["acq_tolerance_bins"]:
            failures.append(f"verified line {error_bins:+.3f} bins off, limit 0.5")

    readings = nco.get("lock", [])
    if len(readings) != expected["nco_reads"]:
        failures.append(f"{len(readings)} NCO readings in lock, expected {expected['nco_reads']}")
        return failures
    tolerance = expected["freq_tolerance_hz"]
    errors = []
    for freq, rate in readings:
        error_hz = (freq - carrier) / top.FREQ_UNITS_PER_HZ
        errors.append(error_hz)
        print(f"NCO in lock {error_hz:+.2f} Hz from the carrier, rate {rate}")
        if abs(error_hz) > tolerance:
            failures.append(f"NCO {error_hz:+.2f} Hz from the carrier, tolerance {tolerance:.1f} Hz")
        if rate != 0:
            failures.append(f"NCO rate {rate} in lock, expected 0 (no Doppler, first-order FLL)")
    mean = sum(errors) / len(errors)
    print(f"mean {mean:+.2f} Hz, tolerance {expected['mean_tolerance_hz']:.1f} Hz "
          f"(written-frequency jitter {expected['jitter_hz']:.1f} Hz RMS)")
    if abs(mean) > expected["mean_tolerance_hz"]:
        failures.append(f"mean NCO error {mean:+.2f} Hz, tolerance {expected['mean_tolerance_hz']:.1f} Hz")
    return failures


def check_pps(out, marks, epochs):
    """TIME reads against the time model, fitted over two fixed latencies."""
    failures = []
    released = max((c for c, w in marks.get("reset", []) if w[:1] == ["released"]), default=None)
    reads = [tuple(int(w) for w in words) for _, words in marks.get("time", [])]
    edges = [int(words[0]) for _, words in marks.get("pps", [])]
    if released is None or not reads or not edges:
        return ["missing time reads, PPS edges or the reset mark"]
    last = max(c for c, *_ in reads)
    found = None
    for sync in range(0, 7):
        edge_clocks = {e + sync - released for e in edges}
        model = record_model.Timestamp()
        seen = {}
        wanted = {c - released for c, *_ in reads}
        for m in range(last - released + 12):
            for lag in range(0, 12):
                if m + lag in wanted:
                    seen[(m + lag, lag)] = model.time()
            model.step(m in edge_clocks, False, m == 0, 1000, 30_000, 300)
        for lag in range(0, 12):
            got = [(c - released, s, t, f) for c, s, t, f in reads]
            if all(seen.get((m, lag)) == (s, t, bool(f)) for m, s, t, f in got):
                found = (sync, lag)
                break
        if found:
            break
    if not found:
        model_view = "no synchronizer and read latency make every TIME read match the model"
        failures.append(model_view)
    else:
        print(f"{len(reads)} TIME reads match the model (edge latency {found[0]}, read latency {found[1]})")

    status = [r for r in epochs[-1] if not r["cut"] and r["type"] == STATUS]
    times = [(r["seconds"], r["ticks"]) for r in status]
    if times != sorted(times) or len(set(times)) != len(times):
        failures.append("status record times not strictly increasing")
    rejects = [r["sequence"] for r in status if r["pps_reject"]]
    free = [r["sequence"] for r in status if r["free"]]
    print(f"{len(status)} status records, PPS_REJECT on {rejects}, FREE_RUNNING on {free}")
    if len(rejects) != 1:
        failures.append(f"PPS_REJECT on records {rejects}, expected exactly one")
    if not free or not any(r["seconds"] >= 1000 for r in status if r["free"]):
        failures.append("no free-running record after the missing PPS")
    if not all(r["seconds"] >= 1000 for r in status if r["ticks"] and r["cycle"] > edges[0] + 50):
        failures.append("seconds load of 1000 not applied at the first edge")
    return failures


def check_held_pps(marks):
    """TIME reads after a release with pps_i high, against the time model.

    The edge latency and the read latency are fitted as in check_pps. Only
    the level of pps_i is taken from the run, so the model decides which
    clocks are edges.
    """
    released = max((c for c, w in marks.get("reset", []) if w[:1] == ["released"]), default=None)
    levels = sorted((c, int(w[0])) for c, w in marks.get("pps_level", []))
    if released is None or not levels:
        return ["missing pps_i levels or the reset mark"]
    reads = [tuple(int(w) for w in words) for _, words in marks.get("time", [])]
    reads = [r for r in reads if r[0] > released]
    if not reads:
        return ["no TIME read after the release"]
    cycles = [c for c, _ in levels]
    period = regs.BY_NAME["PPS_PERIOD"].reset
    window = regs.BY_NAME["PPS_WINDOW"].reset
    last = max(r[0] for r in reads) - released
    got = [(c - released, s, t, bool(f)) for c, s, t, f in reads]

    def level_at(clock):
        index = bisect.bisect_right(cycles, clock) - 1
        return levels[index][1] if index >= 0 else 0

    for sync in range(0, 7):
        model = record_model.Timestamp()
        edges = record_model.PpsEdge()
        seen = {}
        accepted = 0
        for m in range(last + 12):
            for lag in range(0, 12):
                seen[(m + lag, lag)] = model.time()
            edge = edges.step(level_at(released + m - sync))
            accepted += model.step(edge, False, False, 0, period, window) == "accept"
        for lag in range(0, 12):
            if all(seen.get((m, lag)) == (s, t, f) for m, s, t, f in got):
                print(f"{len(reads)} TIME reads after the release match the model, which accepts "
                      f"{accepted} edges (edge latency {sync}, read latency {lag})")
                return [] if accepted == 1 else [f"model accepts {accepted} edges, test wants one"]
    first = got[:4]
    return [f"no edge and read latency make the TIME reads after the release match the model "
            f"(first reads {first})"]


def check_agc_limits(expected, marks, epoch):
    """AGC sets and status records of each SEARCH visit against the model's loaded gain."""
    from mbt_model import track
    failures = []
    enables = {int(w[0]): c for c, w in marks.get("agc_enable", [])}
    requests = {int(w[0]): c for c, w in marks.get("agc_request", [])}
    disables = {int(w[0]): c for c, w in marks.get("agc_disable", [])}
    sets = marks.get("agc_set", [])
    status = [r for r in epoch if not r["cut"] and r["type"] == STATUS]
    for index in range(expected["cases"]):
        if index not in enables or index not in disables or index not in requests:
            failures.append(f"case {index}: missing marks")
            continue
        word = expected[f"cfg{index}"]
        agc = track.Agc({"agc_gain_init": word & 0xFFFF, "agc_gain_max": word >> 16})
        agc.reset()
        # a set that enters in the clock of the load may still use the old gain
        visit = [w for c, w in sets if enables[index] + 20 < c < disables[index]]
        wrong = []
        for words in visit:
            lanes = [int(v) for v in words[1:]]
            limited_any = False
            for c in range(len(lanes) // 4):
                x_re, x_im, y_re, y_im = lanes[4 * c:4 * c + 4]
                want_re, limited_re = agc.apply(x_re)
                want_im, limited_im = agc.apply(x_im)
                limited_any |= limited_re or limited_im
                if (y_re, y_im) != (want_re, want_im):
                    wrong.append(f"channel {c} ({x_re}, {x_im}) gave ({y_re}, {y_im}), "
                                 f"model ({want_re}, {want_im})")
            if int(words[0]) != int(limited_any):
                wrong.append(f"set flag {words[0]}, model {int(limited_any)}")
        saturated = sum(int(w[0]) for w in visit)
        live = sum(any(int(v) for v in w[1:]) for w in visit)
        print(f"case {index}: {len(visit)} sets at gain {agc.gain}, {live} with a nonzero lane, "
              f"{saturated} saturated, {len(wrong)} mismatches")
        if live < 3:
            failures.append(f"case {index}: only {live} AGC sets with a nonzero lane")
        if expected[f"flags{index}"] and saturated < live:
            failures.append(f"case {index}: {live - saturated} of {live} sets not saturated")
        failures += [f"case {index}: {text}" for text in wrong[:8]]
        record = next((r for r in status if r["cycle"] > requests[index]), None)
        if record is None or len(record["words"]) < 5:
            failures.append(f"case {index}: no status record after the request")
            continue
        gain = signed(record["words"][3] >> 16, 16)
        print(f"case {index}: status record gain {gain}, frozen {record['frozen']}")
        if gain != agc.gain or record["frozen"] != 1:
            failures.append(f"case {index}: status record gain {gain} frozen {record['frozen']}, "
                            f"model {agc.gain} frozen 1")
    return failures


def check_backpressure(marks, epochs):
    failures = []
    records = [r for r in epochs[-1] if not r["cut"]]
    requests = int(marks["requests"][-1][1][0])
    level = int(marks["fifo_level"][-1][1][0])
    dropped = sum(r["dropped"] for r in records)
    kinds = {r["type"] for r in records}
    print(f"{requests} requests, {len(records)} records, {dropped} reported dropped, level {level}")
    if kinds != {STATUS}:
        failures.append(f"record types {kinds} with only status records enabled")
    if len(records) + dropped != requests:
        failures.append(f"{len(records)} records and {dropped} drops for {requests} requests")
    # The transmitter holds three beats: two in its prefetch buffer and one in
    # the stream register (records specification, FIFO and throughput)
    if level + 3 != 5 * (len(records) - 1):
        failures.append(f"FIFO_LEVEL {level} with {len(records) - 1} records admitted, "
                        "expected five beats each less the three in the transmitter")
    if not dropped:
        failures.append("nothing was dropped")
    for r in records:
        if r["nco_freq"] != 0 or r["frozen"] != 1:
            failures.append(f"status record {r['sequence']}: NCO {r['nco_freq']} frozen {r['frozen']}")
    return failures


def check_reset_flight(epochs):
    failures = []
    if len(epochs) < 2:
        return [f"{len(epochs)} reset epochs in the stream log"]
    before = epochs[-2]
    after = [r for r in epochs[-1] if not r["cut"]]
    if not before or not before[-1]["cut"]:
        failures.append("no record was cut by the reset")
    if len(after) < 2 or any(r["type"] != STATUS for r in after):
        failures.append(f"{len(after)} records after the reset, expected two status records")
    elif after[0]["dropped"] or after[-1]["seconds"] != 1 or after[-1]["free"]:
        failures.append(f"after the reset: dropped {after[0]['dropped']}, "
                        f"time {after[-1]['seconds']} s free {after[-1]['free']}")
    return failures


def nco_port(marks, label):
    """NCO frequency error in Hz against the ADC model's carrier, and rate in Hz/s."""
    for _, words in marks.get("ncoport", []):
        if words[0] == label:
            freq, rate, carrier = int(words[1]), int(words[2]), float(words[3])
            return freq / top.FREQ_UNITS_PER_HZ - carrier, rate / top.RATE_UNITS_PER_HZ_S
    return None


def track_readings(marks):
    """(cycle, error Hz, NCO rate Hz/s, carrier rate Hz/s) at every logged update."""
    rows = []
    for cycle, words in marks.get("track", []):
        freq, rate, carrier, carrier_rate = int(words[0]), int(words[1]), float(words[2]), float(words[3])
        rows.append((cycle, freq / top.FREQ_UNITS_PER_HZ - carrier, rate / top.RATE_UNITS_PER_HZ_S,
                     carrier_rate))
    return rows


def check_third_order(expected, marks):
    """NCO rate against the carrier's over the window after the loop has settled."""
    failures = []
    start = [c for c, _ in marks.get("rate_window", [])]
    end = [c for c, _ in marks.get("window_end", [])]
    if not start or not end:
        return ["the test did not reach the rate window after the step"]
    rows = [r for r in track_readings(marks) if start[0] < r[0] <= end[0]]
    if len(rows) < expected["window_updates"] - 1:
        return [f"{len(rows)} NCO readings in the rate window, expected {expected['window_updates']}"]
    rate_errors = [r[2] - r[3] for r in rows]
    worst_rate = max(abs(e) for e in rate_errors)
    worst_freq = max(abs(r[1]) for r in rows)
    print(f"{len(rows)} readings from {expected['settle_updates']} updates after the step: "
          f"mean rate error {np.mean(rate_errors):+.1f} Hz/s, worst {worst_rate:.1f} Hz/s "
          f"(model noise {expected['rate_noise_hz_s']:.1f} Hz/s RMS), worst frequency error {worst_freq:.2f} Hz")
    if worst_rate > expected["rate_tolerance_hz_s"]:
        failures.append(f"NCO rate {worst_rate:.1f} Hz/s off the carrier's, "
                        f"tolerance {expected['rate_tolerance_hz_s']:.0f}")
    if worst_freq > expected["lock_freq_tolerance_hz"]:
        failures.append(f"NCO {worst_freq:.2f} Hz off the carrier after the step")
    return failures


def check_ramp_limit(expected, marks):
    """The NCO follows the carrier past the search edge while below FMAX."""
    failures = []
    locked = [c for c, w in marks.get("ncoport", []) if w[0] == "lock_first"]
    limit = [c for c, w in marks.get("ncoport", []) if w[0] == "before_limit"]
    if not locked or not limit:
        return ["the ramp never reached the limit in lock"]
    edge = expected["edge_mhz"] * 1e-3
    rows = []
    for cycle, words in marks.get("track", []):
        if locked[0] + 10 * expected["update_clocks"] < cycle <= limit[0]:
            rows.append((float(words[2]), int(words[0]) / top.FREQ_UNITS_PER_HZ - float(words[2])))
    beyond = [r for r in rows if r[0] > edge + 100.0]
    worst = max((abs(e) for _, e in rows), default=float("inf"))
    print(f"{len(rows)} readings in lock, {len(beyond)} beyond the search edge, worst error {worst:.2f} Hz "
          f"(lock-in range {expected['track_tolerance_hz']:.1f} Hz)")
    if len(beyond) < 5:
        failures.append(f"only {len(beyond)} tracked readings beyond the search edge")
    if worst > expected["track_tolerance_hz"]:
        failures.append(f"NCO {worst:.2f} Hz off the ramp before the limit")
    clamps = marks.get("clamp", [])
    print(f"{len(clamps)} NCO clamps, the first at cycle {clamps[0][0] if clamps else None}")
    return failures


def check_agc(expected, marks, epoch):
    """Exact copy channel, crosspolar ratio and channel-0 power at the faded C/N0."""
    failures = []
    copy = expected["copy_channel"]
    for r in meas_records(epoch):
        rel = r["channels"].get(copy)
        if rel is None or rel[0] != 0.0 or rel[1] != 0.0:
            failures.append(f"record {r['sequence']}: copy of channel 0 reads {rel}")
            break
    locked = [c for c, _ in marks.get("locked", [])]
    fade = [c for c, _ in marks.get("fade", [])]
    settled = [c for c, _ in marks.get("settled", [])]
    end = [c for c, _ in marks.get("end", [])]
    if not locked or not fade or not settled or not end:
        return failures + ["the test did not reach the settled measurement"]
    # channel 0 at the full C/N0, where the AGC gain was read
    strong = [r for r in meas_records(epoch) if locked[0] < r["cycle"] < fade[0]]
    if not strong:
        failures.append("no record between lock and the fade")
    else:
        ratio = np.mean([10 ** ((r["power"] - expected["high_power_db"]) / 10.0) for r in strong])
        tolerance = expected["high_power_tolerance"] / np.sqrt(len(strong))
        print(f"channel 0 before the fade: mean power {ratio:.4f} of the model's over {len(strong)} "
              f"records, tolerance {tolerance:.4f}")
        if abs(ratio - 1.0) > tolerance:
            failures.append(f"channel-0 power {10 * np.log10(ratio):+.3f} dB off the model before the fade")
    for r in meas_records(epoch):
        if settled[0] + expected["fade_guard_clocks"] < r["cycle"] < end[0] and (r["sat"] or r["meas_sat"]):
            failures.append(f"record {r['sequence']}: saturation {r['sat']:02x} {r['meas_sat']}")
    # every record that holds only faded samples, while the gain climbs and after
    used = [r for r in meas_records(epoch) if fade[0] + expected["fade_guard_clocks"] < r["cycle"] < end[0]]
    if len(used) < expected["meas_records_low"]:
        failures.append(f"{len(used)} records after the fade, expected {expected['meas_records_low']}")
        if not used:
            return failures
    ratio = np.mean([10 ** ((r["power"] - expected["low_power_db"]) / 10.0) for r in used])
    print(f"channel 0: mean power {ratio:.3f} of the carrier's, model {expected['power_mean_ratio']:.3f} "
          f"+/- {expected['power_mean_tolerance']:.3f}")
    if abs(ratio - expected["power_mean_ratio"]) > expected["power_mean_tolerance"]:
        failures.append(f"channel-0 power {ratio:.3f} of the carrier's, model "
                        f"{expected['power_mean_ratio']:.3f} +/- {expected['power_mean_tolerance']:.3f}")
    cross = np.mean([10 ** (-(r["channels"][1][0] - expected["cross_db"]) / 10.0) for r in used])
    print(f"channel 1: mean inverse ratio {cross:.3f}, model {expected['power_mean_ratio']:.3f}")
    if abs(cross - expected["power_mean_ratio"]) > expected["power_mean_tolerance"]:
        failures.append(f"crosspolar ratio {cross:.3f} of the model's 30 dB, expected "
                        f"{expected['power_mean_ratio']:.3f} +/- {expected['power_mean_tolerance']:.3f}")
    phase = np.degrees(np.angle(np.mean([np.exp(1j * np.radians(r["channels"][1][1] - expected["cross_deg"]))
                                         for r in used])))
    print(f"channel 1: mean phase error {phase:+.2f} deg, tolerance {expected['phase_tolerance_deg']:.1f}")
    if abs(phase) > expected["phase_tolerance_deg"]:
        failures.append(f"crosspolar phase {phase:+.2f} deg off")
    return failures


def check_record_flags(expected, marks, epoch):
    """Set flags of the records in lock: the AGC's alone, from channel 1."""
    failures = []
    end = [c for c, _ in marks.get("end", [])]
    used = [r for r in meas_records(epoch) if r["state"] == 4 and (not end or r["cycle"] < end[0])]
    print(f"{len(used)} measurement records in PLL")
    if not used:
        return ["no measurement record in PLL"]
    for r in used:
        if r["sat"] != expected["record_sat"]:
            failures.append(f"record {r['sequence']}: set flags {r['sat']:02x}, "
                            f"expected {expected['record_sat']:02x}")
    return failures


def check_commit_records(expected, marks, epoch):
    """Mask and set count of the two measurement records after each timed COMMIT."""
    failures = []
    records = meas_records(epoch)
    labels = {words[0] for _, words in marks.get("commit", [])}
    for label in expected["commit_outcomes"]:
        if label not in labels:
            failures.append(f"{label}: the commit was never made")
    for cycle, words in marks.get("commit", []):
        wanted = expected["commit_outcomes"].get(words[0])
        if wanted is None:
            continue
        later = [i for i, r in enumerate(records) if r["cycle"] > cycle]
        if len(later) < len(wanted) or (later[0] == 0 and not wanted[0][2]):
            failures.append(f"{words[0]}: no records around the commit")
            continue
        first = later[0]
        for k, (mask, sets, flushed) in enumerate(wanted):
            record = records[first + k]
            # reset and flush restart the set index at 0
            if flushed:
                counted = record["last_index"] + 1
            else:
                counted = (record["last_index"] - records[first + k - 1]["last_index"]) & 0xFFFF
            print(f"{words[0]} record {k}: active {record['active']:x}, {counted} sets "
                  f"(model {mask:x}, {sets}{', from index 0' if flushed else ''})")
            if record["active"] != mask or counted != sets:
                failures.append(f"{words[0]}: record {k} after the commit has active "
                                f"{record['active']:x} and {counted} sets, model {mask:x} and {sets}")
    return failures


def check_synth(test, expected, marks, epoch):
    """Frequencies read at the NCO port against the carrier, and the stop rule."""
    failures = []
    for label in ("lock_first", "lock_again", "lock_after_search", "lock_after_step"):
        reading = nco_port(marks, label)
        if reading is None:
            continue
        print(f"NCO at {label}: {reading[0]:+.2f} Hz from the carrier, rate {reading[1]:+.1f} Hz/s")
        if abs(reading[0]) > expected["lock_freq_tolerance_hz"]:
            failures.append(f"NCO {reading[0]:+.2f} Hz from the carrier at {label}, "
                            f"tolerance {expected['lock_freq_tolerance_hz']:.1f} Hz")
    narrow = nco_port(marks, "narrow")
    if narrow is not None:
        print(f"narrow search from {narrow[0]:+.2f} Hz off the carrier, rate {narrow[1]:+.1f} Hz/s")
        if abs(narrow[0]) > expected["hold_freq_tolerance_hz"]:
            failures.append(f"narrow search starts {narrow[0]:+.2f} Hz off the held carrier")
    drifted = nco_port(marks, "drifted")
    if drifted is not None:
        print(f"carrier {-drifted[0]:+.1f} Hz from the held NCO when it returns")
        if abs(drifted[0]) < 1000.0:
            failures.append(f"carrier only {-drifted[0]:+.1f} Hz from the held NCO, no drift beyond it")
    if "rate_tolerance_hz_s" in expected:
        failures += check_third_order(expected, marks)
    if "track_tolerance_hz" in expected:
        failures += check_ramp_limit(expected, marks)
    if "copy_channel" in expected:
        failures += check_agc(expected, marks, epoch)
    stops = [c for c, _ in marks.get("stop", [])]
    if stops:
        idle = [r["cycle"] for r in epoch if not r["cut"] and r["type"] == EVENT and r["source"] == 1
                and r["dst"] == 0 and r["cycle"] >= stops[0]]
        if not idle:
            failures.append("no transition record to IDLE after the stop")
        else:
            stop = idle[0]
            early = [r for r in meas_records(epoch)
                     if stop + 200 < r["cycle"] < stop + expected["dump_clocks"] - 1000]
            late = [r for r in epoch if not r["cut"] and r["cycle"] > stop + 200
                    and r["type"] == EVENT]
            print(f"stop at {stop}, {len(meas_records(epoch))} measurement records in all")
            if early:
                failures.append(f"measurement record {early[0]['sequence']} "
                                f"{early[0]['cycle'] - stop} clocks after the stop holds older samples")
            if late:
                failures.append(f"event record {late[0]['sequence']} after the stop")
            if any(r["state"] != 0 for r in epoch if not r["cut"] and r["cycle"] > stop + 200):
                failures.append("a record after the stop shows a state other than IDLE")
    return failures


def check_estimate(expected, marks):
    """Holdover estimate in lock against the carrier and the held-rate bound of the holdover page."""
    label = "locked" if expected["estimate_label"] == "locked" else "fade"
    readings = [words for _, words in marks.get("estimate", []) if words[0] == label]
    if not readings:
        return [f"no holdover estimate read at {label}"]
    freq, rate, carrier = int(readings[0][1]), int(readings[0][2]), float(readings[0][3])
    error_hz = freq / top.FREQ_UNITS_PER_HZ - carrier
    rate_hz_s = rate / top.RATE_UNITS_PER_HZ_S
    bound = expected["hold_rate_bound_hz_s"]
    print(f"holdover estimate at {label}: {error_hz:+.3f} Hz from the carrier, rate {rate_hz_s:+.2f} Hz/s, "
          f"bound {bound:.1f} Hz/s")
    failures = []
    if abs(error_hz) > expected["hold_freq_tolerance_hz"]:
        failures.append(f"holdover estimate {error_hz:+.3f} Hz off the carrier")
    if abs(rate_hz_s) > bound:
        failures.append(f"held rate {rate_hz_s:+.2f} Hz/s, bound {bound:.1f} Hz/s")
    return failures


def check_silence(expected, marks, epoch):
    """Before the carrier: sweep-end records alone, counting up, and no state but SEARCH."""
    failures = []
    back = [c for c, _ in marks.get("return", [])]
    if not back:
        return ["the carrier never came on"]
    silent = [r for r in epoch if not r["cut"] and r["type"] == EVENT and r["cycle"] < back[0]]
    moves = [(r["src"], r["dst"]) for r in silent if r["source"] == 1]
    ends = [r for r in silent if r["source"] == 2]
    if moves != [(0, 1)]:
        failures.append(f"transitions {moves} in silence, expected only IDLE to SEARCH")
    if len(ends) < expected["silent_sweeps"]:
        failures.append(f"{len(ends)} acquisition records in silence, expected at least "
                        f"{expected['silent_sweeps']} sweep ends")
    for number, r in enumerate(ends, 1):
        if r["event"] != expected["sweep_end_event"] or r["peak"] != 0 or r["sweep"] != number:
            failures.append(f"acquisition record {r['sequence']} in silence: event {r['event']} "
                            f"peak bin {r['peak']} sweep {r['sweep']}, expected a sweep end {number}")
    print(f"{len(ends)} sweep ends in silence")
    return failures


def check_reacq(expected, marks):
    """Held NCO after a loss in PLL, and the length of a timed-out FLL visit."""
    failures = []
    held = nco_port(marks, "held")
    if "limit_freq" in expected:
        if held is None:
            failures.append("no NCO reading after the holdover load")
        else:
            bound = expected["hold_rate_bound_hz_s"]
            print(f"held NCO {held[0]:+.2f} Hz from the carrier, rate {held[1]:+.1f} Hz/s, "
                  f"bound {bound:.1f} Hz/s")
            if abs(held[0]) > expected["hold_freq_tolerance_hz"]:
                failures.append(f"held NCO {held[0]:+.2f} Hz off the carrier")
            if abs(held[1]) > bound:
                failures.append(f"held rate {held[1]:+.1f} Hz/s, bound {bound:.1f} Hz/s")
    if "fll_timeout" in expected:
        visits = [[int(w) for w in words] for _, words in marks.get("visit", [])]
        ends = [v for v in visits if v[0] == 3 and v[1] == 1]
        if len(ends) != 1:
            failures.append(f"{len(ends)} FLL visits ending in SEARCH, expected 1")
        else:
            updates = ends[0][4]
            print(f"FLL visit of {ends[0][2]} clocks and {updates} updates")
            if updates != expected["fll_timeout"]:
                failures.append(f"FLL left after {updates} updates, FLL_TIMEOUT "
                                f"{expected['fll_timeout']}")
    return failures


def check_passes(path, seed):
    """Every pass of the ADC model against the model's draw from the test seed."""
    failures = []
    if not path.exists():
        return [f"no pass log {path.name} from the ADC model"]
    draws = None
    count = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            try:
                if words[0] == "seed":
                    if int(words[1]) != seed:
                        failures.append(f"ADC model seeded with {words[1]}, test seed {seed}")
                    draws = signals.NoisePasses(int(words[1]))
                elif words[0] == "plain":
                    draws = None
                elif words[0] == "pass":
                    start, length, offset, negate = (int(w) for w in words[1:5])
                    wanted = draws.draw(length) if draws else (0, 0)
                    if (offset, negate) != wanted:
                        failures.append(f"pass from sample {start}: offset {offset} sign {negate}, "
                                        f"model {wanted[0]} sign {wanted[1]}")
                    count += 1
                else:
                    raise ValueError(words[0])
            except (IndexError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}") from error
    if count == 0:
        failures.append("the ADC model started no pass")
    print(f"{count} passes of the ADC model match the model's draws")
    return failures[:10]


def check_records(opts, out, epochs):
    failures = check_structure(epochs)
    marks = read_marks(out / "observed.txt")
    expected_path = out / "expect.json"
    expected = json.loads(expected_path.read_text(encoding="ascii")) if expected_path.exists() else {}
    epoch = epochs[-1]
    test = opts.test
    if "transitions" in expected:
        wanted = [tuple(t) for t in expected["transitions"]]
        seen = transitions(epochs[0] if test == "stream_records" else epoch)
        print(f"transition records {seen}")
        if expected.get("transitions_prefix"):
            seen = seen[:len(wanted)]
        if expected.get("rejections_allowed"):
            # candidates in noise that verification rejects leave SEARCH as it was
            kept = []
            for move in seen:
                if move == (2, 1) and kept and kept[-1] == (1, 2):
                    kept.pop()
                else:
                    kept.append(move)
            seen = kept
        if seen != wanted:
            failures.append(f"transition records {seen}, model {wanted}")
    if "carrier_freq" in expected:
        failures += check_acquisition(expected, epoch)
    if "meas_spacing_ticks" in expected:
        restarts = [c for c, _ in marks.get("restart", [])]
        # Entry to IDLE restarts the measurement interval too (control specification)
        restarts += [r["cycle"] for r in epoch if not r["cut"] and r["type"] == EVENT
                     and r["source"] == 1 and r["dst"] == 0]
        meas = meas_records(epochs[0] if test == "stream_records" else epoch)
        print(f"{len(meas)} measurement records")
        if not meas:
            failures.append("no measurement record")
        failures += check_spacing(expected, meas, restarts)
    if expected.get("meas_records"):
        failures += check_levels(expected, epoch, marks["locked"][0][0])
    if test == "seq_commit_pll":
        commit = marks["restart"][0][0]
        after = [r for r in meas_records(epoch) if r["cycle"] > commit]
        before = [r for r in meas_records(epoch) if r["cycle"] < commit]
        if not after or not before:
            failures.append("no measurement record on both sides of the restart commit")
        else:
            # The interval in progress is dropped, so the first record after the
            # restart closes a whole interval that began at the restart
            gap = after[0]["cycle"] - commit
            print(f"first measurement record {gap} clocks after the restart")
            if gap < expected["meas_spacing_ticks"]:
                failures.append(f"interval across the restart not dropped ({gap} clocks)")
    if test == "seq_holdover":
        freq, rate = (int(w) for w in marks["nco"][-1][1][1:3]) if "nco" in marks else (None, None)
        if freq is None:
            failures.append("no NCO reading in HOLDOVER")
        else:
            error_hz = (freq - expected["carrier_freq"]) / top.FREQ_UNITS_PER_HZ
            rate_hz_s = rate / top.RATE_UNITS_PER_HZ_S
            print(f"held NCO {error_hz:+.2f} Hz from the carrier, rate {rate_hz_s:+.1f} Hz/s")
            if abs(error_hz) > expected["hold_freq_tolerance_hz"]:
                failures.append(f"held NCO {error_hz:+.2f} Hz off")
            if abs(rate_hz_s) > expected["hold_rate_tolerance_hz_s"]:
                failures.append(f"held rate {rate_hz_s:+.1f} Hz/s")
    if "carrier_uhz" in expected:
        failures += check_synth(test, expected, marks, epoch)
    if "record_sat" in expected:
        failures += check_record_flags(expected, marks, epoch)
    if "commit_outcomes" in expected:
        failures += check_commit_records(expected, marks, epoch)
    if opts.test in top.REACQ_SCENARIOS:
        failures += check_reacq(expected, marks)
    if "estimate_label" in expected:
        failures += check_estimate(expected, marks)
    if "silent_sweeps" in expected:
        failures += check_silence(expected, marks, epoch)
    if test == "rec_pps_time":
        failures += check_pps(out, marks, epochs)
    if test == "rec_backpressure":
        failures += check_backpressure(marks, epochs)
    if test in ("agc_gain_floor", "agc_gain_ceiling"):
        failures += check_agc_limits(expected, marks, epoch)
    if test.startswith("reset_pps_held"):
        failures += check_held_pps(marks)
    if test == "rec_reset_flight":
        failures += check_reset_flight(epochs)
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)

    epochs = read_stream(out / "records.txt")
    failures = check_records(opts, out, epochs)
    failures += check_passes(out / "adc_passes.txt", opts.seed)
    print(f"{sum(len(e) for e in epochs)} records in {len(epochs)} reset epochs")
    if opts.test.startswith("main_"):
        expected = json.loads((out / "expect.json").read_text(encoding="ascii"))
        states, acq, nco = read_observed(out / "observed.txt")
        if opts.test == "main_enable_abort":
            failures += [] if nco.get("abort") else ["no NCO reading after the abort"]
        else:
            failures += check_lock(expected, states, acq, nco)
    for failure in failures:
        print(f"ERROR: {failure}")
    print("check passed" if not failures else f"{len(failures)} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
