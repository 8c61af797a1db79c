#!/usr/bin/env python3
"""Compare the carrier bench's traces with a model of the carrier page."""

import argparse
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import stim  # noqa: E402

# Bench timing, in clocks of the bench's cycle count (see the latency table)
SYMBOL_TO_START = 27
BE_TO_START = 3
WRITE_DELAY = 28
ENGINE_CLOCKS = 28
LOAD_LEAD = 35
LOCK_SAMPLE = 40
STATUS_SAMPLE = 10
FREQ_MIN = -(2**63)
FREQ_MAX = 2**63 - 1
RHO_MIN = -(2**47)
RHO_MAX = 2**47 - 1


def half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


ANGLES = [half_away(math.atan(2.0**-i) / (2 * math.pi) * 2**24) for i in range(22)]
COS = [half_away(32767 * math.cos(2 * math.pi * (j + 0.5) / 1024)) for j in range(256)]
LOG_TABLE = [half_away(65536 * math.log2(1 + j / 64)) for j in range(65)]


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cordic(re, im):
    x, y = re * 32, im * 32
    z = 0
    if x < 0:
        x, y, z = -x, -y, -(2**23)
    for i in range(22):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        x, y, z = wrap(x, 24), wrap(y, 24), wrap(z, 24)
    return z


def costas(re, im, qpsk):
    """Phase error and lock input of one symbol."""
    if re == 0 and im == 0:
        return 0, 0
    z = cordic(re, im)
    if qpsk:
        e = wrap((z - 2**21) & 0x3FFFFF, 22)
        index = ((4 * e) % 2**24) >> 14
    else:
        e = wrap(z & 0x7FFFFF, 23)
        index = ((2 * e) % 2**24) >> 14
    quadrant, j = index >> 8, index & 255
    value = [COS[j], -COS[255 - j], -COS[j], COS[255 - j]][quadrant]
    return e, value


def coef_apply(word, error):
    word &= 2**32 - 1
    mantissa = wrap(word >> 6, 26)
    shift = word & 63
    return (mantissa * error * 2**16) >> shift


def log2_q16(value):
    if value == 0:
        return 0, True
    n = value.bit_length() - 1
    r = ((value << 16) >> n) & 0xFFFF
    i, t = r >> 10, r & 1023
    frac = LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * t) >> 10)
    return (n << 16) + frac, False


def esn0_table():
    table = []
    for j in range(257):
        x = j / 256
        if j == 0:
            db = 40.0
        else:
            root = math.sqrt(max(2 - 2**x, 0.0))
            db = -10.0 if root <= 0 else 10 * math.log10(root / (1 - root))
            db = min(max(db, -10.0), 40.0)
        table.append(half_away(256 * db))
    return table


class Trace:
    def __init__(self, out):
        self.cfg = {}
        for line in (out / "settings.txt").read_text().split("\n"):
            if line.strip():
                name, value = line.split()
                self.cfg[name] = float(value) if "." in value else int(value)
        self.symbols = [tuple(float(w) if "." in w else int(w) for w in line.split())
                        for line in (out / "symbols.log").read_text().splitlines()]
        self.writes = [tuple(int(w) for w in line.split())
                       for line in (out / "writes.log").read_text().splitlines()]
        self.be = [(int(line.split()[0]), int(line.split()[1]))
                   for line in (out / "be.log").read_text().splitlines()]
        self.ctrl = []
        for line in (out / "ctrl.log").read_text().splitlines():
            cycle, _, bits = line.split()
            names = ["run", "fll", "costas", "handover", "hold", "load", "clear"]
            self.ctrl.append((int(cycle) + 1, dict(zip(names, [b == "1" for b in bits]))))
        self.lock = [tuple(int(w) for w in line.split())
                     for line in (out / "lock.log").read_text().splitlines()]
        self.status = [tuple(int(w) for w in line.split())
                       for line in (out / "status.log").read_text().splitlines()]
        self.esn0 = [tuple(int(w) for w in line.split())
                     for line in (out / "esn0.log").read_text().splitlines()]

    def ctrl_at(self, cycle):
        """Levels in force during a clock, and whether a pulse falls in it."""
        levels = {"run": False, "fll": False, "costas": False, "hold": False}
        pulses = {"handover": False, "load": False, "clear": False}
        for start, bits in self.ctrl:
            if start <= cycle:
                for name in levels:
                    levels[name] = bits[name]
            if start == cycle:
                for name in pulses:
                    pulses[name] = bits[name]
        return levels, pulses


def step_value(changes, cycle, default):
    value = default
    for entry in changes:
        if entry[0] > cycle:
            break
        value = entry[1:]
    return value


class Checker:
    def __init__(self, trace):
        self.trace = trace
        self.errors = []

    def fail(self, text):
        if len(self.errors) < 20:
            print("MISMATCH", text)
        self.errors.append(text)


def model_writes(trace, checker):
    cfg = trace.cfg
    qpsk = cfg.get("qpsk", 0)
    third = cfg.get("third_order", 0)
    handover_updates = cfg.get("handover_updates", 0)
    requests = []
    for entry in trace.symbols:
        cycle, re, im = entry[1], entry[2], entry[3]
        e, _ = costas(re, im, qpsk)
        requests.append((cycle + SYMBOL_TO_START, 0, e))
    for cycle, error in trace.be:
        requests.append((cycle + BE_TO_START, 1, error))
    requests.sort()

    nu = rho = rho_w = 0
    reload = True
    handover_count = 0
    last_start = None
    engine_free = 0
    pending = []
    writes = []
    status_by_write = {w[0]: (w[3], w[4]) for w in trace.writes}
    queue = list(requests)
    while queue or pending:
        candidates = []
        if queue:
            candidates.append(queue[0][0])
        if pending:
            candidates.append(max(engine_free, min(r[0] for r in pending)))
        time = min(candidates)
        while queue and queue[0][0] == time:
            _, kind, value = queue.pop(0)
            levels, _ = trace.ctrl_at(time - 1)
            costas_steers = levels["costas"] and not levels["hold"]
            fll_alone = levels["fll"] and not levels["costas"] and not levels["hold"]
            if kind == 0 and costas_steers:
                pending.append((time, kind, value))
            if kind == 1 and (fll_alone or (costas_steers and handover_count < handover_updates)):
                pending.append((time, kind, value))
        if pending and time >= engine_free:
            pending.sort(key=lambda r: (r[1], r[0]))
            _, kind, value = pending.pop(0)
            start = time
            for point, bits in trace.ctrl:
                if (last_start is None or point > last_start) and point <= start:
                    if bits["load"] or bits["clear"] or bits["hold"] or not (bits["fll"] or bits["costas"]):
                        reload = True
                    if bits["handover"] or bits["load"] or bits["clear"] or not bits["costas"]:
                        handover_count = 0
            levels, _ = trace.ctrl_at(start)
            write_cycle = start + WRITE_DELAY
            if reload:
                status = status_by_write.get(write_cycle)
                if status is None:
                    checker.fail(f"no write at {write_cycle} for a reloading update")
                    return writes
                nu_base, rate = status
                rho_base = rate << 16
                advance = rate * LOAD_LEAD
            else:
                nu_base, rho_base = nu, rho
                advance = rho_w * min(start - last_start, 2**32 - 1)
            if kind == 0:
                prop = coef_apply(cfg["costas_c1"], value)
                dnu = coef_apply(cfg["costas_c2"], value)
                drho = coef_apply(cfg["costas_c3"], value) if third else 0
                if handover_count < 65535:
                    handover_count += 1
            else:
                prop = 0
                dnu = coef_apply(cfg.get("fll_c1", 0), value)
                keep = third or not levels["costas"]
                drho = coef_apply(cfg.get("fll_c2", 0), value) if keep else 0
            rho_next = rho_base + drho
            rho = min(max(rho_next, RHO_MIN), RHO_MAX)
            nu_next = nu_base + advance + dnu
            nu = min(max(nu_next, FREQ_MIN), FREQ_MAX)
            if nu != nu_next:
                rho = 0
            if kind == 0 and not third:
                rho = 0
            rho_w = rho >> 16
            freq = min(max(nu + prop, FREQ_MIN), FREQ_MAX)
            writes.append((write_cycle, freq, rho_w))
            reload = False
            last_start = start
            engine_free = start + ENGINE_CLOCKS
    return writes


def check_writes(trace, checker):
    expected = model_writes(trace, checker)
    actual = [(w[0], w[1], w[2]) for w in trace.writes]
    if len(expected) != len(actual):
        checker.fail(f"{len(actual)} writes, model has {len(expected)}")
    for number, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            checker.fail(f"write {number}: got {got}, model {want}")
            break
    print(f"writes: {len(actual)} compared with the model")


def dwell_rule(cfg):
    """Lock dwell of the carrier page: LOCK_DWELL, at least 2^(avg_shift+2), at most 65,535."""
    return max(cfg["lock_dwell"], min(4 << cfg["lock_avg_shift"], 65535))


def check_lock(trace, checker):
    cfg = trace.cfg
    qpsk = cfg.get("qpsk", 0)
    shift = cfg["lock_avg_shift"]
    lock_thresh = wrap(cfg["lock_thresh"], 16)
    unlock_thresh = wrap(cfg["unlock_thresh"], 16)
    lock_dwell = dwell_rule(cfg)
    unlock_dwell = max(cfg["unlock_dwell"], 1)
    average = 0
    locked = False
    confirmed = False
    lock_count = 0
    unlock_count = 0
    compared = 0
    transitions = 0
    confirmations = 0
    previous = -1
    for entry in trace.symbols:
        cycle, re, im = entry[1], entry[2], entry[3]
        for point, bits in trace.ctrl:
            if previous < point <= cycle + 1 and (bits["clear"] or bits["load"] or bits["handover"]):
                average, lock_count, unlock_count = 0, 0, 0
                confirmed = False
                if bits["clear"]:
                    locked = False
        previous = cycle + 1
        levels, _ = trace.ctrl_at(cycle + 1)
        if not levels["run"]:
            continue
        _, value = costas(re, im, qpsk)
        average = wrap(average + (((value << 7) - average) >> shift), 24)
        metric = average >> 7

        # Lock count, out of lock or in lock and not confirmed
        if not (locked and confirmed):
            lock_count = min(lock_count + 1, 65535) if metric >= lock_thresh else 0
        if locked:
            unlock_count = min(unlock_count + 1, 65535) if metric < unlock_thresh else 0
        if not (locked and confirmed) and lock_count >= lock_dwell:
            transitions += not locked
            confirmations += 1
            locked, confirmed = True, True
            lock_count, unlock_count = 0, 0
        elif locked and unlock_count >= unlock_dwell:
            transitions += 1
            locked, confirmed = False, False
            lock_count, unlock_count = 0, 0

        got = step_value(trace.lock, cycle + LOCK_SAMPLE, (0, 0, 0))
        compared += 1
        if (got[0], bool(got[1]), bool(got[2])) != (metric, locked, confirmed):
            checker.fail(f"lock at symbol {entry[0]}: got {got}, model "
                         f"{(metric, int(locked), int(confirmed))}")
            break
    print(f"lock: {compared} metrics compared, {transitions} state changes and "
          f"{confirmations} confirmations in the model")
    return locked and confirmed, transitions


def confirmation_run(trace, first, last):
    """Symbol of the first confirmation in [first, last) and the metrics at or
    above LOCK_THRESH that run up to it, from the trace alone."""
    lock_thresh = wrap(trace.cfg["lock_thresh"], 16)
    run = 0
    for entry in trace.symbols[first:last]:
        metric, _, confirmed = step_value(trace.lock, entry[1] + LOCK_SAMPLE, (0, 0, 0))
        run = run + 1 if metric >= lock_thresh else 0
        if confirmed:
            return entry[0], run
    return None, run


def check_fll_status(trace, checker):
    cfg = trace.cfg
    shift = cfg["fll_avg_shift"]
    conv_bound = 8 * cfg["conv_thresh"]
    alarm_bound = 8 * cfg["alarm_thresh"]
    conv = {"avg": 0, "loaded": False, "count": 0}
    alarm = {"avg": 0, "loaded": False, "count": 0}
    seen = {"converged": False, "alarm": False}
    last_cycle = 0

    def clear(state):
        state.update({"avg": 0, "loaded": False, "count": 0})

    def update(state, x):
        if state["loaded"]:
            state["avg"] = wrap(state["avg"] + ((x - state["avg"]) >> shift), 24)
        else:
            state["avg"] = x
            state["loaded"] = True

    for cycle, error in trace.be:
        for point, bits in trace.ctrl:
            if last_cycle < point <= cycle + 2:
                if bits["load"] or bits["clear"] or not (bits["fll"] and not bits["costas"] and not bits["hold"]):
                    clear(conv)
                if bits["load"] or bits["clear"] or not bits["costas"]:
                    clear(alarm)
        last_cycle = cycle + 2
        levels, _ = trace.ctrl_at(cycle + 2)
        x = error >> 1
        fll_alone = levels["fll"] and not levels["costas"] and not levels["hold"]
        if fll_alone:
            update(conv, x)
            conv["count"] = min(conv["count"] + 1, 65535) if abs(conv["avg"]) < conv_bound else 0
        if levels["costas"] and not levels["hold"]:
            update(alarm, x)
            alarm["count"] = min(alarm["count"] + 1, 65535) if abs(alarm["avg"]) > alarm_bound else 0
        converged = fll_alone and conv["count"] >= cfg["conv_dwell"]
        raised = alarm["count"] != 0 and alarm["count"] >= cfg["alarm_dwell"]
        seen["converged"] |= converged
        seen["alarm"] |= raised
        got = step_value(trace.status, cycle + STATUS_SAMPLE, (0, 0))
        if (bool(got[0]), bool(got[1])) != (converged, raised):
            checker.fail(f"FLL status after error at {cycle}: got {got}, model {(converged, raised)}")
            break
    print(f"FLL status: {len(trace.be)} errors compared")
    return seen


def model_esn0(trace):
    cfg = trace.cfg
    table = esn0_table()
    block_log2 = cfg["esn0_block_log2"]
    size = 2 ** (block_log2 + 6)
    results = []
    exact = []
    sum2 = sum4 = count = 0
    started = False
    previous = -1
    for entry in trace.symbols:
        cycle, re, im = entry[1], entry[2], entry[3]
        for point, bits in trace.ctrl:
            if previous < point <= cycle + 1 and bits["clear"]:
                sum2 = sum4 = count = 0
        previous = cycle + 1
        levels, _ = trace.ctrl_at(cycle + 1)
        if not levels["run"]:
            continue
        power = re * re + im * im
        sum2 += power
        sum4 += (power * power) >> 20
        count += 1
        if count == size:
            l2, zero2 = log2_q16(sum2)
            l4, zero4 = log2_q16(sum4)
            if zero2 or zero4:
                value = table[256]
            else:
                x = l4 + ((20 + block_log2 + 6) << 16) - 2 * l2
                if x < 0:
                    j, f = 0, 0
                elif x >= 65536:
                    j, f = 256, 0
                else:
                    j, f = x >> 8, x & 255
                upper = table[min(j + 1, 256)]
                value = table[j] + (((upper - table[j]) * f) >> 8)
            results.append(value)
            m2 = sum2 / size
            m4 = (sum4 * 2**20) / size
            root = math.sqrt(max(2 - m4 / m2**2, 1e-12))
            # A below 1 (the S4 floor at small amplitudes) has no M2M4 value
            exact.append(10 * math.log10(root / (1 - root)) if root < 1 else math.inf)
            sum2 = sum4 = count = 0
    return results, exact


def check_esn0(trace, checker, reference=True):
    expected, exact = model_esn0(trace)
    got = [value for _, value in trace.esn0]
    if len(got) != len(expected):
        checker.fail(f"{len(got)} Es/N0 results, model has {len(expected)}")
    for number, (want, have) in enumerate(zip(expected, got)):
        if want != have:
            checker.fail(f"Es/N0 block {number}: got {have}, model {want}")
    for number, (have, value) in enumerate(zip(got, exact)):
        if reference and abs(have / 256 - value) > 0.05:
            checker.fail(f"Es/N0 block {number}: {have / 256:.3f} dB against M2M4 {value:.3f} dB")
    print("Es/N0 blocks (dB):", " ".join(f"{v / 256:.2f}" for v in got))
    return got


def phase_errors(trace, first):
    qpsk = trace.cfg.get("qpsk", 0)
    period = 0.25 if qpsk else 0.5
    # The bench draws QPSK symbols on the diagonals, so a locked loop reads psi = 0
    reference = 0.0
    values = []
    for entry in trace.symbols[first:]:
        psi = entry[4]
        values.append(((psi - reference + period / 2) % period) - period / 2)
    return values


def rms(values):
    return math.sqrt(sum(v * v for v in values) / len(values))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    trace = Trace(Path(opts.out))
    checker = Checker(trace)
    name = opts.test

    if not name.startswith("esn0_"):
        check_writes(trace, checker)
        locked, transitions = check_lock(trace, checker)
        seen = check_fll_status(trace, checker)

    if name in ("costas_bpsk", "costas_qpsk", "ramp_third", "lock_dwell", "zero_symbols",
                "lock_restarts", "lock_beat"):
        errors = phase_errors(trace, len(trace.symbols) - 500)
        print(f"phase error over the last 500 symbols: RMS {rms(errors):.4f} turn")
        if rms(errors) > 0.02:
            checker.fail(f"phase error RMS {rms(errors):.4f} turn above 0.02")
        if not locked:
            checker.fail("not locked and confirmed at the end")
    if name == "ramp_third":
        # The rate state carries the detector noise, so its mean is compared
        tail = [w[2] for w in trace.writes[-500:]]
        rate = sum(tail) / len(tail)
        want = trace.cfg["carrier_rate"]
        print(f"mean written rate {rate:.0f} over the last 500 writes, carrier rate {want}")
        if abs(rate - want) > 0.05 * abs(want):
            checker.fail("mean loop rate more than 5% off the carrier rate")
    if name == "zero_symbols":
        zeros = [entry for entry in trace.symbols
                 if 1500 <= entry[0] < 2000 and entry[2] == 0 and entry[3] == 0]
        print(f"{len(zeros)} zero symbols, {transitions} lock state changes")
        if len(zeros) != 500:
            checker.fail(f"{len(zeros)} zero symbols in the burst, expected 500")
        if transitions != 3:
            checker.fail(f"{transitions} lock state changes, zero symbols should unlock and relock")
    if name == "lock_restarts":
        def state_after(symbol):
            entry = trace.symbols[symbol]
            return step_value(trace.lock, entry[1] + LOCK_SAMPLE, (0, 0, 0))
        after_load, after_handover, after_clear = (state_after(n) for n in (1200, 1600, 2200))
        before_load, before_handover, before_clear = (state_after(n) for n in (1199, 1599, 2199))
        print(f"before and after the load {before_load} {after_load}, the handover {before_handover} "
              f"{after_handover}, the clear {before_clear} {after_clear}, {transitions} lock state changes")
        if not all(state[1] and state[2] for state in (before_load, before_handover, before_clear)):
            checker.fail("not locked and confirmed ahead of the load, the handover and the clear")
        if not (after_load[1] and after_handover[1]):
            checker.fail("a load or a handover in lock put the detector out of lock")
        if after_load[2] or after_handover[2]:
            checker.fail("a load or a handover left the lock confirmed")
        if after_load[0] >= trace.cfg["lock_thresh"] or after_handover[0] >= trace.cfg["lock_thresh"]:
            checker.fail("the metric did not restart at a load or a handover")
        if after_clear[1] or after_clear[2]:
            checker.fail("the detector stayed in lock or confirmed through a clear")

        # Confirmation returns after exactly the lock dwell of metrics at or above LOCK_THRESH
        dwell = dwell_rule(trace.cfg)
        for name_restart, first, last in (("load", 1200, 1600), ("handover", 1600, 2200)):
            symbol, run = confirmation_run(trace, first, last)
            print(f"confirmed again {symbol - first if symbol is not None else None} symbols after "
                  f"the {name_restart}, after {run} metrics at or above the lock threshold")
            if symbol is None:
                checker.fail(f"the lock was not confirmed again after the {name_restart}")
            elif run != dwell:
                checker.fail(f"confirmed after the {name_restart} on a run of {run} metrics, "
                             f"expected {dwell}")
            if any(not step_value(trace.lock, entry[1] + LOCK_SAMPLE, (0, 0, 0))[1]
                   for entry in trace.symbols[first:last]):
                checker.fail(f"out of lock between the {name_restart} and the next restart")

        # The clear unlocks outside the metric tests, so the model counts the first lock and the relock
        if transitions != 2:
            checker.fail(f"{transitions} lock state changes on metrics, expected the lock and the relock")
    if name == "lock_beat":
        # Cycle slips from the bench's own phase, which the detector never sees
        order = 4 if trace.cfg.get("qpsk", 0) else 2
        slips = []
        turns = previous_psi = None
        point = None
        for entry in trace.symbols:
            psi = entry[4]
            turns = psi if turns is None else turns + ((psi - previous_psi + 0.5) % 1.0) - 0.5
            previous_psi = psi
            nearest = round(turns * order)
            if point is not None and nearest != point:
                slips.append(entry[0])
            point = nearest
        symbol, run = confirmation_run(trace, 0, len(trace.symbols))
        dwell = dwell_rule(trace.cfg)
        print(f"{len(slips)} cycle slips, the last at symbol {slips[-1] if slips else None}, "
              f"confirmed at symbol {symbol} on a run of {run} metrics, lock dwell {dwell}")
        if not slips:
            checker.fail("the Costas loop locked without a cycle slip, so the case shows no beat")
        if symbol is None:
            checker.fail("the lock was never confirmed")
        elif slips and symbol <= slips[-1]:
            checker.fail(f"confirmed at symbol {symbol}, before the cycle slip at {slips[-1]}")
        elif run != dwell:
            checker.fail(f"confirmed on a run of {run} metrics, expected {dwell}")
    if name == "lock_dwell" and transitions < 3:
        checker.fail(f"{transitions} lock state changes, the noise burst should give 3")
    if name == "fll_pullin":
        offset = trace.symbols[2400][5] * stim.SYMBOL_CLOCKS / 2**64
        print(f"offset at symbol 2400: {offset:.5f} Rs, converged seen {seen['converged']}")
        if not seen["converged"]:
            checker.fail("FLL never converged")
        if abs(offset) > 0.005:
            checker.fail(f"FLL left {offset:.5f} Rs")
        if seen["alarm"]:
            checker.fail("band-edge alarm in a true lock")
        if not locked:
            checker.fail("Costas loop not locked and confirmed after the handover")
    if name == "handover_busy":
        # The band-edge requests must meet a Costas request in the same clock,
        # and find the engine busy with one, some of each
        costas = [entry[1] + SYMBOL_TO_START for entry in trace.symbols]
        same = busy = 0
        for cycle, _ in trace.be[:len(trace.be) * 4 // 5]:
            request = cycle + BE_TO_START
            same += request in costas
            busy += any(start < request < start + ENGINE_CLOCKS for start in costas)
        print(f"band-edge requests: {same} with a Costas request, {busy} on a busy engine")
        if same < 3 or busy < 10:
            checker.fail("too few band-edge requests against the Costas updates")
    if name == "alarm" and not seen["alarm"]:
        checker.fail("band-edge alarm never raised under a biased error")
    # Clamped ends of the table: M2M4 in floating point has no finite value to compare
    if name == "esn0_floor":
        got = check_esn0(trace, checker, reference=False)
        floor = esn0_table()[256]
        print(f"{got.count(floor)} of {len(got)} blocks at {floor / 256:.1f} dB")
        if floor != -2560 or got.count(floor) == 0:
            checker.fail("no block of noise alone read -10.0 dB")
        if not got or sum(got) / len(got) > 0:
            checker.fail("noise alone reads above 0 dB on average")
    elif name == "esn0_small":
        got = check_esn0(trace, checker, reference=False)
        if len(got) != 10 or any(value != 40 * 256 for value in got):
            checker.fail("a small signal with its S4 floor loss did not read 40.0 dB in every block")
    elif name.startswith("esn0_"):
        got = check_esn0(trace, checker)
        target = float(name.split("_")[1])
        if not got:
            checker.fail("no Es/N0 result")
        else:
            mean = sum(got) / len(got) / 256
            print(f"mean estimate {mean:.3f} dB against {target} dB")
            if abs(mean - target) > 0.5:
                checker.fail(f"mean estimate {mean:.3f} dB is more than 0.5 dB off {target} dB")

    if checker.errors:
        print(f"FAIL {len(checker.errors)} mismatches")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
