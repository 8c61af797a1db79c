#!/usr/bin/env python3
"""Rebuilds the telemetry packets from the logged inputs and checks the stream."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import records  # noqa: E402

MAX_SHOWN = 12
TRACK = 4
QPSK = 1
PACKET_MIN, PACKET_MAX = 64, 1024
GAP = 1 << 20
TYPE_SYMBOL, TYPE_STATUS, TYPE_EVENT = 4, 5, 6
CLOSE_FULL, CLOSE_DISABLED, CLOSE_OFF, CLOSE_LEFT, CLOSE_REQUEST, CLOSE_GAP = range(6)
# trailer flag bits
LOOP_SAT, TIMING_SAT, DEMOD_SAT, BE_ALARM, TIMING_FLAG, SOFT_SAT, SLIP, LOCK_LOW = (
    7, 6, 5, 4, 3, 2, 1, 0)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def soft(value, shift):
    """Round half to even and saturate to 8 bits, as the soft decision rule gives."""
    floor = value >> shift
    if shift == 0:
        rounded = value
    else:
        rest = value - (floor << shift)
        half = 1 << (shift - 1)
        rounded = floor + (1 if rest > half or (rest == half and floor & 1) else 0)
    if floor > 127 or rounded > 127:
        return 127, True
    if floor < -128:
        return -128, True
    return rounded, False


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


def read_packets(path):
    packets = []
    beats = []
    cuts = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "R":
            cuts.append(int(words[1]))
            beats = []
            continue
        _, cycle, last, data = words
        beats.append((int(cycle), int(data, 16)))
        if last == "1":
            packets.append(beats)
            beats = []
    return packets, beats


class Inputs:
    def __init__(self):
        self.cfg = [64, 0, 0, 0, 0, 0]
        self.state = 0
        self.enable = 0
        self.close = 0
        self.modulation = 0
        self.period = (600_000_000, 0)
        self.demod = [0] * 16
        self.nco = (0, 0)


def model_epoch(events, start, stop, inputs):
    """Packets the spec gives for one reset epoch: symbol segments and record triggers."""
    clock = records.Timestamp()
    segments = []
    triggers = []
    packet = None
    remaining = 0
    for cycle in range(start, stop):
        edge = False
        symbol = None
        request = False
        event = None
        for kind, values in events.get(cycle, ()):
            if kind == "cfg":
                inputs.cfg = values
            elif kind == "ctl":
                inputs.state, inputs.enable, inputs.close, inputs.modulation = values
            elif kind == "period":
                inputs.period = (values[0], values[1])
            elif kind == "edge":
                edge = True
            elif kind == "sym":
                symbol = values
            elif kind == "req":
                request = True
            elif kind == "event":
                event = values
            elif kind == "demod":
                inputs.demod = values
            elif kind == "nco":
                inputs.nco = (values[0], values[1])
        now = clock.time()
        length, shift, interval, symbol_enable, status_enable, event_enable = inputs.cfg
        (agc_gain, demod_sat, be_error, fll_converged, be_alarm, handover_done, timing_settled,
         timing_flag, timing_sat, rate_offset, locked, lock_metric, loop_sat, esn0, slip,
         _) = inputs.demod

        # symbol packets
        taken = (symbol is not None and inputs.state == TRACK and inputs.enable
                 and symbol_enable)
        if taken and packet is None and inputs.close:
            segments.append({"forced": True, "open": cycle, "count": 1})
            taken = False
        if taken and packet is None:
            packet = {"forced": False, "open": cycle, "time": now, "mod": inputs.modulation,
                      "length": min(max(length, PACKET_MIN), PACKET_MAX), "soft": [],
                      "flags": 0, "last": cycle}
        if packet is not None:
            flags = ((loop_sat << LOOP_SAT) | (timing_sat << TIMING_SAT)
                     | (demod_sat << DEMOD_SAT) | (be_alarm << BE_ALARM)
                     | (timing_flag << TIMING_FLAG) | (slip << SLIP)
                     | ((not locked) << LOCK_LOW))
            if taken:
                re, re_sat = soft(symbol[0], shift)
                im, im_sat = soft(symbol[1], shift)
                packet["soft"].append((re, im))
                packet["last"] = cycle
                if re_sat or (packet["mod"] == QPSK and im_sat):
                    flags |= 1 << SOFT_SAT
            packet["flags"] |= flags
            full = taken and len(packet["soft"]) == packet["length"]
            reasons = [(full, CLOSE_FULL), (not inputs.enable, CLOSE_DISABLED),
                       (not symbol_enable, CLOSE_OFF), (inputs.state != TRACK, CLOSE_LEFT),
                       (inputs.close, CLOSE_REQUEST),
                       (not taken and cycle - packet["last"] >= GAP, CLOSE_GAP)]
            reason = next((r for held, r in reasons if held), None)
            if reason is not None:
                packet["reason"] = reason
                packet["close"] = cycle
                packet["count"] = len(packet["soft"])
                segments.append(packet)
                packet = None

        # status interval and record triggers
        on_time = symbol is not None
        run = status_enable and interval != 0
        reload = not run or remaining == 0
        interval_end = not reload and on_time and remaining == 1
        if reload or interval_end:
            remaining = interval
        elif on_time:
            remaining -= 1
        context = (inputs.state, inputs.modulation, inputs.enable)
        if event is not None and event_enable:
            triggers.append({"kind": TYPE_EVENT, "cycle": cycle, "time": now,
                             "context": context, "event": event})
        if status_enable and (request or interval_end):
            triggers.append({"kind": TYPE_STATUS, "cycle": cycle, "time": now,
                             "context": context, "nco": inputs.nco,
                             "demod": list(inputs.demod)})

        clock.step(edge, False, False, 0, inputs.period[0], inputs.period[1])
    return segments, triggers, packet


def symbol_beats(segment, sequence, dropped):
    count = segment["count"]
    per_beat = 4 if segment["mod"] == QPSK else 8
    data_beats = -(-count // per_beat)
    header = ((TYPE_SYMBOL << 60) | ((data_beats + 3) << 50) | (sequence << 34)
              | (segment["mod"] << 33) | (count << 22) | (segment["reason"] << 19) | dropped)
    beats = [header, records.time_beat(segment["time"])]
    for index in range(data_beats):
        word = 0
        for k, (re, im) in enumerate(segment["soft"][index * per_beat:(index + 1) * per_beat]):
            if per_beat == 4:
                word |= ((re & 0xFF) | ((im & 0xFF) << 8)) << (16 * k)
            else:
                word |= (re & 0xFF) << (8 * k)
        beats.append(word)
    beats.append((TYPE_SYMBOL << 60) | (sequence << 34) | (segment["mod"] << 33) | (count << 22)
                 | segment["flags"])
    return beats


def record_beats(trigger, sequence, dropped):
    """Expected beats and a mask of the bits that the spec fixes exactly."""
    state, modulation, enable = trigger["context"]
    beats_count = 3 if trigger["kind"] == TYPE_EVENT else 6
    header = ((trigger["kind"] << 60) | (beats_count << 50) | (sequence << 34) | (state << 31)
              | (modulation << 30) | (enable << 29) | dropped)
    # PACKET_OPEN depends on the unit's internal timing
    masks = [~(1 << 28) & (2**64 - 1), 2**64 - 1]
    beats = [header, records.time_beat(trigger["time"])]
    if trigger["kind"] == TYPE_EVENT:
        source, target, cause = trigger["event"]
        beats.append((cause << 8) | (source << 3) | target)
        masks.append(2**64 - 1)
    else:
        (agc_gain, _, be_error, fll_converged, be_alarm, handover_done, timing_settled,
         timing_flag, _, rate_offset, locked, lock_metric, _, esn0, _, _) = trigger["demod"]
        freq, rate = trigger["nco"]
        beats.append(freq & (2**64 - 1))
        beats.append(((rate & 0xFFFFFFFF) << 32) | (rate_offset & 0xFFFFFFFF))
        beats.append(((esn0 & 0xFFFF) << 48) | ((agc_gain & 0xFFFF) << 32)
                     | ((lock_metric & 0xFFFF) << 16) | (be_error & 0xFFFF))
        beats.append((be_alarm << 5) | (timing_flag << 4) | (timing_settled << 3)
                     | (handover_done << 2) | (fll_converged << 1) | locked)
        masks += [2**64 - 1, 2**64 - 1, 2**64 - 1, (1 << 32) - 1]
    return beats, masks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    try:
        events, resets = read_inputs(out / "inputs.txt")
        packets, partial = read_packets(out / "beats.txt")
        log = (out / "sim.log").read_text()
    except (OSError, ValueError) as error:
        print(f"ERROR: {error}")
        return 1
    settings = next((line.split() for line in log.splitlines() if line.startswith("settings")),
                    None)
    if settings is None:
        print("ERROR: no settings line in the simulation log")
        return 1
    no_backpressure = int(settings[2]) == 1000 and int(settings[4]) == 0
    expect_drops = int(settings[6]) != 0

    errors = 0

    def fail(text):
        nonlocal errors
        errors += 1
        if errors <= MAX_SHOWN:
            print("ERROR:", text)

    if partial:
        fail(f"stream ends inside a packet of {len(partial)} beats")

    last_cycle = max(list(events) + [p[-1][0] for p in packets] + [0]) + 1
    epochs = []
    for k, (cycle, level) in enumerate(resets):
        if level == 1:
            stop = next((c for c, v in resets[k + 1:] if v == 0), last_cycle)
            epochs.append((cycle, stop))
    if not epochs:
        print("ERROR: no reset release in the log")
        return 1

    inputs = Inputs()
    totals = defaultdict(int)
    for number, (start, stop) in enumerate(epochs):
        final = number == len(epochs) - 1
        segments, triggers, still_open = model_epoch(events, start, stop, inputs)
        if final and still_open is not None:
            fail("the model still has an open packet at the end")
        stream = [p for p in packets if start <= p[0][0] < stop]
        position = {"symbol": 0, "record": 0}
        sequence = {"symbol": 0, "record": 0}
        symbol_drops_seen = record_drops_seen = 0
        for index, packet in enumerate(stream):
            data = [d for _, d in packet]
            header = data[0]
            kind = field(header, 60, 4)
            where = f"epoch {number} packet {index} (cycle {packet[0][0]}, type {kind})"
            if field(header, 50, 10) != len(data):
                fail(f"{where}: BEATS {field(header, 50, 10)} but {len(data)} beats to TLAST")
                continue
            queue = "symbol" if kind == TYPE_SYMBOL else "record"
            if field(header, 34, 16) != sequence[queue]:
                fail(f"{where}: SEQUENCE {field(header, 34, 16)}, expected {sequence[queue]}")
            dropped = field(header, 0, 16)
            if kind == TYPE_SYMBOL:
                first = position["symbol"] + dropped
                if first >= len(segments):
                    fail(f"{where}: {dropped} drops reported but the model has only "
                         f"{len(segments) - position['symbol']} packets left")
                    break
                segment = segments[first]
                if segment["forced"]:
                    fail(f"{where}: a packet opened under a close request was sent")
                    break
                want = symbol_beats(segment, sequence[queue], dropped)
                if want != data:
                    bad = next(k for k, (w, d) in enumerate(zip(want + [None] * len(data),
                                                                 data)) if w != d)
                    fail(f"{where}: beat {bad} of {len(data)} is {data[bad]:016x}, expected "
                         f"{(want[bad] if bad < len(want) else 0):016x} (model packet opened "
                         f"at {segment['open']}, {len(want)} beats)")
                forced = sum(s["forced"] for s in segments[position["symbol"]:first])
                totals["forced_drops"] += forced
                totals["drops"] += dropped - forced
                totals["symbols"] += segment["count"]
                totals["short"] += segment["reason"] != CLOSE_FULL
                totals[f"close_{segment['reason']}"] += 1
                totals["symbol_packets"] += 1
                position["symbol"] = first + 1
            elif kind in (TYPE_STATUS, TYPE_EVENT):
                first = position["record"] + dropped
                if first >= len(triggers):
                    fail(f"{where}: {dropped} drops reported but only "
                         f"{len(triggers) - position['record']} triggers left")
                    break
                trigger = triggers[first]
                want, masks = record_beats(trigger, sequence[queue], dropped)
                if len(want) != len(data) or any((w ^ d) & m for w, d, m in
                                                 zip(want, data, masks)):
                    fail(f"{where}: got {[hex(d) for d in data]}, expected "
                         f"{[hex(w) for w in want]} (trigger at {trigger['cycle']})")
                if kind == TYPE_STATUS:
                    symbol_drops, record_drops = field(data[5], 48, 16), field(data[5], 32, 16)
                    if symbol_drops < symbol_drops_seen or record_drops < record_drops_seen:
                        fail(f"{where}: drop totals went down")
                    symbol_drops_seen, record_drops_seen = symbol_drops, record_drops
                totals["record_drops"] += dropped
                totals["records"] += 1
                position["record"] = first + 1
            else:
                fail(f"{where}: unknown packet type")
                continue
            sequence[queue] = (sequence[queue] + 1) & 0xFFFF

        if final:
            left = segments[position["symbol"]:]
            if no_backpressure and any(not s["forced"] for s in left):
                fail(f"{sum(not s['forced'] for s in left)} symbol packets never sent "
                     "without backpressure")
            if no_backpressure and position["record"] != len(triggers):
                fail(f"{len(triggers) - position['record']} status or event packets never sent "
                     "without backpressure")
        if no_backpressure and totals["drops"] + totals["record_drops"] != 0:
            fail(f"drops without backpressure: {totals['drops']} symbol packets, "
                 f"{totals['record_drops']} records")
        totals["segments"] += len(segments)
        totals["triggers"] += len(triggers)

    if expect_drops and (totals["drops"] == 0 or totals["record_drops"] == 0):
        fail("the test was meant to drop symbol packets and records, and did not")
    if "TEST PASSED" not in log:
        fail("the simulation did not pass")
    if totals["symbol_packets"] == 0 or totals["records"] == 0:
        fail("the stream carried no symbol packet or no record")
    print("checked: " + ", ".join(f"{k} {v}" for k, v in sorted(totals.items())))
    if errors:
        print(f"ERROR: {errors} errors")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
