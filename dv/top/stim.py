#!/usr/bin/env python3
"""Stimulus and register scripts for the top-level tests."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from mbt_model import regs  # noqa: E402
from mbt_model import top  # noqa: E402

FULL = 0xFFFFFFFF
REFUSED = 1 << regs.FLAG_BITS["COMMIT_REFUSED"]


class Script:
    """Register accesses for run_script in the testbench."""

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

    def wait(self, clocks):
        self.lines.append(f"WAIT {clocks}")

    def active(self, key, value, index=0):
        self.lines.append(f"ACT {key} {index} {value & ((1 << 64) - 1):x}")

    def commit_timing(self, key, *values):
        self.lines.append(f"ACTC {key} " + " ".join(f"{v & ((1 << 64) - 1):x}" for v in values))

    def back_to_back(self, count):
        self.lines.append(f"B2B {count}")

    def idle(self, clocks):
        self.lines.append(f"IDLE {clocks}")

    def note(self, text):
        self.lines.append(f"NOTE {text}")

    def save(self, path):
        Path(path).write_text("\n".join(self.lines) + "\n", encoding="ascii")


def _addr(name_or_addr):
    if isinstance(name_or_addr, str):
        return regs.addr(name_or_addr)
    return name_or_addr


def write_register_table(path):
    with open(path, "w", encoding="ascii") as handle:
        for r in regs.REGISTERS:
            handle.write(f"{r.name} {r.offset:03x} {r.access} {r.reset:08x} {r.mask:08x}\n")


def quiet_samples(path, rng, count=4096):
    """Low-level noise, far from any saturation, with valid always high."""
    codes = np.clip(np.rint(rng.normal(0.0, 40.0, (count, 4))), -8192, 8191).astype(np.int64)
    words = (codes << 2) & 0xFFFF
    write_adc(path, words)


def write_adc(path, words):
    top.write_words(path, words)


# Reset values


def reset_script(skip=()):
    s = Script()
    s.note("reset values")
    order = sorted(regs.REGISTERS, key=lambda r: r.offset)
    # Captured values read zero before the first read of their _LO register.
    for name in CAPTURED:
        s.read(name, 0)
    for r in order:
        if r.name in skip or r.name in CAPTURED:
            continue
        s.read(r.name, 0 if r.access == "WO" else r.reset)
    return s


# Registers that return the value captured by the read of another one
CAPTURED = ("NCO_FREQ_HI", "NCO_RATE", "ACQ_FREQ_HI", "HOLD_FREQ_HI", "HOLD_RATE", "TIME_TICKS")


def config_registers():
    return [r for r in regs.REGISTERS if r.shadowed]


def direct_registers():
    """Read-write registers outside the shadow set, CONTROL aside."""
    return [r for r in regs.REGISTERS if r.access == "RW" and not r.shadowed and r.name != "CONTROL"]


def dirty_script(rng):
    """Every read-write register rewritten, ENABLE set, then read back."""
    s = Script()
    s.note("rewrite every configuration register")
    for r in config_registers():
        value = int(rng.integers(0, 1 << 32))
        s.write(r.name, value)
        s.read(r.name, value & r.mask)
    s.write("CONTROL", 1)
    s.read("CONTROL", 1)
    return s


def readback_script(rng):
    s = Script()
    s.note("shadow read-back")
    patterns = [0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A]
    for r in config_registers() + direct_registers():
        values = patterns + [int(v) for v in rng.integers(0, 1 << 32, 2)]
        for value in values:
            s.write(r.name, value)
            s.read(r.name, value & r.mask)
    # the units still see the reset set, since nothing was committed
    _active_reset(s)
    s.note("CONTROL")
    for value in (0xFFFFFFFE, 0xFFFFFFFF, 0x00000001, 0x00000000):
        s.write("CONTROL", value)
        s.read("CONTROL", value & 1)
    return s


def _active_reset(s):
    values = regs.reset_values()
    for key, value in top.active_settings(values).items():
        if isinstance(value, list):
            for index in (0, regs.FIR_CENTRE, 62):
                s.active(key, value[index], index)
        else:
            s.active(key, value)


def strobe_script(rng):
    s = Script()
    s.note("byte strobes on every read-write register")
    for r in config_registers() + direct_registers():
        value = int(rng.integers(0, 1 << 32)) & r.mask
        s.write(r.name, value)
        for strb in [0x0] + [int(v) for v in rng.integers(1, 16, 4)]:
            data = int(rng.integers(0, 1 << 32))
            value = regs.merge_strobes(value, data, strb) & r.mask
            s.write(r.name, data, strb)
            s.read(r.name, value)
    s.note("CONTROL strobes")
    s.write("CONTROL", 1, 0xE)
    s.read("CONTROL", 0)

    # COMMIT takes bits with a low strobe as zero
    s.note("COMMIT strobes")
    for r in config_registers() + direct_registers():
        s.write(r.name, r.reset)
    legal = regs.reset_values()
    legal["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=100, CIC_SHIFT=regs.largest_cic_shift(100))
    legal["DEC_CFG"] = regs.pack("DEC_CFG", HB_COUNT=1, FIR_DECIM=2)
    s.write("FE_CIC", legal["FE_CIC"])
    s.write("DEC_CFG", legal["DEC_CFG"])
    s.read("SHADOW_CHECK", regs.shadow_check(legal))
    s.write("COMMIT", 0xFFFFFFFF, 0xE)
    s.wait(4)
    s.active("cic_ratio", 75)
    s.active("hb_count", 2)
    s.write("COMMIT", 0x1, 0x1)
    s.wait(4)
    s.active("cic_ratio", 100)
    s.active("hb_count", 1)
    s.active("fir_decim", 2)
    return s


def slverr_script(rng):
    s = Script()
    s.note("unmapped addresses")
    for offset in regs.unmapped_offsets():
        s.read_error(offset | int(rng.integers(0, 4)))
        s.write_error(offset | int(rng.integers(0, 4)), int(rng.integers(0, 1 << 32)),
                      int(rng.integers(0, 16)))
    s.note("read-only registers")
    for r in regs.REGISTERS:
        if r.access == "RO":
            for strb in (0xF, 0x0, int(rng.integers(1, 15))):
                s.write_error(r.name, int(rng.integers(0, 1 << 32)), strb)
    s.note("address bits 1:0 ignored")
    for r in config_registers()[:12]:
        value = int(rng.integers(0, 1 << 32))
        s.write(r.offset | int(rng.integers(1, 4)), value)
        s.read(r.offset | int(rng.integers(1, 4)), value & r.mask)
        s.write(r.name, r.reset)
    s.lines += reset_script().lines
    return s


# Commit


def _write_set(s, values, old):
    for name, value in values.items():
        if old.get(name) != value:
            s.write(name, value)


def _commit(s, values, active, old_shadow):
    """Writes a shadow set, checks SHADOW_CHECK and commits it.

    Returns the active set after the commit, from the model.
    """
    _write_set(s, values, old_shadow)
    fail = regs.shadow_check(values)
    s.read("SHADOW_CHECK", fail, regs.shadow_check_mask(values))
    legal = regs.shadow_legal(values)
    if legal is None:
        raise ValueError("a commit whose outcome the specification leaves open")
    if not legal:
        s.write_error("COMMIT", 1)
        s.read("FLAGS", 1 << regs.FLAG_BITS["COMMIT_REFUSED"], REFUSED)
        s.write("FLAGS", 1 << regs.FLAG_BITS["COMMIT_REFUSED"])
        result = active
    else:
        s.write("COMMIT", 1)
        s.read("FLAGS", 0, REFUSED)
        result = dict(values)
    s.wait(3)
    for key, value in top.active_settings(result).items():
        if isinstance(value, list):
            for index in (0, 17, regs.FIR_CENTRE, 62):
                s.active(key, value[index], index)
        else:
            s.active(key, value)
    # the shadow set keeps what was written either way
    for name in ("FE_CIC", "DEC_CFG", "ACQ_STEP", "ACQ_BAND", "FE_FMIN_HI", "ACQ_LINE", "SEQ_PLL",
                 "TRK_FLL_CONV"):
        s.read(name, values[name])
    return result


def random_set(rng, base):
    values = dict(base)
    kind = rng.integers(0, 4)
    r = int(rng.choice([16, 17, 75, 100, 500, 1000, int(rng.integers(0, 1024))]))
    h = int(rng.integers(0, 8))
    d = int(rng.integers(0, 16)) if kind == 0 else int(rng.integers(1, 9))
    top_shift = regs.largest_cic_shift(r) if r else 63
    shift = int(rng.choice([top_shift, min(top_shift + 1, 63), int(rng.integers(0, top_shift + 1)),
                            int(rng.integers(0, 64))]))
    values["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=r, CIC_SHIFT=shift)
    values["FE_CIC_GAIN"] = int(rng.integers(0, 1 << 18))
    values["DEC_CFG"] = regs.pack("DEC_CFG", HB_COUNT=h, FIR_DECIM=d)
    lo = int(rng.integers(0, 1024))
    hi = int(rng.integers(0, 1024))
    m = int(rng.integers(0, 4))
    guard_gap = int(rng.integers(0, 4))
    guard_bins = int(rng.choice([0, int(rng.integers(1, 4))]))
    values["ACQ_LINE"] = regs.pack("ACQ_LINE", LINE_RATIO=int(rng.integers(0, 1 << 16)),
                                   GUARD_GAP=guard_gap, GUARD_BINS=guard_bins)
    reach = m + (guard_gap + guard_bins if guard_bins else 0)
    band_kind = rng.integers(0, 3)
    if band_kind == 1:
        # just inside or outside the guard bins' room
        lo = reach - int(rng.integers(0, 2))
        hi = 1023 - reach + int(rng.integers(0, 2))
    elif band_kind == 2:
        lo = reach + int(rng.integers(0, 300))
        hi = 1023 - reach - int(rng.integers(0, 300))
    values["ACQ_BAND"] = regs.pack("ACQ_BAND", INBAND_LO=lo, INBAND_HI=hi, WINDOW_HALF=m)
    k = max(hi - lo - 2 * m, 0)
    step = int(rng.choice([0, k, k, k + 1, int(rng.integers(0, 1024))])) & 0x3FF
    values["ACQ_STEP"] = regs.pack("ACQ_STEP", STEP_BINS=step, EXCL_BINS=int(rng.integers(0, 256)))
    values["ACQ_BIN_FREQ"] = regs.bin_freq(max(r, 1), min(h, 6), max(min(d, 8), 1))
    fmin = int(rng.integers(-(1 << 62), 1 << 62))
    fmax = fmin + int(rng.integers(-(1 << 20), 1 << 40)) if kind != 2 else fmin
    for name, value in (("FE_FMIN", fmin), ("FE_FMAX", fmax)):
        values[name + "_LO"] = value & FULL
        values[name + "_HI"] = (value >> 32) & FULL
    values["FE_PHASE"] = int(rng.integers(0, 1 << 24))
    values[f"DEC_COEF{int(rng.integers(0, 63))}"] = int(rng.integers(0, 1 << 18))
    values["MEAS_ACTIVE"] = int(rng.integers(0, 16))
    decim = max(r, 1) * 2 * (1 << h) * max(d, 1)
    slowest = max(-(-600_000 // decim), 1)
    values["MEAS_DUMP"] = int(rng.choice([slowest, slowest, 0, int(rng.integers(0, 1 << 20))]))
    values["CN0_CFG"] = regs.pack("CN0_CFG", SUB_LOG2=int(rng.integers(0, 16)),
                                  INTERVAL_LOG2=int(rng.choice([10, 12, rng.integers(0, 32)])))
    values.update(random_tracking(rng, values))
    return values


def random_tracking(rng, chain):
    """PLL coefficients of the design procedure and dwells near both of their bounds."""
    from mbt_model import loop_design as ld
    values = {}
    decim = regs.samples_per_loop(chain)
    order = int(rng.integers(2, 4))
    sum_log2 = int(rng.integers(0, 11))
    avg = int(rng.integers(0, 15))
    period = min(max(decim, 600), 120_000) * (1 << sum_log2) / top.FS
    bn = float(rng.uniform(0.005, 0.07)) / period
    c = ld.pll_coefficients(ld.analog_wn(bn, order), period, order)
    while max(abs(c[0]), abs(c[1])) / ld.FREQ_UNIT >= 1 << 24 or abs(c[2]) / ld.RATE_UNIT >= 1 << 24:
        bn /= 4.0
        c = ld.pll_coefficients(ld.analog_wn(bn, order), period, order)
    values["TRK_SUM"] = regs.pack("TRK_SUM", PLL_SUM_LOG2=sum_log2, FLL_SUM_LOG2=sum_log2,
                                  PLL_THIRD_ORDER=order == 3, FLL_AVG_SHIFT=avg)
    values["TRK_PLL_C1"] = ld.encode(c[0], ld.FREQ_UNIT)
    values["TRK_PLL_C2"] = ld.encode(c[1], ld.FREQ_UNIT)
    values["TRK_PLL_C3"] = ld.encode(c[2], ld.RATE_UNIT) if order == 3 else 0
    if rng.integers(0, 8) == 0:
        values["TRK_PLL_C3" if order == 3 else "TRK_PLL_C2"] ^= 1 << 31
    conv_thresh = int(rng.choice([0, int(rng.integers(1, 1 << 16))]))
    conv_dwell = int(rng.choice([(1 << (avg + 1)) - 1, 1 << (avg + 1), int(rng.integers(0, 1 << 16))]))
    values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=conv_thresh,
                                       FLL_CONV_DWELL=conv_dwell)
    trial = dict(chain)
    trial.update(values)
    shortest = regs.shortest_lock_dwell(trial) if decim else None
    dwell = int(rng.integers(0, 1 << 16))
    if shortest and rng.integers(0, 4):
        dwell = shortest - int(rng.integers(0, 2))
    values["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=dwell)
    return values


def tracking_set(order, bn, sum_log2, decim=600):
    """Coefficient registers of the design procedure for a loop of this order and Bn."""
    from mbt_model import loop_design as ld
    period = decim * (1 << sum_log2) / top.FS
    c = ld.pll_coefficients(ld.analog_wn(bn, order), period, order)
    return {
        "FE_CIC": regs.BY_NAME["FE_CIC"].reset,
        "DEC_CFG": regs.BY_NAME["DEC_CFG"].reset,
        "TRK_SUM": regs.pack("TRK_SUM", FLL_SUM_LOG2=sum_log2, PLL_SUM_LOG2=sum_log2,
                             PLL_THIRD_ORDER=order == 3, FLL_AVG_SHIFT=4),
        "TRK_PLL_C1": ld.encode(c[0], ld.FREQ_UNIT),
        "TRK_PLL_C2": ld.encode(c[1], ld.FREQ_UNIT),
        "TRK_PLL_C3": ld.encode(c[2], ld.RATE_UNIT) if order == 3 else 0,
        "TRK_FLL_CONV": regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0x100, FLL_CONV_DWELL=32),
    }


def dwell_edge(fields, below):
    """The set with the shortest legal LOCK_DWELL, or with one update less."""
    trial = regs.reset_values()
    trial.update(fields)
    shortest = regs.shortest_lock_dwell(trial)
    values = dict(fields)
    values["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=shortest - 1 if below else shortest)
    return values


# Loops of both orders at 1 MSPS: the main path's 500 Hz loop, and a 20 Hz
# loop with 1 ms sums
DWELL_LOOPS = ((2, 500.0, 6), (3, 500.0, 6), (2, 20.0, 10), (3, 20.0, 10))


def lock_dwell_cases(legal):
    cases = {}
    for order, bn, sum_log2 in DWELL_LOOPS:
        fields = tracking_set(order, bn, sum_log2)
        label = f"order {order}, {bn:g} Hz, sums of 2^{sum_log2}"
        if legal:
            cases[f"shortest lock dwell, {label}"] = dwell_edge(fields, False)
        else:
            cases[f"lock dwell one short, {label}"] = dwell_edge(fields, True)
    if not legal:
        fields = tracking_set(2, 500.0, 6)
        cases["lock dwell 0"] = dict(fields, SEQ_PLL=regs.pack("SEQ_PLL", LOCK_DWELL=0))
        negative = dwell_edge(fields, False)
        negative["TRK_PLL_C2"] |= 1 << 31
        cases["negative PLL_C2 mantissa"] = negative
    return cases


def fll_dwell_case(shift, offset):
    fields = tracking_set(2, 500.0, 6)
    fields = dwell_edge(fields, False)
    fields["TRK_SUM"] = (fields["TRK_SUM"] & ~(0xF << 24)) | shift << 24
    fields["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0x100,
                                       FLL_CONV_DWELL=(1 << (shift + 1)) + offset)
    return fields


def commit_script(rng):
    s = Script()
    shadow = regs.reset_values()
    s.note("COMMIT of the reset set")
    active = _commit(s, shadow, shadow, shadow)

    s.note("COMMIT reads zero, GO low does nothing")
    s.read("COMMIT", 0)
    changed = dict(shadow)
    changed["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=150, CIC_SHIFT=regs.largest_cic_shift(150))
    s.write("FE_CIC", changed["FE_CIC"])
    s.write("COMMIT", 0x2)
    s.write("COMMIT", 0xFFFFFFFC)
    s.wait(3)
    s.active("cic_ratio", 75)
    shadow = changed

    # one failing check at a time
    cases = {
        "ratio below 16": {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=15)},
        "ratio above 1000": {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1001)},
        "D of 0": {"DEC_CFG": regs.pack("DEC_CFG", FIR_DECIM=0)},
        "D of 9": {"DEC_CFG": regs.pack("DEC_CFG", FIR_DECIM=9)},
        "H of 7": {"DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=7)},
        "loop rate too high": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=16),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=0, FIR_DECIM=1),
        },
        "loop rate too low": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1000),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=6, FIR_DECIM=8),
        },
        "step one over": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=256, INBAND_HI=767, WINDOW_HALF=1),
            "ACQ_STEP": regs.pack("ACQ_STEP", STEP_BINS=510),
        },
        "band of one window": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=500, INBAND_HI=502, WINDOW_HALF=1),
            "ACQ_STEP": 0,
        },
        "band crossed": {"ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=600, INBAND_HI=500)},
        "window past bin 0": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=1, INBAND_HI=700, WINDOW_HALF=2),
        },
        "window past bin 1023": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=10, INBAND_HI=1021, WINDOW_HALF=3),
        },
        "limits equal": {"FE_FMIN_LO": 5, "FE_FMIN_HI": 0, "FE_FMAX_LO": 5, "FE_FMAX_HI": 0},
        "limits crossed": {"FE_FMIN_HI": 0x00000001, "FE_FMAX_HI": 0x00000000},
        "records above 1 kHz": {"MEAS_DUMP": regs.pack("MEAS_DUMP", DUMP_LENGTH=100)},
        "records below 1 Hz": {"MEAS_DUMP": regs.pack("MEAS_DUMP", DUMP_LENGTH=1_000_001)},
        "dump length 0 at 1 MSPS": {"MEAS_DUMP": 0},
        "loss threshold at recovery": {"HOLD_THRESH": 0x21002100},
        "loss count 0": {"HOLD_COUNT": regs.pack("HOLD_COUNT", LOSS_COUNT=0)},
        "recovery count 0": {"HOLD_COUNT": regs.pack("HOLD_COUNT", RECOVERY_COUNT=0)},
        "alpha shift 0": {"HOLD_QUALIFY": regs.pack("HOLD_QUALIFY", ALPHA_SHIFT=0)},
        "beta shift 0": {"HOLD_QUALIFY": regs.pack("HOLD_QUALIFY", BETA_SHIFT=0)},
        "interval too long for the chain": {"CN0_CFG": regs.pack("CN0_CFG", INTERVAL_LOG2=23)},
        "CIC shift one over at R = 75": {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=75, CIC_SHIFT=19)},
        "CIC shift one over at R = 1000": {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1000, CIC_SHIFT=1)},
        "CIC shift 63 at R = 16": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=16, CIC_SHIFT=63),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=5, FIR_DECIM=1),
        },
        "guard bins past bin 0": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=3, INBAND_HI=1019, WINDOW_HALF=1),
            "ACQ_LINE": regs.pack("ACQ_LINE", LINE_RATIO=0x140, GUARD_GAP=1, GUARD_BINS=2),
            "ACQ_STEP": 0,
        },
        "guard bins past bin 1023": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=6, INBAND_HI=1018, WINDOW_HALF=0),
            "ACQ_LINE": regs.pack("ACQ_LINE", GUARD_GAP=3, GUARD_BINS=3),
            "ACQ_STEP": 0,
        },
        **lock_dwell_cases(False),
        "FLL dwell one short": fll_dwell_case(4, -1),
        "FLL dwell one short at shift 0": fll_dwell_case(0, -1),
        "zero threshold with a zero dwell converges, so both dwells apply": {
            "TRK_FLL_CONV": regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0, FLL_CONV_DWELL=0),
            "SEQ_PLL": regs.pack("SEQ_PLL", LOCK_DWELL=1),
        },
    }
    legal_cases = {
        "largest legal step": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=256, INBAND_HI=767, WINDOW_HALF=1),
            "ACQ_STEP": regs.pack("ACQ_STEP", STEP_BINS=509, EXCL_BINS=3, EXCL_SWEEPS=2),
        },
        "band edges with the widest window": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=3, INBAND_HI=1020, WINDOW_HALF=3),
            "ACQ_STEP": regs.pack("ACQ_STEP", STEP_BINS=1011),
        },
        "slowest loop rate": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1000, CIC_SHIFT=0),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=5, FIR_DECIM=1),
            "CN0_CFG": regs.pack("CN0_CFG", INTERVAL_LOG2=12),
        },
        "lowest ratio near the fastest loop rate": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=19, CIC_SHIFT=28),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=4, FIR_DECIM=1),
        },
        "new coefficients": {"DEC_COEF0": 0x3FFFF, "DEC_COEF17": 0x12345, "DEC_COEF62": 0x20000},
        "acquisition settings": {
            "ACQ_BIN_FREQ": 0x12345678,
            "ACQ_SPAN": 0x03020105,
            "ACQ_RATE": 0xFFF00000,
            "ACQ_SETTLE": 0x00050040,
            "ACQ_THRESH": 0x06000452,
        },
        "slowest records": {"MEAS_DUMP": regs.pack("MEAS_DUMP", DUMP_LENGTH=500_000)},
        "longest interval": {"CN0_CFG": regs.pack("CN0_CFG", INTERVAL_LOG2=21)},
        "negative thresholds": {"HOLD_THRESH": 0xFF00F000},
        "measured channels": {"MEAS_ACTIVE": 0x4, "MEAS_DUMP": regs.pack("MEAS_DUMP", DUMP_LENGTH=5000)},
        "phase and limits": {
            "FE_PHASE": 0xABCDEF,
            "FE_FMIN_LO": 0x11111111,
            "FE_FMIN_HI": 0xF0000000,
            "FE_FMAX_LO": 0x22222222,
            "FE_FMAX_HI": 0x10000000,
        },
        "largest CIC shift at R = 1000": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1000, CIC_SHIFT=0),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=0, FIR_DECIM=1),
        },
        "largest CIC shift at R = 16": {
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=16, CIC_SHIFT=30),
            "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=5, FIR_DECIM=1),
        },
        "guard bins at both band edges": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=7, INBAND_HI=1016, WINDOW_HALF=1),
            "ACQ_LINE": regs.pack("ACQ_LINE", LINE_RATIO=0xFFFF, GUARD_GAP=3, GUARD_BINS=3),
            "ACQ_STEP": regs.pack("ACQ_STEP", STEP_BINS=1007),
        },
        "line test off leaves the guard rule out": {
            "ACQ_BAND": regs.pack("ACQ_BAND", INBAND_LO=1, INBAND_HI=1022, WINDOW_HALF=1),
            "ACQ_LINE": regs.pack("ACQ_LINE", LINE_RATIO=0x140, GUARD_GAP=3, GUARD_BINS=0),
            "ACQ_STEP": 0,
        },
        **lock_dwell_cases(True),
        "FLL dwell at its bound": fll_dwell_case(4, 0),
        "FLL dwell at its bound at shift 14": fll_dwell_case(14, 0),
        "convergence off passes both dwells": {
            "TRK_FLL_CONV": regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0, FLL_CONV_DWELL=1),
            "SEQ_PLL": regs.pack("SEQ_PLL", LOCK_DWELL=1),
        },
    }
    for title, fields in list(legal_cases.items())[:1] + list(cases.items()) + list(legal_cases.items())[1:]:
        s.note(title)
        values = dict(shadow)
        values.update(fields)
        expected_legal = title in legal_cases
        if (regs.shadow_check(values) == 0) != expected_legal:
            raise SystemExit(f"model disagrees with the case list on '{title}': "
                             f"{regs.shadow_check(values):03x}")
        active = _commit(s, values, active, shadow)
        shadow = values
        # put a legal shadow back for the next case
        if regs.shadow_check(shadow):
            restore = dict(shadow)
            restore.update({name: active[name] for name in fields})
            _write_set(s, restore, shadow)
            shadow = restore

    s.note("random sets")
    for _ in range(40):
        values = random_set(rng, shadow)
        active = _commit(s, values, active, shadow)
        shadow = values
    return s


def edge_pair(s, title, active, shadow, legal_fields, illegal_fields, bit):
    """COMMIT of a set on the legal side of one check, then one step past it."""
    s.note(f"{title}: at the bound")
    values = dict(shadow)
    values.update(legal_fields)
    if regs.shadow_check(values):
        raise SystemExit(f"{title}: the bound fails {regs.shadow_check(values):03x}")
    active = _commit(s, values, active, shadow)
    s.note(f"{title}: one step past")
    past = dict(values)
    past.update(illegal_fields)
    if regs.shadow_check(past) != 1 << regs.CHECK_BITS[bit]:
        raise SystemExit(f"{title}: one step past fails {regs.shadow_check(past):03x}, not {bit} alone")
    active = _commit(s, past, active, values)
    _write_set(s, values, past)
    return active, values


# Ratios with a halfband count that keeps the loop rate legal
CIC_SHIFT_RATIOS = ((16, 5), (17, 5), (75, 2), (100, 2), (333, 0), (999, 0), (1000, 0))


def cic_shift_script():
    s = Script()
    shadow = regs.reset_values()
    active = _commit(s, shadow, shadow, shadow)
    for ratio, hb in CIC_SHIFT_RATIOS:
        largest = regs.largest_cic_shift(ratio)
        legal = {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=ratio, CIC_SHIFT=largest),
                 "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=hb, FIR_DECIM=1),
                 "ACQ_BIN_FREQ": regs.bin_freq(ratio, hb, 1)}
        illegal = {"FE_CIC": regs.pack("FE_CIC", CIC_RATIO=ratio, CIC_SHIFT=largest + 1)}
        active, shadow = edge_pair(s, f"R = {ratio}, CIC_SHIFT {largest}", active, shadow,
                                   legal, illegal, "CIC_SHIFT")
    return s


# Loops of both orders at 1 MSPS and at 5 kSPS (R = 1000, H = 5, D = 1)
LOCK_DWELL_EDGES = DWELL_LOOPS + ((2, 5.0, 4, 64000), (3, 5.0, 4, 64000))


def lock_dwell_script():
    s = Script()
    shadow = regs.reset_values()
    active = _commit(s, shadow, shadow, shadow)
    for loop in LOCK_DWELL_EDGES:
        order, bn, sum_log2 = loop[:3]
        decim = loop[3] if len(loop) > 3 else 600
        fields = tracking_set(order, bn, sum_log2, decim)
        if decim != 600:
            fields["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=1000, CIC_SHIFT=0)
            fields["DEC_CFG"] = regs.pack("DEC_CFG", HB_COUNT=5, FIR_DECIM=1)
            fields["CN0_CFG"] = regs.pack("CN0_CFG", INTERVAL_LOG2=12)
            fields["MEAS_DUMP"] = regs.pack("MEAS_DUMP", DUMP_LENGTH=10)
        trial = regs.reset_values()
        trial.update(fields)
        shortest = regs.shortest_lock_dwell(trial)
        legal = dict(fields, SEQ_PLL=regs.pack("SEQ_PLL", LOCK_DWELL=shortest))
        illegal = {"SEQ_PLL": regs.pack("SEQ_PLL", LOCK_DWELL=shortest - 1)}
        title = f"order {order}, {bn:g} Hz, sums of 2^{sum_log2}, N = {decim}, dwell {shortest}"
        active, shadow = edge_pair(s, title, active, shadow, legal, illegal, "LOCK_DWELL")
        # with the convergence test off the short dwell is legal
        s.note(f"{title}: convergence off")
        values = dict(shadow)
        values.update(illegal)
        values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0, FLL_CONV_DWELL=32)
        active = _commit(s, values, active, shadow)
        shadow = values
    return s


# Rate checks at their edges
#
# Every COMMIT below follows its writes with no idle clock, so a check that
# still used a value from before the last write would decide the other way.


def rate_bits(values):
    """SHADOW_CHECK bits of the rules on R, H, D, N, P and I, and LOCK_DWELL.

    Worked out again from the check table of the interface page, apart from
    the register model, so that the two can be compared.
    """
    r = values["FE_CIC"] & 0x3FF
    shift = values["FE_CIC"] >> 16 & 0x3F
    h = values["DEC_CFG"] & 0x7
    d = values["DEC_CFG"] >> 8 & 0xF
    p = max(values["MEAS_DUMP"] & 0xFFFFF, 1)
    sub = values["CN0_CFG"] & 0xF
    interval = values["CN0_CFG"] >> 8 & 0x1F
    interval = min(max(interval, min(sub, 10) + 1), 24)
    n = r * 2 ** (h + 1) * d
    failed = {
        "RATIO": not 16 <= r <= 1000,
        "DECIM": not 1 <= d <= 8,
        "HB": h > 6,
        "LOOP_RATE": not 600 <= n <= 120_000,
        "OUTPUT_RATE": not 600_000 <= p * n <= 600_000_000,
        "HOLDOVER": n * 2**interval >= 2**32,
        "CIC_SHIFT": 2**shift * r**5 > 2**50,
    }
    conv_thresh = values["TRK_FLL_CONV"] & 0xFFFF
    conv_dwell = values["TRK_FLL_CONV"] >> 16
    if conv_thresh != 0 or conv_dwell == 0:
        third = values["TRK_SUM"] >> 16 & 1
        k = values["TRK_SUM"] >> 8 & 0xF
        word = values["TRK_PLL_C3" if third else "TRK_PLL_C2"]
        m = (word >> 6) - (1 << 26 if word >> 31 else 0)
        s = word & 0x3F
        dwell = values["SEQ_PLL"] >> 16
        if m <= 0 or dwell == 0:
            failed["LOCK_DWELL"] = True
        else:
            w = dwell.bit_length() - 1
            if third:
                left = 3 * w + (m.bit_length() - 1) + 2 * (n.bit_length() - 1) + 2 * k - s
                failed["LOCK_DWELL"] = left < 48
            else:
                left = 2 * w + (m.bit_length() - 1) + (n.bit_length() - 1) + k - s
                failed["LOCK_DWELL"] = left < 29
    else:
        failed["LOCK_DWELL"] = False
    return sum(1 << regs.CHECK_BITS[name] for name, bad in failed.items() if bad)


RATE_BITS = sum(1 << regs.CHECK_BITS[name] for name in (
    "RATIO", "DECIM", "HB", "LOOP_RATE", "OUTPUT_RATE", "HOLDOVER", "CIC_SHIFT", "LOCK_DWELL"))
HOLDOVER_REGISTERS = ("HOLD_THRESH", "HOLD_QUALIFY", "HOLD_COUNT")
# Restart-class settings reach the units in the clock after the COMMIT access
# clock. A live set accepted in IDLE is copied to the active set in that
# clock, so the units see it one clock later.
RESTART_KEYS = ("cic_ratio", "cic_shift", "hb_count", "fir_decim")
LIVE_KEYS = ("dump_length",)


def expected_check(values, title):
    """SHADOW_CHECK of a set, where the model and rate_bits must agree."""
    reset = regs.reset_values()
    if any(values[name] != reset[name] for name in HOLDOVER_REGISTERS):
        raise SystemExit(f"{title}: rate_bits takes the holdover thresholds and counts at reset")
    fail = regs.shadow_check(values)
    if regs.shadow_legal(values) is None:
        raise SystemExit(f"{title}: a set whose outcome the specification leaves open")
    if fail & RATE_BITS != rate_bits(values):
        raise SystemExit(f"{title}: the model gives {fail:03x}, the check table {rate_bits(values):03x}")
    return fail


def chain_set(ratio, hb, decim, dump=1000, interval=15, sub=8, shift=None):
    if shift is None:
        shift = regs.largest_cic_shift(ratio)
    return {
        "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=ratio, CIC_SHIFT=shift),
        "DEC_CFG": regs.pack("DEC_CFG", HB_COUNT=hb, FIR_DECIM=decim),
        "MEAS_DUMP": regs.pack("MEAS_DUMP", DUMP_LENGTH=dump),
        "CN0_CFG": regs.pack("CN0_CFG", SUB_LOG2=sub, INTERVAL_LOG2=interval),
    }


def strobed(old, new):
    """Data and strobes that turn old into new, with the other bytes inverted."""
    strb = 0
    data = ~new & FULL
    for b in range(4):
        mask = 0xFF << (8 * b)
        if (old ^ new) & mask:
            strb |= 1 << b
            data = (data & ~mask) | (new & mask)
    return data, strb


class CommitRun:
    """Shadow and active sets of a script, with the COMMIT bursts that change them."""

    def __init__(self, s):
        self.s = s
        self.shadow = regs.reset_values()
        self.active = dict(self.shadow)

    def _writes(self, writes, strobes):
        values = dict(self.shadow)
        stale = None
        for index, (name, value) in enumerate(writes):
            if index == len(writes) - 1:
                stale = dict(values)
            if strobes:
                data, strb = strobed(values[name], value)
            else:
                data, strb = value, 0xF
            self.s.write(name, data, strb)
            values[name] = regs.merge_strobes(values[name], data, strb) & regs.BY_NAME[name].mask
            if values[name] != value:
                raise SystemExit(f"{name}: strobes give {values[name]:08x}, not {value:08x}")
        return values, stale

    def commit(self, title, writes, strobes=False, flips=True):
        """Writes, then COMMIT in the next transfer.

        With flips set, the set before the last write must have the other
        outcome, so a check one write behind decides the COMMIT wrongly.
        """
        values, stale = self._writes(writes, strobes)
        fail = expected_check(values, title)
        if flips and (expected_check(stale, title) == 0) == (fail == 0):
            raise SystemExit(f"{title}: the last write does not change the outcome")
        if fail:
            self.s.write_error("COMMIT", 1)
            result = self.active
        else:
            self.s.write("COMMIT", 1)
            result = values
        if writes:
            self.s.back_to_back(len(writes) + 1)
        before = top.active_settings(self.active)
        after = top.active_settings(result)
        for key in RESTART_KEYS:
            self.s.commit_timing(key, before[key], after[key], after[key])
        for key in LIVE_KEYS:
            self.s.commit_timing(key, before[key], before[key], after[key])
        self.s.read("SHADOW_CHECK", fail)
        self.s.read("FLAGS", REFUSED if fail else 0, REFUSED)
        if fail:
            self.s.write("FLAGS", REFUSED)
        for key, value in after.items():
            if isinstance(value, list):
                for index in (0, regs.FIR_CENTRE, 62):
                    self.s.active(key, value[index], index)
            else:
                self.s.active(key, value)
        for name, _ in writes:
            self.s.read(name, values[name])
        self.shadow = values
        self.active = dict(result)
        return fail

    def probe(self, title, writes, strobes=False):
        """Writes, then a SHADOW_CHECK read in the next transfer."""
        values, stale = self._writes(writes, strobes)
        fail = expected_check(values, title)
        if expected_check(stale, title) == fail:
            raise SystemExit(f"{title}: the last write does not change SHADOW_CHECK")
        self.s.read("SHADOW_CHECK", fail)
        self.s.back_to_back(len(writes) + 1)
        self.shadow = values
        return fail


def check_mask(names):
    return sum(1 << regs.CHECK_BITS[name] for name in names)


def rate_edge(run, title, bound, past, fails):
    """A set exactly at a bound and one step past it, which fails the named checks.

    bound holds the registers of the legal set and past the one register
    that takes it one step past. The COMMITs alternate between the two with
    the deciding register written last.
    """
    (flip, beyond), = past.items()
    legal = dict(run.shadow)
    legal.update(bound)
    illegal = dict(legal)
    illegal[flip] = beyond
    if expected_check(legal, title) != 0:
        raise SystemExit(f"{title}: the bound fails {expected_check(legal, title):03x}")
    if expected_check(illegal, title) != check_mask(fails):
        raise SystemExit(f"{title}: one step past fails {expected_check(illegal, title):03x}, "
                         f"not {' and '.join(fails)}")
    s = run.s
    s.note(f"{title}: set one step past, deciding register last")
    writes = [(name, value) for name, value in bound.items()
              if name != flip and run.shadow[name] != value]
    run.commit(title, writes + [(flip, beyond)], flips=False)
    s.note(f"{title}: at the bound")
    run.commit(title, [(flip, legal[flip])])
    s.note(f"{title}: one step past")
    run.commit(title, [(flip, beyond)], strobes=True)
    s.note(f"{title}: SHADOW_CHECK after each write")
    run.probe(title, [(flip, legal[flip])], strobes=True)
    run.probe(title, [(flip, beyond)])
    s.note(f"{title}: at the bound again")
    run.commit(title, [(flip, legal[flip])], strobes=True)


def refused_probe(run, title, fields):
    """A refused set far from the bounds, then the set before it again."""
    s = run.s
    s.note(f"{title}: refused")
    back = {name: run.shadow[name] for name in fields}
    fail = run.commit(title, list(fields.items()), flips=False)
    if not fail:
        raise SystemExit(f"{title}: accepted")
    s.note(f"{title}: restored")
    run.commit(title, list(back.items()), flips=False)


def edge_script(cases, probes=()):
    s = Script()
    run = CommitRun(s)
    s.note("COMMIT of the reset set")
    run.commit("reset set", [], flips=False)
    for title, bound, past, fails in cases:
        rate_edge(run, title, bound, past, fails)
    for title, fields in probes:
        refused_probe(run, title, fields)
    return s



def chain_edge(title, bound, past, fails):
    """Case from chain_set arguments, past naming only what differs.

    The CIC shift is the largest legal one for the larger of the two ratios.
    """
    ratio = max(bound[0], past.get("ratio", bound[0]))
    args = dict(zip(("ratio", "hb", "decim", "dump", "interval", "sub"), bound))
    args["shift"] = regs.largest_cic_shift(ratio)
    legal = chain_set(**args)
    beyond = chain_set(**dict(args, **past))
    changed = {name: value for name, value in beyond.items() if legal[name] != value}
    if len(changed) != 1:
        raise SystemExit(f"{title}: one step past changes {sorted(changed)}")
    return title, legal, changed, fails


# (R, H, D, P, I) at the bound, the one field one step past, failing checks
LOOP_RATE_EDGES = [
    chain_edge("N = 600 by R, 300 to 299", (300, 0, 1, 2000), {"ratio": 299}, ("LOOP_RATE",)),
    chain_edge("N = 600 by D, 6 to 5", (50, 0, 6, 2000), {"decim": 5}, ("LOOP_RATE",)),
    chain_edge("N = 600 by H, 2 to 1", (75, 2, 1, 2000), {"hb": 1}, ("LOOP_RATE",)),
    chain_edge("N = 600 at R = 25, D 3 to 2", (25, 2, 3, 2000), {"decim": 2}, ("LOOP_RATE",)),
    chain_edge("N = 120,000 by R, 750 to 751", (750, 4, 5), {"ratio": 751}, ("LOOP_RATE",)),
    chain_edge("N = 120,000 by D, 5 to 6", (750, 4, 5, 1000, 14), {"decim": 6}, ("LOOP_RATE",)),
    chain_edge("N = 120,000 at R = 625, D 6 to 7", (625, 4, 6, 1000, 14), {"decim": 7},
               ("LOOP_RATE",)),
    chain_edge("N = 120,000 by H, 5 to 6", (375, 5, 5, 1000, 14), {"hb": 6}, ("LOOP_RATE",)),
    chain_edge("R = 1000 and D = 8, H 2 to 3", (1000, 2, 8), {"hb": 3}, ("LOOP_RATE",)),
    chain_edge("R = 1000 and D = 8, R to 1001", (1000, 2, 8), {"ratio": 1001}, ("RATIO",)),
    chain_edge("R = 1000 and D = 8, D to 9", (1000, 2, 8), {"decim": 9}, ("DECIM",)),
    chain_edge("R = 16 and D = 1, R to 15", (16, 5, 1, 2000), {"ratio": 15}, ("RATIO",)),
    chain_edge("R = 16 and D = 1, H 5 to 4", (16, 5, 1, 2000), {"hb": 4}, ("LOOP_RATE",)),
    chain_edge("R = 16 and D = 1, D to 0", (16, 5, 1, 2000), {"decim": 0},
               ("DECIM", "LOOP_RATE", "OUTPUT_RATE")),
    chain_edge("R = 16, D 5 to 4", (16, 2, 5, 2000), {"decim": 4}, ("LOOP_RATE",)),
    chain_edge("R = 16 and D = 8, D to 9", (16, 2, 8), {"decim": 9}, ("DECIM",)),
    chain_edge("R = 16, H 6 to 7", (16, 6, 1), {"hb": 7}, ("HB",)),
]

LOOP_RATE_PROBES = [
    ("every field at its largest", chain_set(1023, 7, 15, 0xFFFFF, 31, 15, 63)),
    ("R, D and P of 0", chain_set(0, 0, 0, 0, 15, 8, 0)),
]

OUTPUT_RATE_EDGES = [
    chain_edge("N = 600, P 1,000 to 999", (75, 2, 1, 1000), {"dump": 999}, ("OUTPUT_RATE",)),
    chain_edge("N = 600, P 1,000,000 to 1,000,001", (75, 2, 1, 1_000_000), {"dump": 1_000_001},
               ("OUTPUT_RATE",)),
    chain_edge("N = 120,000, P 5 to 4", (625, 4, 6, 5), {"dump": 4}, ("OUTPUT_RATE",)),
    chain_edge("N = 120,000, P 5,000 to 5,001", (625, 4, 6, 5000), {"dump": 5001},
               ("OUTPUT_RATE",)),
    chain_edge("R = 1000 and D = 8, P 10 to 9", (1000, 2, 8, 10), {"dump": 9}, ("OUTPUT_RATE",)),
    chain_edge("R = 1000 and D = 8, P 9,375 to 9,376", (1000, 2, 8, 9375), {"dump": 9376},
               ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000,000 by D, 5 to 6", (1000, 0, 5, 60_000), {"decim": 6},
               ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000 by D, 6 to 5", (1000, 0, 6, 50), {"decim": 5}, ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000 by R, 1000 to 999", (1000, 0, 6, 50), {"ratio": 999},
               ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000,000 by R, 600 to 601", (600, 0, 5, 100_000), {"ratio": 601},
               ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000,000 by H, 0 to 1", (1000, 0, 5, 60_000), {"hb": 1},
               ("OUTPUT_RATE",)),
    chain_edge("P x N = 600,000 by H, 1 to 0", (1000, 1, 3, 50), {"hb": 0}, ("OUTPUT_RATE",)),
    chain_edge("R = 16, P 390,625 to 390,626", (16, 4, 3, 390_625), {"dump": 390_626},
               ("OUTPUT_RATE",)),
    chain_edge("R = 16, P 391 to 390", (16, 4, 3, 391), {"dump": 390}, ("OUTPUT_RATE",)),
    chain_edge("R = 16, P x N = 600,000,000 by R, 16 to 17", (16, 4, 3, 390_625), {"ratio": 17},
               ("OUTPUT_RATE",)),
    chain_edge("R = 16, P x N = 600,000,000 by D, 3 to 4", (16, 4, 3, 390_625), {"decim": 4},
               ("OUTPUT_RATE",)),
]

# P x N of 4,295,616,000 is 648,704 modulo 2^32, and P x N at N = 1,024,000
# (R = 1000, H = 6, D = 8) decides the OUTPUT_RATE bit beside a failing loop rate
OUTPUT_RATE_PROBES = [
    ("R = 1000 and D = 8, P x N past 2^32", chain_set(1000, 2, 8, 67_119)),
    ("N = 1,024,000 with P of 0, which counts as 1", chain_set(1000, 6, 8, 0, 12)),
    ("N = 1,024,000 with P of 585", chain_set(1000, 6, 8, 585, 12)),
    ("N = 1,024,000 with P of 586", chain_set(1000, 6, 8, 586, 12)),
]

HOLDOVER_RATE_EDGES = [
    chain_edge("N = 2^10 at R = 16 and D = 8, I 21 to 22", (16, 2, 8, 1000, 21), {"interval": 22},
               ("HOLDOVER",)),
    chain_edge("N = 2^16 at R = 512 and D = 8, I 15 to 16", (512, 3, 8, 1000, 15),
               {"interval": 16}, ("HOLDOVER",)),
    chain_edge("R = 1000 and D = 8, I 16 to 17", (1000, 2, 8, 1000, 16), {"interval": 17},
               ("HOLDOVER",)),
    chain_edge("I = 16, R 511 to 512", (511, 3, 8, 1000, 16), {"ratio": 512}, ("HOLDOVER",)),
    chain_edge("I = 17, D 7 to 8", (512, 2, 7, 1000, 17), {"decim": 8}, ("HOLDOVER",)),
    chain_edge("I = 16, H 2 to 3", (512, 2, 8, 1000, 16), {"hb": 3}, ("HOLDOVER",)),
]

# N = 3,840,000 passes with I of 10 and fails with 11, which a sub-block of
# 2^10 or more asks for. I above 24 acts as 24, where N = 128 passes and
# N = 256 fails.
HOLDOVER_RATE_PROBES = [
    ("N = 3,840,000, I 5 raised to 10 by the sub-block",
     chain_set(1000, 7, 15, 1000, 5, 9, 0)),
    ("N = 3,840,000, I 5 raised to 11 by the sub-block",
     chain_set(1000, 7, 15, 1000, 5, 10, 0)),
    ("N = 3,840,000, I 5 raised to 11 by a sub-block of 15",
     chain_set(1000, 7, 15, 1000, 5, 15, 0)),
    ("N = 128, I 31 acts as 24", chain_set(16, 2, 1, 1000, 31)),
    ("N = 256, I 31 acts as 24", chain_set(16, 3, 1, 1000, 31)),
]


def dwell_rate_edge(order, sum_log2, bound, past):
    """LOCK_DWELL at its bound for N of the bound chain, one lg(N) short past it.

    Takes the first loop of the design procedure whose shortest dwell leaves
    no margin that one step of lg(N) could not use up.
    """
    title, legal, changed, _ = chain_edge(f"order {order}, sums of 2^{sum_log2}", bound, past, ())
    chain = regs.reset_values()
    chain.update(legal)
    decim = regs.samples_per_loop(chain)
    for tenth in range(50, 20000, 7):
        fields = tracking_set(order, tenth / 10.0, sum_log2, decim)
        del fields["FE_CIC"], fields["DEC_CFG"]
        trial = dict(chain)
        trial.update(fields)
        shortest = regs.shortest_lock_dwell(trial)
        if shortest is None or shortest < 2:
            continue
        trial["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=shortest)
        margin = regs.lock_dwell_margin(trial)
        if margin < order - 1:
            fields["SEQ_PLL"] = trial["SEQ_PLL"]
            legal = dict(legal)
            legal.update(fields)
            n_past = regs.samples_per_loop(dict(trial, **changed))
            title = (f"order {order}, Bn {tenth / 10.0:g} Hz, sums of 2^{sum_log2}, "
                     f"dwell {shortest}, N {decim} to {n_past}")
            return title, legal, changed, ("LOCK_DWELL",)
    raise SystemExit(f"{title}: no loop with a bare margin")


DWELL_RATE_EDGES = [
    dwell_rate_edge(2, 6, (128, 2, 1), {"ratio": 127}),
    dwell_rate_edge(3, 6, (128, 2, 1), {"ratio": 127}),
    dwell_rate_edge(2, 6, (43, 2, 3), {"decim": 2}),
    dwell_rate_edge(3, 6, (43, 2, 3), {"decim": 2}),
    dwell_rate_edge(2, 4, (512, 3, 8), {"ratio": 511}),
    dwell_rate_edge(3, 4, (512, 3, 8), {"ratio": 511}),
]


# Tracking limits of the host-load case, as signed 64-bit values
IDLE_LIMIT_LO = 0xFE10D839CB0A7740 - (1 << 64)
IDLE_LIMIT_HI = 0x002996E879DDC06C
CLAMP_FLAGS = (1 << regs.FLAG_BITS["CLAMP_HIT"]) | REFUSED


def _write_wide(s, values, name, value):
    lo, hi = top.split64(value)
    values[name + "_LO"], values[name + "_HI"] = lo, hi
    s.write(name + "_LO", lo)
    s.write(name + "_HI", hi)


def _host_commit(s, values, fmin, fmax, nominal):
    """COMMIT in IDLE of new limits and nominal, then the NCO 30 clocks later."""
    _write_wide(s, values, "FE_FMIN", fmin)
    _write_wide(s, values, "FE_FMAX", fmax)
    _write_wide(s, values, "SEQ_NOMINAL", nominal)
    values["SEQ_NOMINAL_RATE"] = 0
    s.write("SEQ_NOMINAL_RATE", 0)
    s.read("SHADOW_CHECK", 0)
    s.write("FLAGS", FULL)
    s.write("COMMIT", 1)
    s.wait(30)
    freq, rate, clamped = top.host_load(values)
    lo, hi = top.split64(freq)
    s.read("NCO_FREQ_LO", lo)
    s.read("NCO_FREQ_HI", hi)
    s.read("NCO_RATE", rate)
    s.read("FLAGS", (1 << regs.FLAG_BITS["CLAMP_HIT"]) if clamped else 0, CLAMP_FLAGS)
    s.active("limit_lo", fmin & ((1 << 64) - 1))
    s.active("limit_hi", fmax & ((1 << 64) - 1))


def idle_limits_script():
    """Host loads whose nominal lies outside the limits of the COMMIT before."""
    s = Script()
    values = regs.reset_values()
    lo, hi = IDLE_LIMIT_LO, IDLE_LIMIT_HI
    s.note("limits and a nominal inside them")
    _host_commit(s, values, lo, hi, hi - (1 << 40))
    s.note("new limits above the old ones")
    _host_commit(s, values, hi + (1 << 39), hi + (1 << 39) + (1 << 41), hi + (1 << 40))
    below = hi + (1 << 39)
    s.note("new limits below the old ones")
    _host_commit(s, values, below - (1 << 39) - (1 << 41), below - (1 << 39), below - (1 << 40))
    return s


# AGC_GAIN_CFG words (GAIN_MAX in 31:16, GAIN_INIT in 15:0) of the gain-limit
# tests: GAIN_INIT just below -24.0, GAIN_MAX below -24.0, and GAIN_INIT far
# above 23.996 with the largest GAIN_MAX
AGC_LIMIT_CASES = {
    "agc_gain_floor": (0x0100E7FF, 0xE700E600),
    "agc_gain_ceiling": (0x7FFF3400, 0x7FFF7000),
}
AGC_FLAG_MASK = (1 << regs.FLAG_BITS["SAT_AGC"]) | (1 << regs.FLAG_BITS["AGC_GAIN_LIMIT"]) | REFUSED


def agc_limit_expectations(name):
    """Loaded gain and FLAGS of each case from the AGC model."""
    from mbt_model import track
    values = {"cases": len(AGC_LIMIT_CASES[name]), "flag_mask": AGC_FLAG_MASK}
    for index, word in enumerate(AGC_LIMIT_CASES[name]):
        agc = track.Agc({"agc_gain_init": word & 0xFFFF, "agc_gain_max": word >> 16})
        agc.reset()
        # SEARCH keeps the loaded gain, and any lane of magnitude one or more
        # that it limits raises SAT_AGC
        sat = agc.apply(1)[1] or agc.apply(-1)[1]
        values[f"cfg{index}"] = word
        values[f"gain{index}"] = agc.gain & 0xFFFF
        values[f"flags{index}"] = (1 << regs.FLAG_BITS["SAT_AGC"]) if sat else 0
    return values


def tone_samples(path, rng, amplitude=3000.0, sigma=100.0, count=4096, cycles=1):
    """A tone with noise on channel 0, the other channels silent."""
    n = np.arange(count)
    codes = np.zeros((count, 4), dtype=np.int64)
    tone = amplitude * np.cos(2.0 * np.pi * cycles * n / count) + rng.normal(0.0, sigma, count)
    codes[:, 0] = np.clip(np.rint(tone), -8192, 8191).astype(np.int64)
    write_adc(path, (codes << 2) & 0xFFFF)


def setup_script():
    """A legal set that lets the sequencer search on its own."""
    s = Script()
    values = top.search_settings()
    for name, value in values.items():
        s.write(name, value)
    s.read("SHADOW_CHECK", 0)
    s.write("COMMIT", 1)
    return s


def write_expect(out, expected):
    (out / "expect.json").write_text(json.dumps(expected, indent=1), encoding="ascii")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    rng = np.random.default_rng(opts.seed)

    write_register_table(out / "regs.txt")
    quiet_samples(out / "adc.txt", rng)

    name = opts.test
    if name == "reg_reset":
        reset_script().save(out / "script.txt")
        dirty_script(rng).save(out / "dirty.txt")
    elif name in ("reset_alone", "reset_first_access"):
        reset_script().save(out / "script.txt")
    elif name in ("reset_mid_traffic", "reset_pps_held_traffic"):
        reset_script(skip=("FE_PHASE",)).save(out / "script.txt")
        setup_script().save(out / "setup.txt")
        noisy = np.clip(np.rint(rng.normal(0.0, 1500.0, (8192, 4))), -8192, 8191).astype(np.int64)
        write_adc(out / "adc.txt", (noisy << 2) & 0xFFFF)
    elif name == "reg_readback":
        readback_script(rng).save(out / "script.txt")
    elif name == "reg_strobe":
        strobe_script(rng).save(out / "script.txt")
    elif name == "reg_slverr":
        slverr_script(rng).save(out / "script.txt")
    elif name == "reg_commit":
        commit_script(rng).save(out / "script.txt")
    elif name == "commit_cic_shift":
        cic_shift_script().save(out / "script.txt")
    elif name == "commit_lock_dwell":
        lock_dwell_script().save(out / "script.txt")
    elif name == "commit_loop_rate":
        edge_script(LOOP_RATE_EDGES, LOOP_RATE_PROBES).save(out / "script.txt")
    elif name == "commit_output_rate":
        edge_script(OUTPUT_RATE_EDGES, OUTPUT_RATE_PROBES).save(out / "script.txt")
    elif name == "commit_holdover_rate":
        edge_script(HOLDOVER_RATE_EDGES, HOLDOVER_RATE_PROBES).save(out / "script.txt")
    elif name == "commit_dwell_rate":
        edge_script(DWELL_RATE_EDGES).save(out / "script.txt")
    elif name in AGC_LIMIT_CASES:
        expected = agc_limit_expectations(name)
        (out / "expect.txt").write_text("".join(f"{k} {v}\n" for k, v in expected.items()),
                                        encoding="ascii")
        write_expect(out, expected)
        if name == "agc_gain_ceiling":
            tone_samples(out / "adc.txt", rng)
    elif name == "commit_idle_limits":
        idle_limits_script().save(out / "script.txt")
    elif name == "stream_records":
        setup_script().save(out / "setup.txt")
        write_expect(out, {"meas_spacing_ticks": 1000 * 600, "dump_length": 1000,
                           "transitions": [[0, 1]]})
    elif name.startswith("main_"):
        top.write_main_stimulus(name, opts.seed, out)
    elif name in top.RECORD_SCENARIOS:
        top.write_record_stimulus(name, opts.seed, out)
    elif name == "seq_verify_bound":
        top.write_verify_bound_stimulus(name, opts.seed, out)
    elif name in top.SEQ_SCENARIOS:
        top.write_seq_stimulus(name, opts.seed, out)
        if name in ("reset_first_commit", "seq_commit_dump"):
            quiet_samples(out / "adc.txt", rng)
    elif name == "flags_chain":
        top.write_flags_chain_stimulus(out)
    elif name in top.FLAG_SCENARIOS:
        top.write_flags_agc_stimulus(name, opts.seed, out)
    elif name not in ("reg_w1c", "reg_flag_clear_race", "pps_flag", "rec_backpressure",
                      "rec_pps_time", "rec_reset_flight", "reset_pps_held"):
        print(f"unknown test {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
