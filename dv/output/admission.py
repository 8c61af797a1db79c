"""Queue, admission and drop count of the record builder, clock by clock, for the drop tests."""

from collections import defaultdict

from mbt_model import records as model

QUEUE = 4
DEPTH = 128
# beats that the transmitter takes from the RAM while the sink is stalled
HELD = 3
# clocks after which a unit without triggers and with the sink ready has an empty FIFO
SETTLE = 400
REJECT_BIT = 1 << 26
SHOWN = 12


class Undecided(Exception):
    """The stimulus leaves the outcome to timing that the description does not give."""


def stall_phases(levels, stop):
    """Intervals [begin, end) with the sink's TREADY low, from (cycle, level) changes."""
    phases = []
    begin = None
    for cycle, level in levels:
        if level == 0 and begin is None:
            begin = cycle
        elif level == 1 and begin is not None:
            phases.append((begin, cycle))
            begin = None
    if begin is not None:
        phases.append((begin, stop))
    return phases


class Fifo:
    """Free beats of the RAM: exact while the sink is stalled, a lower bound while it is ready.

    A stall must start with the unit empty. Its first record goes to the transmitter up to
    three beats, and while those reads are in flight the RAM is shared, so no decision or
    write may fall there. After that every write takes one clock. With the sink ready a write
    takes between one and two clocks a beat, which the caller covers with stretch.
    """

    def __init__(self, phases, stretch):
        self.phases = phases
        self.stretch = stretch
        self.admissions = []
        self.phase = None
        self.reserved = 0
        self.held = 0
        self.reading_until = -1

    def stalled(self, clock):
        for phase in self.phases:
            if phase[0] <= clock < phase[1]:
                return phase
        return None

    def recent(self, clock):
        used = 0
        for admitted, beats in reversed(self.admissions):
            if admitted <= clock - SETTLE:
                break
            used += beats
        return used

    def enter(self, phase):
        begin = phase[0]
        if self.recent(begin) or any(begin - SETTLE < end <= begin for _, end in self.phases):
            raise Undecided(f"sink stalled in cycle {begin} with records maybe in the FIFO")
        self.phase = phase
        self.reserved = self.held = 0
        self.reading_until = -1

    def admit(self, clock, beats):
        """None for a refused record, else the clocks its writes take."""
        phase = self.stalled(clock)
        if phase is None:
            used = self.recent(clock)
            if any(clock - SETTLE < end <= clock for _, end in self.phases):
                used += DEPTH + HELD
            if beats > DEPTH - used:
                raise Undecided(f"room for {beats} beats in cycle {clock} with the sink ready")
            self.admissions.append((clock, beats))
            return beats * self.stretch

        if phase != self.phase:
            self.enter(phase)
        if clock <= self.reading_until:
            raise Undecided(f"admission in cycle {clock} while the transmitter reads")
        if DEPTH - self.reserved < beats:
            return None
        if clock + beats + 1 >= phase[1]:
            raise Undecided(f"record of cycle {clock} still written when the sink was released")
        taken = min(HELD - self.held, beats)
        self.held += taken
        self.reserved += beats - taken
        if taken:
            self.reading_until = clock + beats + taken + 3
        self.admissions.append((clock, beats))
        return beats


def run(entries, phases, stretch, start, stop):
    """Admitted records with their DROPPED, the clocks with a drop, and counts of the cases."""
    arrivals = defaultdict(list)
    for entry in entries:
        arrivals[entry["cycle"] + 1].append(entry)
    fifo = Fifo(phases, stretch)
    queue = []
    taken = []
    count = raw = 0
    next_request = start
    last_admitted = False
    admitted = []
    drop_clocks = []
    cases = defaultdict(int)
    for clock in range(start, stop):
        taken = [free for free in taken if free > clock]
        if not queue and clock not in arrivals:
            continue

        # queue head
        refused = 0
        admitting = False
        if queue and clock >= next_request:
            head = queue.pop(0)
            duration = fifo.admit(clock, head["beats"])
            if duration is None:
                refused = 1
                last_admitted = False
            else:
                admitting = True
                if last_admitted and clock == next_request and raw:
                    cases["back_to_back"] += 1
                admitted.append({"entry": head, "dropped": count, "raw": raw, "clock": clock})
                count = raw = 0
                last_admitted = True

            # The place stays taken up to the clock the entry leaves, its refusal clock or the
            # clock of its last write, and the next entry asks in the clock after that.
            leaves = clock if duration is None else clock + duration
            taken.append(leaves + 1)
            next_request = leaves + 1

        # triggers from the input register
        arriving = arrivals.get(clock, [])
        room = max(0, QUEUE - len(queue) - len(taken))
        queue.extend(arriving[:room])
        lost = len(arriving[room:])
        if lost and admitting:
            cases["admission_clock"] += 1
        if lost and refused:
            cases["refusal_clock"] += 1
        if lost + refused:
            count = min(count + lost + refused, model.DROP_MAX)
            raw += lost + refused
            drop_clocks.append(clock)
    if queue:
        raise Undecided(f"{len(queue)} entries still queued at the end")

    dropped_at = set(drop_clocks)
    for record in admitted:
        for offset, name in ((-1, "clock_before"), (1, "clock_after")):
            cases[name] += record["clock"] + offset in dropped_at
    cases["saturated"] = sum(r["raw"] > model.DROP_MAX for r in admitted)
    cases["restarts"] = sum(0 < b["dropped"] < model.DROP_MAX and a["dropped"] == model.DROP_MAX
                            for a, b in zip(admitted, admitted[1:]))
    cases["raw_counts"] = sorted({r["raw"] for r in admitted})
    cases["pending"] = raw
    return admitted, drop_clocks, cases


def describe(entry):
    return f"{entry['kind']} of cycle {entry['cycle']}"


def differences(admitted, drop_clocks, records, pulses):
    problems = []
    for index in range(max(len(admitted), len(records))):
        if index >= len(records):
            want = admitted[index]
            problems.append(f"record {index}, {describe(want['entry'])} with DROPPED "
                            f"{want['dropped']}, not on the stream")
            continue
        data = [d for _, d in records[index]]
        if index >= len(admitted):
            problems.append(f"record {index} at cycle {records[index][0][0]} not in the model: "
                            f"{[hex(d) for d in data]}")
            continue
        want = admitted[index]
        entry = want["entry"]
        expected = model.record(entry["kind"], entry["fields"], entry["state"], entry["time"],
                                entry["late"], index, want["dropped"], False)
        masks = [~REJECT_BIT] + [~0] * (len(expected) - 1)
        if len(expected) == len(data) and all(((w ^ d) & m) == 0
                                              for w, d, m in zip(expected, data, masks)):
            continue
        if len(expected) == len(data) and all(((w ^ d) & m & ~0xFFFF if k == 0 else w ^ d) == 0
                                              for k, (w, d, m) in
                                              enumerate(zip(expected, data, masks))):
            problems.append(f"record {index} at cycle {records[index][0][0]}, "
                            f"{describe(entry)}: DROPPED {data[0] & 0xFFFF}, model "
                            f"{want['dropped']}")
        else:
            problems.append(f"record {index} at cycle {records[index][0][0]} is not "
                            f"{describe(entry)}: got {[hex(d) for d in data]}, model "
                            f"{[hex(w) for w in expected]}")
    want_pulses = {clock + 1 for clock in drop_clocks}
    missing = sorted(want_pulses - pulses)
    extra = sorted(pulses - want_pulses)
    if missing:
        problems.append(f"record_drop_o low in {len(missing)} clocks of the model, first "
                        f"{missing[:6]}")
    if extra:
        problems.append(f"record_drop_o high in {len(extra)} clocks outside the model, first "
                        f"{extra[:6]}")
    return problems


def signature(outcome):
    admitted, drop_clocks, _ = outcome
    return ([(r["entry"]["cycle"], r["entry"]["kind"], r["dropped"]) for r in admitted],
            drop_clocks)


def check(entries, levels, start, stop, records, pulses):
    """Lines to print, the error lines, and the counted cases."""
    for entry in entries:
        entry["beats"] = len(model.record(entry["kind"], entry["fields"], entry["state"],
                                          entry["time"], entry["late"], 0, 0, False))
    phases = stall_phases(levels, stop)
    end = stop + 1000
    try:
        outcome = run(entries, phases, 1, start, end)
        admitted, drop_clocks, cases = outcome
        problems = differences(admitted, drop_clocks, records, pulses)

        # RAM sharing with the sink ready may stretch writes up to twice
        if not problems and signature(run(entries, phases, 2, start, end)) != signature(outcome):
            return [], ["drop model undecided: outcome depends on RAM sharing"], None
    except Undecided as reason:
        return [], [f"drop model undecided: {reason}"], None

    if problems:
        errors = [f"drop model: {problem}" for problem in problems[:SHOWN]]
        if len(problems) > SHOWN:
            errors.append(f"{len(problems) - SHOWN} more differences")
        return [], errors, None

    report = [
        f"DROPS match the model: {len(records)} records, drops in the admission clock "
        f"{cases['admission_clock']} times, in a refusal clock {cases['refusal_clock']}, in the "
        f"clock before an admission {cases['clock_before']}, after one {cases['clock_after']}, "
        f"{cases['back_to_back']} direct admissions with drops between, "
        f"{cases['saturated']} saturated reports, {cases['restarts']} restarts after one"]
    return report, [], cases
