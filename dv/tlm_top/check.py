#!/usr/bin/env python3
"""Compares a top-level run's stream, taps and register log with the model of the demodulator."""

import argparse
import bisect
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from mbt_model import tlm_if as ti  # noqa: E402
from mbt_model import tlm_packets as tp  # noqa: E402
from mbt_model import tlm_regs as regs  # noqa: E402
from mbt_model import tlm_sequencer as seq  # noqa: E402

STATES = regs.STATES
EDGE = 6  # clocks around a change of state, ENABLE or close in which a symbol may go either way
LOAD_SLACK = 3  # clocks between a state change on the taps and its loop-control pulse
EVENT_SLACK = 3  # clocks between an event's trigger and the state change on the taps
FREQ_TOLERANCE_HZ = 2000.0
TIMING_TOLERANCE = 0.25  # symbols between the on-time instant and the symbol centre, plus
# half a matched-filter sample, since the clock of a symbol does not show its fraction mu
PLACE_CLOCKS = 32  # clocks after a trigger within which the next one may find its place taken
LOCKED_SETTLE = 200  # symbols after TRACK before the NCO is held to the carrier
FULL30 = (1 << 30) - 1


class Failures(list):
    def add(self, text):
        self.append(text)
        print(f"FAIL: {text}")


def info(text):
    print(text)


# ---------------------------------------------------------------------------
# logs
# ---------------------------------------------------------------------------

def read_observed(path):
    marks = {"apb": [], "mark": [], "release": [], "adc_start": [], "pps_edge": [], "end": [],
             "ready": [], "note": [], "reset": [], "glitch": []}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) < 2:
                continue
            cycle, kind, rest = int(words[0]), words[1], words[2:]
            if kind == "apb":
                marks["apb"].append({"write": rest[0] == "W", "addr": int(rest[1], 16),
                                     "data": int(rest[2], 16), "strb": int(rest[3], 16),
                                     "err": int(rest[4]), "cycle": int(rest[5])})
            elif kind in ("release", "adc_start", "pps_edge", "end", "glitch"):
                marks[kind].append(int(rest[0]) if rest else cycle)
            elif kind in ("mark", "note", "ready"):
                marks[kind].append((cycle, " ".join(rest)))
            elif kind == "reset" and rest[:1] == ["asserted"]:
                marks["reset"].append(cycle)
    return marks


def read_symbols(path):
    cycles, re, im = [], [], []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                value = int(words[1], 16)
                cycles.append(int(words[0]))
                re.append(tp.signed(value >> 16, 16))
                im.append(tp.signed(value, 16))
    return np.array(cycles, dtype=np.int64), np.array(re, dtype=np.int64), np.array(im, dtype=np.int64)


def read_ctrl(path):
    """Loop-control changes as (cycle, levels, pulses, loop and NCO frequency)."""
    changes = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if len(words) < 2:
                continue
            value = int(words[1], 2)
            run, fll, costas, handover, hold, load, clear = ((value >> (6 - k)) & 1 for k in range(7))
            changes.append((int(words[0]), (run, fll, costas, hold),
                            {"handover": handover, "load": load, "clear": clear},
                            [tp.signed(int(w, 16), 64) for w in words[2:4]]))
    return changes


class StateLine:
    """Sequencer state in every clock, from the loop-control levels on the taps."""

    def __init__(self, changes, failures, start, end):
        self.cycles = [start]
        self.states = ["IDLE"]
        self.pulses = {"handover": [], "load": [], "clear": []}
        self.freqs = []
        for cycle, levels, pulses, freqs in changes:
            if not start <= cycle < end:
                continue
            for name, value in pulses.items():
                if value:
                    self.pulses[name].append(cycle)
            state = seq.STATE_OF_LEVELS.get(levels)
            if state is None:
                failures.add(f"loop control run/fll/costas/hold = {levels} at {cycle} matches no state")
                continue
            if state != self.states[-1]:
                self.cycles.append(cycle)
                self.states.append(state)
                self.freqs.append(freqs)

    def at(self, cycle):
        return self.states[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self):
        return list(zip(self.cycles[1:], self.states[:-1], self.states[1:]))

    def near_change(self, cycle, slack=EDGE):
        k = bisect.bisect_left(self.cycles, cycle - slack)
        return k < len(self.cycles) and self.cycles[k] <= cycle + slack and k > 0


# ---------------------------------------------------------------------------
# time
# ---------------------------------------------------------------------------

def time_events(marks, epoch_start, epoch_end, delay):
    """PPS edges after the synchronizer and the time register writes, as TimeLine events."""
    events = [(edge, "edge", 1) for edge in tp.counted_edges(marks["pps_edge"], epoch_start, delay)
              if edge < epoch_end]
    names = {regs.addr("PPS_PERIOD"): "period", regs.addr("PPS_WINDOW"): "window",
             regs.addr("PPS_REARM"): "rearm", regs.addr("SECONDS"): "seconds"}
    for access in marks["apb"]:
        if access["write"] and not access["err"] and access["addr"] in names:
            if epoch_start <= access["cycle"] < epoch_end:
                kind = names[access["addr"]]
                value = access["data"] & (FULL30 if kind in ("period", "window") else 0xFFFFFFFF)
                if kind == "rearm" and not access["data"] & 1:
                    continue
                events.append((access["cycle"] + 1, kind, value))
    return events


def fit_time(marks, epoch_start, epoch_end, symbol_packets, sym_cycles, failures):
    """The time line whose clock of each symbol packet's first symbol is a tapped symbol.

    The offset of the time line's start from the release and the PPS
    synchronizer's delay are the two free constants, found on the packets.
    """
    if not symbol_packets:
        return tp.TimeLine(epoch_start, time_events(marks, epoch_start, epoch_end, 2)), 0, 2
    in_epoch = sym_cycles[(sym_cycles >= epoch_start) & (sym_cycles < epoch_end)]
    delays = range(1, 7) if marks["pps_edge"] else (2,)
    for delay in delays:
        for start in sorted(range(-4, 5), key=abs):
            line = tp.TimeLine(epoch_start + start, time_events(marks, epoch_start, epoch_end, delay))
            times = {line.at(int(c)): int(c) for c in in_epoch}
            if all((p["seconds"], p["ticks"], p["free"]) in times for p in symbol_packets):
                info(f"time line starts {start} clocks after the release, PPS delay {delay} clocks")
                return line, start, delay
    failures.add("no time line puts every symbol packet's time on a tapped symbol")
    return None, None, None


# ---------------------------------------------------------------------------
# symbol packets
# ---------------------------------------------------------------------------

def enable_line(marks, epoch_start, epoch_end):
    """ENABLE changes as (cycle, level), acting in the clock after the access clock."""
    changes = [(epoch_start, 0)]
    for access in marks["apb"]:
        if (access["write"] and not access["err"] and access["addr"] == regs.addr("CONTROL")
                and access["strb"] & 1 and epoch_start <= access["cycle"] < epoch_end):
            changes.append((access["cycle"] + 1, access["data"] & 1))
    return changes


def level_at(changes, cycle):
    value = changes[0][1]
    for when, level in changes:
        if when <= cycle:
            value = level
    return value


def restart_commits(marks, epoch_start, epoch_end):
    """Access clocks of accepted COMMITs that follow a restart-class write."""
    restarts = []
    dirty = False
    for access in marks["apb"]:
        if not access["write"] or access["err"] or not epoch_start <= access["cycle"] < epoch_end:
            continue
        register = regs.BY_OFFSET.get(access["addr"])
        if register is None:
            continue
        if register.shadowed and register.restart and access["strb"]:
            dirty = True
        if register.name == "COMMIT" and access["data"] & 1:
            if dirty or access["data"] & 2:
                restarts.append(access["cycle"])
            dirty = False
    return restarts


def check_symbol_packets(expect, packets, line, state, enables, restarts, events_cycles,
                         sym, epoch_end, failures, dropped_total):
    """Every admitted symbol packet against the taps, and the dropped ones by count."""
    cycles, re, im = sym
    settings = expect["settings"]
    size = min(max(settings["packet_symbols"], 64), 1024)
    shift = settings["soft_shift"]
    modulation = settings["modulation"]
    index_of_time = {line.at(int(c)): k for k, c in enumerate(cycles)}

    # Restart windows: close is high from the clock after the access clock
    # until the restart is applied, which the RESTART event marks.
    closes = []
    for access in restarts:
        after = [c for c in events_cycles.get("RESTART", []) if access < c <= access + 2051]
        closes.append((access + 1, after[0] if after else access + 2))

    def taken(k):
        c = int(cycles[k])
        if any(first <= c <= last for first, last in closes):
            return False
        return state.at(c) == "TRACK" and level_at(enables, c) == 1

    def ambiguous(k):
        c = int(cycles[k])
        if state.near_change(c):
            return True
        if any(abs(c - when) <= EDGE for when, _ in enables[1:]):
            return True
        return any(abs(c - first) <= EDGE or abs(c - last) <= EDGE for first, last in closes)

    def break_after(k):
        """Why a packet must close between symbol k and the next one, or ''."""
        c0 = int(cycles[k])
        c1 = int(cycles[k + 1]) if k + 1 < len(cycles) else epoch_end
        reasons = []
        for when, level in enables[1:]:
            if c0 < when <= c1 and level == 0:
                reasons.append((when, 1, "DISABLED"))
        for when, before, after in state.changes():
            if c0 < when <= c1 and before == "TRACK":
                reasons.append((when, 3, "LEFT_TRACK"))
        for first, _ in closes:
            if c0 < first <= c1:
                reasons.append((first, 4, "REQUEST"))
        if c1 - c0 >= tp.GAP_CLOCKS:
            reasons.append((c0 + tp.GAP_CLOCKS, 5, "GAP"))
        return min(reasons)[2] if reasons else ""

    admitted = []
    for p in packets:
        key = (p["seconds"], p["ticks"], p["free"])
        if key not in index_of_time:
            failures.add(f"symbol packet {p['sequence']}: time {key} is no symbol's clock")
            continue
        first = index_of_time[key]
        count = p["count"]
        if first + count > len(cycles):
            failures.add(f"symbol packet {p['sequence']}: {count} symbols from symbol {first}, "
                         f"only {len(cycles)} tapped")
            continue
        if p["modulation"] != modulation:
            failures.add(f"symbol packet {p['sequence']}: MODULATION {p['modulation']}")
        values, saturated = [], False
        for k in range(first, first + count):
            value, sat = tp.soft_symbol(int(re[k]), int(im[k]), shift, modulation)
            values.append(value)
            saturated |= sat
        expected_beats = tp.data_beats(values, modulation)
        if p.get("data") != expected_beats:
            bad = [j for j, (a, b) in enumerate(zip(p.get("data", []), expected_beats)) if a != b]
            failures.add(f"symbol packet {p['sequence']}: soft values differ from the taps in "
                         f"data beats {bad[:6]}")
        if bool(p["trailer"] >> 2 & 1) != saturated:
            failures.add(f"symbol packet {p['sequence']}: SOFT_SAT {p['trailer'] >> 2 & 1}, "
                         f"the soft values say {int(saturated)}")
        for k in range(first, first + count):
            if not taken(k) and not ambiguous(k):
                failures.add(f"symbol packet {p['sequence']}: symbol at {int(cycles[k])} was not "
                             f"taken (state {state.at(int(cycles[k]))})")
                break
        reason = tp.CLOSES[p["close"]] if p["close"] < len(tp.CLOSES) else str(p["close"])
        if count > size:
            failures.add(f"symbol packet {p['sequence']}: COUNT {count} above N {size}")
        elif count == size and reason != "FULL":
            failures.add(f"symbol packet {p['sequence']}: {size} symbols closed as {reason}")
        elif count < size:
            wanted = break_after(first + count - 1)
            if reason != wanted and not ambiguous(first + count - 1):
                failures.add(f"symbol packet {p['sequence']}: COUNT {count} closed as {reason}, "
                             f"expected {wanted or 'no close'}")
        admitted.append({"packet": p, "first": first, "count": count, "close": reason,
                         "values": values})

    # Packet boundaries of every taken symbol, admitted or not
    admitted.sort(key=lambda a: a["first"])
    decided = {}
    for a in admitted:
        for k in range(a["first"], a["first"] + a["count"]):
            decided[k] = True
    breaks = {}
    run = []
    for k in range(len(cycles)):
        if int(cycles[k]) >= epoch_end:
            break
        t = decided.get(k, taken(k) and not ambiguous(k))
        if t:
            run.append((k, int(cycles[k])))
            reason = break_after(k)
            if reason:
                breaks[k] = reason
    built, still_open = tp.boundaries(run, breaks, size)
    starts = {b.first: n for n, b in enumerate(built)}
    previous = -1
    for a in admitted:
        n = starts.get(a["first"])
        if n is None:
            failures.add(f"symbol packet {a['packet']['sequence']} starts at symbol {a['first']}, "
                         f"which opens no packet of the model")
            continue
        b = built[n]
        if b.count != a["count"] or b.close != a["close"]:
            failures.add(f"symbol packet {a['packet']['sequence']}: {a['count']} symbols "
                         f"({a['close']}), the model closes it after {b.count} ({b.close})")
        skipped = n - previous - 1
        if a["packet"]["dropped"] != min(skipped, tp.DROP_MAX):
            failures.add(f"symbol packet {a['packet']['sequence']}: DROPPED "
                         f"{a['packet']['dropped']}, {skipped} packets of the model are missing")
        dropped_total[0] += skipped
        previous = n
    return admitted, built, previous


def check_transmitted(expect, admitted, cycles, marks, restarts, state, failures):
    """Soft decisions against the transmitted symbols, up to the constellation's rotation."""
    adc_start = marks["adc_start"][0]
    ratio, halfbands = expect["ratio"], expect["halfbands"]
    latency = ti.symbol_latency(ratio, halfbands)
    carriers = expect["carriers"]
    modulation = expect["settings"]["modulation"]
    switch = None
    if "channel_after_restart" in expect:
        applied = [c for c, _, _ in state.changes()]
        moved = [r for r in restarts if any(r < c <= r + 2051 for c in applied)]
        switch = moved[-1] if moved else None
    offsets = []
    checked = errors = 0
    segments = {}
    for a in admitted:
        c0 = int(cycles[a["first"]])
        channel = expect["channel"]
        if switch is not None and c0 > switch:
            channel = expect["channel_after_restart"]
        carrier = carriers[str(channel)]
        bits = np.load(OUT / f"bits{channel}.npy")
        fades = carrier["fades"]
        segment = max([c for c, _, to in state.changes() if to == "TRACK" and c <= c0], default=0)
        for j, value in enumerate(a["values"]):
            cycle = int(cycles[a["first"] + j])
            sample = cycle - latency - adc_start
            t = carrier["timing"] + sample * carrier["step"]
            k = int(np.floor(t + 0.5))
            offsets.append(t - k)
            if any(first - 2 * carrier["symbol_clocks"] <= sample <= first + length
                   + 40 * carrier["symbol_clocks"] for first, length, _ in fades):
                continue
            if not 0 <= k < len(bits):
                failures.add(f"symbol at {cycle} maps to transmitted symbol {k}, outside the stimulus")
                return
            sent = 1 - 2 * bits[k].astype(int)
            if modulation == tp.BPSK:
                got = (np.sign(value[0]),)
            else:
                got = (np.sign(value[0]), np.sign(value[1]))
            segments.setdefault((segment, channel), []).append((sent, got))
    for (segment, channel), pairs in segments.items():
        rotations = [r for r in range(2 if modulation == tp.BPSK else 4)]
        best = None
        for r in rotations:
            wrong = sum(1 for sent, got in pairs if rotate(sent, r, modulation) != tuple(got))
            if best is None or wrong < best[1]:
                best = (r, wrong)
        checked += len(pairs)
        errors += best[1]
        info(f"TRACK from {segment}, channel {channel}: {len(pairs)} symbols, rotation {best[0]}, "
             f"{best[1]} decision errors")
        if best[1]:
            failures.add(f"{best[1]} of {len(pairs)} soft decisions from the TRACK entry at {segment} "
                         f"differ from channel {channel}'s symbols")
    if offsets:
        offsets = np.array(offsets)
        limit = TIMING_TOLERANCE + 0.5 / expect["design"]["samples_per_symbol"]
        info(f"on-time instant minus symbol centre: mean {np.mean(offsets):+.3f}, "
             f"worst {np.max(np.abs(offsets)):.3f} symbols (latency {latency:.1f} clocks)")
        if np.max(np.abs(offsets)) > limit:
            failures.add(f"a symbol's on-time instant lies {np.max(np.abs(offsets)):.3f} symbols from "
                         f"its centre with the latency of the pages")
    info(f"{checked} soft decisions compared, {errors} errors")


def rotate(sent, r, modulation):
    """A transmitted symbol after r steps of the constellation's ambiguity."""
    if modulation == tp.BPSK:
        return (int(sent[0]) * (1 if r == 0 else -1),)
    i, q = int(sent[0]), int(sent[1])
    for _ in range(r):
        i, q = -q, i
    return (i, q)


# ---------------------------------------------------------------------------
# events, status and the sequencer
# ---------------------------------------------------------------------------

def check_events(expect, events, state, marks, restarts, epoch, failures):
    settings = expect["settings"]
    got = [(STATES[e["source"]] if e["source"] < 6 else e["source"],
            STATES[e["target"]] if e["target"] < 6 else e["target"],
            regs.CAUSES[e["cause"]] if e["cause"] < len(regs.CAUSES) else e["cause"]) for e in events]
    for e, g in zip(events, got):
        if not seq.legal(e["source"], e["cause"], e["target"]):
            failures.add(f"event {g} is no transition of the sequencer")
    for before, after in zip(got, got[1:]):
        if before[1] != after[0]:
            failures.add(f"event {after} does not start where {before} ended")
    if got and got[0][0] != "IDLE":
        failures.add(f"first event {got[0]} does not leave IDLE")
    wanted = expect.get("events")
    if expect.get("close_events_drop"):
        unsent = check_events_on_taps(wanted, events, got, state, failures)
        check_unsent_counted(unsent, events, marks, failures)
        return
    if wanted is not None and epoch == 0 and [list(g) for g in got] != wanted:
        failures.add(f"events {got}, expected {[tuple(w) for w in wanted]}")
    prefix = expect.get("events_prefix")
    if prefix is not None and epoch == 0 and [list(g) for g in got[:len(prefix)]] != prefix:
        failures.add(f"events {got}, expected to start {[tuple(w) for w in prefix]}")

    # every change on the taps has its event, in the same order
    changes = state.changes()
    if len(changes) != len(events):
        failures.add(f"{len(changes)} state changes on the loop control, {len(events)} event packets")
    for (cycle, before, after), e, g in zip(changes, events, got):
        if (before, after) != g[:2]:
            failures.add(f"loop control goes {before} -> {after} at {cycle}, event says {g}")
        elif e["cycle"] is not None and abs(e["cycle"] - cycle) > EVENT_SLACK:
            failures.add(f"event {g} at {e['cycle']}, loop control changes at {cycle}")

    # Counted waits last exactly their clocks. The sweep's wait is a plain
    # count of 32; the prescaled waits may end in the clock after their last
    # count, but all of them alike.
    extra = set()
    for first, second, g in zip(events, events[1:], got[1:]):
        clocks = seq.wait_clocks(second["source"], second["cause"], settings)
        if clocks is not None and first["cycle"] is not None and second["cycle"] is not None:
            visit = second["cycle"] - first["cycle"]
            info(f"{g}: {visit} clocks after the entry, wait {clocks}")
            if g[2] == "STEP_DONE":
                if visit != clocks:
                    failures.add(f"SWEEP lasted {visit} clocks, expected exactly {clocks}")
            else:
                extra.add(visit - clocks)
    if extra and (len(extra) > 1 or not extra <= {0, 1}):
        failures.add(f"counted waits end {sorted(extra)} clocks past their length")

    # loop-control pulses at the entries
    for n, ((cycle, before, after), g) in enumerate(zip(changes, got)):
        near = lambda name: any(abs(c - cycle) <= LOAD_SLACK for c in state.pulses[name])  # noqa: E731
        if after == "PULL_IN":
            if not near("load"):
                failures.add(f"no load pulse at the PULL_IN entry at {cycle}")
            wants_clear = before == "IDLE" or g[2] == "RESTART"
            if near("clear") != wants_clear:
                failures.add(f"clear pulse {'missing' if wants_clear else 'present'} at the PULL_IN "
                             f"entry from {before} at {cycle}")
        if after == "LOCK" and before == "PULL_IN" and not near("handover"):
            failures.add(f"no handover pulse at the LOCK entry at {cycle}")

    # host-timed transitions
    enables = [a["cycle"] for a in marks["apb"] if a["write"] and a["addr"] == regs.addr("CONTROL")
               and not a["err"]]
    for e, g in zip(events, got):
        if e["cycle"] is None:
            continue
        before = [c for c in enables if c < e["cycle"]]
        if g[2] == "ENABLE" and before:
            delay = e["cycle"] - before[-1]
            info(f"ENABLE to PULL_IN: {delay} clocks after the access clock")
            if not seq.NCO_SETTLE <= delay <= seq.NCO_SETTLE + 4:
                failures.add(f"PULL_IN {delay} clocks after the ENABLE access, expected "
                             f"{seq.NCO_SETTLE} and a few")
        if g[2] == "DISABLE" and before:
            delay = e["cycle"] - before[-1]
            info(f"DISABLE: {delay} clocks after the access clock")
            if not 1 <= delay <= 2:
                failures.add(f"IDLE {delay} clocks after the ENABLE clear, expected by the second")
        if g[2] == "RESTART":
            access = [c for c in restarts if c < e["cycle"]]
            if not access or e["cycle"] - access[-1] > 2050:
                failures.add(f"restart applied {e['cycle'] - access[-1] if access else '?'} clocks "
                             f"after its COMMIT")
            else:
                info(f"restart applied {e['cycle'] - access[-1]} clocks after its COMMIT")


def check_lock_wait(expect, state, failures):
    """Clocks from the LOCK entry to TRACK, on the taps, within the expected bounds."""
    bounds = expect.get("lock_to_track_clocks")
    if bounds is None:
        return
    waits = [(cycle, after_cycle - cycle) for (cycle, _, after), (after_cycle, before, target)
             in zip(state.changes(), state.changes()[1:]) if after == "LOCK" and before == "LOCK"
             and target == "TRACK"]
    if not waits:
        failures.add("no LOCK to TRACK change on the loop control")
    for cycle, wait in waits:
        info(f"LOCK at {cycle}, TRACK {wait} clocks later")
        if not bounds[0] <= wait <= bounds[1]:
            failures.add(f"TRACK {wait} clocks after the LOCK entry at {cycle}, expected "
                         f"{bounds[0]} to {bounds[1]}")


def check_events_on_taps(wanted, events, got, state, failures):
    """The wanted transitions on the loop-control taps, with the event packets.

    A change within PLACE_CLOCKS of the one before may find the event place
    taken, so its packet may be missing, and only then.
    """
    changes = state.changes()
    if [[before, after] for _, before, after in changes] != [w[:2] for w in wanted]:
        failures.add(f"loop control changes {[(c, b, a) for c, b, a in changes]}, expected "
                     f"{[tuple(w[:2]) for w in wanted]}")
        return []
    unsent = []
    k = 0
    previous = None
    for (cycle, before, after), w in zip(changes, wanted):
        if k < len(got) and list(got[k]) == w:
            if events[k]["cycle"] is not None and abs(events[k]["cycle"] - cycle) > EVENT_SLACK:
                failures.add(f"event {got[k]} at {events[k]['cycle']}, loop control changes at {cycle}")
            k += 1
        elif previous is None or cycle - previous >= PLACE_CLOCKS:
            failures.add(f"no event packet {tuple(w)} for the change at {cycle}")
        else:
            info(f"event {tuple(w)} at {cycle}, {cycle - previous} clocks after the one before, "
                 f"was not sent")
            unsent.append(cycle)
        previous = cycle
    if k != len(got):
        failures.add(f"event packets {got[k:]} match no wanted change")
    return unsent


def check_unsent_counted(unsent, events, marks, failures):
    """An event dropped for a taken place is counted: FLAGS.RECORD_DROP in the
    next FLAGS read and DROPPED in the next event packet's header."""
    flag = 1 << regs.FLAG_BITS["RECORD_DROP"]
    for cycle in unsent:
        seen = False
        later = [e for e in events if e["cycle"] is not None and e["cycle"] > cycle]
        if later:
            seen = True
            if later[0]["dropped"] < 1:
                failures.add(f"event packet {later[0]['sequence']} after the event not sent at "
                             f"{cycle} has DROPPED {later[0]['dropped']}")
        reads = [a for a in marks["apb"] if not a["write"] and not a["err"] and a["cycle"] > cycle + 8
                 and a["addr"] == regs.addr("FLAGS")]
        clears = [a["cycle"] for a in marks["apb"] if a["write"] and a["addr"] == regs.addr("FLAGS")
                  and a["data"] & flag and a["cycle"] > cycle]
        if reads and not any(c < reads[0]["cycle"] for c in clears):
            seen = True
            if not reads[0]["data"] & flag:
                failures.add(f"FLAGS at {reads[0]['cycle']} has RECORD_DROP clear after the event not "
                             f"sent at {cycle}")
        if not seen:
            failures.add(f"no FLAGS read or later event packet shows the drop of the event at {cycle}")


def transition_causes(expect, state, events, failures):
    """Clock and cause of every sequencer transition in the epoch.

    A state change on the taps takes the cause of its event packet. The output
    unit may drop an event whose place is taken, and then the cause is the one
    row of the transition table that fits, or the wanted event list's.
    Transitions that keep the state (a restart in PULL_IN) come from their packets.
    """
    wanted = expect.get("events") or []
    transitions = []
    used = set()
    for n, (cycle, before, after) in enumerate(state.changes()):
        match = next((k for k, e in enumerate(events) if k not in used and e["cycle"] is not None
                      and abs(e["cycle"] - cycle) <= EVENT_SLACK
                      and (e["source"], e["target"]) == (regs.STATE[before], regs.STATE[after])), None)
        if match is not None:
            used.add(match)
            transitions.append((cycle, events[match]["cause"]))
            continue
        rows = [cause for (source, cause), target in seq.TRANSITIONS.items() if target == after
                and (source == before or (source == "any" and before != "IDLE"))]
        if len(rows) == 1:
            transitions.append((cycle, regs.CAUSE[rows[0]]))
        elif n < len(wanted) and wanted[n][:2] == [before, after]:
            transitions.append((cycle, regs.CAUSE[wanted[n][2]]))
        else:
            failures.add(f"no cause for the change {before} -> {after} at {cycle} without an event")
    transitions += [(e["cycle"], e["cause"]) for k, e in enumerate(events)
                    if k not in used and e["cycle"] is not None]
    return sorted(transitions)


def check_status_reads(marks, state, transitions, epoch_start, epoch_end, failures):
    for access in marks["apb"]:
        if access["write"] or access["addr"] != regs.addr("STATUS") or access["err"]:
            continue
        cycle = access["cycle"]
        if not epoch_start < cycle < epoch_end or state.near_change(cycle, 2):
            continue
        word = access["data"]
        name = state.at(cycle)
        if regs.status_field(word, "STATE") != regs.STATE[name]:
            failures.add(f"STATUS at {cycle} reads state {regs.status_field(word, 'STATE')}, "
                         f"loop control says {name}")
        if regs.status_field(word, "OWNER") != seq.OWNER[name]:
            failures.add(f"STATUS at {cycle} reads owner {regs.status_field(word, 'OWNER')} in {name}")
        last = [cause for when, cause in transitions if when < cycle - 2]
        if last and regs.status_field(word, "CAUSE") != last[-1]:
            failures.add(f"STATUS at {cycle} reads cause {regs.status_field(word, 'CAUSE')}, "
                         f"last transition's cause {last[-1]}")


def check_status_packets(expect, status, records, line, state, enables, sym_cycles, marks,
                         epoch_end, failures):
    settings = expect["settings"]
    requests = [a["cycle"] for a in marks["apb"] if a["write"] and not a["err"]
                and a["addr"] == regs.addr("STATUS_REQUEST") and a["data"] & 1]
    carrier = expect["carriers"][str(expect["channel"])] if "carriers" in expect else None
    track_entries = [c for c, _, to in state.changes() if to == "TRACK"]
    interval_cycles = []
    for p in status:
        cycle = p["trigger"]
        if cycle is None:
            failures.add(f"status packet {p['sequence']}: time {p['seconds']}.{p['ticks']} is no clock")
            continue
        name = state.at(cycle)
        if not state.near_change(cycle, 3) and p["state"] != regs.STATE[name]:
            failures.add(f"status packet {p['sequence']} at {cycle}: STATE {p['state']}, expected "
                         f"{name}")
        if p["enable"] != level_at(enables, cycle) and not any(
                abs(cycle - w) <= 2 for w, _ in enables[1:]):
            failures.add(f"status packet {p['sequence']}: ENABLE {p['enable']}")
        if p["modulation"] != settings["modulation"]:
            failures.add(f"status packet {p['sequence']}: MODULATION {p['modulation']}")
        if expect.get("timing_settled"):
            check_settled(p, cycle, settings, state, marks, failures)
        requested = any(0 <= cycle - r <= 8 for r in requests)
        if not requested:
            interval_cycles.append(cycle)
        in_fade = carrier and any(
            first <= cycle - marks["adc_start"][0] <= first + length + 50 * carrier["symbol_clocks"]
            for first, length, _ in carrier["fades"])
        if name == "TRACK" and carrier and track_entries and not in_fade:
            entry = max(c for c in track_entries if c <= cycle)
            if cycle - entry > LOCKED_SETTLE * carrier["symbol_clocks"]:
                freq_hz = p["nco_freq"] * ti.F_CLOCK / 2.0**64
                sample = cycle - marks["adc_start"][0]
                wanted = carrier["freq_hz"] + carrier["rate_hz_s"] * sample / ti.F_CLOCK
                if abs(freq_hz - wanted) > FREQ_TOLERANCE_HZ:
                    failures.add(f"status packet {p['sequence']} in TRACK: NCO at {freq_hz:.1f} Hz, "
                                 f"carrier at {wanted:.1f} Hz")
                if not p["carrier_locked"]:
                    failures.add(f"status packet {p['sequence']} in TRACK: CARRIER_LOCKED low")
    for r in requests:
        if r + 40 < epoch_end and not any(0 <= p["trigger"] - r <= 8 for p in status
                                          if p["trigger"] is not None):
            failures.add(f"no status packet for the request at {r}")

    interval = settings["status_interval"]
    if interval and settings["status_enable"]:
        positions = [int(np.searchsorted(sym_cycles, c)) for c in interval_cycles]
        on_symbol = [k < len(sym_cycles) and sym_cycles[k] == c
                     for k, c in zip(positions, interval_cycles)]
        if not all(on_symbol):
            failures.add(f"{on_symbol.count(False)} status packets by interval not in a symbol's clock")
        gaps = sorted(set(b - a for a, b in zip(positions, positions[1:])))
        info(f"status packets by interval: {len(interval_cycles)}, symbols apart {gaps}")
        missing = sum(g // interval - 1 for g in (b - a for a, b in zip(positions, positions[1:])))
        dropped = sum(p["dropped"] for p in records)
        if any(g % interval for g in gaps) or missing > dropped:
            failures.add(f"status packets {gaps} symbols apart at STATUS_INTERVAL {interval}, "
                         f"{missing} missing and {dropped} status and event packets dropped")
        if len(interval_cycles) < 2 and len(sym_cycles) > 3 * interval:
            failures.add(f"{len(interval_cycles)} status packets by interval over {len(sym_cycles)} "
                         f"symbols at STATUS_INTERVAL {interval}")


def check_settled(p, cycle, settings, state, marks, failures):
    """TIMING_SETTLED against the model's settle count and the last STATUS read before it."""
    clears = [c for c in state.pulses["clear"] if c <= cycle]
    if not clears:
        failures.add(f"status packet {p['sequence']} at {cycle} comes before any clear of the loops")
        return
    since = cycle - clears[-1]
    wanted = seq.settled(since, settings)
    near = abs(since - settings["timing_settle"] * settings["symbol_clocks"]) <= EDGE
    if not near and p["timing_settled"] != wanted:
        failures.add(f"status packet {p['sequence']} at {cycle}: TIMING_SETTLED "
                     f"{p['timing_settled']}, {since} clocks after the clear the model says "
                     f"{int(wanted)}")
    reads = [a for a in marks["apb"] if not a["write"] and not a["err"]
             and a["addr"] == regs.addr("STATUS") and clears[-1] < a["cycle"] < cycle]
    if reads and not near:
        register = regs.status_field(reads[-1]["data"], "SETTLED")
        if p["timing_settled"] != register:
            failures.add(f"status packet {p['sequence']} at {cycle}: TIMING_SETTLED "
                         f"{p['timing_settled']}, STATUS.SETTLED read {register} at "
                         f"{reads[-1]['cycle']}")
    info(f"status packet {p['sequence']} at {cycle}: TIMING_SETTLED {p['timing_settled']}, "
         f"{since} clocks after the clear")


# ---------------------------------------------------------------------------
# one run
# ---------------------------------------------------------------------------

def check_plan(expect, failures):
    marks = read_observed(OUT / "observed.txt")
    stream = tp.read_stream(OUT / "stream.txt")
    cycles, re, im = read_symbols(OUT / "symbols.txt")
    changes = read_ctrl(OUT / "ctrl.txt")
    end = marks["end"][-1] if marks["end"] else None
    releases = marks["release"]
    if end is None or not releases or not marks["adc_start"]:
        failures.add("observed.txt lacks the release, the start of the samples or the end")
        return
    # The sink marks a reset only when it cuts a packet, so the epochs are
    # taken from the releases.
    epochs = [[p for p in (q for e in stream for q in e)
               if r <= p["cycle"] < (releases[n + 1] if n + 1 < len(releases) else end + 1)]
              for n, r in enumerate(releases)]

    for packet in (p for epoch in epochs for p in epoch):
        for error in packet.get("errors", []):
            failures.add(f"packet at {packet['cycle']}: {error}")
        if packet.get("cut") and not packet.get("open_end"):
            failures.add(f"packet cut at {packet['cycle']} after {packet['length']} beats")

    dropped_total = [0]
    for epoch, release in enumerate(releases):
        epoch_end = min([c for c in marks["reset"] if c > release] + [end])
        packets = [p for p in epochs[epoch] if not p.get("cut")]
        symbol_packets = [p for p in packets if p["type"] == tp.SYMBOL]
        state = StateLine(changes, failures, release, epoch_end)
        line, _, _ = fit_time(marks, release, epoch_end, symbol_packets, cycles, failures)
        if line is None:
            return
        enables = enable_line(marks, release, epoch_end)
        restarts = restart_commits(marks, release, epoch_end)

        events = []
        for p in packets:
            p["trigger"] = line.cycle_of(p["seconds"], p["ticks"], p["free"], epoch_end)
            if p["type"] == tp.EVENT:
                events.append({"source": p["source"], "target": p["target"], "cause": p["cause"],
                               "cycle": p["trigger"], "sequence": p["sequence"],
                               "dropped": p["dropped"]})
        for kind in (tp.SYMBOL, tp.STATUS, tp.EVENT):
            family = [p for p in packets if (p["type"] == tp.SYMBOL) == (kind == tp.SYMBOL)]
            times = [(p["seconds"], p["ticks"]) for p in family if p["type"] == kind]
            if times != sorted(times):
                failures.add(f"type {kind} packets leave out of time order")
        events_cycles = {}
        for e in events:
            name = regs.CAUSES[e["cause"]] if e["cause"] < len(regs.CAUSES) else "?"
            events_cycles.setdefault(name, []).append(e["cycle"])

        check_events(expect, events, state, marks, restarts, epoch, failures)
        check_lock_wait(expect, state, failures)
        transitions = transition_causes(expect, state, events, failures)
        check_status_reads(marks, state, transitions, release, epoch_end, failures)
        status = [p for p in packets if p["type"] == tp.STATUS]
        in_epoch = cycles[(cycles >= release) & (cycles < epoch_end)]
        records = [p for p in packets if p["type"] in (tp.STATUS, tp.EVENT)]
        check_status_packets(expect, status, records, line, state, enables, in_epoch, marks,
                             epoch_end, failures)
        admitted, built, last = check_symbol_packets(
            expect, symbol_packets, line, state, enables, restarts, events_cycles,
            (cycles, re, im), epoch_end, failures, dropped_total)
        info(f"epoch {epoch}: {len(symbol_packets)} symbol, {len(status)} status and {len(events)} "
             f"event packets; the model closes {len(built)} symbol packets")
        if epoch == 0:
            check_run(expect, admitted, built, last, packets, status, state, marks, restarts,
                      cycles, end, dropped_total, failures)


def check_run(expect, admitted, built, last, packets, status, state, marks, restarts, cycles, end,
              dropped_total, failures):
    if "carriers" in expect:
        check_transmitted(expect, admitted, cycles, marks, restarts, state, failures)
    if len(admitted) < expect.get("min_symbol_packets", 1):
        failures.add(f"{len(admitted)} symbol packets, expected at least "
                     f"{expect.get('min_symbol_packets', 1)}")
    closes = {}
    for a in admitted:
        closes[a["close"]] = closes.get(a["close"], 0) + 1
    info(f"symbol packets by close: {closes}")

    # packets the model closed long before the end must have left
    ready_always = not marks["ready"] or marks["ready"][-1][1] == "1"
    if ready_always:
        size = expect["settings"]["packet_symbols"]
        for n, b in enumerate(built[last + 1:], last + 1):
            close_cycle = int(cycles[b.symbols[-1]])
            if close_cycle + 4 * size * 700 < end:
                failures.add(f"the model's packet from symbol {b.first} ({b.count}, {b.close}) "
                             f"never left the stream")
                break

    max_drops = expect.get("max_drops")
    if max_drops is not None and dropped_total[0] > max_drops:
        failures.add(f"{dropped_total[0]} symbol packets dropped, expected at most {max_drops}")
    if expect.get("symbol_drops") and dropped_total[0] == 0:
        failures.add("no symbol packet was dropped under the stalled stream")
    record_dropped = sum(p["dropped"] for p in packets if p["type"] in (tp.STATUS, tp.EVENT))
    info(f"dropped: {dropped_total[0]} symbol packets, {record_dropped} status and event packets")
    if expect.get("record_drops") and record_dropped == 0:
        failures.add("no status or event packet was dropped under the stalled stream")
    records_seen = 0
    for p in packets:
        if p["type"] in (tp.STATUS, tp.EVENT):
            if p["type"] == tp.STATUS and p["record_drops"] > records_seen + p["dropped"]:
                failures.add(f"status packet {p['sequence']}: RECORD_DROPS {p['record_drops']} above "
                             f"the {records_seen + p['dropped']} counted in headers so far")
            if p["type"] == tp.STATUS and p["record_drops"] < records_seen:
                failures.add(f"status packet {p['sequence']}: RECORD_DROPS {p['record_drops']} below "
                             f"the {records_seen} counted in earlier headers")
            records_seen += p["dropped"]

    if expect.get("soft_saturates"):
        if not any(a["packet"]["trailer"] >> 2 & 1 for a in admitted):
            failures.add("no symbol packet reports a saturated soft value")
    early = expect.get("early_close")
    if early:
        short = [a for a in admitted if a["close"] == early and a["count"] < expect["settings"][
            "packet_symbols"]]
        if len(short) != 1:
            failures.add(f"{len(short)} packets closed early as {early}, expected one")
        elif early == "LEFT_TRACK" and not short[0]["packet"]["trailer"] & 1:
            failures.add("the packet closed by the loss of lock does not report LOCK_LOW")
        else:
            info(f"packet closed early as {early} with {short[0]['count']} symbols")
    for a in admitted:
        if a["close"] == "FULL" and a["packet"]["trailer"] & 0b10011:
            failures.add(f"full packet {a['packet']['sequence']} has trailer flags "
                         f"{a['packet']['trailer']:08b}")
    if expect.get("hold_frequency"):
        carrier = expect["carriers"][str(expect["channel"])]["freq_hz"]
        for (cycle, _, after), freqs in zip(state.changes(), state.freqs):
            if after == "HOLD" and len(freqs) == 2:
                loop, nco = (f * ti.F_CLOCK / 2.0**64 - carrier for f in freqs)
                info(f"HOLD at {cycle}: loop frequency {loop:+.1f} Hz, NCO {nco:+.1f} Hz from the "
                     f"carrier")
    if "track_before" in expect:
        entries = [c for c, _, to in state.changes() if to == "TRACK"]
        first = entries[0] - marks["adc_start"][0] if entries else None
        if first is None or first > expect["track_before"]:
            failures.add(f"TRACK at sample {first}, the fade starts at {expect['track_before']}")
    if "sweep" in expect:
        check_sweep(expect, state, status, marks, failures)
    check_sweep_writes(expect, state, failures)
    if "pull_in_drift_hz" in expect:
        carrier = expect["carriers"][str(expect["channel"])]["freq_hz"]
        for (cycle, before, after), freqs in zip(state.changes(), state.freqs):
            if before == "PULL_IN" and after == "SWEEP" and len(freqs) == 2:
                miss = freqs[1] * ti.F_CLOCK / 2.0**64 - carrier
                info(f"end of PULL_IN at {cycle}: NCO {miss:+.1f} Hz from the carrier")
                if abs(miss) > expect["pull_in_drift_hz"]:
                    failures.add(f"PULL_IN left the NCO {miss:+.1f} Hz from the carrier at {cycle}")
    if expect.get("pps_reject"):
        check_pps_reject(packets, marks, failures)
    if expect.get("track_entry_report"):
        report_entries(expect, state, status, marks)
    if "track_hold_symbols" in expect:
        check_track_hold(expect, state, cycles, end, failures)
    if "fll_rest" in expect:
        check_fll_rest(expect, status, marks, failures)


def carrier_offset_hz(expect, word):
    return word * ti.F_CLOCK / 2.0**64 - expect["carriers"][str(expect["channel"])]["freq_hz"]


def report_entries(expect, state, status, marks):
    """Loop and NCO frequency at every LOCK and TRACK entry, and the NCO in each TRACK."""
    for (cycle, before, after), freqs in zip(state.changes(), state.freqs):
        if after in ("LOCK", "TRACK", "HOLD") and len(freqs) == 2:
            loop, nco = (carrier_offset_hz(expect, f) for f in freqs)
            info(f"{before} -> {after} at {cycle}: loop frequency {loop:+.1f} Hz, NCO {nco:+.1f} Hz "
                 f"from the carrier")
    entries = [c for c, _, to in state.changes() if to == "TRACK"]
    for n, entry in enumerate(entries):
        leave = next((c for c, before, _ in state.changes() if before == "TRACK" and c > entry), None)
        inside = [carrier_offset_hz(expect, p["nco_freq"]) for p in status if p["trigger"] is not None
                  and p["trigger"] > entry and (leave is None or p["trigger"] < leave)]
        if inside:
            info(f"TRACK from {entry}: {len(inside)} status packets, NCO from the carrier mean "
                 f"{np.mean(inside):+.1f} Hz, worst {max(inside, key=abs):+.1f} Hz")


def check_track_hold(expect, state, cycles, end, failures):
    """The last TRACK lasts to the end and holds at least the wanted number of symbols."""
    changes = state.changes()
    if not changes or changes[-1][2] != "TRACK":
        failures.add(f"the run ends in {state.at(end)}, not in TRACK")
        return
    entry = changes[-1][0]
    held = int(np.sum((cycles > entry) & (cycles < end)))
    info(f"last TRACK from {entry}: {held} symbols to the end of the run")
    if held < expect["track_hold_symbols"]:
        failures.add(f"last TRACK holds {held} symbols, expected at least "
                     f"{expect['track_hold_symbols']}")


def check_fll_rest(expect, status, marks, failures):
    """Mean NCO offset from the carrier over the window, from the status packets,
    with the FLL steering alone in PULL_IN."""
    rest = expect["fll_rest"]
    starts = [c for c, text in marks["mark"] if text == "window"]
    if not starts:
        failures.add("no window mark in the plan")
        return
    inside = [p for p in status if p["trigger"] is not None and p["trigger"] >= starts[0]]
    off = [p for p in inside if p["state"] != regs.STATE["PULL_IN"]]
    if off:
        failures.add(f"{len(off)} status packets of the window outside PULL_IN")
    values = np.array([carrier_offset_hz(expect, p["nco_freq"]) for p in inside])
    if len(values) < 16:
        failures.add(f"{len(values)} status packets in the window, expected many more")
        return
    mean, spread = float(np.mean(values)), float(np.std(values))
    half = len(values) // 2

    # The FLL frequency decorrelates over about 1 / g1 updates, so the window
    # holds g1 x window independent looks at it.
    looks = max(1.0, rest["g1"] * rest["window_updates"] / 2.0)
    error = spread / np.sqrt(looks)
    info(f"FLL rest point: {len(values)} status packets, NCO from the carrier mean {mean:+.1f} Hz "
         f"(halves {np.mean(values[:half]):+.1f}, {np.mean(values[half:]):+.1f}), spread "
         f"{spread:.1f} Hz, standard error of the mean {error:.1f} Hz; K_be {rest['k_be']:.0f} LSB "
         f"per Rs, so 1 LSB of error bias is {1e6 / rest['k_be']:.0f} Hz")
    if 3.0 * error > rest["bound_hz"] / 2.0:
        failures.add(f"the window mean is too noisy ({error:.1f} Hz) to resolve a bias against "
                     f"the bound of {rest['bound_hz']:.1f} Hz")
    if abs(mean) > rest["bound_hz"]:
        failures.add(f"mean NCO offset {mean:+.1f} Hz from the carrier, bound {rest['bound_hz']:.1f} Hz")


def check_pps_reject(packets, marks, failures):
    """The first status or event packet triggered after the rejected edge carries PPS_REJECT."""
    glitches = marks.get("glitch", [])
    records = [p for p in packets if p["type"] in (tp.STATUS, tp.EVENT) and p["trigger"] is not None]
    for glitch in glitches:
        after = [p for p in records if p["trigger"] > glitch + 8]
        before = [p for p in records if p["trigger"] < glitch]
        if not after:
            failures.add(f"no status or event packet after the PPS glitch at {glitch}")
        elif not after[0]["pps_reject"]:
            failures.add(f"packet {after[0]['sequence']} after the PPS glitch at {glitch} has no "
                         f"PPS_REJECT")
        if before and before[-1]["pps_reject"]:
            failures.add(f"packet {before[-1]['sequence']} before the PPS glitch has PPS_REJECT")
        if len(after) > 1 and after[1]["pps_reject"]:
            failures.add(f"packet {after[1]['sequence']} repeats PPS_REJECT")


def check_sweep_writes(expect, state, failures):
    """The NCO at each PULL_IN entry from SWEEP sits on its step of the frame."""
    settings = expect["settings"]
    steps = settings["sweep_steps"]
    step = settings["sweep_step"] << 32
    visits = 0
    for (cycle, before, after), freqs in zip(state.changes(), state.freqs):
        if before == "SWEEP" and after == "PULL_IN" and len(freqs) == 2:
            visits += 1
            k = seq.sweep_offset(visits % (2 * steps + 1))
            wanted = settings["nominal"] + k * step
            miss = (freqs[1] - wanted) * ti.F_CLOCK / 2.0**64
            if abs(miss) > 1.0:
                failures.add(f"NCO {miss:+.1f} Hz from sweep step {k} at the PULL_IN entry at {cycle}")
    if visits:
        info(f"{visits} sweep writes put the NCO on its step")


def check_sweep(expect, state, status, marks, failures):
    offset = expect["sweep"]["offset_steps"]
    steps = expect["settings"]["sweep_steps"]
    track = [c for c, _, to in state.changes() if to == "TRACK"]
    if not track:
        failures.add(f"no TRACK with the carrier {offset} sweep steps from the prediction")
        return
    reads = [a for a in marks["apb"] if not a["write"] and a["addr"] == regs.addr("STATUS")
             and a["cycle"] > track[0] and regs.status_field(a["data"], "STATE") == regs.STATE["TRACK"]]
    if reads:
        index = regs.status_field(reads[-1]["data"], "SWEEP_INDEX")
        k = seq.sweep_offset(index)
        info(f"TRACK at sweep step {index} (offset {k} steps), carrier {offset} steps away")
        if abs(k - offset) > 0.5 or index > 2 * steps:
            failures.add(f"TRACK at sweep step {index} ({k} steps), carrier at {offset} steps")
        earlier = [i for i in range(index) if abs(seq.sweep_offset(i) - offset) <= 0.5]
        if earlier:
            failures.add(f"sweep passed step {earlier[0]}, which holds the carrier, before step {index}")


# ---------------------------------------------------------------------------
# time registers
# ---------------------------------------------------------------------------

def time_reads(marks, epoch_start, epoch_end):
    """(access clock, seconds, ticks, free) of each TIME_SECONDS read and the TIME_TICKS read after it."""
    reads = []
    accesses = [a for a in marks["apb"] if epoch_start < a["cycle"] < epoch_end and not a["write"]]
    for first, second in zip(accesses, accesses[1:]):
        if first["addr"] == regs.addr("TIME_SECONDS") and second["addr"] == regs.addr("TIME_TICKS"):
            reads.append((first["cycle"], first["data"], second["data"] & FULL30,
                          second["data"] >> 30 & 1))
    return reads


def check_time(failures):
    """TIME_SECONDS and TIME_TICKS against the model's time line in every epoch.

    The offset of the time line from the release and the PPS synchronizer's
    delay are free constants, one pair for the whole run.
    """
    marks = read_observed(OUT / "observed.txt")
    releases = marks["release"]
    end = marks["end"][-1] if marks["end"] else None
    if end is None or not releases:
        failures.add("observed.txt lacks the release or the end")
        return
    epochs = []
    for release in releases:
        epoch_end = min([c for c in marks["reset"] if c > release] + [end])
        reads = time_reads(marks, release, epoch_end)
        if len(reads) < 2:
            failures.add(f"{len(reads)} time reads in the epoch from {release}")
            return
        epochs.append((release, epoch_end, reads))
    first_miss = None
    for delay in range(1, 7):
        for start in sorted(range(-4, 5), key=abs):
            misses = []
            for release, epoch_end, reads in epochs:
                line = tp.TimeLine(release + start, time_events(marks, release, epoch_end, delay))
                misses += [(r, line.at(r[0])) for r in reads if line.at(r[0]) != r[1:]]
            if not misses:
                info(f"{sum(len(e[2]) for e in epochs)} time reads fit the time line "
                     f"{start} clocks after the release, PPS delay {delay} clocks")
                return
            if delay == 2 and start == 0:
                first_miss = misses[0]
    (cycle, seconds, ticks, free), wanted = first_miss
    failures.add(f"no time line fits the time reads; with PPS delay 2 the read at {cycle} gives "
                 f"seconds {seconds}, ticks {ticks}, free running {free}, the model {wanted}")


def main():
    global OUT
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    OUT = Path(opts.out)
    expect = json.loads((OUT / "expect.json").read_text(encoding="ascii"))
    failures = Failures()
    if expect.get("kind") == "plan":
        check_plan(expect, failures)
    elif expect.get("kind") == "time":
        check_time(failures)
    elif expect.get("commit_cases"):
        refused = sum(1 for _, fail in expect["commit_cases"] if fail)
        info(f"{len(expect['commit_cases'])} commit cases, {refused} refused by the model")
    print(f"{len(failures)} failures")
    return 1 if failures else 0


OUT = Path(".")

if __name__ == "__main__":
    sys.exit(main())
