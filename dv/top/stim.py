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
    with open(path, "w", encoding="ascii") as handle:
        for row in words:
            handle.write(" ".join(f"{int(w):04x}" for w in row) + "\n")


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
    legal["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=100)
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
    s.read("SHADOW_CHECK", fail)
    if fail:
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
    for name in ("FE_CIC", "DEC_CFG", "ACQ_STEP", "ACQ_BAND", "FE_FMIN_HI"):
        s.read(name, values[name])
    return result


def random_set(rng, base):
    values = dict(base)
    kind = rng.integers(0, 4)
    r = int(rng.choice([16, 17, 75, 100, 500, 1000, int(rng.integers(0, 1024))]))
    h = int(rng.integers(0, 8))
    d = int(rng.integers(0, 16)) if kind == 0 else int(rng.integers(1, 9))
    values["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=r, CIC_SHIFT=int(rng.integers(0, 64)))
    values["FE_CIC_GAIN"] = int(rng.integers(0, 1 << 18))
    values["DEC_CFG"] = regs.pack("DEC_CFG", HB_COUNT=h, FIR_DECIM=d)
    lo = int(rng.integers(0, 1024))
    hi = int(rng.integers(0, 1024))
    m = int(rng.integers(0, 4))
    values["ACQ_BAND"] = regs.pack("ACQ_BAND", INBAND_LO=lo, INBAND_HI=hi, WINDOW_HALF=m)
    k = max(hi - lo - 2 * m, 0)
    step = int(rng.choice([0, k, k + 1, int(rng.integers(0, 1024))])) & 0x3FF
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
    return values


def commit_script(rng):
    s = Script()
    shadow = regs.reset_values()
    s.note("COMMIT of the reset set")
    active = _commit(s, shadow, shadow, shadow)

    s.note("COMMIT reads zero, GO low does nothing")
    s.read("COMMIT", 0)
    changed = dict(shadow)
    changed["FE_CIC"] = regs.pack("FE_CIC", CIC_RATIO=150)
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
            "FE_CIC": regs.pack("FE_CIC", CIC_RATIO=1000, CIC_SHIFT=3),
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
    }
    for title, fields in list(legal_cases.items())[:1] + list(cases.items()) + list(legal_cases.items())[1:]:
        s.note(title)
        values = dict(shadow)
        values.update(fields)
        expected_legal = title in legal_cases
        if (regs.shadow_check(values) == 0) != expected_legal:
            raise SystemExit(f"model disagrees with the case list on '{title}'")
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
    elif name == "reset_mid_traffic":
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
                      "rec_pps_time", "rec_reset_flight"):
        print(f"unknown test {name}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
