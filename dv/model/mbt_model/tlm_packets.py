"""Packets of the telemetry demodulator: formats, soft decisions, packet boundaries and time."""

import copy
from dataclasses import dataclass, field

from .records import Timestamp

SYMBOL, STATUS, EVENT = 4, 5, 6
TYPES = (SYMBOL, STATUS, EVENT)
BPSK, QPSK = 0, 1
PER_BEAT = {BPSK: 8, QPSK: 4}
CLOSES = ("FULL", "DISABLED", "SYMBOLS_OFF", "LEFT_TRACK", "REQUEST", "GAP")
CLOSE = {name: code for code, name in enumerate(CLOSES)}
DROP_MAX = 65535
GAP_CLOCKS = 1 << 20
STATUS_BEATS = 6
EVENT_BEATS = 3


def bits(word, msb, lsb):
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def packet_size(count, modulation):
    return -(-count // PER_BEAT[modulation]) + 3


# ---------------------------------------------------------------------------
# soft decisions
# ---------------------------------------------------------------------------

def soft(x, shift):
    """8-bit soft value of one component and whether it saturated."""
    if shift == 0:
        q = x
    else:
        q, rem = divmod(x, 1 << shift)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and q & 1):
            q += 1
    saturated = x < -128 << shift or x > 127 << shift or q > 127
    return max(-128, min(127, q)), saturated


def soft_symbol(re, im, shift, modulation):
    i, sat_i = soft(re, shift)
    q, sat_q = soft(im, shift)
    if modulation == BPSK:
        return (i,), sat_i
    return (i, q), sat_i or sat_q


def data_beats(values, modulation):
    """Data beats of a packet from its soft values, first symbol in the lowest byte."""
    per = PER_BEAT[modulation]
    beats = []
    for first in range(0, len(values), per):
        word = 0
        for k, value in enumerate(values[first:first + per]):
            if modulation == BPSK:
                word |= (value[0] & 0xFF) << (8 * k)
            else:
                word |= ((value[0] & 0xFF) | ((value[1] & 0xFF) << 8)) << (16 * k)
        beats.append(word)
    return beats


# ---------------------------------------------------------------------------
# decoding
# ---------------------------------------------------------------------------

def decode_time(word):
    return {"seconds": bits(word, 63, 32), "free": bits(word, 31, 31), "ticks": bits(word, 29, 0),
            "time_reserved": bits(word, 30, 30)}


def decode(words):
    """Fields of one packet and a list of format errors."""
    errors = []
    header = words[0]
    p = {"type": bits(header, 63, 60), "beats": bits(header, 59, 50),
         "sequence": bits(header, 49, 34), "length": len(words), "words": words}
    if p["type"] not in TYPES:
        return p, [f"packet type {p['type']} in header {header:016x}"]
    if p["beats"] != len(words):
        errors.append(f"BEATS {p['beats']} but TLAST on beat {len(words)}")
    if len(words) < 2:
        return p, errors + ["packet without a time beat"]
    p.update(decode_time(words[1]))
    if p["time_reserved"]:
        errors.append("reserved bit 30 of the time beat set")

    if p["type"] == SYMBOL:
        p.update(modulation=bits(header, 33, 33), count=bits(header, 32, 22),
                 close=bits(header, 21, 19), dropped=bits(header, 15, 0))
        if bits(header, 18, 16):
            errors.append(f"reserved symbol header bits set: {header:016x}")
        if not 1 <= p["count"] <= 1024:
            errors.append(f"COUNT {p['count']}")
        elif p["beats"] != packet_size(p["count"], p["modulation"]):
            errors.append(f"BEATS {p['beats']} for COUNT {p['count']}")
        if p["close"] >= len(CLOSES):
            errors.append(f"CLOSE {p['close']}")
        if len(words) >= 4:
            trailer = words[-1]
            p["trailer"] = bits(trailer, 7, 0)
            if (bits(trailer, 63, 60) != SYMBOL or bits(trailer, 49, 34) != p["sequence"]
                    or bits(trailer, 33, 33) != p["modulation"] or bits(trailer, 32, 22) != p["count"]):
                errors.append(f"trailer {trailer:016x} does not repeat the header {header:016x}")
            if bits(trailer, 59, 50) or bits(trailer, 21, 8):
                errors.append(f"reserved trailer bits set: {trailer:016x}")
            p["data"] = words[2:-1]
            per = PER_BEAT[p["modulation"]]
            spare = len(p["data"]) * per - p["count"]
            if p["data"] and 0 <= spare < per and spare:
                width = 8 if p["modulation"] == BPSK else 16
                if p["data"][-1] >> (width * (per - spare)):
                    errors.append("bytes after the last symbol are not zero")
        else:
            errors.append("symbol packet shorter than four beats")
        return p, errors

    p.update(state=bits(header, 33, 31), modulation=bits(header, 30, 30), enable=bits(header, 29, 29),
             packet_open=bits(header, 28, 28), pps_reject=bits(header, 17, 17),
             dropped=bits(header, 15, 0))
    if bits(header, 27, 18) or bits(header, 16, 16):
        errors.append(f"reserved header bits set: {header:016x}")
    if p["type"] == STATUS:
        if len(words) != STATUS_BEATS:
            errors.append(f"status packet of {len(words)} beats")
            return p, errors
        b3, b4, b5 = words[3], words[4], words[5]
        p.update(nco_freq=signed(words[2], 64), nco_rate=signed(bits(b3, 63, 32), 32),
                 rate_offset=signed(bits(b3, 31, 0), 32), esn0=signed(bits(b4, 63, 48), 16),
                 agc_gain=signed(bits(b4, 47, 32), 16), lock_metric=signed(bits(b4, 31, 16), 16),
                 be_error=signed(bits(b4, 15, 0), 16), symbol_drops=bits(b5, 63, 48),
                 record_drops=bits(b5, 47, 32), be_alarm=bits(b5, 5, 5), timing_flag=bits(b5, 4, 4),
                 # TIMING_SETTLED is the sequencer's STATUS.SETTLED
                 timing_settled=bits(b5, 3, 3), handover_done=bits(b5, 2, 2),
                 fll_converged=bits(b5, 1, 1), carrier_locked=bits(b5, 0, 0))
        if bits(b5, 31, 6):
            errors.append(f"reserved status bits set: {b5:016x}")
    else:
        if len(words) != EVENT_BEATS:
            errors.append(f"event packet of {len(words)} beats")
            return p, errors
        b2 = words[2]
        p.update(cause=bits(b2, 11, 8), source=bits(b2, 5, 3), target=bits(b2, 2, 0))
        if bits(b2, 63, 12) or bits(b2, 7, 6):
            errors.append(f"reserved event bits set: {b2:016x}")
    return p, errors


def read_stream(path):
    """Packets per reset epoch from the sink's log; a packet cut by a reset is marked."""
    epochs = [[]]
    beats = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "R":
                    if beats:
                        epochs[-1].append({"cut": True, "cycle": beats[0][0], "length": len(beats)})
                    beats = []
                    epochs.append([])
                elif words[0] == "B":
                    beats.append((int(words[1]), int(words[3], 16)))
                    if words[2] == "1":
                        packet, errors = decode([b for _, b in beats])
                        packet.update(cut=False, cycle=beats[0][0], end=beats[-1][0], errors=errors)
                        epochs[-1].append(packet)
                        beats = []
                else:
                    raise ValueError(words[0])
            except (IndexError, ValueError) as error:
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}") from error
    if beats:
        epochs[-1].append({"cut": True, "cycle": beats[0][0], "length": len(beats), "open_end": True})
    return epochs


# ---------------------------------------------------------------------------
# packet boundaries
# ---------------------------------------------------------------------------

@dataclass
class Packet:
    first: int  # index of the first symbol
    count: int = 0
    close: str = ""
    symbols: list = field(default_factory=list)


def boundaries(taken, breaks, size):
    """Packets that the open and close rules make of a run of symbols.

    `taken` lists (index, cycle) of the symbols taken, in order. `breaks` maps a
    symbol index to the reason that closes a packet right after that symbol
    (the state, ENABLE or a close request changed before the next symbol).
    """
    packets = []
    current = None
    for index, _ in taken:
        if current is None:
            current = Packet(index)
        current.symbols.append(index)
        current.count += 1
        if current.count == size:
            current.close = "FULL"
        elif index in breaks:
            current.close = breaks[index]
        if current.close:
            packets.append(current)
            current = None
    return packets, current


# ---------------------------------------------------------------------------
# time of day
# ---------------------------------------------------------------------------

def counted_edges(rises, start, delay):
    """Clocks at which mbt_timestamp sees the PPS edges of an epoch that starts at a release.

    `rises` are the clocks at which pps_i rises on the pin. The PPS source is
    not reset with the block, so pps_i can be high at the release. A rise
    counts only once pps_i has been seen low since the release, so a level
    that was already high there makes no edge, and the first rise after the
    release is the first edge.
    """
    return [r + delay for r in rises if r > start]


class TimeLine:
    """Time shown on time_o in every clock, from the clock after the reset release on.

    Events are (cycle, kind, value) with kind 'edge' (a rising edge after the
    synchronizer, as mbt_timestamp sees it), 'period', 'window', 'rearm' or
    'seconds', each acting in the clock given.
    """

    def __init__(self, start, events):
        self.period = 600_000_000
        self.window = 60_000
        self.bases = []
        state = Timestamp()
        cycle = start
        grouped = {}
        for event_cycle, kind, value in events:
            if event_cycle >= start:
                grouped.setdefault(event_cycle, []).append((kind, value))
        for event_cycle in sorted(grouped):
            if event_cycle > cycle:
                self.bases.append((cycle, copy.copy(state)))
                _advance(state, event_cycle - cycle)
                cycle = event_cycle
            edge = rearm = False
            load = None
            for kind, value in grouped[event_cycle]:
                if kind == "period":
                    self.period = value
                elif kind == "window":
                    self.window = value
                elif kind == "rearm":
                    rearm = True
                elif kind == "seconds":
                    load = value
                elif kind == "edge":
                    edge = True
            self.bases.append((cycle, copy.copy(state)))
            state.step(edge, rearm, load is not None, load or 0, self.period, self.window)
            cycle += 1
        self.bases.append((cycle, copy.copy(state)))

    def at(self, cycle):
        """(seconds, ticks, free) in a clock."""
        base_cycle, base = self.bases[0]
        if cycle < base_cycle:
            return None
        for candidate_cycle, candidate in self.bases:
            if candidate_cycle <= cycle:
                base_cycle, base = candidate_cycle, candidate
            else:
                break
        state = copy.copy(base)
        _advance(state, cycle - base_cycle)
        return state.seconds, state.ticks, int(state.free)


    def segments(self, end):
        """Runs of clocks in which ticks goes up by one, as (first cycle, seconds, ticks, free, length)."""
        runs = []
        for number, (base_cycle, base) in enumerate(self.bases):
            stop = self.bases[number + 1][0] if number + 1 < len(self.bases) else end
            state = copy.copy(base)
            cycle = base_cycle
            while cycle < stop:
                last = state.expected - 1 + state.window
                length = min(stop - cycle, last - state.ticks + 1)
                runs.append((cycle, state.seconds, state.ticks, int(state.free), length))
                _advance(state, length)
                cycle += length
        return runs

    def cycle_of(self, seconds, ticks, free, end):
        """The clock that shows a time, or None."""
        for first, run_seconds, run_ticks, run_free, length in self.segments(end):
            if run_seconds == seconds and run_free == free and run_ticks <= ticks < run_ticks + length:
                return first + ticks - run_ticks
        return None


def _advance(state, clocks):
    """Clocks without an edge: ticks count and the flywheel ends the seconds."""
    while clocks > 0:
        last = state.expected - 1 + state.window
        to_last = last - state.ticks
        if clocks <= to_last:
            state.ticks += clocks
            return
        clocks -= to_last + 1
        state.seconds = (state.seconds + 1) & 0xFFFFFFFF
        state.ticks = state.window
        state.free = True
        state.began_by_edge = False
