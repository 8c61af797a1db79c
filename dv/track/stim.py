#!/usr/bin/env python3
"""Settings and schedules for the tracking bench."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))
from mbt_model import loop_design as ld  # noqa: E402
from mbt_model import track  # noqa: E402

CENTRE_HZ = 70e6
NOISE_SIGMA = 2.0**18
LEVEL = 2.0**15.5
BN = 10.0
FLL_BN = 10.0
CN0_POINTS = (35, 40, 50, 60)

RATES = {
    "5k": {"ratio": 120_000, "fll_k": 2, "pll_k": 5, "delay": 3},
    "1m": {"ratio": 600, "fll_k": 8, "pll_k": 12, "delay": 50},
}


def base(rate_name):
    rate = RATES[rate_name]
    loop_rate = 600e6 / rate["ratio"]
    tau = rate["delay"] / loop_rate
    pll_period = (1 << rate["pll_k"]) / loop_rate
    fll_period = (1 << rate["fll_k"]) / loop_rate
    pll = ld.design(BN, pll_period, tau, order=2)
    fll = ld.design(FLL_BN, fll_period, tau, fll=True)
    cfg = {
        "ratio": rate["ratio"],
        "fll_sum_log2": rate["fll_k"],
        "pll_sum_log2": rate["pll_k"],
        "pll_third_order": 0,
        "handover_updates": 0,
        "fll_conv_thresh": int(round(1.4 * fll_period * 2**20)),
        "fll_conv_dwell": 512,
        "fll_avg_shift": 8,
        "lock_thresh": int(0.85 * 32768),
        "unlock_thresh": int(0.6 * 32768),
        "lock_avg_shift": 4,
        "limit_lo": track.hz_to_freq_word(CENTRE_HZ - 2e6),
        "limit_hi": track.hz_to_freq_word(CENTRE_HZ + 2e6),
        "nco_delay": rate["delay"],
        "gap": 1,
        "agc_target": 0x1F00,
        "agc_loop_shift": 2,
        "agc_gain_init": 0,
        "agc_gain_max": 16 * 256,
        "use_agc": 0,
        "trace_sums": 1,
    }
    cfg.update(ld.registers(pll))
    cfg.update(ld.registers(fll, fll=True))
    design = {"loop_rate": loop_rate, "tau": tau, "pll": pll, "fll": fll,
              "pll_period": pll_period, "fll_period": fll_period}
    return cfg, design


def carrier(cfg, offset_hz, cn0, loop_rate, rng):
    cfg["carrier_freq"] = track.hz_to_freq_word(CENTRE_HZ + offset_hz)
    cfg["carrier_phase"] = int(rng.integers(-(1 << 62), 1 << 62))
    cfg["amplitude"] = f"{LEVEL:.6f}"
    cfg["sigma"] = f"{track.noise_sigma(cn0, LEVEL, loop_rate):.6f}" if cn0 is not None else "0.0"


# Tracking limits: each phase starts 400 Hz inside one limit with the NCO handed
# over on the carrier, then the carrier ramps through that limit
LIMIT_PHASES = (
    # limit_lo, limit_hi, start, ramp (Hz, Hz/s), mode
    (-2e6, -1e6, -1e6 - 400.0, 10e3, track.TRK_FLL),
    (-2e6, -1e6, -2e6 + 400.0, -10e3, track.TRK_FLL),
    (-0.5e6, 0.5e6, 0.5e6 - 400.0, 10e3, track.TRK_PLL),
    (-0.5e6, 0.5e6, -0.5e6 + 400.0, -10e3, track.TRK_PLL),
)
LIMIT_PHASE_SAMPLES = 100_000
LIMIT_IDLE_SAMPLES = 500


def limits(cfg, events, expect, design, rng):
    loop_rate = design["loop_rate"]
    carrier(cfg, 0.0, 60.0, loop_rate, rng)
    cfg["pll_sum_log2"] = 10
    cfg["pll_third_order"] = 1
    cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"], order=3), fll=False))
    phases = []
    for number, (low, high, start_hz, ramp, mode) in enumerate(LIMIT_PHASES):
        begin = number * LIMIT_PHASE_SAMPLES
        load = begin + (LIMIT_IDLE_SAMPLES if number else 0)
        words = {"limit_lo": track.hz_to_freq_word(low), "limit_hi": track.hz_to_freq_word(high)}
        freq, rate = track.hz_to_freq_word(start_hz), track.rate_word(ramp)
        if number == 0:
            cfg.update(words, carrier_freq=freq, carrier_rate=rate, nco_freq=freq, nco_rate=rate)
        else:
            # the loop is off while the limits change, so no update sees half of them
            events.append((begin, "mode", track.TRK_OFF, "-"))
            for name, value in words.items():
                events.append((load, "setting", name, value))
            events.append((load, "carrier_freq", freq, "-"))
            events.append((load, "carrier_rate", rate, "-"))
            events.append((load, "nco", freq, rate))
        events.append((load, "mode", mode, "load"))
        phases.append({"begin": begin, "load": load, "end": begin + LIMIT_PHASE_SAMPLES,
                       "mode": mode, "side": "hi" if ramp > 0 else "lo",
                       "start_hz": start_hz, "ramp": ramp, **words})
    cfg["samples"] = len(LIMIT_PHASES) * LIMIT_PHASE_SAMPLES
    expect["phases"] = phases


# Doppler through the FLL-to-PLL handover, third-order PLL at 50 dB-Hz. The ramp
# uses the main-path 40 Hz loop at M = 1024 (Bn T = 0.041). A 2 kHz/s rate step
# is far beyond what that loop takes without the FLL term, so the step test
# widens to 100 Hz at M = 256.
DOPPLER_TESTS = {
    "ramp_5k_third": {"offset": 200.0, "rate": 5000.0, "step_to": None, "pll_bn": 40.0,
                      "fll_k": 8, "pll_k": 10, "handover": 32, "samples": 1_000_000},
    "rate_step_handover": {"offset": 100.0, "rate": 0.0, "step_to": 2000.0, "pll_bn": 100.0,
                           "fll_k": 8, "pll_k": 8, "handover": 64, "samples": 600_000},
}
DOPPLER_FLL_BN = 50.0
DOPPLER_PLL_START = 150_000
DOPPLER_SETTLE = 250_000
DOPPLER_STEP_DELAY = 12_000
# the mean written rate over the last writes must be within 1% of the ramp
DOPPLER_RATE_TOLERANCE = 0.01
DOPPLER_RATE_WRITES = 64
DOPPLER_CN0 = 50.0

# Peak phase error of the third-order prototype for a unit rate step, times dr / wn^2
RATE_STEP_PEAK = 0.336
SLIP_LIMIT_TURN = 0.25


def slip_criterion(bn, cn0, dynamic_turn):
    """Peak dynamic error plus three times the RMS phase noise, in turns."""
    return dynamic_turn + 3.0 * np.sqrt(bn / 10.0 ** (cn0 / 10.0)) / (2.0 * np.pi)


def doppler(test, cfg, events, expect, design, rng):
    plan = DOPPLER_TESTS[test]
    loop_rate, tau = design["loop_rate"], design["tau"]
    carrier(cfg, plan["offset"], DOPPLER_CN0, loop_rate, rng)
    cfg["carrier_rate"] = track.rate_word(plan["rate"])
    cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
    cfg["nco_rate"] = 0
    cfg["fll_sum_log2"] = plan["fll_k"]
    cfg["pll_sum_log2"] = plan["pll_k"]
    cfg["pll_third_order"] = 1
    cfg["handover_updates"] = plan["handover"]
    fll_period = (1 << plan["fll_k"]) / loop_rate
    pll_period = (1 << plan["pll_k"]) / loop_rate
    fll = ld.design(DOPPLER_FLL_BN, fll_period, tau, fll=True)
    pll = ld.design(plan["pll_bn"], pll_period, tau, order=3)
    design["fll"], design["pll"], design["pll_period"] = fll, pll, pll_period
    cfg.update(ld.registers(fll, fll=True))
    cfg.update(ld.registers(pll, fll=False))
    cfg["samples"] = plan["samples"]
    events.append((0, "mode", track.TRK_FLL, "load"))
    events.append((DOPPLER_PLL_START, "mode", track.TRK_PLL, "-"))
    final_rate = plan["rate"]
    if plan["step_to"] is None:
        hold_from = DOPPLER_PLL_START + DOPPLER_SETTLE
    else:
        hold_from = DOPPLER_PLL_START + DOPPLER_STEP_DELAY
        events.append((hold_from, "carrier_rate", track.rate_word(plan["step_to"]), "-"))
        final_rate = plan["step_to"]
    cfg["measure_from"] = hold_from
    # the FLL hands a constant rate over, so only a rate step adds a dynamic error
    dynamic = 0.0
    if plan["step_to"] is not None:
        dynamic = RATE_STEP_PEAK * abs(plan["step_to"] - plan["rate"]) / pll["wn"] ** 2
    criterion = slip_criterion(plan["pll_bn"], DOPPLER_CN0, dynamic)
    if criterion >= SLIP_LIMIT_TURN:
        raise SystemExit(f"{test}: the design fails the slip criterion ({criterion:.3f} turn)")
    expect["doppler"] = {
        "pll_start": DOPPLER_PLL_START,
        "handover_end": DOPPLER_PLL_START + plan["handover"] * (1 << plan["pll_k"]),
        "hold_from": hold_from,
        "step": plan["step_to"] is not None,
        "rate_word": track.rate_word(final_rate),
        "rate_hz_s": final_rate,
        "rate_tolerance": DOPPLER_RATE_TOLERANCE,
        "rate_writes": DOPPLER_RATE_WRITES,
        "slip_limit_rad": 0.5 * np.pi,
        "criterion_turn": criterion,
    }
    # the last write carries the proportional term of one noisy sum, so allow
    # four sigma of c1 times the phase noise of a sum
    sum_sigma_turn = 1.0 / (2.0 * np.pi * np.sqrt(2.0 * 10.0**5.0 * pll_period))
    expect["final_hz"] = 4.0 * pll["c"][0] * sum_sigma_turn
    expect["locked"] = True


# PLL entered from the FLL without a load, at 1 MSPS with M = 1024 and Bn = 10 Hz.
# The ramp of 40 Hz/s is about half the second-order hold-in at 10 Hz. The
# third-order loop with a handover that never ends has a slow real pole, so the
# static error is measured from 1 s after the PLL start.
ENTRY_PLL_START = 488 * 1024
ENTRY_SETTLE = 1_000_000
ENTRY_SAMPLES = 2_000_000
ENTRY_OFFSET_HZ = 100.0
ENTRY_RAMP_HZ_S = 40.0
ENTRY_CN0 = 50.0
HANDOVER_MAX = 65535
ENTRY_TESTS = {
    f"pll{order}_entry_{kind}_{length}": (order, kind, length)
    for order in (2, 3) for kind in ("static", "ramp") for length in ("h0", "hmax")
}


def entry(test, cfg, events, expect, design, rng):
    order, kind, length = ENTRY_TESTS[test]
    loop_rate, tau = design["loop_rate"], design["tau"]
    rate = ENTRY_RAMP_HZ_S if kind == "ramp" else 0.0
    carrier(cfg, ENTRY_OFFSET_HZ, ENTRY_CN0, loop_rate, rng)
    cfg["carrier_rate"] = track.rate_word(rate)
    cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
    cfg["nco_rate"] = 0
    cfg["pll_sum_log2"] = 10
    cfg["pll_third_order"] = int(order == 3)
    cfg["handover_updates"] = HANDOVER_MAX if length == "hmax" else 0
    pll_period = 1024 / loop_rate
    pll = ld.design(BN, pll_period, tau, order=order)
    design["pll"], design["pll_period"] = pll, pll_period
    cfg.update(ld.registers(pll, fll=False))
    cfg["samples"] = ENTRY_SAMPLES
    events.append((0, "mode", track.TRK_FLL, "load"))
    events.append((ENTRY_PLL_START, "mode", track.TRK_PLL, "-"))
    dynamic = 0.0 if order == 3 else rate / pll["wn"] ** 2
    criterion = slip_criterion(BN, ENTRY_CN0, dynamic)
    if criterion >= SLIP_LIMIT_TURN:
        raise SystemExit(f"{test}: the ramp is outside the hold-in ({criterion:.3f} turn)")
    expect["entry"] = {
        "pll_start": ENTRY_PLL_START,
        "settle_from": ENTRY_PLL_START + ENTRY_SETTLE,
        "rate_hz_s": rate,
        "loop_rate": loop_rate,
        "criterion_turn": criterion,
        # the register coefficients and the last transient, on top of the noise of the mean
        "static_tolerance": 0.05,
        "static_floor_turn": 0.003,
    }
    expect["locked"] = True


# Writes dropped at the port: a third-order PLL with the bench not waiting for
# writes, and a change to hold, or a load, 3 samples after a sum has ended
DROP_SUM_LOG2 = 6
DROP_SCHEDULE = (
    # sample, mode, load
    (64 * 100 + 63 + 3, track.TRK_HOLD, False),
    (7_000, track.TRK_PLL, True),
    (7_000 + 64 * 50 + 63 + 3, track.TRK_HOLD, False),
    (11_000, track.TRK_PLL, True),
    (11_000 + 64 * 40 + 63 + 3, track.TRK_PLL, True),
)


def drop(cfg, events, expect, design, rng):
    loop_rate = design["loop_rate"]
    carrier(cfg, 0.0, 60.0, loop_rate, rng)
    cfg["carrier_rate"] = track.rate_word(2000.0)
    cfg["nco_freq"] = cfg["carrier_freq"]
    cfg["nco_rate"] = cfg["carrier_rate"]
    cfg["pll_sum_log2"] = DROP_SUM_LOG2
    cfg["pll_third_order"] = 1
    pll_period = (1 << DROP_SUM_LOG2) / loop_rate
    design["pll"], design["pll_period"] = ld.design(BN, pll_period, design["tau"], order=3), pll_period
    cfg.update(ld.registers(design["pll"], fll=False))
    cfg["write_wait"] = 0
    cfg["samples"] = 16_000
    events.append((0, "mode", track.TRK_PLL, "load"))
    for sample, mode, load in DROP_SCHEDULE:
        events.append((sample, "mode", mode, "load" if load else "-"))
    expect["drops"] = 3


def build(test, seed):
    rng = np.random.default_rng(seed)
    events = []
    expect = {"test": test}
    words = test.split("_")

    if words[0] in ("pn", "pn3"):
        rate_name, cn0 = words[1], int(words[2])
        cfg, design = base(rate_name)
        if words[0] == "pn3":
            design["pll"] = ld.design(BN, design["pll_period"], design["tau"], order=3)
            cfg["pll_third_order"] = 1
            cfg.update(ld.registers(design["pll"], fll=False))
        settle = int(round(1.0 * design["loop_rate"])) if rate_name == "5k" else 100_000
        measured = int(words[3]) if len(words) > 3 else 200_000
        carrier(cfg, 3.0, cn0, design["loop_rate"], rng)
        cfg["carrier_phase"] = 0
        cfg["nco_freq"] = cfg["carrier_freq"]
        cfg["samples"] = settle + measured
        cfg["measure_from"] = settle
        events.append((0, "mode", track.TRK_PLL, "load"))
        expect["cn0"] = cn0
        expect["theory"] = ld.theory_variance(BN, cn0)
        expect["spread"] = ld.relative_spread(design["pll"]["c"], design["pll_period"], design["tau"],
                                              measured / design["loop_rate"])
        expect["realized_bn"] = design["pll"]["bn"]
        expect["bn_t"] = BN * design["pll_period"]
        expect["replay"] = False
    else:
        cfg, design = base("1m")
        loop_rate = design["loop_rate"]
        half_bin = loop_rate / 1024 / 2
        expect["replay"] = True
        if test == "fll_pullin":
            carrier(cfg, half_bin, 60.0, loop_rate, rng)
            cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
            cfg["samples"] = 600_000
            events.append((0, "mode", track.TRK_FLL, "load"))
            expect["final_hz"] = 15.0
        elif test == "handover":
            carrier(cfg, -half_bin * 0.8, 55.0, loop_rate, rng)
            cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
            cfg["handover_updates"] = 32
            cfg["pll_sum_log2"] = 10
            cfg["pll_third_order"] = 1
            cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"], order=3), fll=False))
            cfg["samples"] = 1_200_000
            events.append((0, "mode", track.TRK_FLL, "load"))
            events.append((600_000, "mode", track.TRK_PLL, "-"))
            expect["final_hz"] = 2.0
            expect["locked"] = True
        elif test == "pll2_lock":
            carrier(cfg, 2.0, 45.0, loop_rate, rng)
            cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
            cfg["pll_sum_log2"] = 10
            cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"]), fll=False))
            cfg["samples"] = 600_000
            events.append((0, "mode", track.TRK_PLL, "load"))
            expect["final_hz"] = 2.0
            expect["locked"] = True
        elif test == "owner_load":
            carrier(cfg, 100.0, 50.0, loop_rate, rng)
            cfg["carrier_rate"] = track.rate_word(2000.0)
            cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ + 99.0)
            cfg["nco_rate"] = track.rate_word(2000.0)
            cfg["pll_sum_log2"] = 10
            cfg["pll_third_order"] = 1
            cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"], order=3), fll=False))
            cfg["samples"] = 60_000
            events.append((0, "mode", track.TRK_OFF, "-"))
            events.append((10_000, "mode", track.TRK_PLL, "load"))
            events.append((30_000, "nco", track.hz_to_freq_word(CENTRE_HZ + 100.0 + 2000.0 * 0.03),
                           track.rate_word(2000.0)))
            events.append((30_000, "mode", track.TRK_PLL, "load"))
            expect["first_write_hz"] = 5.0
        elif test == "integrator_sat":
            carrier(cfg, 1500.0, 55.0, loop_rate, rng)
            cfg["nco_freq"] = track.hz_to_freq_word(CENTRE_HZ)
            cfg["limit_lo"] = track.hz_to_freq_word(CENTRE_HZ - 1000.0)
            cfg["limit_hi"] = track.hz_to_freq_word(CENTRE_HZ + 1000.0)
            cfg["samples"] = 100_000
            events.append((0, "mode", track.TRK_FLL, "load"))
            expect["saturates"] = True
        elif test == "lock_detect":
            carrier(cfg, 0.0, 50.0, loop_rate, rng)
            cfg["nco_freq"] = cfg["carrier_freq"]
            cfg["pll_sum_log2"] = 10
            cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"]), fll=False))
            cfg["samples"] = 400_000
            events.append((0, "mode", track.TRK_PLL, "load"))
            events.append((150_000, "amplitude", "0.0", "-"))
            events.append((250_000, "amplitude", f"{LEVEL:.6f}", "-"))
            expect["lock_sequence"] = [True, False, True]
        elif test in ("agc_step", "agc_freeze"):
            carrier(cfg, 0.0, 55.0, loop_rate, rng)
            cfg["amplitude"] = f"{LEVEL / 8:.6f}"
            cfg["sigma"] = f"{track.noise_sigma(55.0, LEVEL / 8, loop_rate):.6f}"
            cfg["nco_freq"] = cfg["carrier_freq"]
            cfg["pll_sum_log2"] = 10
            cfg.update(ld.registers(ld.design(BN, 1024 / loop_rate, design["tau"]), fll=False))
            cfg["use_agc"] = 1
            cfg["gap"] = 150
            cfg["agc_gain_init"] = 0
            cfg["gain1"], cfg["phase1"] = 0.5, 1.0
            cfg["gain2"], cfg["phase2"] = 4.0, -2.0
            cfg["gain3"], cfg["phase3"] = 0.01, 0.3
            cfg["samples"] = 40_000
            events.append((0, "agc_reset", "-", "-"))
            events.append((0, "mode", track.TRK_PLL, "load"))
            events.append((20_000, "amplitude", f"{LEVEL / 2:.6f}", "-"))
            if test == "agc_freeze":
                events.append((15_000, "freeze", 1, "-"))
                events.append((30_000, "freeze", 0, "-"))
        elif test == "track_limits":
            limits(cfg, events, expect, design, rng)
        elif test in DOPPLER_TESTS:
            doppler(test, cfg, events, expect, design, rng)
        elif test in ENTRY_TESTS:
            entry(test, cfg, events, expect, design, rng)
        elif test == "loop_rate_drop":
            drop(cfg, events, expect, design, rng)
        else:
            raise SystemExit(f"unknown test {test}")

    expect["design"] = {
        "loop_rate": design["loop_rate"], "tau": design["tau"],
        "pll_bn": design["pll"]["bn"], "pll_wn_ratio": design["pll"]["wn"] / design["pll"]["wn_analog"],
        "pll_c": list(design["pll"]["c"]), "fll_c": list(design["fll"]["c"]),
    }
    return cfg, sorted(events, key=lambda e: e[0]), expect


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    out = Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    cfg, events, expect = build(opts.test, opts.seed)
    with open(out / "settings.txt", "w", encoding="ascii") as handle:
        for key, value in cfg.items():
            handle.write(f"{key} {value}\n")
    with open(out / "events.txt", "w", encoding="ascii") as handle:
        for sample, kind, value, extra in events:
            handle.write(f"{sample} {kind} {value} {extra}\n")
    expect["cfg"] = cfg
    expect["events"] = events
    (out / "expect.json").write_text(json.dumps(expect, indent=1, default=float))
    print(f"{opts.test}: {cfg['samples']} loop samples at {600e6 / cfg['ratio']:.0f} SPS, "
          f"PLL M = {1 << cfg['pll_sum_log2']}, FLL M = {1 << cfg['fll_sum_log2']}, "
          f"realized Bn {expect['design']['pll_bn']:.6f} Hz")
    return 0


if __name__ == "__main__":
    sys.exit(main())
