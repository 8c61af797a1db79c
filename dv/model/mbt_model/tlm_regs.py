"""Register map of mbt_tlm_top as data, with the commit checks and the register file's rules."""

import math

from .regs import LIVE, RESTART, Field, Register

TIME = "time"

MF_UNITY = 0x1FFFF
TAPS = 33


def _reg(name, offset, access, fields, klass="", shadowed=False):
    fields = [tuple(f) + (0,) * (4 - len(f)) + (klass,) for f in fields]
    return Register(name, offset, access, [Field(*f) for f in fields], shadowed)


def _config(name, offset, fields, klass):
    return _reg(name, offset, "RW", fields, klass, shadowed=True)


STATES = ("IDLE", "PULL_IN", "SWEEP", "LOCK", "TRACK", "HOLD")
STATE = {name: code for code, name in enumerate(STATES)}
CAUSES = ("NONE", "ENABLE", "DISABLE", "RESTART", "CONVERGED", "FLL_TIMEOUT", "STEP_DONE",
          "LOCKED", "LOCK_TIMEOUT", "LOCK_LOST", "BAND_EDGE", "HOLD_TIMEOUT")
CAUSE = {name: code for code, name in enumerate(CAUSES)}

FLAG_NAMES = ("SAT_MIXER", "SAT_CIC_COMB", "SAT_CIC_GAIN", "SAT_COMP_FIR", "SAT_HALFBAND1",
              "SAT_HALFBAND", "SAT_DEMOD", "SAT_SOFT", "VALID_GAP", "CLAMP_HIT", "COMMIT_REFUSED",
              "TIMING_FLAG", "TIMING_SAT", "LOOP_SAT", "AGC_GAIN_LIMIT", "BE_ALARM", "SYMBOL_SLIP",
              "LOCK_LOST", "PPS", "PPS_REJECT", "PPS_MISSING", "SYMBOL_DROP", "RECORD_DROP")
FLAG_BITS = {name: bit for bit, name in enumerate(FLAG_NAMES)}

CHECK_NAMES = ("RATIO", "HB", "MF_RATE", "CIC_SHIFT", "STEP", "STEP_RECIP", "CLOCKS", "LIMITS",
               "PACKET", "TIMING_LOOP", "FLL_LOOP", "COSTAS_LOOP", "TIMING_ORDER", "LOCK_ORDER",
               "AGC_ORDER", "ALARM_ORDER", "SWEEP")
CHECK_BITS = {name: bit for bit, name in enumerate(CHECK_NAMES)}

STATUS_FIELDS = {"STATE": (0, 3), "OWNER": (4, 2), "FLL_CONVERGED": (8, 1), "HANDOVER_DONE": (9, 1),
                 "SETTLED": (10, 1), "LOCKED": (11, 1), "BE_ALARM": (12, 1), "TIMING_FLAG": (13, 1),
                 "LIVE_PENDING": (14, 1), "RESTART_PENDING": (15, 1), "CAUSE": (16, 4),
                 "SWEEP_INDEX": (23, 9)}


def status_field(word, name):
    lsb, width = STATUS_FIELDS[name]
    return (word >> lsb) & ((1 << width) - 1)


REGISTERS = [
    # identification, control and status
    _reg("ID", 0x000, "RO", [("ID", 0, 32, 0x4D425454)]),
    _reg("VERSION", 0x004, "RO", [("VERSION", 0, 32, 0x00010000)]),
    _reg("CONTROL", 0x008, "RW", [("ENABLE", 0, 1)]),
    _reg("COMMIT", 0x00C, "WO", [("GO", 0, 1), ("RESTART", 1, 1)]),
    _reg("STATUS", 0x010, "RO", [(name, lsb, width) for name, (lsb, width) in STATUS_FIELDS.items()]),
    _reg("FLAGS", 0x014, "W1C", [("FLAGS", 0, len(FLAG_NAMES))]),
    _reg("AGC_STATUS", 0x018, "RO", [("GAIN", 0, 16)]),
    _reg("LOCK_STATUS", 0x01C, "RO", [("LOCK_METRIC", 0, 16), ("ESN0", 16, 16)]),
    _reg("NCO_FREQ_LO", 0x020, "RO", [("FREQ_LO", 0, 32)]),
    _reg("NCO_FREQ_HI", 0x024, "RO", [("FREQ_HI", 0, 32)]),
    _reg("NCO_RATE", 0x028, "RO", [("RATE", 0, 32)]),
    _reg("RATE_OFFSET", 0x02C, "RO", [("RATE_OFFSET", 0, 32)]),
    _reg("BE_STATUS", 0x030, "RO", [("BE_ERROR", 0, 16)]),
    _reg("FIFO_LEVEL", 0x034, "RO", [("SYMBOL", 0, 16), ("RECORD", 16, 16)]),
    _reg("TIME_SECONDS", 0x038, "RO", [("SECONDS", 0, 32)]),
    _reg("TIME_TICKS", 0x03C, "RO", [("TICKS", 0, 30), ("FREE_RUNNING", 30, 1)]),
    _reg("SHADOW_CHECK", 0x040, "RO", [("FAIL", 0, len(CHECK_NAMES))]),

    # time, not shadowed
    _reg("PPS_PERIOD", 0x060, "RW", [("PERIOD", 0, 30, 600_000_000)], TIME),
    _reg("PPS_WINDOW", 0x064, "RW", [("WINDOW", 0, 30, 60_000)], TIME),
    _reg("PPS_REARM", 0x068, "WO", [("REARM", 0, 1)], TIME),
    _reg("SECONDS", 0x06C, "WO", [("SECONDS", 0, 32)], TIME),
    _reg("STATUS_REQUEST", 0x074, "WO", [("GO", 0, 1)], TIME),

    # front end and chain
    _config("FE_CIC", 0x100, [("CIC_RATIO", 0, 10, 50), ("CIC_SHIFT", 16, 6, 0x15)], RESTART),
    _config("FE_CIC_GAIN", 0x104, [("CIC_GAIN", 0, 18, 0x36F9C)], RESTART),
    _config("FE_CHAIN", 0x108, [("CHANNEL", 0, 2), ("HB_COUNT", 8, 3)], RESTART),
    _config("FE_PHASE", 0x10C, [("PHASE_WORD", 0, 24)], LIVE),
    _config("FE_FMIN_LO", 0x110, [("LIMIT_LO", 0, 32, 0x00000000)], LIVE),
    _config("FE_FMIN_HI", 0x114, [("LIMIT_LO_HI", 0, 32, 0x80000000)], LIVE),
    _config("FE_FMAX_LO", 0x118, [("LIMIT_HI", 0, 32, 0xFFFFFFFF)], LIVE),
    _config("FE_FMAX_HI", 0x11C, [("LIMIT_HI_HI", 0, 32, 0x7FFFFFFF)], LIVE),

    # demodulator
    _config("AGC_TARGET", 0x140, [("TARGET", 0, 16, 0x1A00), ("BLOCK_LOG2", 16, 4),
                                  ("LOOP_SHIFT", 20, 4)], LIVE),
    _config("AGC_GAIN_CFG", 0x144, [("GAIN_INIT", 0, 16), ("GAIN_MAX", 16, 16)], LIVE),
    _config("TIM_STEP", 0x150, [("STEP", 0, 32, 0x55555555)], RESTART),
    _config("TIM_STEP_RECIP", 0x154, [("STEP_RECIP", 0, 24, 0x600000)], RESTART),
    _config("TIM_KP", 0x158, [("KP", 0, 32, 0x7B317DD0)], LIVE),
    _config("TIM_KI", 0x15C, [("KI", 0, 32, 0x691FFE16)], LIVE),
    _config("TIM_INT_LIMIT", 0x160, [("INT_LIMIT", 0, 24)], LIVE),
    _config("TIM_INT_FLAG", 0x164, [("INT_FLAG", 0, 24)], LIVE),
    _config("TIM_PROP_LIMIT", 0x168, [("PROP_LIMIT", 0, 24)], LIVE),
    _config("CAR_MOD", 0x170, [("MODULATION", 0, 1)], RESTART),
    _config("CAR_FLL_C1", 0x174, [("FLL_C1", 0, 32)], LIVE),
    _config("CAR_FLL_C2", 0x178, [("FLL_C2", 0, 32)], LIVE),
    _config("CAR_COSTAS_C1", 0x17C, [("COSTAS_C1", 0, 32)], LIVE),
    _config("CAR_COSTAS_C2", 0x180, [("COSTAS_C2", 0, 32)], LIVE),
    _config("CAR_COSTAS_C3", 0x184, [("COSTAS_C3", 0, 32)], LIVE),
    _config("CAR_LOOP", 0x188, [("THIRD_ORDER", 0, 1), ("FLL_AVG_SHIFT", 4, 4),
                                ("HANDOVER_UPDATES", 16, 16)], LIVE),
    _config("CAR_CONV", 0x18C, [("CONV_THRESH", 0, 16), ("CONV_DWELL", 16, 16, 1)], LIVE),
    _config("CAR_ALARM", 0x190, [("ALARM_THRESH", 0, 16, 0xFFFF), ("ALARM_DWELL", 16, 16, 1)], LIVE),
    _config("CAR_SYMBOL_CLOCKS", 0x194, [("SYMBOL_CLOCKS", 0, 20, 600)], LIVE),
    _config("CAR_BE_CLOCKS", 0x198, [("BE_CLOCKS", 0, 20, 400)], LIVE),
    _config("CAR_BE_BLOCK", 0x19C, [("BE_BLOCK_LOG2", 0, 4)], LIVE),
    _config("LOCK_THRESH", 0x1A0, [("LOCK_THRESH", 0, 16), ("UNLOCK_THRESH", 16, 16)], LIVE),
    _config("LOCK_DWELL", 0x1A4, [("LOCK_DWELL", 0, 16), ("UNLOCK_DWELL", 16, 16)], LIVE),
    _config("LOCK_AVG", 0x1A8, [("AVG_SHIFT", 0, 4), ("ESN0_BLOCK_LOG2", 4, 4)], LIVE),

    # sequencer and host NCO values
    _config("SEQ_NOMINAL_LO", 0x1C0, [("NOMINAL_LO", 0, 32)], LIVE),
    _config("SEQ_NOMINAL_HI", 0x1C4, [("NOMINAL_HI", 0, 32)], LIVE),
    _config("SEQ_NOMINAL_RATE", 0x1C8, [("NOMINAL_RATE", 0, 32)], LIVE),
    _config("SEQ_SWEEP_STEP", 0x1CC, [("SWEEP_STEP", 0, 32)], LIVE),
    _config("SEQ_SWEEP", 0x1D0, [("SWEEP_STEPS", 0, 8)], LIVE),
    _config("SEQ_PULL_IN", 0x1D4, [("FLL_TIMEOUT", 0, 16, 0x400), ("TIMING_SETTLE", 16, 16, 0x40)],
            LIVE),
    _config("SEQ_TIMEOUT", 0x1D8, [("LOCK_TIMEOUT", 0, 16, 0x400), ("HOLD_TIMEOUT", 16, 16, 0x400)],
            LIVE),

    # packets
    _config("OUT_PACKET", 0x1E0, [("PACKET_SYMBOLS", 0, 11, 256), ("SOFT_SHIFT", 16, 4),
                                  ("SYMBOL_ENABLE", 24, 1, 1), ("STATUS_ENABLE", 25, 1, 1),
                                  ("EVENT_ENABLE", 26, 1, 1)], LIVE),
    _config("OUT_STATUS_INTERVAL", 0x1E4, [("STATUS_INTERVAL", 0, 32)], LIVE),
]
REGISTERS += [_config(f"MF_COEF{k}", 0x200 + 4 * k, [(f"MF_COEF{k}", 0, 18, MF_UNITY if k == 32 else 0)],
                      RESTART) for k in range(TAPS)]
REGISTERS += [_config(f"BE_RE{k}", 0x300 + 4 * k, [(f"BE_RE{k}", 0, 18)], RESTART) for k in range(TAPS)]
REGISTERS += [_config(f"BE_IM{k}", 0x400 + 4 * k, [(f"BE_IM{k}", 0, 18)], RESTART) for k in range(TAPS)]

BY_NAME = {r.name: r for r in REGISTERS}
BY_OFFSET = {r.offset: r for r in REGISTERS}

# Registers whose read returns a word captured by the read of another one
CAPTURED = ("NCO_FREQ_HI", "NCO_RATE", "TIME_TICKS")


def addr(name):
    return BY_NAME[name].offset


def config_registers():
    return [r for r in REGISTERS if r.shadowed]


def unmapped(offset):
    return (offset & ~3) not in BY_OFFSET or (offset & 3) != 0


def reset_values():
    return {r.name: r.reset for r in REGISTERS if r.shadowed}


# ---------------------------------------------------------------------------
# field access on a set of register words
# ---------------------------------------------------------------------------

def get(words, name):
    for r in REGISTERS:
        for f in r.fields:
            if f.name == name and r.name in words:
                return (words[r.name] & f.mask) >> f.lsb
    raise KeyError(name)


def put(words, name, value):
    for r in REGISTERS:
        for f in r.fields:
            if f.name == name:
                old = words.get(r.name, r.reset)
                words[r.name] = (old & ~f.mask) | ((value << f.lsb) & f.mask)
                return
    raise KeyError(name)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wide(words, low, high):
    return (words[high] << 32) | words[low]


# ---------------------------------------------------------------------------
# commit checks
# ---------------------------------------------------------------------------

def lg(x):
    """Position of the leading one of a positive integer."""
    return x.bit_length() - 1


def mantissa(word):
    return signed(word >> 6, 26), word & 63


def log_bound(x):
    """Upper bound of 64 log2 x from the leading one and the six bits below it."""
    if x <= 0:
        return 0
    e = lg(x)
    if e >= 6:
        i = (x >> (e - 6)) & 63
        if x & ((1 << (e - 6)) - 1):
            i += 1
    else:
        i = (x << (6 - e)) & 63
    return 64 * e + math.ceil(64 * math.log2(1 + i / 64) - 1e-12)


def product_rule(m, factors, exponent):
    """m x prod(factors) <= 2^exponent, compared as sums of log bounds; m >= 0 assumed."""
    if m == 0:
        return True
    return log_bound(m) + sum(log_bound(x) for x in factors) <= 64 * exponent


def checks(words):
    """Bit mask of failing commit checks of a shadow set."""
    g = lambda name: get(words, name)  # noqa: E731
    fail = 0

    def flag(name, bad):
        nonlocal fail
        if bad:
            fail |= 1 << CHECK_BITS[name]

    ratio, hb, shift = g("CIC_RATIO"), g("HB_COUNT"), g("CIC_SHIFT")
    flag("RATIO", not 16 <= ratio <= 1000)
    flag("HB", hb > 6)
    flag("MF_RATE", ratio * (1 << hb) < 38)
    flag("CIC_SHIFT", (1 << shift) * ratio**5 > 1 << 50)
    flag("STEP", not 0x40000000 <= g("STEP") <= 0x80000000)
    flag("STEP_RECIP", not 0x400000 <= g("STEP_RECIP") <= 0x800000)
    symbol_clocks, be_clocks = g("SYMBOL_CLOCKS"), g("BE_CLOCKS")
    flag("CLOCKS", not (600 <= symbol_clocks <= 600_000 and be_clocks >= 1))
    fmin = signed(wide(words, "FE_FMIN_LO", "FE_FMIN_HI"), 64)
    fmax = signed(wide(words, "FE_FMAX_LO", "FE_FMAX_HI"), 64)
    flag("LIMITS", not fmin < fmax)
    flag("PACKET", not 64 <= g("PACKET_SYMBOLS") <= 1024)

    target_int = g("TARGET") >> 8
    t = target_int + 1
    timing_bad = False
    for name in ("KP", "KI"):
        m, s = mantissa(g(name))
        timing_bad |= not (0 < m < 1 << max(0, s + 38 - t)) if s + 38 - t >= 0 else True
    flag("TIMING_LOOP", timing_bad)

    b = max(0, target_int - 8)
    n, f = symbol_clocks, be_clocks
    fll_bad = False
    for name, factors, exponent in (("FLL_C1", (n,), 43 - b), ("FLL_C2", (n, f), 53 - b)):
        m, s = mantissa(g(name))
        fll_bad |= m < 0 or not product_rule(m, factors, exponent + s)
    flag("FLL_LOOP", fll_bad)
    costas_bad = False
    for name, factors, exponent in (("COSTAS_C1", (n,), 19), ("COSTAS_C2", (n,), 13),
                                    ("COSTAS_C3", (n, n), 21)):
        m, s = mantissa(g(name))
        costas_bad |= m < 0 or not product_rule(m, factors, exponent + s)
    flag("COSTAS_LOOP", costas_bad)

    flag("TIMING_ORDER", not g("INT_FLAG") <= g("INT_LIMIT") <= g("PROP_LIMIT"))
    flag("LOCK_ORDER", not signed(g("UNLOCK_THRESH"), 16) <= signed(g("LOCK_THRESH"), 16))
    flag("AGC_ORDER", not signed(g("GAIN_INIT"), 16) <= signed(g("GAIN_MAX"), 16))
    flag("ALARM_ORDER", not g("CONV_THRESH") < g("ALARM_THRESH"))
    steps, step = g("SWEEP_STEPS"), g("SWEEP_STEP")
    flag("SWEEP", not (steps == 0 or step == 0 or lg(steps) + lg(step) <= 29))
    return fail


# ---------------------------------------------------------------------------
# C header cross-check
# ---------------------------------------------------------------------------

def header_offsets(text):
    """Byte offsets of the register defines of include/mbt_tlm_regs.h."""
    found = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "#define" and words[1].startswith("MBT_TLM_"):
            name = words[1][len("MBT_TLM_"):]
            if name in BY_NAME and words[2].endswith("u"):
                found[name] = int(words[2][:-1], 0)
    return found
