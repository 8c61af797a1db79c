#!/usr/bin/env python3
"""Checks demodulator bench results against the model's transmitted data and theory."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import tlm_design as td  # noqa: E402
from mbt_model import tlm_loopback as lb  # noqa: E402
from mbt_model import tlm_signal as ts  # noqa: E402
from mbt_model import tlm_theory as tt  # noqa: E402

TRACK = 4
STATE_NAMES = ("TLM_IDLE", "TLM_PULL_IN", "TLM_SWEEP", "TLM_LOCK", "TLM_TRACK", "TLM_HOLD")
FRAME = 256
MARKER_MATCH = 0.8
SEARCH = 3
# samples from a chain sample to the on-time instant it gives, besides the interpolator
MF_CENTRE = 32
ACQ_SYMBOLS = 5000
ACQ_SHARE = 0.95
LOSS_TARGET_DB = 0.5
ESN0_TOLERANCE_DB = 0.5
ESN0_BLOCK_TOLERANCE_DB = 1.0
# blocks that started before the AGC and the timing loop settled are left out
ESN0_SETTLE_SYMBOLS = 2048
TIMING_LIMIT = 0.05
TIMING_WINDOW = 128
# A timing step must be pulled in within the cold-start acquisition budget
PULLIN_SYMBOLS = 5000


class Failure(Exception):
    pass


def read_rows(path, width):
    if not path.exists():
        raise Failure(f"missing {path.name}")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != width:
            raise Failure(f"{path.name}:{number}: {len(words)} fields, expected {width}")
        rows.append(words)
    return rows


def read_pairs(path):
    if not path.exists():
        raise Failure(f"missing {path.name}")
    out = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            out[words[0]] = int(words[1])
    return out


class Run:
    def __init__(self, out):
        self.out = out
        self.expect = json.loads((out / "expect.json").read_text())
        self.settings = read_pairs(out / "settings.txt")
        self.bench = read_pairs(out / "bench.txt")
        self.bits = np.load(out / "bits.npy")
        self.modulation = self.expect["link"]["modulation"]
        self.order = ts.ORDER[self.modulation]
        self.sps = self.expect["samples_per_symbol"]
        self.events = [(int(a), b, int(c)) for a, b, c in read_rows(out / "events.txt", 3)]
        rows = read_rows(out / "symbols.txt", 4)
        self.symbol_sample = np.array([int(r[0]) for r in rows], dtype=np.int64)
        self.symbol_state = np.array([int(r[1]) for r in rows], dtype=np.int64)
        self.symbols = np.array([complex(int(r[2]), int(r[3])) for r in rows])
        self.states = [(int(r[0]), int(r[1]), int(r[2]), r[3], r[4])
                       for r in read_rows(out / "states.txt", 5)]
        self.status = np.array([[int(w) for w in r] for r in read_rows(out / "status.txt", 18)],
                               dtype=np.int64).reshape(-1, 18)
        self.esn0 = np.array([[int(w) for w in r] for r in read_rows(out / "esn0.txt", 3)],
                             dtype=np.int64).reshape(-1, 3)
        self.phase = [tuple(int(w) for w in r) for r in read_rows(out / "phase.txt", 4)]
        self.writes = read_rows(out / "writes.txt", 8)
        self.transmitted = ts.map_symbols(self.bits, self.modulation)
        self.lines = []

    def note(self, text):
        self.lines.append(text)
        print(text)

    def check_lock_status(self):
        """A confirmed lock is a lock, and LOCK goes to TRACK only on a confirmed lock."""
        if len(self.status) and np.any((self.status[:, 17] == 1) & (self.status[:, 6] == 0)):
            row = self.status[(self.status[:, 17] == 1) & (self.status[:, 6] == 0)][0]
            raise Failure(f"lock_confirmed without carrier_locked at sample {row[0]}")
        previous = None
        for sample, _, _, name, cause in self.states:
            if previous == "TLM_LOCK" and name == "TLM_TRACK":
                rows = self.status[self.status[:, 0] <= sample]
                if not len(rows) or not (rows[-1, 6] and rows[-1, 17] and rows[-1, 3]):
                    raise Failure(f"TRACK at sample {sample} without a confirmed lock and the handover")
            previous = name

    # -------------------------------------------------------------------------
    # bench's own NCO against the model
    # -------------------------------------------------------------------------
    def check_nco(self):
        cfg = self.settings
        loop = lb.Loopback(cfg["clocks_per_sample"], cfg["delay"], cfg.get("carrier_freq", 0),
                           cfg.get("carrier_rate", 0), cfg.get("carrier_phase", 0), cfg.get("nco_freq", 0),
                           cfg.get("nco_rate", 0))
        # host writes come ahead of their sample's phase, the others after it
        writes = {}
        host = {}
        for row in self.writes:
            write = lb.Write(int(row[3]), row[4] == "1", row[5] == "1", int(row[6]), int(row[7]))
            (host if row[2] == "host" else writes).setdefault(int(row[0]), []).append(write)
        events = {}
        for sample, kind, value in self.events:
            events.setdefault(sample, []).append((kind, value))
        logged = {row[0]: row for row in self.phase}
        self.carrier_at = {}
        if not logged:
            raise Failure("no phase samples logged")
        last = max(logged)
        compared = 0
        for index in range(last + 1):
            for kind, value in events.get(index, ()):
                if kind == "carrier_freq":
                    loop.carrier_freq = value
                elif kind == "carrier_rate":
                    loop.carrier_rate = value
                elif kind == "carrier_phase":
                    loop.carrier_phase = (loop.carrier_phase + value) & lb.MASK
            for write in host.get(index, ()):
                loop.write(write)
            if index in logged:
                row = logged[index]
                self.carrier_at[index] = loop.carrier_freq
                if row[1] != loop.phase() or lb.signed(row[2]) != loop.nco_freq or row[3] != loop.nco_rate:
                    raise Failure(f"sample {index}: bench NCO phase {row[1]}, freq {row[2]}, rate {row[3]}; "
                                  f"model {loop.phase()}, {loop.nco_freq}, {loop.nco_rate}")
                compared += 1
            for write in writes.get(index, ()):
                loop.write(write)
            loop.step()
        self.note(f"bench NCO matches the model at {compared} samples")

    # -------------------------------------------------------------------------
    # carrier frequency error from the phase trace, in Rs
    # -------------------------------------------------------------------------
    def frequency_error(self):
        """Carrier minus NCO frequency at each logged sample, in Rs."""
        samples = np.array([row[0] for row in self.phase], dtype=float)
        error = np.array([lb.signed(self.carrier_at[row[0]] - row[2]) for row in self.phase], dtype=float)
        return samples, error * self.settings["symbol_clocks"] / 2.0**64

    def segment_of(self, sample):
        for segment in reversed(self.expect["segments"]):
            if sample >= segment["first_sample"]:
                return segment
        return self.expect["segments"][0]

    # -------------------------------------------------------------------------
    # frames: marker search, rotation and alignment, bit errors
    # -------------------------------------------------------------------------
    def predicted_symbol(self, index):
        """Transmitted symbol expected at output index `index`, from its sample and the delays."""
        sample = self.symbol_sample[index]
        segment = self.segment_of(sample)
        latency = MF_CENTRE + 2 + (10 + 75 + 22) / self.settings["clocks_per_sample"]
        local = sample - segment["first_sample"] - latency
        time = segment["times_start"] + local * segment["times_step"]
        for jump_sample, amount in segment["jumps"]:
            if local >= jump_sample:
                time += amount
        return segment["first_symbol"] + int(round(time)), segment

    def derotate(self, values, rotation):
        return values * np.exp(-2j * np.pi * rotation / self.order)

    def decide(self, values):
        if self.modulation == ts.BPSK:
            return (values.real < 0).astype(np.int8)[:, None]
        return np.stack(((values.real < 0), (values.imag < 0)), axis=1).astype(np.int8)

    def frames(self):
        """One entry per transmitted frame whose marker falls inside the output."""
        if len(self.symbols) == 0:
            return []
        predicted = np.array([self.predicted_symbol(i)[0] for i in range(len(self.symbols))])
        found = []
        for segment in self.expect["segments"]:
            first = segment["first_symbol"]
            for start in range(first, first + segment["symbols"] - FRAME + 1, FRAME):
                candidates = np.nonzero(predicted >= start)[0]
                if len(candidates) == 0:
                    break
                base = candidates[0]
                best = None
                for shift in range(-SEARCH, SEARCH + 1):
                    i = base + shift
                    if i < 0 or i + FRAME > len(self.symbols):
                        continue
                    received = self.symbols[i:i + ts.SYNC_BITS]
                    expected = self.bits[start:start + ts.SYNC_BITS]
                    for rotation in range(self.order):
                        match = np.mean(self.decide(self.derotate(received, rotation)) == expected)
                        if best is None or match > best[0]:
                            best = (match, shift, rotation, i)
                if best is None:
                    continue
                match, shift, rotation, i = best
                entry = {"start": start, "index": i, "offset": i - start, "rotation": rotation,
                         "match": float(match), "found": match >= MARKER_MATCH,
                         "track": bool(np.all(self.symbol_state[i:i + FRAME] == TRACK)),
                         "sample": int(self.symbol_sample[i])}
                if entry["found"]:
                    payload = self.derotate(self.symbols[i + ts.SYNC_BITS:i + FRAME], rotation)
                    truth = self.bits[start + ts.SYNC_BITS:start + FRAME]
                    entry["errors"] = int(np.sum(self.decide(payload) != truth))
                    entry["bits"] = int(truth.size)
                found.append(entry)
        return found

    def slips(self, frames, after_sample=0):
        """Cycle and symbol slips between consecutive found frames in TRACK."""
        cycle = symbol = 0
        previous = None
        for frame in frames:
            if not (frame["found"] and frame["track"]) or frame["sample"] < after_sample:
                previous = None if not frame["track"] else previous
                continue
            if previous is not None:
                if frame["rotation"] != previous["rotation"]:
                    cycle += 1
                if frame["offset"] != previous["offset"]:
                    symbol += 1
            previous = frame
        return cycle, symbol

    def error_rate(self, frames):
        errors = sum(f["errors"] for f in frames if f["found"] and f["track"])
        bits = sum(f["bits"] for f in frames if f["found"] and f["track"])
        return errors, bits

    # -------------------------------------------------------------------------
    # state history
    # -------------------------------------------------------------------------
    def track_intervals(self):
        intervals = []
        start = None
        for sample, _cycle, _symbols, name, _cause in self.states:
            if name == "TLM_TRACK" and start is None:
                start = sample
            elif name != "TLM_TRACK" and start is not None:
                intervals.append((start, sample))
                start = None
        if start is not None:
            intervals.append((start, self.bench["samples"]))
        return intervals

    def lock_sample(self, after):
        """First sample at or after `after` where carrier_locked rises.

        A lock left from before a restart does not count, because the
        detector only unlocks after its dwell.
        """
        rows = self.status[self.status[:, 0] >= after]
        was = 1
        for row in rows:
            if row[6] == 1 and was == 0:
                return int(row[0])
            was = row[6]
        return None

    def symbols_between(self, first, last):
        return int(np.sum((self.symbol_sample >= first) & (self.symbol_sample < last)))

    def wrong_track(self, tolerance):
        """TRACK intervals whose frequency error exceeds `tolerance` Rs, in symbols."""
        samples, error = self.frequency_error()
        bad = []
        for first, last in self.track_intervals():
            inside = (samples >= first) & (samples < last)
            if not np.any(inside):
                continue
            worst = float(np.max(np.abs(error[inside])))
            if worst > tolerance:
                bad.append((first, last, worst))
        return bad


# -----------------------------------------------------------------------------
# tests
# -----------------------------------------------------------------------------

def check_ber(run):
    frames = run.frames()
    errors, bits = run.error_rate(frames)
    cycle, symbol = run.slips(frames)
    ebn0 = run.expect["ebn0_db"]
    if bits == 0:
        raise Failure("no bits counted in TRACK")
    rate = errors / bits
    loss, (low, high) = tt.loss_db(ebn0, errors, bits)
    run.note(f"Eb/N0 {ebn0:.2f} dB: {errors} errors in {bits} bits, BER {rate:.3e} "
             f"(theory {float(tt.ber(ebn0)):.3e}), loss {loss:.2f} dB (95% {low:.2f} to {high:.2f}), "
             f"{cycle} cycle slips, {symbol} symbol slips")
    lock_by = run.expect["spec"].get("lock_by")
    if lock_by is not None:
        locked = run.lock_sample(0)
        if locked is None or run.symbols_between(0, locked) > lock_by:
            raise Failure(f"no carrier lock within {lock_by} symbols")
        run.note(f"carrier lock after {run.symbols_between(0, locked)} symbols")
        bad = run.wrong_track(0.25 / run.order)
        if bad:
            raise Failure(f"TRACK at a wrong frequency: {bad}")
    if loss > LOSS_TARGET_DB:
        raise Failure(f"implementation loss {loss:.2f} dB above {LOSS_TARGET_DB} dB")
    if cycle or symbol:
        raise Failure("slips during TRACK")


def check_acq(run):
    acquired = 0
    segments = run.expect["segments"]
    lines = []
    for number, segment in enumerate(segments):
        first = segment["first_sample"]
        last = first + segment["samples"]
        locked = run.lock_sample(first)
        if locked is not None and locked >= last:
            locked = None
        symbols = run.symbols_between(first, locked) if locked is not None else None
        samples, error = run.frequency_error()
        ok = symbols is not None and symbols <= ACQ_SYMBOLS
        if ok:
            after = (samples >= locked) & (samples < last)
            residual = float(np.max(np.abs(error[after]))) if np.any(after) else 0.0
            if residual > 0.25 / run.order:
                ok = False
                lines.append(f"run {number}: locked {residual:.3f} Rs from the carrier")
        acquired += ok
        lines.append(f"run {number}: offset {segment['offset_rs']:+.4f} Rs, lock after "
                     f"{symbols if symbols is not None else 'no lock'} symbols")
    for line in lines:
        run.note(line)
    share = acquired / len(segments)
    run.note(f"{acquired} of {len(segments)} acquired within {ACQ_SYMBOLS} symbols")
    needed = math.ceil(ACQ_SHARE * len(segments)) if len(segments) >= 20 else len(segments)
    if acquired < needed:
        raise Failure(f"{acquired} of {len(segments)} acquired, {needed} needed ({share:.2f})")


def check_false(run):
    tolerance = 0.25 / run.order
    bad = run.wrong_track(tolerance)
    alarms = int(np.sum(np.diff(run.status[:, 7]) == 1)) if len(run.status) else 0
    run.note(f"band-edge alarms raised {alarms} times; TRACK intervals {run.track_intervals()}")
    if bad:
        for first, last, worst in bad:
            run.note(f"TRACK from sample {first} to {last} ({run.symbols_between(first, last)} symbols) "
                     f"with a frequency error up to {worst:.3f} Rs")
        raise Failure("TRACK at a wrong frequency")
    samples, error = run.frequency_error()
    final_state = run.bench["state"]
    final_error = float(np.mean(error[-32:]))
    run.note(f"final state {STATE_NAMES[final_state]}, final frequency error {final_error:+.4f} Rs")
    if final_state == TRACK and abs(final_error) > tolerance:
        raise Failure("ends in TRACK away from the carrier")


def check_track(run):
    frames = run.frames()
    intervals = run.track_intervals()
    if not intervals:
        raise Failure("never in TRACK")
    first = intervals[0][0]
    cycle, symbol = run.slips(frames, first)
    errors, bits = run.error_rate(frames)
    slips_flagged = int(np.sum(run.status[:, 8])) if len(run.status) else 0
    ebn0 = run.expect["ebn0_db"]
    rate = errors / bits if bits else float("nan")
    run.note(f"TRACK from sample {first} ({run.symbols_between(0, first)} symbols), intervals {len(intervals)}; "
             f"{cycle} cycle slips, {symbol} symbol slips, {slips_flagged} slip pulses; BER {rate:.3e} "
             f"in {bits} bits (theory {float(tt.ber(ebn0)):.3e})")
    if len(intervals) > 1 or intervals[0][1] < run.bench["samples"]:
        raise Failure(f"left TRACK: {intervals}")
    if cycle or symbol:
        raise Failure("slips during TRACK")
    if bits == 0 or rate > float(tt.ber(ebn0 - 1.0)):
        raise Failure("bit error rate more than 1 dB from theory")


def timing_error(run, index, offset):
    """Least-squares timing error, in symbols, of TIMING_WINDOW outputs from `index` against the data."""
    alpha = run.expect["link"]["alpha"]
    received = run.symbols[index:index + TIMING_WINDOW]
    taps = np.arange(-8, 9)
    grid = np.linspace(-0.5, 0.5, 101)[:-1]
    pulses = td.raised_cosine((grid[:, None] - taps[None, :]).ravel(), alpha).reshape(len(grid), len(taps))
    best = None
    for shift in (-1, 0, 1):
        start = index - offset + shift
        if start - 8 < 0 or start + TIMING_WINDOW + 8 > len(run.transmitted):
            continue
        rows = np.arange(TIMING_WINDOW)[:, None] + start - taps[None, :]
        data = run.transmitted[rows]
        models = pulses @ data.T
        gains = (np.conj(models) @ received) / np.sum(np.abs(models) ** 2, axis=1)
        residual = np.sum(np.abs(received[None, :] - gains[:, None] * models) ** 2, axis=1)
        k = int(np.argmin(residual))
        if best is None or residual[k] < best[0]:
            best = (residual[k], grid[k] + shift)
    return best[1] if best else None


def check_pullin(run):
    frames = run.frames()
    jump = run.expect["spec"]["jump_at"]
    before = [f for f in frames if f["found"] and f["track"] and f["start"] < jump - FRAME]
    if not before:
        raise Failure("not in TRACK before the timing step")
    offset = before[-1]["offset"]
    jump_sample = run.expect["segments"][0]["first_sample"] + int(jump * run.sps)
    first = int(np.searchsorted(run.symbol_sample, jump_sample))
    errors = []
    for index in range(first, len(run.symbols) - TIMING_WINDOW - 16, TIMING_WINDOW // 2):
        error = timing_error(run, index, offset)
        if error is None:
            break
        errors.append((index - first, (error + 0.5) % 1.0 - 0.5))

    # Settled from the first window where the mean of it and the next seven is within the
    # limit and none is beyond twice the limit, a whole symbol either way
    settled = None
    for position, (count, _error) in enumerate(errors):
        following = np.array([e for _, e in errors[position:position + 8]])
        if len(following) == 8 and abs(np.mean(following)) < TIMING_LIMIT \
                and np.max(np.abs(following)) < 2 * TIMING_LIMIT:
            settled = count
            break
    margin = (settled or 0) + 2 * FRAME
    cycle, symbol = run.slips(frames, jump_sample + margin * run.sps)
    link = run.expect["link"]
    model = td.timing_pullin(link["alpha"], run.sps, run.expect["esn0_db"], link["timing_bn"], trials=100)
    run.note(f"timing within {TIMING_LIMIT} T {settled} symbols after a half-symbol step (limit "
             f"{PULLIN_SYMBOLS}); symbol-rate loop model from the same step: median {np.median(model):.0f}, "
             f"90th percentile {np.percentile(model, 90):.0f}; after settling {cycle} cycle slips, "
             f"{symbol} symbol slips")
    if settled is None or settled > PULLIN_SYMBOLS:
        raise Failure("timing not pulled in from half a symbol within the limit")
    if symbol:
        raise Failure("symbol slips after the timing settled")


def check_esn0(run):
    truth = run.expect["esn0_db"]
    block = 1 << (run.expect["link"]["esn0_block_log2"] + 6)
    estimates = run.esn0[:, 2] / 256.0 if len(run.esn0) else np.array([])
    starts = run.esn0[:, 1] - block if len(run.esn0) else np.array([])
    used = estimates[starts >= ESN0_SETTLE_SYMBOLS]
    run.note(f"Es/N0 {truth:.1f} dB over blocks of {block} symbols: estimates {np.round(estimates, 2).tolist()}, "
             f"{len(used)} after symbol {ESN0_SETTLE_SYMBOLS}")
    if len(used) < 2:
        raise Failure("fewer than two Es/N0 blocks after the loops settled")
    mean = float(np.mean(used))
    run.note(f"mean {mean:.2f} dB, error {mean - truth:+.2f} dB, worst block {np.max(np.abs(used - truth)):.2f} dB")
    if abs(mean - truth) > ESN0_TOLERANCE_DB:
        raise Failure(f"mean estimate {mean - truth:+.2f} dB off")
    if np.max(np.abs(used - truth)) > ESN0_BLOCK_TOLERANCE_DB:
        raise Failure("a block estimate more than 1 dB off")


def check_restart(run):
    segment = run.expect["segments"][1]
    first = segment["first_sample"]
    locked = run.lock_sample(first)
    stale = [(a, b) for a, b in run.track_intervals() if b > first and (locked is None or a < locked)]
    run.note(f"restart at sample {first}: carrier_locked rises again at {locked}; TRACK intervals "
             f"{run.track_intervals()}")
    if stale:
        raise Failure(f"TRACK after the restart before the lock detector locked on the new carrier: {stale}")
    bad = run.wrong_track(0.25 / run.order)
    if bad:
        raise Failure(f"TRACK at a wrong frequency: {bad}")


def check_relock(run):
    """The restart clears the lock, and the demodulator acquires the new carrier as from ENABLE."""
    check_restart(run)
    segment = run.expect["segments"][1]
    first = segment["first_sample"]
    last = first + segment["samples"]

    # out of lock from the clear on
    entry = next((s for s, _, _, name, _ in run.states if s >= first and name == "TLM_PULL_IN"), None)
    if entry is None:
        raise Failure("no PULL_IN after the restart")
    rows = run.status[run.status[:, 0] >= first]
    fall = next((int(r[0]) for r in rows if r[6] == 0), None)
    if fall is None or fall > entry + 1:
        raise Failure(f"carrier_locked still high after the clear at sample {entry} (low at {fall})")

    # lock on the new carrier within the acquisition budget
    locked = run.lock_sample(first)
    symbols = run.symbols_between(first, locked) if locked is not None else None
    run.note(f"offset {segment['offset_rs']:+.4f} Rs after the restart: lock after "
             f"{symbols if symbols is not None else 'no lock'} symbols, budget {ACQ_SYMBOLS}")
    if symbols is None or symbols > ACQ_SYMBOLS:
        raise Failure(f"no carrier lock within {ACQ_SYMBOLS} symbols of the restart")
    samples, error = run.frequency_error()
    after = (samples >= locked) & (samples < last)
    residual = float(np.max(np.abs(error[after]))) if np.any(after) else None
    if residual is None or residual > 0.25 / run.order:
        raise Failure(f"locked {residual} Rs from the new carrier")

    # TRACK on the new carrier, with its frames intact
    track = [(a, b) for a, b in run.track_intervals() if a >= locked]
    if not track or run.symbols_between(first, track[0][0]) > ACQ_SYMBOLS:
        raise Failure(f"no TRACK within {ACQ_SYMBOLS} symbols of the restart: {run.track_intervals()}")
    frames = [f for f in run.frames() if f["start"] >= segment["first_symbol"] and f["track"]]
    errors, bits = run.error_rate(frames)
    run.note(f"TRACK from sample {track[0][0]}, {residual:.5f} Rs at most from the carrier since the "
             f"lock, {errors} errors in {bits} bits of {len(frames)} frames")
    if not bits or errors:
        raise Failure(f"frames in TRACK after the restart: {errors} errors in {bits} bits")


def check_noise(run):
    intervals = run.track_intervals()
    locked = int(np.sum(run.status[:, 6])) if len(run.status) else 0
    run.note(f"noise alone over {run.bench['symbols']} symbols: {len(intervals)} TRACK intervals, "
             f"{locked} status rows with carrier_locked")
    if intervals:
        raise Failure("TRACK on noise alone")


CHECKS = {"ber": check_ber, "acq": check_acq, "false": check_false, "track": check_track,
          "pullin": check_pullin, "esn0": check_esn0, "noise": check_noise, "restart": check_restart,
          "relock": check_relock}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    try:
        run = Run(out)
        run.check_nco()
        run.check_lock_status()
        CHECKS[run.expect["spec"]["kind"]](run)
    except Failure as failure:
        print(f"FAIL {opts.test}: {failure}")
        return 1
    print(f"PASS {opts.test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
