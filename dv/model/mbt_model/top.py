"""Transaction-level expectations for top-level runs."""

import json
from pathlib import Path

import numpy as np

from . import regs
from . import signals

FS = 600e6
FREQ_UNITS_PER_HZ = 2.0**64 / FS  # 48.16 frequency word
RATE_UNITS_PER_HZ_S = 2.0**64 / FS / FS  # frequency units per sample, per Hz/s
FULL = 0xFFFFFFFF


def hz_to_freq(hz):
    return int(round(hz * FREQ_UNITS_PER_HZ))


def split64(value):
    value &= (1 << 64) - 1
    return value & FULL, value >> 32


def active_settings(values):
    """Unit settings that a committed register set gives, by testbench key."""
    fe = regs.unpack("FE_CIC", values["FE_CIC"])
    dec = regs.unpack("DEC_CFG", values["DEC_CFG"])
    step = regs.unpack("ACQ_STEP", values["ACQ_STEP"])
    span = regs.unpack("ACQ_SPAN", values["ACQ_SPAN"])
    band = regs.unpack("ACQ_BAND", values["ACQ_BAND"])
    settle = regs.unpack("ACQ_SETTLE", values["ACQ_SETTLE"])
    thresh = regs.unpack("ACQ_THRESH", values["ACQ_THRESH"])
    return {
        "cic_ratio": fe["CIC_RATIO"],
        "cic_shift": fe["CIC_SHIFT"],
        "cic_gain": values["FE_CIC_GAIN"] & 0x3FFFF,
        "phase_word": values["FE_PHASE"] & 0xFFFFFF,
        "limit_lo": regs.wide(values, "FE_FMIN_LO", "FE_FMIN_HI") & ((1 << 64) - 1),
        "limit_hi": regs.wide(values, "FE_FMAX_LO", "FE_FMAX_HI") & ((1 << 64) - 1),
        "hb_count": dec["HB_COUNT"],
        "fir_decim": dec["FIR_DECIM"],
        "fir_coef": [values[f"DEC_COEF{k}"] & 0x3FFFF for k in range(63)],
        "step_bins": step["STEP_BINS"],
        "bin_freq": values["ACQ_BIN_FREQ"],
        "span_steps": span["SPAN_STEPS"],
        "narrow_steps": span["NARROW_STEPS"],
        "n_spectra_m1": span["N_SPECTRA_M1"],
        "n_verify_m1": span["N_VERIFY_M1"],
        "search_rate": values["ACQ_RATE"],
        "window_half": band["WINDOW_HALF"],
        "inband_lo": band["INBAND_LO"],
        "inband_hi": band["INBAND_HI"],
        "settle": settle["SETTLE"],
        "verify_window": settle["VERIFY_WINDOW"],
        "cand_thresh": thresh["CAND_THRESH"],
        "verify_thresh": thresh["VERIFY_THRESH"],
        "excl_bins": step["EXCL_BINS"],
        "excl_sweeps": step["EXCL_SWEEPS"],
        "sideband_steps": settle["SIDEBAND_STEPS"],
        "meas_active": (values["MEAS_ACTIVE"] & 0xF) | 1,
        "dump_length": values["MEAS_DUMP"] & 0xFFFFF,
        "lock_thresh": values["TRK_LOCK"] & 0xFFFF,
    }


# Chain at the fastest loop rate: R = 75, H = 2, D = 1 (the reset set)
RATIO = 75
HB_COUNT = 2
FIR_DECIM = 1
LOOP_RATE = FS / (RATIO * 2 * (1 << HB_COUNT) * FIR_DECIM)
BIN_HZ = LOOP_RATE / 1024
# With D = 1 the halfbands leave about +/-0.2 of the loop rate usable.
INBAND_LO = 320
INBAND_HI = 704
WINDOW_HALF = 1
IF_HZ = 75e6


def log2_q88(ratio):
    return int(round(256 * np.log2(ratio)))


def search_settings(nominal_hz=IF_HZ, step_bins=300, span=2, cand_ratio=2.0**10):
    """Register values for a wide search that noise alone never ends."""
    values = {}
    lo, hi = split64(hz_to_freq(nominal_hz))
    values["SEQ_NOMINAL_LO"] = lo
    values["SEQ_NOMINAL_HI"] = hi
    values["ACQ_STEP"] = regs.pack("ACQ_STEP", STEP_BINS=step_bins, EXCL_BINS=2, EXCL_SWEEPS=2)
    values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=span, NARROW_STEPS=1)
    values["ACQ_BAND"] = regs.pack(
        "ACQ_BAND", INBAND_LO=INBAND_LO, INBAND_HI=INBAND_HI, WINDOW_HALF=WINDOW_HALF
    )
    values["ACQ_SETTLE"] = regs.pack("ACQ_SETTLE", SETTLE=64, VERIFY_WINDOW=2)
    threshold = log2_q88(cand_ratio)
    values["ACQ_THRESH"] = regs.pack("ACQ_THRESH", CAND_THRESH=threshold, VERIFY_THRESH=threshold)
    return values


# Loop coefficients

HZ_PER_TURN_UNIT = FS / 2**24  # unit of pll_c1, pll_c2, fll_c1
ZETA = 0.7071


def encode_coefficient(value):
    """Mantissa and shift word: m = c[31:6], s = c[5:0], value = m 2^-s."""
    if value == 0:
        return 0
    shift = 63
    while shift > 0 and abs(round(value * 2.0**shift)) >= 1 << 25:
        shift -= 1
    mantissa = int(round(value * 2.0**shift))
    if abs(mantissa) >= 1 << 25:
        raise ValueError(f"coefficient {value} does not fit")
    return ((mantissa << 6) | shift) & FULL


def wn_second_order(bn):
    return bn / (0.5 * (ZETA + 1.0 / (4.0 * ZETA)))


def pll2_coefficients(bn, period):
    """Second-order PLL words from the bilinear relations of the tracking page.

    The analog wn is used without the discrete bandwidth match, which moves
    wn by a few percent at Bn T near 0.01 and does not matter here.
    """
    wn = wn_second_order(bn)
    k1 = 2.0 * ZETA * wn
    k2 = wn * wn
    c1 = k1 - k2 * period / 2.0
    c2 = k2 * period
    return encode_coefficient(c1 / HZ_PER_TURN_UNIT), encode_coefficient(c2 / HZ_PER_TURN_UNIT)


def fll_coefficients(bn):
    """First-order FLL: fll_c2 is zero, so the loop rate stays at the NCO's.

    With no Doppler rate in the stimulus a rate integrator would only add
    noise, and the second-order PLL keeps whatever rate the FLL leaves.
    A first-order loop with gain K has Bn = K / 4.
    """
    return encode_coefficient(4.0 * bn / HZ_PER_TURN_UNIT), 0


def q15(value):
    return int(round(value * 32767)) & 0xFFFF


def q88(value):
    return int(round(value * 256)) & 0xFFFF


# Main-path scenario

FILE_SAMPLES = 1 << 20  # the carrier completes whole cycles in the file, so it loops
GRID_HZ = FS / FILE_SAMPLES
NOISE_SIGMA = 0.18  # of full scale, 4.5 sigma stays inside the ADC range
AGC_TARGET = 31.0
SUM_LOG2 = 6
FLL_BN = 200.0
PLL_BN = 500.0
FLL_CONV_HZ = 60.0
# updates waited in lock before the NCO is read, about two PLL time constants
LOCK_SETTLE_UPDATES = 48
HANDOVER = 32
CAND_RATIO = 30.0
SETTLE = 32
STEP_BINS = 300
NCO_READS = 8

SCENARIOS = {
    # carrier 25.19 bins above the centre, found in step 0
    "main_lock_centre": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    # carrier 256 bins up, outside step 0, found in step +1
    "main_lock_sweep": {"grid_steps": 437, "cn0": 70.0, "search_rate_hz_s": 0.0},
    # ENABLE cleared during the first transform, with a search ramp running
    "main_enable_abort": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 5000.0},
}


def carrier_hz(scenario):
    return IF_HZ + scenario["grid_steps"] * GRID_HZ


def carrier_amplitude(cn0_dbhz):
    """Amplitude that puts a carrier at cn0_dbhz against NOISE_SIGMA."""
    return NOISE_SIGMA * np.sqrt(4.0 * 10.0 ** (cn0_dbhz / 10.0) / FS)


def main_settings(scenario):
    """Every register the main-path tests program, by name."""
    period = (1 << SUM_LOG2) / LOOP_RATE
    values = search_settings(step_bins=STEP_BINS, span=2, cand_ratio=CAND_RATIO)
    values["ACQ_SETTLE"] = regs.pack("ACQ_SETTLE", SETTLE=SETTLE, VERIFY_WINDOW=2)
    values["ACQ_RATE"] = rate_units(scenario["search_rate_hz_s"]) & FULL
    values["ACQ_BIN_FREQ"] = regs.bin_freq(RATIO, HB_COUNT, FIR_DECIM)

    # FIR as a pure pass-through on tap 0, so it adds no delay to the loop
    values["DEC_COEF31"] = 0
    values["DEC_COEF0"] = regs.FIR_UNITY

    fll_c1, fll_c2 = fll_coefficients(FLL_BN)
    pll_c1, pll_c2 = pll2_coefficients(PLL_BN, period)
    values["TRK_SUM"] = regs.pack(
        "TRK_SUM",
        FLL_SUM_LOG2=SUM_LOG2,
        PLL_SUM_LOG2=SUM_LOG2,
        PLL_THIRD_ORDER=0,
        LOCK_AVG_SHIFT=3,
        FLL_AVG_SHIFT=4,
    )
    values["TRK_FLL_C1"] = fll_c1
    values["TRK_FLL_C2"] = fll_c2
    values["TRK_PLL_C1"] = pll_c1
    values["TRK_PLL_C2"] = pll_c2
    values["TRK_PLL_C3"] = 0
    values["TRK_HANDOVER"] = HANDOVER
    threshold = int(round(FLL_CONV_HZ * period * 2**20))
    values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=threshold, FLL_CONV_DWELL=8)
    values["TRK_LOCK"] = regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.85), UNLOCK_THRESH=q15(0.6))

    # AGC starts at the gain that puts this carrier on the target
    amplitude = scenario_amplitude(scenario) * (1 << 22)
    power = np.log2(amplitude * amplitude)
    values["AGC_TARGET"] = regs.pack("AGC_TARGET", TARGET=q88(AGC_TARGET), LOOP_SHIFT=2)
    values["AGC_GAIN_CFG"] = regs.pack(
        "AGC_GAIN_CFG", GAIN_INIT=q88((AGC_TARGET - power) / 2.0), GAIN_MAX=q88(8.0)
    )
    return values


def written_frequency_jitter(cn0_dbhz):
    """RMS of the frequency that the PLL writes in lock, in Hz.

    The proportional term carries the phase noise of one sum, of variance
    1 / (2 SNR) rad^2 with SNR = C/N0 T. The loop's own phase error (Bn over
    C/N0) and the frequency state move far less and are left out.
    """
    period = (1 << SUM_LOG2) / LOOP_RATE
    wn = wn_second_order(PLL_BN)
    c1 = 2.0 * ZETA * wn - wn * wn * period / 2.0
    snr = 10.0 ** (cn0_dbhz / 10.0) * period
    return c1 * np.sqrt(1.0 / (2.0 * snr)) / (2.0 * np.pi)


def handover_transient(period):
    """What is left of the FLL's error when the NCO is read, in Hz.

    The FLL hands over with its averaged error under FLL_CONV_HZ, and the
    second-order PLL removes it with the envelope exp(-zeta wn t) /
    sqrt(1 - zeta^2). The reads start after the lock detector's own delay
    (lock_polls) plus LOCK_SETTLE_UPDATES, and we count only the latter.
    """
    wn = wn_second_order(PLL_BN)
    t = LOCK_SETTLE_UPDATES * period
    return FLL_CONV_HZ * np.exp(-ZETA * wn * t) / np.sqrt(1.0 - ZETA * ZETA)


def rate_units(hz_per_s):
    return int(round(hz_per_s * RATE_UNITS_PER_HZ_S))


def adc_file(path, scenario, seed):
    """Channel 0 carrier plus noise, channels 1 to 3 the carrier 6 dB down."""
    rng = signals.rng(seed)
    n = FILE_SAMPLES
    amplitude = carrier_amplitude(scenario["cn0"])
    carrier = signals.tone(n, carrier_hz(scenario), amplitude, phase=rng.uniform(0, 2 * np.pi))
    channels = [carrier + signals.gaussian_noise(n, NOISE_SIGMA, rng)]
    for _ in range(3):
        channels.append(0.5 * carrier + signals.gaussian_noise(n, NOISE_SIGMA, rng))
    words = np.stack([signals.adc_words(c) for c in channels], axis=1)
    np.savetxt(path, words, fmt="%04x")


def expectations(scenario):
    """Numbers for the testbench and the checker."""
    period_clocks = int(FS / LOOP_RATE) << SUM_LOG2
    nominal = hz_to_freq(IF_HZ)
    jitter = written_frequency_jitter(scenario["cn0"])
    transient = handover_transient(period_clocks / FS)
    return {
        "carrier_freq": hz_to_freq(carrier_hz(scenario)),
        "carrier_hz": carrier_hz(scenario),
        "nominal": nominal,
        "search_rate": rate_units(scenario["search_rate_hz_s"]),
        "settle": SETTLE,
        "bin_hz": BIN_HZ,
        "freq_tolerance_hz": transient + 6.0 * jitter,
        "mean_tolerance_hz": transient + 6.0 * jitter / np.sqrt(NCO_READS),
        "transient_hz": transient,
        "jitter_hz": jitter,
        "nco_reads": NCO_READS,
        "update_clocks": period_clocks,
        "lock_settle_updates": LOCK_SETTLE_UPDATES,
        "acq_tolerance_bins": 0.5,
        "states": ["IDLE", "SEARCH", "VERIFY", "FLL", "PLL"],
        "poll_gap": 20_000,
        # lock held over ten loop updates
        "lock_polls": max(3, 10 * period_clocks // 20_000),
        "lock_clocks": 8_000_000,
    }


def write_main_stimulus(name, seed, out):
    """Register script, ADC file and expectations of one main-path test."""
    scenario = SCENARIOS[name]
    out = Path(out)
    values = main_settings(scenario)
    lines = []
    for register, value in values.items():
        lines.append(f"W {regs.addr(register):03x} {value & FULL:08x} f")
    lines.append(f"R {regs.addr('SHADOW_CHECK'):03x} 00000000 ffffffff")
    lines.append(f"W {regs.addr('COMMIT'):03x} 00000001 f")
    (out / "setup.txt").write_text("\n".join(lines) + "\n", encoding="ascii")
    adc_file(out / "adc.txt", scenario, seed)
    expected = expectations(scenario)
    with open(out / "expect.txt", "w", encoding="ascii") as handle:
        keys = ("nominal", "search_rate", "settle", "poll_gap", "lock_polls", "lock_clocks",
                "nco_reads", "update_clocks", "lock_settle_updates")
        for key in keys:
            handle.write(f"{key} {int(expected[key])}\n")
    (out / "expect.json").write_text(json.dumps(expected, indent=1), encoding="ascii")


# Record and sequencer scenarios

SECONDS_CLOCKS = 600_000_000
# The cosine table peaks at 2^18 - 6, the CIC gain word is rounded, and the
# pass-through FIR tap is 1 - 2^-17. Each is below 0.0002 dB.
CHAIN_GAIN = ((2**18 - 6) / 2**18) * (0x39EAB * RATIO**5 * 2**18 / 2**67) * (0x1FFFF / 2**17)

RECORD_SCENARIOS = {
    # channel 1 35 dB down, channel 2 inactive, channel 3 3 dB up
    "rec_lock_meas": {
        "grid_steps": 43, "cn0": 95.0, "amplitude": 0.4, "search_rate_hz_s": 0.0,
        "channels": [(-35.0, 40.0), (-6.0, -120.0), (3.0, 175.0)], "active": 0xB,
        "meas_records": 5,
    },
    # crosspolar 10 dB above copolar
    "rec_crosspolar": {
        "grid_steps": 43, "cn0": 95.0, "amplitude": 0.09, "search_rate_hz_s": 0.0,
        "channels": [(10.0, 150.0), (-35.0, -75.0), (-20.0, 90.0)], "active": 0xF,
        "meas_records": 5,
    },
    "seq_enable_states": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "seq_commit_pll": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "seq_holdover": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
}

# Transitions the model expects, as (from, to) state codes
_S = regs.STATES
_LOCK_PATH = [(_S["IDLE"], _S["SEARCH"]), (_S["SEARCH"], _S["VERIFY"]),
              (_S["VERIFY"], _S["FLL"]), (_S["FLL"], _S["PLL"])]
TRANSITIONS = {
    "rec_lock_meas": _LOCK_PATH,
    "rec_crosspolar": _LOCK_PATH,
    # ENABLE cleared in SEARCH, VERIFY, FLL and PLL in turn
    "seq_enable_states": (
        [(0, 1), (1, 0)] + [(0, 1), (1, 2), (2, 0)] + [(0, 1), (1, 2), (2, 3), (3, 0)]
        + _LOCK_PATH + [(4, 0)]
    ),
    # restart commit in PLL, then a new search that locks again
    "seq_commit_pll": _LOCK_PATH + [(4, 1)] + _LOCK_PATH[1:],
    # The fade starts just after a C/N0 interval ends. The lock detector
    # drops within a few updates, long before the first faded interval ends,
    # so PLL returns to FLL first and the loss then moves it to HOLDOVER.
    "seq_holdover": _LOCK_PATH + [(4, 3), (3, 5), (5, 3), (3, 4)],
    "main_lock_centre": _LOCK_PATH,
    "main_lock_sweep": _LOCK_PATH,
}

# C/N0 and holdover settings for a fade within the time of a top-level run
HOLD_SUB_LOG2 = 4
HOLD_INTERVAL_LOG2 = 10


def scenario_amplitude(scenario):
    if "amplitude" in scenario:
        return scenario["amplitude"]
    return carrier_amplitude(scenario["cn0"])


def scenario_sigma(scenario):
    if "amplitude" in scenario:
        return signals.cn0_sigma(scenario["cn0"], scenario["amplitude"])
    return NOISE_SIGMA


def record_settings(name, scenario):
    values = main_settings(scenario)
    if "active" in scenario:
        values["MEAS_ACTIVE"] = regs.pack("MEAS_ACTIVE", ACTIVE=scenario["active"])
    if name == "seq_holdover":
        bw = 10.0 * np.log10(LOOP_RATE / 2 ** (HOLD_SUB_LOG2 + 1))
        values["CN0_CFG"] = regs.pack("CN0_CFG", SUB_LOG2=HOLD_SUB_LOG2,
                                      INTERVAL_LOG2=HOLD_INTERVAL_LOG2, BW_DB=q88(bw))
        values["HOLD_COUNT"] = regs.pack("HOLD_COUNT", LOSS_COUNT=1, RECOVERY_COUNT=1, TIMEOUT=64)
    return values


def expected_power_db(scenario):
    """Channel-0 power against a full-scale complex loop sample.

    A real tone of amplitude a (of ADC full scale) reaches the loop at
    a 2^13 codes x 2^4 (mixer) x 2^6 (front end) / 2 (one sideband), and full
    scale is 2^23.
    """
    return 20.0 * np.log10(scenario_amplitude(scenario) * 2**22 * CHAIN_GAIN / 2**23)


def record_adc_file(path, scenario, seed, carrier=True):
    """Channel 0 carrier and noise, channels 1 to 3 the carrier alone at set gains and phases."""
    rng = signals.rng(seed)
    n = FILE_SAMPLES if carrier else 1 << 16
    a0 = scenario_amplitude(scenario) if carrier else 0.0
    phase = rng.uniform(0, 2 * np.pi)
    sigma = scenario_sigma(scenario)
    channels = [signals.tone(n, carrier_hz(scenario), a0, phase=phase)
                + signals.gaussian_noise(n, sigma, rng)]
    for gain_db, phase_deg in scenario.get("channels", [(-6.0, 0.0)] * 3):
        channels.append(signals.tone(n, carrier_hz(scenario), a0 * 10 ** (gain_db / 20.0),
                                     phase=phase + np.radians(phase_deg)))
    words = np.stack([signals.adc_words(c) for c in channels], axis=1)
    np.savetxt(path, words, fmt="%04x")


def write_record_stimulus(name, seed, out):
    """Register script, ADC files and expectations of one record or sequencer test."""
    scenario = RECORD_SCENARIOS[name]
    out = Path(out)
    values = record_settings(name, scenario)
    lines = [f"W {regs.addr(r):03x} {v & FULL:08x} f" for r, v in values.items()]
    lines.append(f"R {regs.addr('SHADOW_CHECK'):03x} 00000000 ffffffff")
    lines.append(f"W {regs.addr('COMMIT'):03x} 00000001 f")
    (out / "setup.txt").write_text("\n".join(lines) + "\n", encoding="ascii")
    record_adc_file(out / "adc.txt", scenario, seed)
    if name == "seq_holdover":
        record_adc_file(out / "fade.txt", scenario, seed + 1, carrier=False)

    expected = expectations(scenario)
    decim = RATIO * 2 * (1 << HB_COUNT) * FIR_DECIM
    dump = regs.unpack("MEAS_DUMP", values.get("MEAS_DUMP", regs.BY_NAME["MEAS_DUMP"].reset))
    dump = max(dump["DUMP_LENGTH"], 1)
    lock_word = regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.8), UNLOCK_THRESH=q15(0.6))
    expected.update({
        "transitions": TRANSITIONS[name],
        "dump_length": dump,
        "meas_spacing_ticks": dump * decim,
        "meas_clocks": scenario.get("meas_records", 1) * dump * decim + dump * decim // 2,
        "meas_records": scenario.get("meas_records", 0),
        "power_db": expected_power_db(scenario),
        "power_tolerance_db": 0.02,
        "rel_tolerance_db": 0.05,
        "rel_tolerance_deg": 0.3,
        "active": scenario.get("active", 0xF),
        "channels": scenario.get("channels", []),
        "interval_clocks": decim << HOLD_INTERVAL_LOG2,
        "lock_word_new": lock_word,
        "lock_thresh_new": lock_word & 0xFFFF,
        "hold_freq_tolerance_hz": 20.0,
        "hold_rate_tolerance_hz_s": 500.0,
        "lock_clocks": 9_000_000,
    })
    with open(out / "expect.txt", "w", encoding="ascii") as handle:
        keys = ("nominal", "search_rate", "settle", "poll_gap", "lock_polls", "lock_clocks",
                "nco_reads", "update_clocks", "lock_settle_updates", "meas_clocks",
                "interval_clocks", "lock_word_new", "lock_thresh_new", "carrier_freq")
        for key in keys:
            handle.write(f"{key} {int(expected[key])}\n")
    (out / "expect.json").write_text(json.dumps(expected, indent=1), encoding="ascii")
