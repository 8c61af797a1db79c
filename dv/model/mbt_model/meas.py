"""Measurement unit: integrate and dump, power and relative amplitude and phase, bit-exact."""

import math

CHANNELS = 4
RESULT_LATENCY = 44
SET_SPACING = 64
DB_K = 197283
DB_MIN = -32768
DB_MAX = 32767
SUM_W = 44
GAIN_SHIFT_MIN = -24
GAIN_SHIFT_MAX = 23


def _round_away(value):
    return int(math.floor(value + 0.5)) if value >= 0 else -int(math.floor(-value + 0.5))


LOG_TABLE = [_round_away(65536.0 * math.log2(1.0 + j / 64.0)) for j in range(65)]
ANTILOG_TABLE = [_round_away(2.0**17 * 2.0 ** (j / 256.0)) for j in range(256)]
ANGLE_TABLE = [_round_away(math.atan(2.0**-i) / (2.0 * math.pi) * 2.0**24) for i in range(22)]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def log2_fixed(value):
    """Shared log2 unit as int * 2^16 + frac."""
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    rest = ((value >> (lead - 16)) if lead >= 16 else (value << (16 - lead))) & 0xFFFF
    index, step = rest >> 10, rest & 0x3FF
    frac = LOG_TABLE[index] + (((LOG_TABLE[index + 1] - LOG_TABLE[index]) * step) >> 10)
    return (lead << 16) + frac


def cordic_angle(x0, y0):
    """Vectoring CORDIC angle in 24-bit turns."""
    if x0 < 0:
        x, y, z = -x0, -y0, -(1 << 23)
    else:
        x, y, z = x0, y0, 0
    for i in range(22):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLE_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLE_TABLE[i]
    return z & 0xFFFFFF


def gain_term(gain_log2):
    """Linear gain in units of 2^-41, and whether the shift was limited."""
    gain_log2 = signed(gain_log2, 16)
    mantissa = ANTILOG_TABLE[gain_log2 & 0xFF]
    shift = gain_log2 >> 8
    limited = not GAIN_SHIFT_MIN <= shift <= GAIN_SHIFT_MAX
    shift = min(max(shift, GAIN_SHIFT_MIN), GAIN_SHIFT_MAX)
    return mantissa << (shift + 24), limited


def gain_linear(gain_log2):
    """Applied amplitude gain g = gm 2^(gs - 17), as a float."""
    gain_log2 = signed(gain_log2, 16)
    return ANTILOG_TABLE[gain_log2 & 0xFF] * 2.0 ** ((gain_log2 >> 8) - 17)


def normalize(re, im):
    """Shift position p and the two 22-bit components, or None if the sum is empty."""
    mask = (1 << SUM_W) - 1
    marks = ((re ^ (re >> 1)) | (im ^ (im >> 1))) & mask
    if marks == 0:
        return None
    p = marks.bit_length() - 1
    return p, (re << 20) >> p, (im << 20) >> p


def to_db(value):
    db = (value * DB_K + (1 << 23)) >> 24
    if db < DB_MIN:
        return DB_MIN, True
    if db > DB_MAX:
        return DB_MAX, True
    return db, False


def finish(sums, gain_sum, active, last_index, flags, sat):
    """Result of one interval from its exact sums."""
    result = {"active": active, "last_index": last_index, "flags": flags,
              "rel_db": [0, 0, 0], "rel_phase": [0, 0, 0]}
    logs = {}
    angles = {}
    for c in range(CHANNELS):
        if not (active >> c) & 1:
            continue
        scaled = normalize(*sums[c])
        if scaled is None:
            angles[c] = 0
            continue
        p, v_re, v_im = scaled
        q = (v_re >> 6) ** 2 + (v_im >> 6) ** 2
        logs[c] = log2_fixed(q) + ((2 * p - 28) << 16)
        angles[c] = cordic_angle(v_re, v_im)
    lead = gain_sum.bit_length() - 1
    scaled_gain = (gain_sum << 20) >> lead
    gain_log = (lead << 16) + log2_fixed(scaled_gain) - (20 << 16)

    if 0 in logs:
        result["power_db"], hit = to_db(logs[0] - 2 * gain_log + (36 << 16))
        sat |= hit
    else:
        result["power_db"] = DB_MIN
    for k in range(1, CHANNELS):
        if not (active >> k) & 1:
            continue
        if k not in logs:
            result["rel_db"][k - 1] = DB_MIN
        elif 0 not in logs:
            result["rel_db"][k - 1] = DB_MAX
        else:
            result["rel_db"][k - 1], hit = to_db(logs[k] - logs[0])
            sat |= hit
        difference = (angles[k] - angles[0]) & 0xFFFFFF
        result["rel_phase"][k - 1] = signed(((difference + 128) & 0xFFFFFF) >> 8, 16)
    result["sat"] = sat
    return result


class Meas:
    """Feed sets and restarts in order; results come back at interval ends."""

    def __init__(self):
        self.count = 0
        self.drop()

    def drop(self):
        self.count = 0

    def start(self, active, dump_length):
        self.active = (active & 0xF) | 1
        self.length = max(dump_length, 1)
        self.sums = [[0, 0] for _ in range(CHANNELS)]
        self.gain_sum = 0
        self.flags = 0
        self.sat = False

    def set(self, active, dump_length, gain_log2, flags, index, samples):
        if self.count == 0:
            self.start(active, dump_length)
        for c in range(CHANNELS):
            if (self.active >> c) & 1:
                self.sums[c][0] += samples[c][0]
                self.sums[c][1] += samples[c][1]
        term, limited = gain_term(gain_log2)
        self.gain_sum += term
        self.sat |= limited
        self.flags |= flags
        self.count += 1
        if self.count < self.length:
            return None
        self.count = 0
        return finish(self.sums, self.gain_sum, self.active, index, self.flags, self.sat)
