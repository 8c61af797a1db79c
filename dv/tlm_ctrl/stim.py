#!/usr/bin/env python3
"""Register sets for the commit-check test, each with the SHADOW_CHECK value
that the rules of the interface page give for it, and the register map's
accesses for the register test."""

import argparse
import math
import random
from pathlib import Path

CHECKS = ["RATIO", "HB", "MF_RATE", "CIC_SHIFT", "STEP", "STEP_RECIP", "CLOCKS", "LIMITS",
          "PACKET", "TIMING_LOOP", "FLL_LOOP", "COSTAS_LOOP", "TIMING_ORDER", "LOCK_ORDER",
          "AGC_ORDER", "ALARM_ORDER", "SWEEP"]

def lg(value):
    return value.bit_length() - 1


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def mantissa_shift(raw):
    return signed(raw >> 6, 26), raw & 63


def log_bound(value):
    """Upper bound of 64 log2(value) from the leading one and the six bits
    below it, rounded up, as the interface page defines it."""
    if value == 0:
        return 0
    lead = lg(value)
    below = value - (1 << lead)
    index = (below << 6) >> lead if lead >= 6 else below << (6 - lead)
    if index << lead != below << 6:
        index += 1
    return 64 * lead + math.ceil(64 * math.log2(1 + index / 64) - 1e-12)


def timing_ok(raw, target):
    m, s = mantissa_shift(raw)
    return m > 0 and m < 2 ** (s + 38 - ((target >> 8) + 1))


def product_ok(raw, logs, exponent):
    """m >= 0 and m x product <= 2^(exponent + s), on log upper bounds"""
    m, s = mantissa_shift(raw)
    if m < 0:
        return False
    return m == 0 or log_bound(m) + sum(logs) <= 64 * (exponent + s)


def exact_ok(raw, product, exponent):
    m, s = mantissa_shift(raw)
    return m >= 0 and m * product <= 2 ** (exponent + s)


def loop_checks(s):
    n_s, t_f = s["symbol_clocks"], s["be_clocks"]
    b = max((s["target"] >> 8) - 8, 0)
    ln, lt = log_bound(n_s), log_bound(t_f)
    rules = {
        "costas_c1": ([ln], 19, n_s), "costas_c2": ([ln], 13, n_s),
        "costas_c3": ([ln, ln], 21, n_s * n_s),
        "fll_c1": ([ln], 43 - b, n_s), "fll_c2": ([ln, lt], 53 - b, n_s * t_f),
    }
    ok = {}
    for name, (logs, exponent, product) in rules.items():
        ok[name] = product_ok(s[name], logs, exponent)
        # The check may refuse a legal set near a bound, never accept an illegal one
        if ok[name] and not exact_ok(s[name], product, exponent):
            raise SystemExit(f"log rule accepts {name} = {s[name]:#x} above its bound")
    return ok


def expected_fail(s):
    loops = loop_checks(s)
    ok = {
        "RATIO": 16 <= s["ratio"] <= 1000,
        "HB": s["hb"] <= 6,
        "MF_RATE": s["ratio"] * 2 ** s["hb"] >= 38,
        "CIC_SHIFT": 2 ** s["shift"] * s["ratio"] ** 5 <= 2 ** 50,
        "STEP": 0x40000000 <= s["step"] <= 0x80000000,
        "STEP_RECIP": 0x400000 <= s["recip"] <= 0x800000,
        "CLOCKS": 600 <= s["symbol_clocks"] <= 600000 and s["be_clocks"] >= 1,
        "LIMITS": signed(s["fmin"], 64) < signed(s["fmax"], 64),
        "PACKET": 64 <= s["packet"] <= 1024,
        "TIMING_LOOP": timing_ok(s["kp"], s["target"]) and timing_ok(s["ki"], s["target"]),
        "FLL_LOOP": loops["fll_c1"] and loops["fll_c2"],
        "COSTAS_LOOP": loops["costas_c1"] and loops["costas_c2"] and loops["costas_c3"],
        "TIMING_ORDER": s["int_flag"] <= s["int_limit"] <= s["prop_limit"],
        "LOCK_ORDER": signed(s["unlock"], 16) <= signed(s["lock"], 16),
        "AGC_ORDER": signed(s["gain_init"], 16) <= signed(s["gain_max"], 16),
        "ALARM_ORDER": s["conv"] < s["alarm"],
        "SWEEP": s["steps"] == 0 or s["sweep_step"] == 0
        or lg(s["steps"]) + lg(s["sweep_step"]) <= 29,
    }
    return sum(1 << i for i, name in enumerate(CHECKS) if not ok[name])


def coefficient(rng, value):
    """Register form of a positive value, the largest s with |m| < 2^25"""
    if value <= 0:
        return 0
    shift = 0
    while shift < 63 and round(value * 2 ** (shift + 1)) < 2 ** 25:
        shift += 1
    return (round(value * 2 ** shift) << 6 | shift) & 0xFFFFFFFF


def near_bound(rng, exponent, product):
    """A coefficient within a factor of 1.3 of its bound, either side"""
    return 2.0 ** exponent / product * rng.uniform(0.75, 1.3)


def legal(rng):
    ratio = rng.randint(38, 1000)
    target = rng.randint(0x1000, 0x1C00)
    n_s = rng.randint(600, 600000)
    t_f = rng.randint(n_s, min(0xFFFFF, 8 * n_s))
    b = max((target >> 8) - 8, 0)
    timing_bound = 2.0 ** (38 - ((target >> 8) + 1))
    return {
        "target": target,
        "ratio": ratio, "hb": rng.randint(0, 6),
        "shift": max(0, 50 - 5 * (ratio.bit_length()) - rng.randint(0, 3)),
        "step": rng.randint(0x40000000, 0x80000000), "recip": rng.randint(0x400000, 0x800000),
        "symbol_clocks": n_s, "be_clocks": t_f,
        "fmin": (1 << 64) - rng.randint(1, 1 << 40), "fmax": rng.randint(0, 1 << 40),
        "packet": rng.randint(64, 1024),
        "kp": coefficient(rng, timing_bound * rng.uniform(0.01, 0.99)),
        "ki": coefficient(rng, timing_bound * rng.uniform(0.0001, 0.99)),
        "fll_c1": coefficient(rng, near_bound(rng, 43 - b, n_s) * rng.choice([0.2, 0.5, 0.5, 0.5, 1])),
        "fll_c2": coefficient(rng, near_bound(rng, 53 - b, n_s * t_f) * rng.choice([0.2, 0.5, 0.5, 0.5, 1])),
        "costas_c1": coefficient(rng, near_bound(rng, 19, n_s) * rng.choice([0.2, 0.5, 0.5, 0.5, 1])),
        "costas_c2": coefficient(rng, near_bound(rng, 13, n_s) * rng.choice([0.2, 0.5, 0.5, 0.5, 1])),
        "costas_c3": coefficient(rng, near_bound(rng, 21, n_s * n_s) * rng.choice([0.2, 0.5, 0.5, 0.5, 1])),
        "int_flag": 100, "int_limit": 200, "prop_limit": 3000,
        "lock": 0x4000, "unlock": 0x2000, "gain_init": 0x0100, "gain_max": 0x0800,
        "conv": 10, "alarm": 500, "steps": rng.randint(0, 255), "sweep_step": rng.randint(0, 1 << 20),
    }


# Edge values of single fields, each tried in a legal set
EDGES = [
    ("ratio", [15, 16, 1000, 1001, 1023, 0]), ("hb", [6, 7]),
    ("step", [0x3FFFFFFF, 0x40000000, 0x80000000, 0x80000001, 0, 0xFFFFFFFF]),
    ("recip", [0x3FFFFF, 0x400000, 0x800000, 0x800001]),
    ("symbol_clocks", [599, 600, 600000, 600001, 0]), ("be_clocks", [0, 1]),
    ("packet", [63, 64, 1024, 1025, 0, 2047]),
    ("kp", [0xFFFFFFC0, 0x80000000, 0x7FFFFFFF, 0x3F, 0]), ("ki", [0xFFFFFFFF, 0]),
    ("fll_c2", [0x80000000, 0x40, 0]), ("costas_c3", [0xC0000000, 0]), ("costas_c1", [0]),
    ("target", [0, 0x0800, 0x0900, 0x2500, 0xFF00]),
    ("int_flag", [200, 201]), ("prop_limit", [199, 200]),
    ("unlock", [0x4000, 0x4001, 0x8000]), ("lock", [0x8000, 0x1FFF]),
    ("gain_init", [0x0800, 0x0801, 0xFF00]), ("gain_max", [0xF000]),
    ("conv", [499, 500, 501]), ("alarm", [0, 10, 11]),
]


def cases(rng):
    out = []
    base = legal(rng)
    base.update({"ratio": 50, "hb": 0, "shift": 21, "fll_c1": 0, "fll_c2": 0, "costas_c1": 0,
                 "costas_c2": 0, "costas_c3": 0})
    out.append(dict(base))
    for field, values in EDGES:
        for value in values:
            case = legal(rng)
            case[field] = value
            out.append(case)
    # Chain and sweep corners
    for ratio, hb, shift in [(16, 1, 0), (19, 1, 0), (38, 0, 0), (37, 0, 0), (16, 2, 30), (16, 2, 31),
                             (75, 0, 18), (75, 0, 19), (100, 3, 16), (100, 3, 17), (1000, 6, 0),
                             (1000, 6, 1), (10, 2, 0), (5, 3, 0), (2, 5, 0), (1, 6, 0), (1, 7, 0)]:
        case = legal(rng)
        case.update({"ratio": ratio, "hb": hb, "shift": shift})
        out.append(case)
    for steps, step in [(255, 1 << 22), (255, (1 << 23) - 1), (128, 1 << 22), (127, (1 << 23) - 1),
                        (1, 1 << 29), (1, 1 << 30), (3, 1 << 28), (0, 0xFFFFFFFF), (255, 0)]:
        case = legal(rng)
        case.update({"steps": steps, "sweep_step": step})
        out.append(case)
    for fmin, fmax in [(5, 5), (5, 6), (1 << 32, (1 << 32) - 1), ((1 << 64) - 1, 0), (0, (1 << 64) - 1),
                       (0x7FFFFFFFFFFFFFFF, 0x8000000000000000)]:
        case = legal(rng)
        case.update({"fmin": fmin, "fmax": fmax})
        out.append(case)
    # Coefficients right at their bounds, one unit either side
    for _ in range(40):
        case = legal(rng)
        n_s, t_f = case["symbol_clocks"], case["be_clocks"]
        b = max((case["target"] >> 8) - 8, 0)
        name, exponent, product = rng.choice([
            ("costas_c1", 19, n_s), ("costas_c2", 13, n_s), ("costas_c3", 21, n_s * n_s),
            ("fll_c1", 43 - b, n_s), ("fll_c2", 53 - b, n_s * t_f)])
        shift = rng.randint(20, 50)
        mantissa = min((2 ** (exponent + shift)) // product + rng.randint(-1, 1), 2 ** 25 - 1)
        case[name] = (max(mantissa, 0) << 6 | shift) & 0xFFFFFFFF
        out.append(case)
    # Timing gains one unit either side of 2^(s + 38 - T)
    for _ in range(20):
        case = legal(rng)
        limit = 38 - ((case["target"] >> 8) + 1)
        shift = rng.randint(0, 24 - limit)
        mantissa = 2 ** (shift + limit) - rng.randint(0, 1)
        case[rng.choice(["kp", "ki"])] = mantissa << 6 | shift
        out.append(case)
    # Random sets with several fields off at once
    for _ in range(60):
        case = legal(rng)
        for field, values in rng.sample(EDGES, rng.randint(1, 4)):
            case[field] = rng.choice(values)
        out.append(case)
    return out


def writes(s):
    return [
        (0x100, s["ratio"] | s["shift"] << 16), (0x108, s["hb"] << 8),
        (0x150, s["step"]), (0x154, s["recip"]),
        (0x194, s["symbol_clocks"]), (0x198, s["be_clocks"]),
        (0x110, s["fmin"] & 0xFFFFFFFF), (0x114, s["fmin"] >> 32),
        (0x118, s["fmax"] & 0xFFFFFFFF), (0x11C, s["fmax"] >> 32),
        (0x1E0, s["packet"] | 7 << 24),
        (0x158, s["kp"]), (0x15C, s["ki"]), (0x174, s["fll_c1"]), (0x178, s["fll_c2"]),
        (0x17C, s["costas_c1"]), (0x180, s["costas_c2"]), (0x184, s["costas_c3"]),
        (0x160, s["int_limit"]), (0x164, s["int_flag"]), (0x168, s["prop_limit"]),
        (0x1A0, s["lock"] | s["unlock"] << 16), (0x144, s["gain_init"] | s["gain_max"] << 16),
        (0x140, s["target"]),
        (0x18C, s["conv"] | 1 << 16), (0x190, s["alarm"] | 1 << 16),
        (0x1CC, s["sweep_step"]), (0x1D0, s["steps"]),
    ]


# Register map of the interface page: offset, writable fields (high, low bit), reset value
def field_mask(*fields):
    mask = 0
    for high, low in fields:
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


FULL = (31, 0)
CONFIG = [
    (0x100, field_mask((9, 0), (21, 16)), 0x0015_0032),
    (0x104, field_mask((17, 0)), 0x36F9C),
    (0x108, field_mask((1, 0), (10, 8)), 0),
    (0x10C, field_mask((23, 0)), 0),
    (0x110, field_mask(FULL), 0),
    (0x114, field_mask(FULL), 0x8000_0000),
    (0x118, field_mask(FULL), 0xFFFF_FFFF),
    (0x11C, field_mask(FULL), 0x7FFF_FFFF),
    (0x140, field_mask((15, 0), (19, 16), (23, 20)), 0x1A00),
    (0x144, field_mask((15, 0), (31, 16)), 0),
    (0x150, field_mask(FULL), 0x5555_5555),
    (0x154, field_mask((23, 0)), 0x60_0000),
    (0x158, field_mask(FULL), 0x7B31_7DD0),
    (0x15C, field_mask(FULL), 0x691F_FE16),
    (0x160, field_mask((23, 0)), 0),
    (0x164, field_mask((23, 0)), 0),
    (0x168, field_mask((23, 0)), 0),
    (0x170, field_mask((0, 0)), 0),
    (0x174, field_mask(FULL), 0),
    (0x178, field_mask(FULL), 0),
    (0x17C, field_mask(FULL), 0),
    (0x180, field_mask(FULL), 0),
    (0x184, field_mask(FULL), 0),
    (0x188, field_mask((0, 0), (7, 4), (31, 16)), 0),
    (0x18C, field_mask((15, 0), (31, 16)), 0x0001_0000),
    (0x190, field_mask((15, 0), (31, 16)), 0x0001_FFFF),
    (0x194, field_mask((19, 0)), 0x258),
    (0x198, field_mask((19, 0)), 0x190),
    (0x19C, field_mask((3, 0)), 0),
    (0x1A0, field_mask(FULL), 0),
    (0x1A4, field_mask(FULL), 0),
    (0x1A8, field_mask((3, 0), (7, 4)), 0),
    (0x1C0, field_mask(FULL), 0),
    (0x1C4, field_mask(FULL), 0),
    (0x1C8, field_mask(FULL), 0),
    (0x1CC, field_mask(FULL), 0),
    (0x1D0, field_mask((7, 0)), 0),
    (0x1D4, field_mask((15, 0), (31, 16)), 0x0040_0400),
    (0x1D8, field_mask((15, 0), (31, 16)), 0x0400_0400),
    (0x1E0, field_mask((10, 0), (19, 16), (24, 24), (25, 25), (26, 26)), 0x0700_0100),
    (0x1E4, field_mask(FULL), 0),
    (0x060, field_mask((29, 0)), 0x23C3_4600),
    (0x064, field_mask((29, 0)), 0xEA60),
]
for bank in (0x200, 0x300, 0x400):
    for k in range(33):
        reset = 0x1FFFF if bank == 0x200 and k == 32 else 0
        CONFIG.append((bank + 4 * k, field_mask((17, 0)), reset))

# Read-only and write-only registers that read as constants with the bench's idle status
READ_ONLY = [(0x000, 0x4D42_5454), (0x004, 0x0001_0000)]
READ_ONLY += [(address, 0) for address in range(0x010, 0x044, 4) if address != 0x014]
WRITE_ONLY = [0x00C, 0x068, 0x06C, 0x074]
UNMAPPED = [0x044, 0x070, 0x120, 0x148, 0x16C, 0x284, 0x384, 0x484, 0x488, 0xFFC]


def register_lines(rng):
    lines = []

    # Reset values
    for address, mask, reset in CONFIG:
        lines.append(f"r {address:03x} {reset:08x}")
    for address, value in READ_ONLY:
        lines.append(f"r {address:03x} {value:08x}")
    for address in WRITE_ONLY:
        lines.append(f"r {address:03x} 00000000")

    # Host load in IDLE, seen through the captured NCO words
    nominal = rng.getrandbits(64)
    lines += [f"w 1c0 {nominal & 0xFFFFFFFF:08x}", f"w 1c4 {nominal >> 32:08x}", "w 1c8 00000000",
              "w 00c 00000001", "i 20"]
    lines += ["r 024 00000000", f"r 020 {nominal & 0xFFFFFFFF:08x}", f"r 024 {nominal >> 32:08x}",
              "r 028 00000000"]

    # Live status: the Es/N0 word changes only with a block end
    esn0 = 0
    for valid in (1, 0, 1):
        gain, rate, error, metric, new_esn0 = (rng.getrandbits(w) for w in (16, 32, 16, 16, 16))
        levels = rng.getrandbits(5) | 0b11000
        if valid:
            esn0 = new_esn0
        lines.append(f"d {gain:04x} {rate:08x} {error:04x} {metric:04x} {new_esn0:04x} {valid} "
                     f"{levels:02x}")
        converged, handover, locked, alarm, timing_flag = ((levels >> bit) & 1 for bit in range(5))
        status = converged << 8 | handover << 9 | locked << 11 | alarm << 12 | timing_flag << 13
        lines += [f"r 018 {gain:08x}", f"r 01c {esn0 << 16 | metric:08x}", f"r 02c {rate:08x}",
                  f"r 030 {error:08x}", f"m 010 {status:08x} {~(1 << 10) & 0xFFFFFFFF:08x}"]

    # Sticky BE_ALARM and TIMING_FLAG stay set while their levels are high
    flags = 1 << 15 | 1 << 11
    lines += [f"m 014 {flags:08x} {flags:08x}", f"w 014 {flags:08x}", f"m 014 {flags:08x} {flags:08x}"]
    lines += ["d 0000 00000000 0000 0000 0000 0 00", f"w 014 {flags:08x}", f"m 014 00000000 {flags:08x}"]
    lines += [f"w 06c {rng.getrandbits(32):08x}", "r 06c 00000000"]

    # Random words read back through the field masks
    words = {address: rng.getrandbits(32) for address, _, _ in CONFIG}
    for address, _, _ in CONFIG:
        lines.append(f"w {address:03x} {words[address]:08x}")
    for address, mask, _ in CONFIG:
        lines.append(f"r {address:03x} {words[address] & mask:08x}")

    # Unmapped addresses and writes to read-only registers
    for address in UNMAPPED:
        lines.append(f"e {address:03x}")
        lines.append(f"x {address:03x}")
    for address, _ in READ_ONLY:
        if address != 0x014:
            lines.append(f"x {address:03x}")
    return lines


# Registers of the host-load test
LOAD_READ_ONLY = [0x000, 0x004, 0x010] + list(range(0x018, 0x044, 4))
TIME_SECONDS, TIME_TICKS, FLAGS = 0x038, 0x03C, 0x014
FMIN, FMAX, NOMINAL, NOMINAL_RATE = 0x110, 0x118, 0x1C0, 0x1C8
CLAMP_HIT = 9


def load_cases(rng, same_commit):
    """Read-only writes, the time capture and host loads against the limits.
    The limits are committed ahead of the loads, or with each load when
    same_commit is set."""
    lines = [f"r {TIME_TICKS:03x} 00000000"]
    for address in LOAD_READ_ONLY:
        lines.append(f"x {address:03x} {rng.getrandbits(32):08x}")
    for _ in range(4):
        now = (rng.getrandbits(32), rng.getrandbits(30), rng.getrandbits(1))
        later = (rng.getrandbits(32), rng.getrandbits(30), 1 - now[2])
        lines += [f"t {now[0]:08x} {now[1]:08x} {now[2]}", f"r {TIME_SECONDS:03x} {now[0]:08x}",
                  f"t {later[0]:08x} {later[1]:08x} {later[2]}",
                  f"r {TIME_TICKS:03x} {now[2] << 30 | now[1]:08x}",
                  f"r {TIME_SECONDS:03x} {later[0]:08x}",
                  f"r {TIME_TICKS:03x} {later[2] << 30 | later[1]:08x}"]

    # Nominal values one unit inside and outside each limit, and values that
    # differ from a limit in one 32-bit half only
    for _ in range(3):
        lo = rng.randint(-(2**62), 2**40)
        hi = lo + rng.randint(2**33, 2**62)
        limits = [(FMIN, lo), (FMAX, hi)]
        if not same_commit:
            lines += words(limits) + ["k"]
        for nominal in (lo - 1, lo + 1, hi - 1, hi + 1, (lo + hi) // 2,
                        hi + 2**32, hi - 2**32, lo + 2**32, lo - 2**32,
                        hi ^ 0xFFFFFFFF, lo ^ 0xFFFFFFFF, -(2**63), 2**63 - 1):
            rate = rng.getrandbits(32)
            clamped = nominal < lo or nominal > hi
            freq = lo if nominal < lo else hi if nominal > hi else nominal
            lines += words((limits if same_commit else []) + [(NOMINAL, nominal)])
            lines.append(f"w {NOMINAL_RATE:03x} {rate:08x}")
            lines.append(f"c {freq & (2**64 - 1):016x} {0 if clamped else rate:08x}")
            lines.append(f"f {int(clamped)}")
    return lines


def words(pairs):
    """Writes of 64-bit values as two words"""
    lines = []
    for address, value in pairs:
        lines.append(f"w {address:03x} {value & 0xFFFFFFFF:08x}")
        lines.append(f"w {address + 4:03x} {(value >> 32) & 0xFFFFFFFF:08x}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    if args.test == "commit_checks":
        for case in cases(rng):
            for address, data in writes(case):
                lines.append(f"w {address:03x} {data & 0xFFFFFFFF:08x}")
            lines.append(f"e {expected_fail(case):08x}")
    elif args.test == "registers":
        lines = register_lines(rng)
    elif args.test.startswith("loads"):
        lines = load_cases(rng, args.test == "loads_same_commit")
    Path(args.out, "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
