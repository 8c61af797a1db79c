"""Time of day from the PPS, and the records of the output unit, bit-exact."""

E_MIN = 64
E_MAX = 671_088_640
E_RESET = 600_000_000
DROP_MAX = 65535

MEASUREMENT = 1
EVENT = 2
STATUS = 3


def limit_period(value):
    return min(max(value, E_MIN), E_MAX)


class PpsEdge:
    """Rising edges of the synchronized pps_i, one clock at a time.

    The source is not reset with the block, so a level that is high when the
    reset ends is no edge. An edge counts only once pps_i has been seen low
    since the reset.
    """

    def __init__(self):
        self.seen_low = False
        self.previous = False

    def step(self, level):
        edge = bool(level) and not self.previous and self.seen_low
        self.seen_low = self.seen_low or not level
        self.previous = bool(level)
        return edge


class Timestamp:
    """Steps one clock at a time; time() is the value shown in the current clock."""

    def __init__(self):
        self.seconds = 0
        self.ticks = 0
        self.free = True
        self.expected = E_RESET
        self.window = 0
        self.armed = True
        self.began_by_edge = False
        self.pending = None

    def time(self):
        return self.seconds, self.ticks, self.free

    def step(self, edge, rearm, load, seconds_value, period, window):
        """Advance past one clock; returns 'accept', 'reject', 'missing' or None."""
        outcome = None
        last = self.expected - 1 + self.window
        if edge and (self.armed or self.expected - 1 - self.window <= self.ticks <= last):
            if self.armed:
                self.expected = limit_period(period)
            elif self.began_by_edge:
                self.expected = limit_period(self.ticks + 1)
            self.window = min(window, self.expected // 2 - 1)
            self.armed = False
            if self.pending is not None:
                self.seconds = self.pending
                self.pending = None
            else:
                self.seconds = (self.seconds + 1) & 0xFFFFFFFF
            self.ticks = 0
            self.free = False
            self.began_by_edge = True
            outcome = "accept"
        else:
            if edge:
                outcome = "reject"
            if self.ticks == last:
                self.seconds = (self.seconds + 1) & 0xFFFFFFFF
                self.ticks = self.window
                self.free = True
                self.began_by_edge = False
                outcome = "missing" if outcome is None else outcome + "+missing"
            else:
                self.ticks += 1
        if rearm:
            self.armed = True
        if load:
            self.pending = seconds_value
        return outcome


def u16(value):
    return value & 0xFFFF


def time_beat(time):
    seconds, ticks, free = time
    return (seconds << 32) | (int(free) << 31) | ticks


def body(kind, fields):
    """Type, beats after the time beat, and header bits of one trigger."""
    if kind == "transition":
        return EVENT, [(1 << 62) | (fields["from"] << 3) | fields["to"]], 0
    if kind == "acq":
        first = ((2 << 62) | (fields["event"] << 59) | (fields["sweep_count"] << 43)
                 | (fields["peak_bin"] << 33) | (u16(fields["frac_bin"]) << 16)
                 | fields["peak_log2"])
        return EVENT, [first, fields["freq"] & ((1 << 64) - 1)], 0
    if kind == "meas":
        beats = [(fields["active"] << 60) | (fields["last_index"] << 44) | u16(fields["power_db"])]
        for k in range(1, 4):
            if (fields["active"] >> k) & 1:
                beats.append((k << 62) | (u16(fields["rel_phase"][k - 1]) << 16)
                             | u16(fields["rel_db"][k - 1]))
        bits = (int(fields["sat"]) << 24) | (fields["flags"] << 16)
        return MEASUREMENT, beats, bits
    if kind == "status":
        beats = [fields["nco_freq"] & ((1 << 64) - 1),
                 ((fields["nco_rate"] & 0xFFFFFFFF) << 32) | (u16(fields["agc_gain"]) << 16)
                 | u16(fields["cn0"]),
                 (u16(fields["lock_metric"]) << 48) | (u16(fields["phase_error"]) << 32)
                 | (fields["agc_frozen"] << 3) | (fields["pll_locked"] << 2)
                 | (fields["handover_done"] << 1) | fields["fll_converged"]]
        return STATUS, beats, 0
    raise ValueError(kind)


ORDER = ["transition", "acq", "meas", "status"]
ENABLE_BIT = {"transition": 1, "acq": 1, "meas": 0, "status": 2}


def record(kind, fields, state, time, time_late, sequence, dropped, pps_reject):
    record_type, beats, bits = body(kind, fields)
    count = 2 + len(beats)
    header = ((record_type << 60) | (count << 56) | (u16(sequence) << 40) | (state << 32)
              | (int(pps_reject) << 26) | (int(time_late) << 25) | bits
              | min(dropped, DROP_MAX))
    return [header, time_beat(time)] + beats


class Builder:
    """Triggers to record contents, in queue order; admission is decided by the caller."""

    def __init__(self):
        self.set_times = {}
        self.previous_state = 0
        self.entries = []

    def clock(self, cycle, time, enable, state, set_index, triggers):
        """One clock: set_index is None or the index of a set on the AGC output."""
        if state != self.previous_state:
            triggers = dict(triggers, transition={"from": self.previous_state, "to": state})
        self.previous_state = state
        for kind in ORDER:
            if kind not in triggers or not (enable >> ENABLE_BIT[kind]) & 1:
                continue
            fields = triggers[kind]
            entry_time, late = time, False
            if kind == "meas":
                wanted = fields["last_index"]
                if self.set_times.get(wanted & 3, (None,))[0] == wanted:
                    entry_time = self.set_times[wanted & 3][1]
                else:
                    late = True
            self.entries.append({"cycle": cycle, "kind": kind, "fields": fields,
                                 "state": state, "time": entry_time, "late": late})
        if set_index is not None:
            self.set_times[set_index & 3] = (set_index, time)
