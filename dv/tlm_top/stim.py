#!/usr/bin/env python3
"""IF samples, register scripts and test plans of the demodulator's top-level tests."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from mbt_model import nco  # noqa: E402
from mbt_model import tlm_config as tc  # noqa: E402
from mbt_model import tlm_design as td  # noqa: E402
from mbt_model import tlm_if as ti  # noqa: E402
from mbt_model import tlm_regs as regs  # noqa: E402
from mbt_model import tlm_signal as ts  # noqa: E402
from mbt_model.tlm_packets import BPSK, QPSK, STATUS, SYMBOL  # noqa: E402

FULL = 0xFFFFFFFF
ROOT = Path(__file__).resolve().parent.parent.parent
F_CLOCK = 600e6


class Script:
    """Register accesses and waits for run_script in the testbench."""

    def __init__(self):
        self.lines = []

    def write(self, name_or_addr, data, strb=0xF):
        self.lines.append(f"W {_addr(name_or_addr):03x} {data & FULL:08x} {strb:x}")

    def write_error(self, name_or_addr, data, strb=0xF):
        self.lines.append(f"WE {_addr(name_or_addr):03x} {data & FULL:08x} {strb:x}")

    def read(self, name_or_addr, expected, mask=FULL):
        self.lines.append(f"R {_addr(name_or_addr):03x} {expected & FULL:08x} {mask & FULL:08x}")

    def read_error(self, name_or_addr):
        self.lines.append(f"RE {_addr(name_or_addr):03x}")

    def read_log(self, name_or_addr):
        self.lines.append(f"RD {_addr(name_or_addr):03x}")

    def wait(self, clocks):
        self.lines.append(f"WAIT {int(clocks)}")

    def idle(self, clocks):
        self.lines.append(f"IDLE {clocks}")

    def event(self, state, timeout):
        self.lines.append(f"EVENT {regs.STATE[state]} {int(timeout)}")

    def packets(self, kind, count, timeout):
        self.lines.append(f"PACKETS {kind} {count} {int(timeout)}")

    def symbols(self, count):
        self.lines.append(f"SYMBOLS {count}")

    def ready(self, mode, value=""):
        self.lines.append(f"READY {mode} {value}".rstrip())

    def poll(self, count, gap):
        self.lines.append(f"POLL {count} {gap}")

    def pps(self, period, width, first):
        self.lines.append(f"PPS {period} {width} {first}")

    def glitch(self, clocks):
        self.lines.append(f"GLITCH {clocks}")

    def mark(self, text):
        self.lines.append(f"MARK {text}")

    def note(self, text):
        self.lines.append(f"NOTE {text}")

    def extend(self, other):
        self.lines += other.lines

    def save(self, path):
        Path(path).write_text("\n".join(self.lines) + "\n", encoding="ascii")


def _addr(name_or_addr):
    return regs.addr(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr


def write_register_table(path):
    with open(path, "w", encoding="ascii") as handle:
        for r in regs.REGISTERS:
            handle.write(f"{r.name} {r.offset:03x} {r.access} {r.reset:08x} {r.mask:08x}\n")


def check_header():
    """The model's offsets and field masks against the C header."""
    text = (ROOT / "include" / "mbt_tlm_regs.h").read_text(encoding="ascii")
    offsets = regs.header_offsets(text)
    problems = [name for name, offset in offsets.items() if regs.BY_NAME[name].offset != offset]
    for r in regs.REGISTERS:
        for f in r.fields:
            key = f"#define MBT_TLM_{r.name}_{f.name}_MASK"
            for line in text.splitlines():
                if line.startswith(key + " "):
                    if int(line.split()[2].rstrip("u"), 16) != f.mask:
                        problems.append(f"{r.name}.{f.name}")
    if problems:
        raise SystemExit(f"register header disagrees with the model: {problems}")


def quiet_samples(path, rng, count=8192):
    """Low-level noise on every channel, far from any saturation."""
    codes = rng.normal(0.0, 40.0, (count, ti.CHANNELS))
    ti.write_adc(path, ti.to_words(codes))


def write_expect(out, expected):
    (out / "expect.json").write_text(json.dumps(expected, indent=1, default=_plain), encoding="ascii")


def _plain(value):
    if isinstance(value, np.integer):
        return int(value)
    if isinstance(value, np.floating):
        return float(value)
    if isinstance(value, np.bool_):
        return bool(value)
    raise TypeError(type(value))


# ---------------------------------------------------------------------------
# register tests
# ---------------------------------------------------------------------------

def reset_script(skip=()):
    """Reset values of every register. BE_STATUS is read first, before the
    first band-edge error, and the captured words before their captures."""
    s = Script()
    s.note("reset values")
    first = ("BE_STATUS",) + regs.CAPTURED
    for name in first:
        if name not in skip:
            s.read(name, 0)
    for r in sorted(regs.REGISTERS, key=lambda r: r.offset):
        if r.name in skip or r.name in first:
            continue
        s.read(r.name, 0 if r.access == "WO" else r.reset)
    return s


def writable():
    return [r for r in regs.REGISTERS if r.access == "RW" and r.name != "CONTROL"]


def dirty_script(rng):
    s = Script()
    s.note("rewrite every writable register")
    for r in writable():
        value = int(rng.integers(0, 1 << 32))
        s.write(r.name, value)
        s.read(r.name, value & r.mask)
    s.write("CONTROL", 1)
    s.read("CONTROL", 1)
    s.wait(2000)
    return s


def readback_script(rng):
    """Every writable register read back, byte strobes, write-only reads and
    read-only writes, and SHADOW_CHECK after the random set."""
    s = Script()
    shadow = regs.reset_values()
    other = {r.name: r.reset for r in writable() if not r.shadowed}
    s.note("full writes")
    for r in writable():
        value = int(rng.integers(0, 1 << 32))
        s.write(r.name, value)
        s.read(r.name, value & r.mask)
        (shadow if r.shadowed else other)[r.name] = value & r.mask
    s.read("SHADOW_CHECK", regs.checks(shadow))

    s.note("byte strobes")
    for r in writable():
        old = (shadow if r.shadowed else other)[r.name]
        for _ in range(2):
            value = int(rng.integers(0, 1 << 32))
            strb = int(rng.integers(0, 16))
            byte_mask = sum(0xFF << (8 * k) for k in range(4) if strb >> k & 1)
            new = ((old & ~byte_mask) | (value & byte_mask)) & r.mask
            s.write(r.name, value, strb)
            s.read(r.name, new)
            old = new
        (shadow if r.shadowed else other)[r.name] = old
    s.read("SHADOW_CHECK", regs.checks(shadow))

    s.note("CONTROL")
    s.write("CONTROL", 0xFFFFFFFE)
    s.read("CONTROL", 0)
    s.write("CONTROL", 1, 0x1)
    s.read("CONTROL", 1)
    s.write("CONTROL", 0, 0xE)
    s.read("CONTROL", 1)
    s.write("CONTROL", 0)
    s.read("CONTROL", 0)

    s.note("write-only registers read zero")
    for r in regs.REGISTERS:
        if r.access == "WO" and r.name not in ("COMMIT", "STATUS_REQUEST"):
            s.write(r.name, int(rng.integers(0, 1 << 32)))
        if r.access == "WO":
            s.read(r.name, 0)

    s.note("read-only registers refuse writes")
    for r in regs.REGISTERS:
        if r.access == "RO":
            s.write_error(r.name, int(rng.integers(0, 1 << 32)))
    for name in ("ID", "VERSION", "SHADOW_CHECK"):
        value = regs.checks(shadow) if name == "SHADOW_CHECK" else regs.BY_NAME[name].reset
        s.read(name, value)
    for r in writable():
        s.read(r.name, (shadow if r.shadowed else other)[r.name])
    return s


def unmapped_offsets(rng):
    named = [0x044, 0x048, 0x05C, 0x070, 0x078, 0x0FC, 0x120, 0x13C, 0x148, 0x14C, 0x16C, 0x1AC,
             0x1BC, 0x1DC, 0x1E8, 0x1FC, 0x284, 0x2FC, 0x384, 0x3FC, 0x484, 0x488, 0x500, 0xFFC]
    spare = [a for a in range(0, 0x1000, 4) if regs.unmapped(a) and a not in named]
    return named + [int(a) for a in rng.choice(spare, 24, replace=False)]


def unmapped_script(rng):
    s = Script()
    shadow = regs.reset_values()
    s.note("configuration that an unmapped write must not touch")
    for r in writable():
        if r.shadowed:
            value = int(rng.integers(0, 1 << 32)) & r.mask
            s.write(r.name, value)
            shadow[r.name] = value
    s.note("unmapped reads and writes")
    for offset in unmapped_offsets(rng):
        s.read_error(offset)
        s.write_error(offset, int(rng.integers(0, 1 << 32)))
    s.note("read-only writes")
    for r in regs.REGISTERS:
        if r.access == "RO":
            s.write_error(r.name, FULL, int(rng.integers(1, 16)))
    s.note("nothing moved")
    for r in writable():
        if r.shadowed:
            s.read(r.name, shadow[r.name])
    s.read("SHADOW_CHECK", regs.checks(shadow))
    s.read("FLAGS", 0, ~(1 << regs.FLAG_BITS["VALID_GAP"]))
    return s


def legal_set():
    """A legal set that differs from the reset set in every check's fields."""
    words = regs.reset_values()
    regs.put(words, "PACKET_SYMBOLS", 128)
    regs.put(words, "INT_LIMIT", 300)
    regs.put(words, "INT_FLAG", 200)
    regs.put(words, "PROP_LIMIT", 3000)
    regs.put(words, "CONV_THRESH", 4)
    regs.put(words, "ALARM_THRESH", 40)
    return words


def coefficient(m, s):
    return ((m & ((1 << 26) - 1)) << 6) | s


def commit_cases():
    """(description, changes) pairs; the model decides the outcome of each."""
    cases = []

    def chain(ratio, hb, shift=None):
        shift = ti.cic_settings(ratio)[0] if shift is None else shift
        return {"CIC_RATIO": ratio, "HB_COUNT": hb, "CIC_SHIFT": shift}

    # matched-filter rate: R 16 with H 0 refused, R 2^H = 38 accepted
    cases.append(("R 16, H 0", chain(16, 0)))
    cases.append(("R 38, H 0", chain(38, 0)))
    cases.append(("R 37, H 0", chain(37, 0)))
    cases.append(("R 19, H 1", chain(19, 1)))
    cases.append(("R 18, H 1", chain(18, 1)))
    cases.append(("R 16, H 1", chain(16, 1)))
    cases.append(("R 16, H 2", chain(16, 2)))
    cases.append(("R 1000, H 6", chain(1000, 6)))
    cases.append(("R 15", chain(15, 2, 30)))
    cases.append(("R 1001", chain(1001, 0, 0)))
    cases.append(("H 7", chain(50, 7)))
    cases.append(("CIC shift one over at R 38", chain(38, 0, 24)))
    cases.append(("CIC shift one over at R 1000", chain(1000, 0, 1)))

    # timing step and reciprocal
    for step in (0x40000000, 0x3FFFFFFF, 0x80000000, 0x80000001):
        cases.append((f"STEP {step:08x}", {"STEP": step}))
    for recip in (0x400000, 0x3FFFFF, 0x800000, 0x800001):
        cases.append((f"STEP_RECIP {recip:06x}", {"STEP_RECIP": recip}))

    # clocks and packet length
    for clocks in (599, 600, 600_000, 600_001):
        cases.append((f"SYMBOL_CLOCKS {clocks}", {"SYMBOL_CLOCKS": clocks, "COSTAS_C1": 0,
                                                   "COSTAS_C2": 0, "COSTAS_C3": 0,
                                                   "FLL_C1": 0, "FLL_C2": 0}))
    cases.append(("BE_CLOCKS 0", {"BE_CLOCKS": 0}))
    for n in (63, 64, 1024, 1025):
        cases.append((f"PACKET_SYMBOLS {n}", {"PACKET_SYMBOLS": n}))

    # limits, orders and the sweep
    cases.append(("limits equal", {"LIMIT_LO": 5, "LIMIT_LO_HI": 0, "LIMIT_HI": 5, "LIMIT_HI_HI": 0}))
    cases.append(("limits crossed", {"LIMIT_LO": 0, "LIMIT_LO_HI": 1, "LIMIT_HI": 0, "LIMIT_HI_HI": 0}))
    cases.append(("limits one apart", {"LIMIT_LO": 5, "LIMIT_LO_HI": 0, "LIMIT_HI": 6,
                                       "LIMIT_HI_HI": 0}))
    cases.append(("INT_FLAG above INT_LIMIT", {"INT_FLAG": 301}))
    cases.append(("INT_LIMIT above PROP_LIMIT", {"INT_LIMIT": 3001}))
    cases.append(("flag, limit and proportional limit equal", {"INT_FLAG": 300, "PROP_LIMIT": 300}))
    cases.append(("unlock above lock", {"LOCK_THRESH": 0x1000, "UNLOCK_THRESH": 0x1001}))
    cases.append(("unlock negative", {"LOCK_THRESH": 0x1000, "UNLOCK_THRESH": 0x8000}))
    cases.append(("lock negative", {"LOCK_THRESH": 0xF000, "UNLOCK_THRESH": 0x1000}))
    cases.append(("gain init above max", {"GAIN_INIT": 0x0101, "GAIN_MAX": 0x0100}))
    cases.append(("gain init negative", {"GAIN_INIT": 0xFF00, "GAIN_MAX": 0x0000}))
    cases.append(("conv equal alarm", {"CONV_THRESH": 40}))
    cases.append(("sweep at its limit", {"SWEEP_STEPS": 255, "SWEEP_STEP": 0x3FFFFF}))
    cases.append(("sweep one bit over", {"SWEEP_STEPS": 255, "SWEEP_STEP": 0x400000}))
    cases.append(("sweep steps 0", {"SWEEP_STEPS": 0, "SWEEP_STEP": FULL}))

    # loop coefficients: signs and the bounds at the reset target (T = 27)
    cases.append(("KP zero", {"KP": 0}))
    cases.append(("KI negative", {"KI": coefficient(-5, 3)}))
    cases.append(("KP at 2^(s+11) - 1", {"KP": coefficient((1 << 21) - 1, 10)}))
    cases.append(("KP at 2^(s+11)", {"KP": coefficient(1 << 21, 10)}))
    cases.append(("KI with a large shift", {"KI": coefficient(1 << 24, 40)}))
    for name in ("COSTAS_C1", "COSTAS_C2", "COSTAS_C3", "FLL_C1", "FLL_C2"):
        cases.append((f"{name} negative", {name: coefficient(-1, 0)}))
        cases.append((f"{name} zero", {name: 0}))
    # around the product bounds with N = 600, F = 400 and b = 18
    n, f = 600, 400
    for name, factors, exponent in (("COSTAS_C1", (n,), 19), ("COSTAS_C2", (n,), 13),
                                    ("COSTAS_C3", (n, n), 21), ("FLL_C1", (n,), 43 - 18),
                                    ("FLL_C2", (n, f), 53 - 18)):
        s = 20
        product = math.prod(factors)
        edge = (1 << (exponent + s)) // product
        for m in (edge // 2, edge - edge // 20, edge + edge // 50, 2 * edge):
            if 0 < m < 1 << 25:
                cases.append((f"{name} m {m} s {s}", {name: coefficient(m, s)}))
    return cases


def commit_script():
    s = Script()
    base = legal_set()
    refused_flag = 1 << regs.FLAG_BITS["COMMIT_REFUSED"]
    for name, word in base.items():
        if word != regs.BY_NAME[name].reset:
            s.write(name, word)
    s.read("SHADOW_CHECK", regs.checks(base))
    s.write("COMMIT", 1)
    outcomes = []
    for description, changes in commit_cases():
        s.note(description)
        words = dict(base)
        for field_name, value in changes.items():
            regs.put(words, field_name, value)
        touched = [name for name in words if words[name] != base[name]]
        for name in touched:
            s.write(name, words[name])
        fail = regs.checks(words)
        s.read("SHADOW_CHECK", fail)
        if fail:
            s.write_error("COMMIT", 1)
            s.read("FLAGS", refused_flag, refused_flag)
            s.write("FLAGS", refused_flag)
            for name in touched:
                s.read(name, words[name])
        else:
            s.write("COMMIT", 1)
            s.read("FLAGS", 0, refused_flag)
            s.read("STATUS", 0, 0xC000)
        outcomes.append((description, fail))
        for name in touched:
            s.write(name, base[name])
    s.read("SHADOW_CHECK", 0)
    s.write("COMMIT", 3)
    s.read("COMMIT", 0)
    return s, outcomes


def host_load(nominal, rate, fmin, fmax):
    """NCO frequency and rate after a host load, and whether the load was clamped."""
    if nominal < fmin:
        return fmin, 0, True
    if nominal > fmax:
        return fmax, 0, True
    return nominal, rate, False


def limits_nominal(fmin, fmax, nominal, rate):
    words = {}
    for low, high, value in (("FE_FMIN_LO", "FE_FMIN_HI", fmin), ("FE_FMAX_LO", "FE_FMAX_HI", fmax),
                             ("SEQ_NOMINAL_LO", "SEQ_NOMINAL_HI", nominal)):
        words[low] = value & FULL
        words[high] = (value >> 32) & FULL
    words["SEQ_NOMINAL_RATE"] = rate & FULL
    return words


def load_check(s, fmin, fmax, nominal, rate):
    freq, rate, clamped = host_load(nominal, rate, fmin, fmax)
    if nco.clamp_trip(freq & ((1 << 64) - 1), fmin & ((1 << 64) - 1), fmax & ((1 << 64) - 1))[0]:
        raise SystemExit("the loaded frequency lies in the NCO's own clamp guard")
    s.wait(20)
    s.read("NCO_FREQ_LO", freq)
    s.read("NCO_FREQ_HI", freq >> 32)
    s.read("NCO_RATE", rate)
    clamp = 1 << regs.FLAG_BITS["CLAMP_HIT"]
    s.read("FLAGS", clamp if clamped else 0, clamp)


def commit_load_script(rng):
    """Two COMMITs in IDLE. The second moves both limits above the first upper
    limit and puts the nominal between the new ones."""
    s = Script()
    words = regs.reset_values()
    lo = int(rng.integers(-(2**61), 2**40))
    hi = lo + int(rng.integers(2**42, 2**60))
    steps = ((lo, hi, (lo + hi) // 2, 0), (hi + 2**39, hi + 2**39 + 2**41, hi + 2**40, 0))
    for fmin, fmax, nominal, rate in steps:
        s.note(f"limits {fmin:#x} to {fmax:#x}, nominal {nominal:#x}")
        for name, value in limits_nominal(fmin, fmax, nominal, rate).items():
            s.write(name, value)
            words[name] = value
        s.read("SHADOW_CHECK", regs.checks(words))
        s.write("FLAGS", (1 << len(regs.FLAG_NAMES)) - 1)
        s.write("COMMIT", 1)
        load_check(s, fmin, fmax, nominal, rate)
    s.read("STATUS", regs.STATE["IDLE"], 0x7)
    return s


def zero_samples(path, count):
    ti.write_adc(path, ti.to_words(np.zeros((count, ti.CHANNELS))))


def reset_plan(name, fields):
    """A run of zero ADC words from the reset set with a few fields moved."""
    s, words = setup_script(fields)
    expect = {"test": name, "kind": "plan", "channel": 0, "ratio": regs.get(words, "CIC_RATIO"),
              "halfbands": 0, "phases": [], "settings": active_fields(words),
              "min_symbol_packets": 0, "max_drops": 0}
    return s, expect


def lock_hold_plan(name, out):
    """The lock detector with a threshold that the zero input always meets and
    an unlock threshold that no metric reaches, through the load and handover."""
    fields = {"CONV_THRESH": 1, "CONV_DWELL": 0, "TIMING_SETTLE": 20, "LOCK_THRESH": 0,
              "UNLOCK_THRESH": 0x8000, "LOCK_DWELL": 1, "UNLOCK_DWELL": 1, "HANDOVER_UPDATES": 0}
    s, expect = reset_plan(name, fields)
    s.write("CONTROL", 1)
    s.mark("enable")
    s.wait(20_000)
    s.read("STATUS", regs.STATE["TRACK"], 0x7)
    s.wait(5000)
    lost = 1 << regs.FLAG_BITS["LOCK_LOST"]
    s.read("FLAGS", 0, lost)
    s.read("STATUS", regs.STATE["TRACK"], 0x7)
    s.wait(1000)
    s.read("STATUS", regs.STATE["TRACK"], 0x7)
    s.read("FLAGS", 0, lost)
    expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                        ["LOCK", "TRACK", "LOCKED"]]
    # The handover keeps the lock but not its confirmation, so TRACK waits for
    # the lock dwell after the handover, at least 2^(AVG_SHIFT + 2) = 4 metrics
    # here. The first of them can come within a few dozen clocks of the LOCK
    # entry, where the TRACK event may find the event place still taken.
    expect["close_events_drop"] = True
    symbol_clocks = expect["settings"]["symbol_clocks"]
    expect["lock_to_track_clocks"] = [2, 5 * symbol_clocks]
    finish(s).save(out / "plan.txt")
    zero_samples(out / "adc.txt", 40_000)
    write_expect(out, expect)


def settled_plan(name, out):
    """TIMING_SETTLED in a status packet requested once STATUS.SETTLED is set."""
    s, expect = reset_plan(name, {"TIMING_SETTLE": 4})
    s.write("CONTROL", 1)
    s.mark("enable")
    s.wait(20_000)
    settled = 1 << regs.STATUS_FIELDS["SETTLED"][0]
    s.read("STATUS", settled | regs.STATE["PULL_IN"], settled | 0x7)
    s.write("STATUS_REQUEST", 1)
    s.packets(STATUS, 1, 2000)
    expect["events"] = [["IDLE", "PULL_IN", "ENABLE"]]
    expect["timing_settled"] = True
    finish(s).save(out / "plan.txt")
    zero_samples(out / "adc.txt", 24_000)
    write_expect(out, expect)


# ---------------------------------------------------------------------------
# demodulator runs
# ---------------------------------------------------------------------------

def freq_word(hz):
    return int(round(hz / F_CLOCK * 2.0**64)) & ((1 << 64) - 1)


def rate_word(hz_per_s):
    return int(round(hz_per_s * 2.0**64 / F_CLOCK**2)) & FULL


def q15(value):
    return int(round(value * 32768)) & 0xFFFF


def demod_settings(modulation, ratio, esn0_db, alpha=0.35, timing_bn=0.005, costas_bn=0.005):
    """Register fields of one link, from the host design procedures."""
    sps = F_CLOCK / (2 * ratio) / 1e6
    fll_bn = fll_bandwidth(modulation, alpha, sps, esn0_db)
    for _ in range(8):
        link = tc.Link(modulation=modulation, alpha=alpha, ratio=ratio, halfbands=0,
                       esn0_db=esn0_db, timing_bn=timing_bn, costas_bn=costas_bn, fll_bn=fll_bn,
                       third_order=False, be_block_log2=2, fll_avg_shift=2, lock_avg_shift=3,
                       agc_block_log2=6, agc_loop_shift=1, handover_updates=64)
        values, design = tc.settings(link)
        words = regs.reset_values()
        for key, name in (("fll_c1", "FLL_C1"), ("fll_c2", "FLL_C2"), ("symbol_clocks", "SYMBOL_CLOCKS"),
                          ("be_clocks", "BE_CLOCKS")):
            regs.put(words, name, values[key] & FULL)
        if not regs.checks(words) >> regs.CHECK_BITS["FLL_LOOP"] & 1:
            break
        fll_bn *= 0.8
    shift, gain = ti.cic_settings(ratio)
    fields = {"CIC_RATIO": ratio, "CIC_SHIFT": shift, "CIC_GAIN": gain, "HB_COUNT": 0,
              "MODULATION": modulation}
    for k in range(regs.TAPS):
        fields[f"MF_COEF{k}"] = values[f"mf_coef_{k}"] & 0x3FFFF
        fields[f"BE_RE{k}"] = values[f"be_re_{k}"] & 0x3FFFF
        fields[f"BE_IM{k}"] = values[f"be_im_{k}"] & 0x3FFFF
    names = {"agc_target": "TARGET", "agc_block_log2": "BLOCK_LOG2", "agc_loop_shift": "LOOP_SHIFT",
             "agc_gain_max": "GAIN_MAX", "be_block_log2": "BE_BLOCK_LOG2",
             "step": "STEP", "step_recip": "STEP_RECIP", "kp": "KP", "ki": "KI",
             "int_limit": "INT_LIMIT", "int_flag": "INT_FLAG", "prop_limit": "PROP_LIMIT",
             "costas_c1": "COSTAS_C1", "costas_c2": "COSTAS_C2", "costas_c3": "COSTAS_C3",
             "fll_c1": "FLL_C1", "fll_c2": "FLL_C2", "third_order": "THIRD_ORDER",
             "handover_updates": "HANDOVER_UPDATES", "fll_avg_shift": "FLL_AVG_SHIFT",
             "symbol_clocks": "SYMBOL_CLOCKS", "be_clocks": "BE_CLOCKS",
             "esn0_block_log2": "ESN0_BLOCK_LOG2"}
    for key, name in names.items():
        fields[name] = values[key] & FULL

    # One CONV_THRESH unit is 16 band-edge LSBs, near 4 kHz at these links.
    # Four units pass a carrier within the Costas loop's reach at once and
    # stay far below a wrong sweep step.
    fields.update(CONV_THRESH=4, CONV_DWELL=4, ALARM_THRESH=16, ALARM_DWELL=32)

    # The lock detector is set for the high Es/N0 of these runs with wide
    # margins: noise alone reads 0 with a spread of 0.18 at this average.
    fields.update(LOCK_THRESH=q15(0.5), UNLOCK_THRESH=q15(0.25), LOCK_DWELL=16, UNLOCK_DWELL=16,
                  AVG_SHIFT=3)
    design["fll_bn"] = fll_bn
    return fields, values, design


def fll_bandwidth(modulation, alpha, sps, esn0_db):
    """FLL bandwidth per update whose g1 sits just under COMMIT's FLL_C1 bound.

    The bound takes 2^(TARGET[15:8] - 8) as the band-edge slope, while the slope
    of these links is near 2^12, so the largest legal g1 is about 2^-5 / 50.
    """
    slope = td.band_edge_slope(alpha, round(sps, 6))
    power = 2.0 ** (td.AGC_TARGET / 256.0) / (sps * (1.0 - alpha / 4.0))
    k_be = slope * power / 2.0**10
    b = max(0, (td.AGC_TARGET >> 8) - 8)
    g1 = 0.9 * 2.0**-5 * k_be / 2.0**b
    w = g1 / (2.0 * td.ZETA)
    return w / 2.0 * (td.ZETA + 1.0 / (4.0 * td.ZETA))


def chain_level(carrier, ratio):
    """Mean power of the chain output per complex sample, signal and noise."""
    fs_mf = F_CLOCK / (2 * ratio)
    signal = (512.0 * carrier.amplitude) ** 2
    noise = 1024.0**2 * carrier.noise_sigma() ** 2 * 0.85 * fs_mf / F_CLOCK
    return signal + noise


def agc_gain_init(carrier, ratio, design):
    """Q8.8 gain that brings the chain level to the AGC target."""
    sps = F_CLOCK / (2 * ratio) / (F_CLOCK / carrier.symbol_clocks)
    snr = 10.0 ** (carrier.esn0_db / 10.0)
    wanted = design["agc_signal_power"] * (1.0 + sps / snr)
    have = chain_level(carrier, ratio) / 2.0**16
    return int(round(256 * 0.5 * math.log2(wanted / have))) & 0xFFFF


def setup_script(fields):
    """Writes of every register that the fields move away from reset, and a COMMIT."""
    words = regs.reset_values()
    for name, value in fields.items():
        regs.put(words, name, value)
    s = Script()
    s.mark("setup")
    for r in sorted(regs.config_registers(), key=lambda r: r.offset):
        if words[r.name] != r.reset:
            s.write(r.name, words[r.name])
    fail = regs.checks(words)
    if fail:
        bad = [name for name, bit in regs.CHECK_BITS.items() if fail >> bit & 1]
        raise SystemExit(f"the test's own set fails the commit checks {bad}")
    s.read("SHADOW_CHECK", 0)
    s.write("COMMIT", 1)
    return s, words


def active_fields(words):
    keys = ("CIC_RATIO", "HB_COUNT", "CHANNEL", "MODULATION", "SYMBOL_CLOCKS", "BE_CLOCKS",
            "FLL_TIMEOUT", "TIMING_SETTLE", "LOCK_TIMEOUT", "HOLD_TIMEOUT", "PACKET_SYMBOLS",
            "SOFT_SHIFT", "SYMBOL_ENABLE", "STATUS_ENABLE", "EVENT_ENABLE", "STATUS_INTERVAL",
            "SWEEP_STEP", "SWEEP_STEPS", "PERIOD", "WINDOW")
    out = {}
    for key in keys:
        try:
            out[key.lower()] = regs.get(words, key)
        except KeyError:
            pass
    out["nominal"] = regs.signed(regs.wide(words, "SEQ_NOMINAL_LO", "SEQ_NOMINAL_HI"), 64)
    out["nominal_rate"] = regs.signed(words["SEQ_NOMINAL_RATE"], 32)
    return out


class Run:
    """One demodulator run: the carriers on the four channels and the register fields."""

    def __init__(self, name, seed, clocks, modulation=BPSK, ratio=50, esn0_db=20.0, channel=2):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.clocks = int(clocks)
        self.channel = channel
        self.ratio = ratio
        self.carriers = {}
        self.fields, self.values, self.design = demod_settings(modulation, ratio, esn0_db)
        self.fields.update(CHANNEL=channel, FLL_TIMEOUT=400, TIMING_SETTLE=256, LOCK_TIMEOUT=2000,
                           HOLD_TIMEOUT=1000, PACKET_SYMBOLS=64, SOFT_SHIFT=7,
                           STATUS_INTERVAL=256)
        self.main = ti.Carrier(modulation=modulation, esn0_db=esn0_db,
                               timing=float(self.rng.uniform(0.0, 1.0)),
                               phase=float(self.rng.uniform(0.0, 2 * np.pi)))
        self.carriers[channel] = self.main
        self.expect = {"test": name, "kind": "plan", "channel": channel, "ratio": ratio,
                       "halfbands": 0, "events": None, "phases": []}

    def predict(self, offset_hz=0.0, rate_hz_s=0.0):
        """The host's prediction: the carrier minus an offset."""
        self.fields["NOMINAL_LO"] = freq_word(self.main.freq_hz - offset_hz) & FULL
        self.fields["NOMINAL_HI"] = freq_word(self.main.freq_hz - offset_hz) >> 32
        self.fields["NOMINAL_RATE"] = rate_word(rate_hz_s)

    def samples(self, out, others=None):
        """Four channels: the wanted carrier, a second PSK carrier, a tone and noise."""
        count = self.clocks
        columns = np.zeros((count, ti.CHANNELS))
        for channel in range(ti.CHANNELS):
            if channel in self.carriers:
                c = self.carriers[channel]
                columns[:, channel] = ti.modulated(c, count, self.rng)
                columns[:, channel] += self.rng.normal(0.0, c.noise_sigma(), count)
            elif channel == (self.channel + 1) % 4:
                columns[:, channel] = ti.tone(count, self.main.freq_hz + 250e3, 3000.0)
            else:
                columns[:, channel] = self.rng.normal(0.0, 1500.0, count)
        ti.write_adc(out / "adc.txt", ti.to_words(columns))
        for channel, c in self.carriers.items():
            np.save(out / f"bits{channel}.npy", c.bits)
        self.expect["carriers"] = {
            str(channel): {"modulation": c.modulation, "timing": c.timing, "step": c.step,
                           "freq_hz": c.freq_hz, "rate_hz_s": c.rate_hz_s, "esn0_db": c.esn0_db,
                           "fades": c.fades, "symbol_clocks": c.symbol_clocks}
            for channel, c in self.carriers.items()}

    def setup(self):
        self.fields["GAIN_INIT"] = agc_gain_init(self.main, self.ratio, self.design)
        script, words = setup_script(self.fields)
        self.words = words
        self.expect["settings"] = active_fields(words)
        self.expect["design"] = {"samples_per_symbol": self.design["samples_per_symbol"]}
        return script


def lock_plan(run, packets, track_timeout, pps=None):
    s = run.setup()
    if pps:
        period, window = pps
        s.write("PPS_PERIOD", period)
        s.write("PPS_WINDOW", window)
        s.pps(period, 50, 20_000)
        run.expect["settings"]["period"] = period
        run.expect["settings"]["window"] = window
    s.write("CONTROL", 1)
    s.mark("enable")
    s.event("TRACK", track_timeout)
    s.packets(SYMBOL, packets, packets * run.fields["PACKET_SYMBOLS"] * 700 + 20_000)
    return s


def finish(s):
    s.read_log("FLAGS")
    s.read_log("STATUS")
    s.mark("done")
    return s


def plan_test(name, seed, out):
    acquire = 900_000
    if name in ("lock_bpsk", "lock_qpsk", "lock_r38_qpsk"):
        modulation = QPSK if "qpsk" in name else BPSK
        ratio = 38 if "r38" in name else 50
        run = Run(name, seed, 1_200_000 if modulation == QPSK else 900_000, modulation=modulation,
                  ratio=ratio)
        if name == "lock_qpsk":
            run.main.rate_ppm = 60.0
            run.main.rate_hz_s = 5000.0
            run.predict(offset_hz=-300.0, rate_hz_s=5000.0)
        else:
            run.predict(offset_hz=400.0 if ratio == 50 else 200.0)
        pps = (300_000, 200) if name == "lock_qpsk" else None
        s = lock_plan(run, 8, acquire, pps)
        if pps:
            s.glitch(1000)
            s.wait(3000)
            s.write("STATUS_REQUEST", 1)
            s.wait(200)
            s.read("FLAGS", 1 << regs.FLAG_BITS["PPS_REJECT"], 1 << regs.FLAG_BITS["PPS_REJECT"])
            run.expect["pps_reject"] = True
        s.poll(4, 500)
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"]]
        run.expect["min_symbol_packets"] = 8
        run.expect["close"] = {"FULL": 8}
        run.expect["max_drops"] = 0
    elif name == "status_events":
        run = Run(name, seed, 1_000_000, modulation=BPSK)
        run.predict(offset_hz=300.0)
        run.fields.update(STATUS_INTERVAL=16, SOFT_SHIFT=4)
        s = lock_plan(run, 2, acquire)
        s.mark("requests")
        for gap in (5000, 37, 1200, 64):
            s.write("STATUS_REQUEST", 1)
            s.wait(gap)
        s.write("CONTROL", 0)
        s.wait(3000)
        s.read("STATUS", regs.STATE["IDLE"], 0x7)
        s.write("CONTROL", 1)
        s.event("TRACK", acquire)
        s.packets(SYMBOL, 2, 200_000)
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"], ["TRACK", "IDLE", "DISABLE"],
                                ["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"]]
        run.expect["soft_saturates"] = True
        run.expect["max_drops"] = 0
    elif name == "fade_close":
        run = Run(name, seed, 700_000, modulation=BPSK)
        run.predict(offset_hz=250.0)
        run.fields.update(PACKET_SYMBOLS=256, HOLD_TIMEOUT=1000)
        fade_start = 420_000
        run.main.fades = [(fade_start, 200 * 600, 40.0)]
        s = lock_plan(run, 0, acquire)
        s.event("HOLD", fade_start + 100_000)
        s.wait(20_000)
        s.read("FLAGS", 1 << regs.FLAG_BITS["LOCK_LOST"], 1 << regs.FLAG_BITS["LOCK_LOST"])
        run.expect["events_prefix"] = [["IDLE", "PULL_IN", "ENABLE"],
                                       ["PULL_IN", "LOCK", "CONVERGED"],
                                       ["LOCK", "TRACK", "LOCKED"], ["TRACK", "HOLD", "LOCK_LOST"]]
        run.expect["track_before"] = fade_start
        run.expect["early_close"] = "LEFT_TRACK"
        run.expect["max_drops"] = 0
    elif name == "fade_hold":
        run = Run(name, seed, 1_200_000, modulation=BPSK)
        run.predict(offset_hz=250.0)
        run.fields.update(PACKET_SYMBOLS=256, HOLD_TIMEOUT=1000)
        fade_start = 450_000
        run.main.fades = [(fade_start, 60 * 600, 40.0)]
        s = lock_plan(run, 0, acquire)
        s.event("HOLD", fade_start + 100_000)
        s.event("TRACK", 600_000)
        s.packets(SYMBOL, 1, 256 * 700)
        s.read("FLAGS", 1 << regs.FLAG_BITS["LOCK_LOST"], 1 << regs.FLAG_BITS["LOCK_LOST"])
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"], ["TRACK", "HOLD", "LOCK_LOST"],
                                ["HOLD", "LOCK", "LOCKED"], ["LOCK", "TRACK", "LOCKED"]]
        run.expect["track_before"] = fade_start
        run.expect["early_close"] = "LEFT_TRACK"
        run.expect["hold_frequency"] = True
        run.expect["max_drops"] = 0
    elif name == "enable_clear":
        run = Run(name, seed, 800_000, modulation=QPSK)
        run.predict(offset_hz=-350.0)
        run.fields.update(PACKET_SYMBOLS=256)
        s = lock_plan(run, 1, acquire)
        s.symbols(100)
        s.mark("action")
        s.write("CONTROL", 0)
        s.wait(2000)
        s.read("STATUS", regs.STATE["IDLE"], 0x37)
        s.read_log("NCO_FREQ_LO")
        s.read("NCO_RATE", 0)
        s.read_log("NCO_FREQ_HI")
        s.wait(20_000)
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"], ["TRACK", "IDLE", "DISABLE"]]
        run.expect["early_close"] = "DISABLED"
        run.expect["max_drops"] = 0
    elif name in ("restart_commit", "restart_commit_settled"):
        settled = name.endswith("settled")
        run = Run(name, seed, 5_600_000 if settled else 1_800_000, modulation=BPSK)
        run.predict(offset_hz=150.0)
        run.fields.update(PACKET_SYMBOLS=256, TIMING_SETTLE=2500 if settled else 256,
                          FLL_TIMEOUT=1200 if settled else 400)
        second = (run.channel + 3) % 4
        run.carriers[second] = ti.Carrier(modulation=BPSK, esn0_db=20.0, freq_hz=run.main.freq_hz,
                                          timing=float(run.rng.uniform(0.0, 1.0)),
                                          phase=float(run.rng.uniform(0.0, 2 * np.pi)))
        s = lock_plan(run, 1, 4 * acquire if settled else acquire)
        s.symbols(100)
        s.mark("action")
        words = dict(run.words)
        regs.put(words, "CHANNEL", second)
        s.write("FE_CHAIN", words["FE_CHAIN"])
        s.write("COMMIT", 1)
        s.mark("restart")
        s.event("TRACK", 4 * acquire if settled else acquire)
        s.packets(SYMBOL, 2, 2 * 256 * 700)
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"], ["TRACK", "PULL_IN", "RESTART"],
                                ["PULL_IN", "LOCK", "CONVERGED"], ["LOCK", "TRACK", "LOCKED"]]
        run.expect["early_close"] = "REQUEST"
        run.expect["channel_after_restart"] = second
        run.expect["max_drops"] = 0
    elif name == "backpressure":
        run = Run(name, seed, 1_100_000, modulation=BPSK)
        run.predict(offset_hz=-100.0)
        run.fields.update(STATUS_INTERVAL=8)
        s = lock_plan(run, 1, acquire)
        s.mark("stall")
        s.ready("0")
        s.wait(250_000)
        s.ready("script", "1" + "0" * 40 + "1" * 3 + "0" * 200)
        s.wait(60_000)
        s.ready("random", 300)
        s.wait(40_000)
        s.ready("1")
        s.packets(SYMBOL, 2, 100_000)
        s.read("FLAGS", 1 << regs.FLAG_BITS["RECORD_DROP"],
               (1 << regs.FLAG_BITS["RECORD_DROP"]) | (1 << regs.FLAG_BITS["SYMBOL_DROP"]))
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"]]
        run.expect["record_drops"] = True
        run.expect["max_drops"] = 0
    elif name == "symbol_drops":
        run = Run(name, seed, 7_000_000, modulation=QPSK)
        run.predict(offset_hz=100.0)
        run.fields.update(STATUS_INTERVAL=0)
        s = lock_plan(run, 1, acquire)
        s.mark("stall")
        s.ready("0")
        s.wait(4_800_000)
        s.ready("1")
        s.wait(100_000)
        s.packets(SYMBOL, 1, 100_000)
        s.read("FLAGS", 1 << regs.FLAG_BITS["SYMBOL_DROP"], 1 << regs.FLAG_BITS["SYMBOL_DROP"])
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"]]
        run.expect["symbol_drops"] = True
    elif name in ("sweep_steps", "sweep_between"):
        run = Run(name, seed, 1_000_000 if name == "sweep_steps" else 1_100_000, modulation=BPSK)
        step_hz = 150_000.0
        offset = 2.0 if name == "sweep_steps" else 1.5
        run.predict(offset_hz=offset * step_hz)
        step_word = int(round(step_hz / F_CLOCK * 2.0**32))
        run.fields.update(SWEEP_STEP=step_word, SWEEP_STEPS=4, FLL_TIMEOUT=40)
        s = lock_plan(run, 3, 900_000)
        run.expect["sweep"] = {"offset_steps": offset, "step_hz": step_hz}
        run.expect["events"] = None
        run.expect["max_drops"] = 0
    elif name == "sweep_centre":
        # With no steps each side every SWEEP visit puts the NCO back on the
        # frame, and the long settle keeps PULL_IN from ending any other way.
        run = Run(name, seed, 1_500_000, modulation=BPSK)
        run.predict(offset_hz=150.0)
        run.fields.update(SWEEP_STEPS=0, FLL_TIMEOUT=200, TIMING_SETTLE=5000)
        s = run.setup()
        s.write("CONTROL", 1)
        s.mark("enable")
        s.wait(1_400_000)
        run.expect["pull_in_drift_hz"] = 4 * 150.0 + 100.0
        run.expect["min_symbol_packets"] = 0
        run.expect["max_drops"] = 0
    elif name == "reset_mid_traffic":
        run = Run(name, seed, 700_000, modulation=BPSK)
        run.predict(offset_hz=500.0)
        run.fields.update(PACKET_SYMBOLS=128)
        s = lock_plan(run, 1, acquire)
        s.symbols(40)
        after = Script()
        after.extend(reset_script(skip=("FE_PHASE",)))
        after.write("STATUS_REQUEST", 1)
        after.packets(STATUS, 1, 2000)
        after.mark("done")
        after.save(out / "after.txt")
        run.expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                                ["LOCK", "TRACK", "LOCKED"]]
    else:
        return False
    if name != "reset_mid_traffic":
        finish(s)
    s.save(out / "plan.txt")
    run.samples(out)
    write_expect(out, run.expect)
    return True

# ---------------------------------------------------------------------------
# re-acquisition after ENABLE and the FLL rest point
# ---------------------------------------------------------------------------

NOMINAL_WORD = 0xECCCCCCCCCCCCD00  # -45 MHz
REACQUIRE_CHANNEL = 1
REACQUIRE_PEAK = 3000.0
REACQUIRE_PACKETS = 2
HOLD_PACKETS = 8  # 2,048 symbols of TRACK after the second acquisition
FLL_BIAS_BOUND_HZ = 25.0  # 0.11 LSB of band-edge error at K_be = 4,507 LSB per Rs
FLL_SETTLE_TIMES = 3  # FLL time constants before and in the measurement window

# Words of the link as the host writes them
HOST_WORDS = {
    "CAR_FLL_C1": 0x61A80009, "CAR_FLL_C2": 0, "CAR_COSTAS_C1": 0x5CE44650,
    "CAR_COSTAS_C2": 0x4F87CC57, "CAR_LOOP": 0x00230030, "CAR_CONV": 0x00100002,
    "CAR_BE_BLOCK": 0, "CAR_BE_CLOCKS": 400, "SEQ_PULL_IN": 0x03E82000,
    "SEQ_TIMEOUT": 0x04002000, "LOCK_THRESH": 0x20004000, "LOCK_DWELL": 0x00200020,
    "LOCK_AVG": 0x00000004, "AGC_TARGET": 0x00261A00, "AGC_GAIN_CFG": 0x10000000,
    "TIM_INT_LIMIT": 357_914, "TIM_INT_FLAG": 286_331, "TIM_PROP_LIMIT": 2_863_311,
    "SEQ_NOMINAL_LO": NOMINAL_WORD & FULL, "SEQ_NOMINAL_HI": NOMINAL_WORD >> 32,
}


def host_fields(modulation):
    """The host words as fields, with the taps of roll-off 0.35 at 6 samples a symbol."""
    words = dict(HOST_WORDS)
    fields = {}
    for r in regs.REGISTERS:
        if r.name in words:
            for f in r.fields:
                fields[f.name] = (words[r.name] & f.mask) >> f.lsb
    mf = td.mf_taps(0.35, 6.0)
    be_re, be_im = td.be_taps(0.35, 6.0)
    for k in range(regs.TAPS):
        fields[f"MF_COEF{k}"] = mf[k] & 0x3FFFF
        fields[f"BE_RE{k}"] = be_re[k] & 0x3FFFF
        fields[f"BE_IM{k}"] = be_im[k] & 0x3FFFF
    fields.update(CHANNEL=REACQUIRE_CHANNEL, MODULATION=modulation, SOFT_SHIFT=7)
    return fields


def nominal_hz():
    return regs.signed(NOMINAL_WORD, 64) / 2.0**64 * F_CLOCK


def acquire_bound(words):
    """Clocks from the ENABLE access to TRACK by the sequencer's bounds: the IDLE
    settle, a PULL_IN that converges by its last FLL update and a LOCK that
    locks by its last symbol."""
    be_clocks = regs.get(words, "BE_CLOCKS")
    symbol_clocks = regs.get(words, "SYMBOL_CLOCKS")
    pull_in = (regs.get(words, "FLL_TIMEOUT") + 1) * be_clocks + 1
    lock = (regs.get(words, "LOCK_TIMEOUT") + 1) * symbol_clocks + 1
    return 2 + 16 + 1 + pull_in + lock


def fll_time_constant(words):
    """Clocks of 1 / g1 for the FLL alone, g1 = fll_c1 K_be N_s / 2^48 from the carrier page,
    with K_be = dS/d(df/Rs) P_in / 2^10 at the AGC target and 6 samples a symbol."""
    link = tc.Link(ratio=50, esn0_db=100.0)
    k_be = td.band_edge_slope(0.35, 6.0) * tc.agc_signal_power(link) / 2.0**10
    g1 = td.decode(regs.get(words, "FLL_C1")) * k_be * regs.get(words, "SYMBOL_CLOCKS") / 2.0**48
    return regs.get(words, "BE_CLOCKS") / g1, k_be, g1


def write_carrier(path, carrier, channel, count, rng, peak, chunk=1 << 20):
    """The wanted carrier alone on one channel, written a chunk at a time, scaled so
    that the first chunk peaks at `peak` LSBs. Draws the bits as ti.modulated does."""
    needed = int(np.ceil(carrier.timing + count * carrier.step)) + 2
    frames = -(-needed // 256)
    carrier.bits = ts.frame_bits(carrier.modulation, 256, frames, rng)[:needed]
    carrier.symbols = ts.map_symbols(carrier.bits, carrier.modulation)
    lead = ts.PULSE_SPAN + 1
    lead_bits = rng.integers(0, 2, size=(lead, ts.BITS[carrier.modulation]), dtype=np.int8)
    every = np.concatenate((ts.map_symbols(lead_bits, carrier.modulation), carrier.symbols))
    step = ti.BASEBAND_STEP
    scale = None
    with open(path, "wb") as handle:
        for first in range(0, count, chunk):
            last = min(count, first + chunk)
            n = np.arange(first, last)
            grid = np.arange(first, last + step, step)
            coarse = ts.shape(every, lead + carrier.symbol_time(grid), carrier.alpha)
            real = np.interp(n, grid, coarse.real)
            imag = np.interp(n, grid, coarse.imag)
            turns = (carrier.freq_hz / F_CLOCK) * n.astype(float)
            angle = 2.0 * np.pi * (turns - np.floor(turns)) + carrier.phase
            wave = real * np.cos(angle) - imag * np.sin(angle)
            if scale is None:
                scale = peak / np.max(np.abs(wave))
                carrier.amplitude = float(scale)
            columns = np.zeros((len(n), ti.CHANNELS))
            columns[:, channel] = scale * wave
            ti.write_adc(handle, ti.to_words(columns))


def carrier_expect(carrier):
    return {"modulation": carrier.modulation, "timing": carrier.timing, "step": carrier.step,
            "freq_hz": carrier.freq_hz, "rate_hz_s": 0.0, "esn0_db": None, "fades": [],
            "symbol_clocks": carrier.symbol_clocks, "amplitude": carrier.amplitude}


def reacquire_case(name, seed):
    """Modulation and carrier offset from the nominal of a re-acquisition run."""
    if name == "reenable_qpsk":
        return QPSK, -541.0
    rng = np.random.default_rng(seed + 7919)
    modulation = int(rng.integers(0, 2))
    offset = float(rng.uniform(300.0, 1500.0)) * (1 if rng.integers(0, 2) else -1)
    return modulation, offset


def reacquire_test(name, seed, out):
    """ENABLE, TRACK and packets, ENABLE cleared in TRACK and set again after 3,000
    clocks in IDLE, and the second TRACK held for HOLD_PACKETS full packets."""
    rng = np.random.default_rng(seed)
    modulation, offset = reacquire_case(name, seed)
    fields = host_fields(modulation)
    fields.update(STATUS_INTERVAL=64)
    s, words = setup_script(fields)
    for register, word in HOST_WORDS.items():
        if words[register] != word:
            raise SystemExit(f"{register} is {words[register]:08x}, the host wrote {word:08x}")
    bound = acquire_bound(words)
    size = regs.get(words, "PACKET_SYMBOLS")
    symbol_clocks = regs.get(words, "SYMBOL_CLOCKS")

    s.write("CONTROL", 1)
    s.mark("enable")
    s.event("TRACK", bound)
    s.packets(SYMBOL, REACQUIRE_PACKETS, REACQUIRE_PACKETS * size * 700 + 20_000)
    s.mark("action")
    s.write("CONTROL", 0)
    s.wait(3000)
    s.read("STATUS", regs.STATE["IDLE"], 0x7)
    s.write("CONTROL", 1)
    s.mark("reenable")
    s.event("TRACK", bound)
    s.packets(SYMBOL, HOLD_PACKETS, HOLD_PACKETS * size * 700 + 20_000)
    lost = 1 << regs.FLAG_BITS["LOCK_LOST"]
    s.read("FLAGS", 0, lost)
    s.read("STATUS", regs.STATE["TRACK"], 0x7)
    finish(s).save(out / "plan.txt")

    clocks = (40_000 + 2 * bound + (REACQUIRE_PACKETS + HOLD_PACKETS) * size * 700 + 40_000
              + 3000 + 20_000)
    carrier = ti.Carrier(modulation=modulation, freq_hz=nominal_hz() + offset,
                         timing=float(rng.uniform(0.0, 1.0)),
                         phase=float(rng.uniform(0.0, 2 * np.pi)))
    write_carrier(out / "adc.txt", carrier, REACQUIRE_CHANNEL, clocks, rng, REACQUIRE_PEAK)
    np.save(out / f"bits{REACQUIRE_CHANNEL}.npy", carrier.bits)
    print(f"{name}: {'QPSK' if modulation == QPSK else 'BPSK'}, carrier {offset:+.1f} Hz from the "
          f"nominal, acquisition bound {bound} clocks, {clocks} clocks of stimulus, "
          f"peak {REACQUIRE_PEAK:.0f} LSB (amplitude {carrier.amplitude:.1f})")

    expect = {"test": name, "kind": "plan", "channel": REACQUIRE_CHANNEL, "ratio": 50,
              "halfbands": 0, "phases": [], "settings": active_fields(words),
              "design": {"samples_per_symbol": 6.0},
              "carriers": {str(REACQUIRE_CHANNEL): carrier_expect(carrier)}}
    expect["events"] = [["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                        ["LOCK", "TRACK", "LOCKED"], ["TRACK", "IDLE", "DISABLE"],
                        ["IDLE", "PULL_IN", "ENABLE"], ["PULL_IN", "LOCK", "CONVERGED"],
                        ["LOCK", "TRACK", "LOCKED"]]
    expect["min_symbol_packets"] = REACQUIRE_PACKETS + HOLD_PACKETS
    expect["max_drops"] = 0
    expect["track_hold_symbols"] = HOLD_PACKETS * size
    expect["track_entry_report"] = True
    write_expect(out, expect)


def fll_rest_test(name, seed, out):
    """The FLL alone on a clean carrier exactly at the nominal, kept in PULL_IN, and the
    NCO frequency of the status packets over a window after it has settled."""
    rng = np.random.default_rng(seed)
    modulation = BPSK
    fields = host_fields(modulation)
    fields.update(CONV_DWELL=65535, FLL_TIMEOUT=65535, STATUS_INTERVAL=16)
    s, words = setup_script(fields)
    tau, k_be, g1 = fll_time_constant(words)
    settle = int(FLL_SETTLE_TIMES * tau)
    window = int(FLL_SETTLE_TIMES * tau)
    s.write("CONTROL", 1)
    s.mark("enable")
    s.wait(settle)
    s.mark("window")
    s.wait(window)
    s.read("STATUS", regs.STATE["PULL_IN"], 0x7)
    finish(s).save(out / "plan.txt")

    clocks = 40_000 + settle + window + 20_000
    carrier = ti.Carrier(modulation=modulation, freq_hz=nominal_hz(),
                         timing=float(rng.uniform(0.0, 1.0)),
                         phase=float(rng.uniform(0.0, 2 * np.pi)))
    write_carrier(out / "adc.txt", carrier, REACQUIRE_CHANNEL, clocks, rng, REACQUIRE_PEAK)
    np.save(out / f"bits{REACQUIRE_CHANNEL}.npy", carrier.bits)
    print(f"{name}: K_be {k_be:.0f} LSB per Rs, g1 {g1:.3e}, 1 / g1 = {tau:.0f} clocks, "
          f"settle and window {settle} clocks each, {clocks} clocks of stimulus")

    expect = {"test": name, "kind": "plan", "channel": REACQUIRE_CHANNEL, "ratio": 50,
              "halfbands": 0, "phases": [], "settings": active_fields(words),
              "design": {"samples_per_symbol": 6.0},
              "carriers": {str(REACQUIRE_CHANNEL): carrier_expect(carrier)},
              "events": [["IDLE", "PULL_IN", "ENABLE"]], "min_symbol_packets": 0,
              "max_drops": 0}
    # A bias of b LSB in the band-edge error moves the FLL's rest point by
    # b / K_be Rs. Rounding half up leaves b near 2^-(c + 9) LSB once the data
    # spread the block sum over many LSB, a floor near -1/2 LSB. The bound sits
    # at a tenth of an LSB, so either figure is clear of it.
    expect["fll_rest"] = {"bound_hz": FLL_BIAS_BOUND_HZ, "k_be": k_be, "g1": g1,
                          "window_updates": window / regs.get(words, "BE_CLOCKS")}
    write_expect(out, expect)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    rng = np.random.default_rng(opts.seed)

    check_header()
    write_register_table(out / "regs.txt")
    name = opts.test
    if name == "reenable_qpsk" or name.startswith("reenable_offset"):
        reacquire_test(name, opts.seed, out)
        return 0
    if name == "fll_bias_bpsk":
        fll_rest_test(name, opts.seed, out)
        return 0
    if plan_test(name, opts.seed, out):
        return 0
    if name == "lock_load_handover":
        lock_hold_plan(name, out)
        return 0
    if name == "status_settled":
        settled_plan(name, out)
        return 0
    quiet_samples(out / "adc.txt", rng)
    if name in ("reg_reset", "reset_first_access"):
        reset_script().save(out / "script.txt")
        if name == "reg_reset":
            dirty_script(rng).save(out / "dirty.txt")
    elif name == "reg_readback":
        readback_script(rng).save(out / "script.txt")
    elif name == "reg_unmapped":
        unmapped_script(rng).save(out / "script.txt")
    elif name == "reg_commit":
        script, outcomes = commit_script()
        script.save(out / "script.txt")
        write_expect(out, {"test": name, "kind": "regs", "commit_cases": outcomes})
    elif name == "commit_limits_load":
        commit_load_script(rng).save(out / "script.txt")
    elif name == "reset_pps_high":
        write_expect(out, {"test": name, "kind": "time"})
    elif name not in ("reg_w1c", "reg_flag_clear_race"):
        print(f"unknown test {name}")
        return 1
    if not (out / "expect.json").exists():
        write_expect(out, {"test": name, "kind": "regs"})
    return 0


if __name__ == "__main__":
    sys.exit(main())
