"""Register map of mbt_top as data, with the commit checks."""

from dataclasses import dataclass, field

RESTART = "restart"
LIVE = "live"

ADDRESS_SPACE = 0x1000


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    reset: int = 0
    klass: str = ""

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    access: str  # RO, RW, WO, W1C
    fields: list = field(default_factory=list)
    shadowed: bool = False

    @property
    def mask(self):
        value = 0
        for f in self.fields:
            value |= f.mask
        return value

    @property
    def reset(self):
        value = 0
        for f in self.fields:
            value |= (f.reset << f.lsb) & f.mask
        return value

    @property
    def restart(self):
        return any(f.klass == RESTART for f in self.fields)

    def field(self, name):
        for f in self.fields:
            if f.name == name:
                return f
        raise KeyError(f"{self.name} has no field {name}")


def _reg(name, offset, access, fields, shadowed=False):
    return Register(name, offset, access, [Field(*f) for f in fields], shadowed)


def _config(name, offset, fields, klass):
    return _reg(name, offset, "RW", [f + (klass,) for f in fields], shadowed=True)


def _direct(name, offset, access, fields):
    """Output and time registers: act when written, outside the shadow set."""
    return _reg(name, offset, access, fields)


# FIR reset: a pure delay through coefficient 31
FIR_UNITY = 0x1FFFF
FIR_CENTRE = 31

FLAG_BITS = {
    "SAT_MIXER": 0,
    "SAT_CIC_COMB": 1,
    "SAT_CIC_GAIN": 2,
    "SAT_COMP_FIR": 3,
    "SAT_HALFBAND1": 4,
    "SAT_HALFBAND": 5,
    "SAT_PROG_FIR": 6,
    "SAT_AGC": 7,
    "VALID_GAP": 8,
    "CLAMP_HIT": 9,
    "COMMIT_REFUSED": 10,
    "INTEGRATOR_SAT": 11,
    "PPS": 12,
    "AGC_GAIN_LIMIT": 13,
    "PPS_REJECT": 14,
    "PPS_MISSING": 15,
    "RECORD_DROP": 16,
    "HOLDOVER_SAT": 17,
}

STATES = {
    "IDLE": 0,
    "SEARCH": 1,
    "VERIFY": 2,
    "FLL": 3,
    "PLL": 4,
    "HOLDOVER": 5,
    "REACQUIRE": 6,
}
STATE_NAMES = {value: name for name, value in STATES.items()}

CHECK_BITS = {
    "RATIO": 0,
    "DECIM": 1,
    "HB": 2,
    "LOOP_RATE": 3,
    "BAND": 4,
    "LIMITS": 5,
    "OUTPUT_RATE": 6,
    "HOLDOVER": 7,
    "CIC_SHIFT": 8,
    "LOCK_DWELL": 9,
    "FLL_DWELL": 10,
}


def _build():
    regs = [
        _reg("ID", 0x000, "RO", [("ID", 0, 32, 0x4D425452)]),
        _reg("VERSION", 0x004, "RO", [("VERSION", 0, 32, 0x00010000)]),
        _reg("CONTROL", 0x008, "RW", [("ENABLE", 0, 1)]),
        _reg("COMMIT", 0x00C, "WO", [("GO", 0, 1), ("RESTART", 1, 1)]),
        _reg(
            "STATUS",
            0x010,
            "RO",
            [
                ("STATE", 0, 3),
                ("OWNER", 4, 2),
                ("FLL_CONVERGED", 8, 1),
                ("HANDOVER_DONE", 9, 1),
                ("PLL_LOCKED", 10, 1),
                ("AGC_FROZEN", 11, 1, 1),
                ("ACQ_BUSY", 12, 1),
                ("ACQ_VERIFYING", 13, 1),
                ("LIVE_PENDING", 16, 1),
                ("RECOVERY_COUNT", 24, 8),
            ],
        ),
        _reg("FLAGS", 0x014, "W1C", [(name, bit, 1) for name, bit in FLAG_BITS.items()]),
        _reg("AGC_STATUS", 0x018, "RO", [("GAIN_LOG2", 0, 16)]),
        _reg("TRK_STATUS", 0x01C, "RO", [("LOCK_METRIC", 0, 16), ("PHASE_ERROR", 16, 16)]),
        _reg("NCO_FREQ_LO", 0x020, "RO", [("FREQ_LO", 0, 32)]),
        _reg("NCO_FREQ_HI", 0x024, "RO", [("FREQ_HI", 0, 32)]),
        _reg("NCO_RATE", 0x028, "RO", [("RATE", 0, 32)]),
        _reg("ACQ_FREQ_LO", 0x030, "RO", [("FREQ_LO", 0, 32)]),
        _reg("ACQ_FREQ_HI", 0x034, "RO", [("FREQ_HI", 0, 32)]),
        _reg("ACQ_PEAK", 0x038, "RO", [("PEAK_BIN", 0, 10), ("EVENT", 12, 3), ("FRAC_BIN", 16, 16)]),
        _reg("ACQ_METRIC", 0x03C, "RO", [("PEAK_LOG2", 0, 16), ("SWEEP_COUNT", 16, 16)]),
        _reg("SHADOW_CHECK", 0x040, "RO", [("FAIL", 0, 11)]),
        _reg("ACQ_OFFSET", 0x044, "RO", [("LINE_OFFSET", 0, 32)]),
        _reg("CN0_STATUS", 0x048, "RO", [("CN0", 0, 16), ("NO_SIGNAL", 16, 1), ("SAT", 17, 1)]),
        _reg(
            "HOLD_STATUS",
            0x04C,
            "RO",
            [
                ("LOW", 0, 1),
                ("LOSS", 1, 1),
                ("RECOVERED", 2, 1),
                ("TIMEOUT", 3, 1),
                ("LOADED", 4, 1),
                ("SEEDED", 5, 1),
                ("FRESH", 6, 1),
                ("REACQ_FAILED", 8, 8),
            ],
        ),
        _reg("HOLD_FREQ_LO", 0x050, "RO", [("FREQ_LO", 0, 32)]),
        _reg("HOLD_FREQ_HI", 0x054, "RO", [("FREQ_HI", 0, 32)]),
        _reg("HOLD_RATE", 0x058, "RO", [("RATE", 0, 32)]),
        # time and records
        _direct("PPS_PERIOD", 0x060, "RW", [("PERIOD", 0, 30, 0x23C34600)]),
        _direct("PPS_WINDOW", 0x064, "RW", [("WINDOW", 0, 30, 0x0000EA60)]),
        _direct("PPS_REARM", 0x068, "WO", [("REARM", 0, 1)]),
        _direct("SECONDS", 0x06C, "WO", [("SECONDS", 0, 32)]),
        _direct("RECORD_ENABLE", 0x070, "RW", [("MEAS", 0, 1, 1), ("EVENT", 1, 1, 1), ("STATUS", 2, 1, 1)]),
        _direct("STATUS_REQUEST", 0x074, "WO", [("GO", 0, 1)]),
        _reg("TIME_SECONDS", 0x078, "RO", [("SECONDS", 0, 32)]),
        _reg("TIME_TICKS", 0x07C, "RO", [("TICKS", 0, 30), ("FREE_RUNNING", 30, 1)]),
        _reg("FIFO_LEVEL", 0x080, "RO", [("BEATS", 0, 8)]),
        # front end
        _config("FE_CIC", 0x100, [("CIC_RATIO", 0, 10, 0x04B), ("CIC_SHIFT", 16, 6, 0x12)], RESTART),
        _config("FE_CIC_GAIN", 0x104, [("CIC_GAIN", 0, 18, 0x39EAB)], RESTART),
        _config("FE_PHASE", 0x108, [("PHASE_WORD", 0, 24, 0)], LIVE),
        _config("FE_FMIN_LO", 0x110, [("LIMIT_LO_LO", 0, 32, 0x00000000)], LIVE),
        _config("FE_FMIN_HI", 0x114, [("LIMIT_LO_HI", 0, 32, 0x80000000)], LIVE),
        _config("FE_FMAX_LO", 0x118, [("LIMIT_HI_LO", 0, 32, 0xFFFFFFFF)], LIVE),
        _config("FE_FMAX_HI", 0x11C, [("LIMIT_HI_HI", 0, 32, 0x7FFFFFFF)], LIVE),
        # decimation chain
        _config("DEC_CFG", 0x120, [("HB_COUNT", 0, 3, 2), ("FIR_DECIM", 8, 4, 1)], RESTART),
        # tracking and AGC
        _config(
            "TRK_SUM",
            0x140,
            [
                ("FLL_SUM_LOG2", 0, 4, 0),
                ("PLL_SUM_LOG2", 8, 4, 0),
                ("PLL_THIRD_ORDER", 16, 1, 0),
                ("LOCK_AVG_SHIFT", 20, 4, 0),
                ("FLL_AVG_SHIFT", 24, 4, 0),
            ],
            LIVE,
        ),
        _config("TRK_FLL_C1", 0x144, [("FLL_C1", 0, 32, 0)], LIVE),
        _config("TRK_FLL_C2", 0x148, [("FLL_C2", 0, 32, 0)], LIVE),
        _config("TRK_PLL_C1", 0x14C, [("PLL_C1", 0, 32, 0)], LIVE),
        _config("TRK_PLL_C2", 0x150, [("PLL_C2", 0, 32, 0)], LIVE),
        _config("TRK_PLL_C3", 0x154, [("PLL_C3", 0, 32, 0)], LIVE),
        _config("TRK_HANDOVER", 0x158, [("HANDOVER_UPDATES", 0, 16, 0)], LIVE),
        _config(
            "TRK_FLL_CONV", 0x15C, [("FLL_CONV_THRESH", 0, 16, 0), ("FLL_CONV_DWELL", 16, 16, 1)], LIVE
        ),
        _config("TRK_LOCK", 0x160, [("LOCK_THRESH", 0, 16, 0), ("UNLOCK_THRESH", 16, 16, 0)], LIVE),
        _config("AGC_TARGET", 0x180, [("TARGET", 0, 16, 0), ("LOOP_SHIFT", 16, 4, 0)], LIVE),
        _config("AGC_GAIN_CFG", 0x184, [("GAIN_INIT", 0, 16, 0), ("GAIN_MAX", 16, 16, 0)], LIVE),
        # acquisition
        _config("ACQ_BIN_FREQ", 0x1A0, [("BIN_FREQ", 0, 32, 0x1B4E81B5)], RESTART),
        _config(
            "ACQ_STEP",
            0x1A4,
            [("STEP_BINS", 0, 10, 0), ("EXCL_BINS", 16, 8, 0), ("EXCL_SWEEPS", 24, 8, 0)],
            RESTART,
        ),
        _config(
            "ACQ_SPAN",
            0x1A8,
            [
                ("SPAN_STEPS", 0, 8, 0),
                ("NARROW_STEPS", 8, 8, 0),
                ("N_SPECTRA_M1", 16, 8, 0),
                ("N_VERIFY_M1", 24, 8, 0),
            ],
            RESTART,
        ),
        _config("ACQ_RATE", 0x1AC, [("SEARCH_RATE", 0, 32, 0)], RESTART),
        _config(
            "ACQ_BAND",
            0x1B0,
            [("INBAND_LO", 0, 10, 0x000), ("INBAND_HI", 16, 10, 0x3FF), ("WINDOW_HALF", 28, 2, 0)],
            RESTART,
        ),
        _config(
            "ACQ_SETTLE",
            0x1B4,
            [("SETTLE", 0, 16, 0), ("VERIFY_WINDOW", 16, 8, 0), ("SIDEBAND_STEPS", 24, 8, 0)],
            RESTART,
        ),
        _config(
            "ACQ_THRESH", 0x1B8, [("CAND_THRESH", 0, 16, 0), ("VERIFY_THRESH", 16, 16, 0)], RESTART
        ),
        _config(
            "ACQ_LINE",
            0x1BC,
            [("LINE_RATIO", 0, 16, 0), ("GUARD_GAP", 16, 2, 0), ("GUARD_BINS", 20, 2, 0)],
            RESTART,
        ),
        # C/N0, holdover and measurement
        _config(
            "CN0_CFG",
            0x1C0,
            [("SUB_LOG2", 0, 4, 8), ("INTERVAL_LOG2", 8, 5, 0x0F), ("BW_DB", 16, 16, 0x20E8)],
            LIVE,
        ),
        _config(
            "HOLD_THRESH", 0x1C4, [("LOSS_THRESH", 0, 16, 0x1E00), ("RECOVERY_THRESH", 16, 16, 0x2100)], LIVE
        ),
        _config(
            "HOLD_QUALIFY",
            0x1C8,
            [("QUALIFY_THRESH", 0, 16, 0x2300), ("ALPHA_SHIFT", 16, 4, 2), ("BETA_SHIFT", 20, 4, 5)],
            LIVE,
        ),
        _config(
            "HOLD_COUNT",
            0x1CC,
            [("LOSS_COUNT", 0, 8, 2), ("RECOVERY_COUNT", 8, 8, 2), ("TIMEOUT", 16, 16, 0x0010)],
            LIVE,
        ),
        _config("MEAS_ACTIVE", 0x1D0, [("ACTIVE", 0, 4, 0xF)], RESTART),
        _config("MEAS_DUMP", 0x1D4, [("DUMP_LENGTH", 0, 20, 0x003E8)], LIVE),
        # sequencer
        _config("SEQ_NOMINAL_LO", 0x1E0, [("NOMINAL_LO", 0, 32, 0)], LIVE),
        _config("SEQ_NOMINAL_HI", 0x1E4, [("NOMINAL_HI", 0, 32, 0)], LIVE),
        _config("SEQ_NOMINAL_RATE", 0x1E8, [("NOMINAL_RATE", 0, 32, 0)], LIVE),
        _config(
            "SEQ_TIMEOUT", 0x1EC, [("VERIFY_TIMEOUT", 0, 16, 0x0010), ("FLL_TIMEOUT", 16, 16, 0x0400)], LIVE
        ),
        _config("SEQ_PLL", 0x1F0, [("PLL_TIMEOUT", 0, 16, 0x0400), ("LOCK_DWELL", 16, 16, 0x0400)], LIVE),
        _config(
            "SEQ_RECOVERY", 0x1F4, [("RECOVERY_BUDGET", 0, 8, 0x04), ("REACQ_LIMIT", 8, 8, 0x04)], LIVE
        ),
    ]
    for k in range(63):
        reset = FIR_UNITY if k == FIR_CENTRE else 0
        regs.append(_config(f"DEC_COEF{k}", 0x200 + 4 * k, [("FIR_COEF", 0, 18, reset)], RESTART))
    return regs


REGISTERS = _build()
BY_NAME = {r.name: r for r in REGISTERS}
BY_OFFSET = {r.offset: r for r in REGISTERS}


def addr(name):
    return BY_NAME[name].offset


def is_mapped(offset):
    return (offset & ~3) in BY_OFFSET


def unmapped_offsets():
    """Every word offset of the 12-bit space that no register holds."""
    return [a for a in range(0, ADDRESS_SPACE, 4) if a not in BY_OFFSET]


def reset_values():
    """Reset value of every register, by name (shadow and active sets alike)."""
    return {r.name: r.reset for r in REGISTERS}


def pack(name, **fields):
    """Register value from field values; unnamed fields keep their reset value."""
    reg = BY_NAME[name]
    value = reg.reset
    for key, v in fields.items():
        f = reg.field(key)
        value = (value & ~f.mask) | ((int(v) << f.lsb) & f.mask)
    return value


def unpack(name, value):
    reg = BY_NAME[name]
    return {f.name: (value & f.mask) >> f.lsb for f in reg.fields}


def merge_strobes(old, data, strb):
    """Value after a write with byte strobes."""
    value = old
    for b in range(4):
        if strb >> b & 1:
            mask = 0xFF << (8 * b)
            value = (value & ~mask) | (data & mask)
    return value


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wide(values, lo, hi):
    """Signed 64-bit value from a _LO and _HI register pair."""
    return to_signed((values[hi] << 32) | values[lo], 64)


def lg(value):
    """Position of the leading one of a positive integer."""
    return int(value).bit_length() - 1


def coefficient(word):
    """Mantissa (26-bit signed) and right shift of a coefficient register."""
    return to_signed(word >> 6, 26), word & 0x3F


def samples_per_loop(values):
    """N = R x 2^(H+1) x D, ADC samples per loop sample, as the checks use it."""
    fe = unpack("FE_CIC", values["FE_CIC"])
    dec = unpack("DEC_CFG", values["DEC_CFG"])
    return fe["CIC_RATIO"] * 2 * (1 << dec["HB_COUNT"]) * dec["FIR_DECIM"]


def lock_dwell_margin(values):
    """Left side less right side of the LOCK_DWELL inequality, or None where it does not apply.

    None when convergence is off, the mantissa is not positive or the
    dwell is 0, since those decide the check alone. Raises ValueError when
    N is 0, where lg(N) is not defined.
    """
    conv = unpack("TRK_FLL_CONV", values["TRK_FLL_CONV"])
    trk = unpack("TRK_SUM", values["TRK_SUM"])
    dwell = unpack("SEQ_PLL", values["SEQ_PLL"])["LOCK_DWELL"]
    third = trk["PLL_THIRD_ORDER"]
    m, s = coefficient(values["TRK_PLL_C3" if third else "TRK_PLL_C2"])
    if convergence_off(conv) or m <= 0 or dwell == 0:
        return None
    n = samples_per_loop(values)
    if n == 0:
        raise ValueError("lg(N) with N = 0")
    k = trk["PLL_SUM_LOG2"]
    w = lg(dwell)
    if third:
        return 3 * w + lg(m) + 2 * lg(n) + 2 * k - s - 48
    return 2 * w + lg(m) + lg(n) + k - s - 29


def convergence_off(conv):
    """A zero threshold with a nonzero dwell is the only setting that never converges."""
    return conv["FLL_CONV_THRESH"] == 0 and conv["FLL_CONV_DWELL"] != 0


def lock_dwell_fails(values):
    conv = unpack("TRK_FLL_CONV", values["TRK_FLL_CONV"])
    if convergence_off(conv):
        return False
    margin = lock_dwell_margin(values)
    return margin is None or margin < 0


def shortest_lock_dwell(values):
    """Smallest LOCK_DWELL that COMMIT accepts with these coefficients, or None."""
    trial = dict(values)
    for w in range(16):
        trial["SEQ_PLL"] = (values["SEQ_PLL"] & 0xFFFF) | 1 << (w + 16)
        if not lock_dwell_fails(trial):
            return 1 << w
    return None


def largest_cic_shift(ratio):
    """Largest S with 2^S x R^5 <= 2^50, the host formula of the front end."""
    shift = 0
    while shift < 63 and (ratio**5 << (shift + 1)) <= 1 << 50:
        shift += 1
    return shift


def guard_span(values):
    line = unpack("ACQ_LINE", values["ACQ_LINE"])
    return line["GUARD_GAP"] + line["GUARD_BINS"] if line["GUARD_BINS"] else 0


def shadow_check(values):
    """SHADOW_CHECK bits for a shadow set given as register values by name.

    Follows the commit-check table of the interface page, bit by bit.
    """
    fe = unpack("FE_CIC", values["FE_CIC"])
    dec = unpack("DEC_CFG", values["DEC_CFG"])
    band = unpack("ACQ_BAND", values["ACQ_BAND"])
    r = fe["CIC_RATIO"]
    h = dec["HB_COUNT"]
    d = dec["FIR_DECIM"]
    m = band["WINDOW_HALF"]
    n = r * 2 * (1 << h) * d
    fail = 0
    if not 16 <= r <= 1000:
        fail |= 1 << CHECK_BITS["RATIO"]
    if not 1 <= d <= 8:
        fail |= 1 << CHECK_BITS["DECIM"]
    if not h <= 6:
        fail |= 1 << CHECK_BITS["HB"]
    if not 600 <= n <= 120_000:
        fail |= 1 << CHECK_BITS["LOOP_RATE"]
    step = unpack("ACQ_STEP", values["ACQ_STEP"])["STEP_BINS"]
    k = band["INBAND_HI"] - band["INBAND_LO"] - 2 * m
    g = guard_span(values)
    band_ok = (k >= 1 and step <= k and band["INBAND_LO"] >= m + g
               and band["INBAND_HI"] + m + g <= 1023)
    if not band_ok:
        fail |= 1 << CHECK_BITS["BAND"]
    fmin = wide(values, "FE_FMIN_LO", "FE_FMIN_HI")
    fmax = wide(values, "FE_FMAX_LO", "FE_FMAX_HI")
    if not fmin < fmax:
        fail |= 1 << CHECK_BITS["LIMITS"]

    dump = max(unpack("MEAS_DUMP", values["MEAS_DUMP"])["DUMP_LENGTH"], 1)
    if not 600_000 <= dump * n <= 600_000_000:
        fail |= 1 << CHECK_BITS["OUTPUT_RATE"]

    thresh = unpack("HOLD_THRESH", values["HOLD_THRESH"])
    qualify = unpack("HOLD_QUALIFY", values["HOLD_QUALIFY"])
    count = unpack("HOLD_COUNT", values["HOLD_COUNT"])
    cn0 = unpack("CN0_CFG", values["CN0_CFG"])
    interval = min(max(cn0["INTERVAL_LOG2"], min(cn0["SUB_LOG2"], 10) + 1), 24)
    holdover_ok = (
        to_signed(thresh["LOSS_THRESH"], 16) < to_signed(thresh["RECOVERY_THRESH"], 16)
        and count["LOSS_COUNT"] != 0
        and count["RECOVERY_COUNT"] != 0
        and qualify["ALPHA_SHIFT"] != 0
        and qualify["BETA_SHIFT"] != 0
        and n << interval < 1 << 32
    )
    if not holdover_ok:
        fail |= 1 << CHECK_BITS["HOLDOVER"]

    if (r**5 << fe["CIC_SHIFT"]) > 1 << 50:
        fail |= 1 << CHECK_BITS["CIC_SHIFT"]
    try:
        if lock_dwell_fails(values):
            fail |= 1 << CHECK_BITS["LOCK_DWELL"]
    except ValueError:
        pass
    conv = unpack("TRK_FLL_CONV", values["TRK_FLL_CONV"])
    avg = unpack("TRK_SUM", values["TRK_SUM"])["FLL_AVG_SHIFT"]
    if not convergence_off(conv) and conv["FLL_CONV_DWELL"] < 1 << (avg + 1):
        fail |= 1 << CHECK_BITS["FLL_DWELL"]
    return fail


def shadow_check_mask(values):
    """Bits of SHADOW_CHECK that the specification decides for this set.

    The LOCK_DWELL inequality takes lg(N), which is not defined for N = 0
    (a ratio or decimation of 0), so that bit is left out there.
    """
    mask = (1 << len(CHECK_BITS)) - 1
    try:
        lock_dwell_fails(values)
    except ValueError:
        mask &= ~(1 << CHECK_BITS["LOCK_DWELL"])
    return mask


def shadow_legal(values):
    """True, False, or None when the undecided bit alone would decide it."""
    fail = shadow_check(values)
    mask = shadow_check_mask(values)
    if fail & mask:
        return False
    return True if mask == (1 << len(CHECK_BITS)) - 1 else None


def bin_freq(ratio, hb_count, fir_decim):
    """BIN_FREQ for a chain setting, as the host writes it."""
    return int(round(2.0**38 / (ratio * 2 * (1 << hb_count) * fir_decim)))


def loop_rate(values):
    fe = unpack("FE_CIC", values["FE_CIC"])
    dec = unpack("DEC_CFG", values["DEC_CFG"])
    return 600e6 / (fe["CIC_RATIO"] * 2 * (1 << dec["HB_COUNT"]) * dec["FIR_DECIM"])
