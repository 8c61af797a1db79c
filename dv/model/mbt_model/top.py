"""Transaction-level expectations for top-level runs."""

import json
from pathlib import Path

import numpy as np

from . import nco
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
    line = regs.unpack("ACQ_LINE", values["ACQ_LINE"])
    conv = regs.unpack("TRK_FLL_CONV", values["TRK_FLL_CONV"])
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
        "line_ratio": line["LINE_RATIO"],
        "guard_gap": line["GUARD_GAP"],
        "guard_bins": line["GUARD_BINS"],
        "meas_active": (values["MEAS_ACTIVE"] & 0xF) | 1,
        "dump_length": values["MEAS_DUMP"] & 0xFFFFF,
        "lock_thresh": values["TRK_LOCK"] & 0xFFFF,
        "pll_c2": values["TRK_PLL_C2"] & FULL,
        "pll_c3": values["TRK_PLL_C3"] & FULL,
        "fll_conv_thresh": conv["FLL_CONV_THRESH"],
        "fll_conv_dwell": conv["FLL_CONV_DWELL"],
        "fll_avg_shift": regs.unpack("TRK_SUM", values["TRK_SUM"])["FLL_AVG_SHIFT"],
        "lock_dwell": regs.unpack("SEQ_PLL", values["SEQ_PLL"])["LOCK_DWELL"],
    }


def host_load(values):
    """NCO frequency, rate and CLAMP_HIT after a COMMIT of this set accepted in IDLE.

    The host write is clamped with the limits of the same COMMIT. A frequency
    that then lies inside the NCO's own trip points stays where it was loaded.
    """
    lo = regs.wide(values, "FE_FMIN_LO", "FE_FMIN_HI")
    hi = regs.wide(values, "FE_FMAX_LO", "FE_FMAX_HI")
    write = nco.NcoWrite(nco.LOAD, True, True,
                         regs.wide(values, "SEQ_NOMINAL_LO", "SEQ_NOMINAL_HI") & nco.FREQ_MASK,
                         values["SEQ_NOMINAL_RATE"] & nco.RATE_MASK)
    write, clamped = nco.steering_load(write, lo, hi)
    side, trip_value = nco.clamp_trip(write.freq, lo, hi)
    if side is not None:
        return trip_value, 0, True
    return write.freq, write.rate, clamped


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

FILE_SAMPLES = 1 << 20  # noise file of 1.75 ms, played in scrambled passes
HEX_DIGITS = np.frombuffer(b"0123456789abcdef", np.uint8)
GRID_HZ = FS / FILE_SAMPLES
NOISE_SIGMA = 0.18  # of full scale, 4.5 sigma stays inside the ADC range
AGC_TARGET = 31.0
SUM_LOG2 = 6
FLL_BN = 500.0  # Bn T of 0.032 with 64-sample sums
PLL_BN = 500.0
FLL_CONV_HZ = 60.0
# updates waited in lock before the NCO is read, about two PLL time constants
LOCK_SETTLE_UPDATES = 48
# Two time constants of the FLL average (FLL_AVG_SHIFT = 4), the least that COMMIT accepts
MAIN_CONV_DWELL = 32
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
    # the line test and the averaging of the recommended 1 MSPS settings
    "main_line_test": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "line": True},
}

# Recommended 1 MSPS line test of the acquisition page: GAP 1, G 3, ratio 1.25, 8 spectra
LINE_GAP = 1
LINE_GUARD = 3
LINE_RATIO = 0x0140
LINE_SPECTRA = 8


def carrier_hz(scenario):
    if "offset_hz" in scenario:
        return IF_HZ + search_edge_hz(scenario.get("span", 2)) + scenario["offset_hz"]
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
    if scenario.get("line"):
        values["ACQ_LINE"] = regs.pack("ACQ_LINE", LINE_RATIO=LINE_RATIO, GUARD_GAP=LINE_GAP,
                                       GUARD_BINS=LINE_GUARD)
        values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=2, NARROW_STEPS=1,
                                       N_SPECTRA_M1=LINE_SPECTRA - 1)
    if "span" in scenario:
        values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=scenario["span"], NARROW_STEPS=1)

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
    values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=threshold,
                                       FLL_CONV_DWELL=MAIN_CONV_DWELL)
    values["TRK_LOCK"] = regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.85), UNLOCK_THRESH=q15(0.6))

    # AGC starts at the gain that puts this carrier on the target
    amplitude = scenario_amplitude(scenario) * (1 << 22)
    power = np.log2(amplitude * amplitude)
    values["AGC_TARGET"] = regs.pack("AGC_TARGET", TARGET=q88(AGC_TARGET), LOOP_SHIFT=2)
    values["AGC_GAIN_CFG"] = regs.pack(
        "AGC_GAIN_CFG", GAIN_INIT=q88((AGC_TARGET - power) / 2.0), GAIN_MAX=q88(8.0)
    )
    return values


def written_frequency_jitter(cn0_dbhz, c1=None):
    """RMS of the frequency that the PLL writes in lock, in Hz.

    The proportional term carries the phase noise of one sum, of variance
    1 / (2 SNR) rad^2 with SNR = C/N0 T. The loop's own phase error (Bn over
    C/N0) and the frequency state move far less and are left out.
    """
    period = (1 << SUM_LOG2) / LOOP_RATE
    if c1 is None:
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


def write_words(path, words):
    """ADC sets, one a line, as np.savetxt(path, words, fmt="%04x") writes them.

    Written from one byte array, because savetxt takes seconds for the noise file.
    """
    words = np.asarray(words, dtype=np.int64)
    if words.ndim != 2 or words.min() < 0 or words.max() > 0xFFFF:
        raise ValueError("ADC words must be a 2-D array of 16-bit values")
    nibbles = (words[..., None] >> np.array([12, 8, 4, 0])) & 0xF
    text = np.empty(words.shape + (5,), np.uint8)
    text[..., :4] = HEX_DIGITS[nibbles]
    text[..., 4] = ord(" ")
    text[:, -1, 4] = ord("\n")
    Path(path).write_bytes(text.tobytes())


def adc_file(path, scenario, seed):
    """Noise on every channel, for the carrier of carrier_keys that the ADC model adds.

    Channel 0 carries the carrier and channels 1 to 3 the carrier 6 dB down.
    Returns the carrier's start phase.
    """
    rng = signals.rng(seed)
    phase = rng.uniform(0, 2 * np.pi)
    channels = [signals.gaussian_noise(FILE_SAMPLES, NOISE_SIGMA, rng) for _ in range(4)]
    words = np.stack([signals.adc_words(c) for c in channels], axis=1)
    write_words(path, words)
    return phase


def carrier_keys(scenario, phase=0.0, channels=None):
    """Carrier of the ADC model: frequency, ramp, and each channel's level and phase.

    ``channels`` gives channels 1 to 3 as (gain dB, phase degrees) against
    channel 0, whose phase at the first sample is ``phase``.
    """
    amplitude = scenario_amplitude(scenario)
    if channels is None:
        channels = scenario.get("channels", [(-6.0, 0.0)] * 3)
    levels = [(0.0, 0.0)] + list(channels)
    keys = {
        "carrier_uhz": int(round(carrier_hz(scenario) * 1e6)),
        "carrier_rate_mhz_s": int(round(scenario.get("ramp_hz_s", 0.0) * 1e3)),
        "start_level_ppm": 0 if scenario.get("dark") else 1_000_000,
    }
    for c, (gain_db, phase_deg) in enumerate(levels):
        keys[f"amp{c}_ppb"] = int(round(amplitude * 10 ** (gain_db / 20.0) * 1e9))
        keys[f"phase{c}_urad"] = int(round((phase + np.radians(phase_deg)) * 1e6))
    for c, flag in enumerate(scenario.get("fades", [1, 1, 1, 1])):
        keys[f"fade{c}"] = flag
    return keys


HALF_DB = 20.0 * np.log10(0.5)


def expectations(scenario):
    """Numbers for the testbench and the checker."""
    period_clocks = int(FS / LOOP_RATE) << SUM_LOG2
    nominal = hz_to_freq(IF_HZ)
    wide_c1 = wide_loop()["c"][0] if scenario.get("wide") else None
    jitter = written_frequency_jitter(scenario["cn0"], wide_c1)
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
        # eight spectra a step take eight times as long
        "lock_clocks": 14_000_000 if scenario.get("line") else 8_000_000,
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
    phase = adc_file(out / "adc.txt", scenario, seed)
    expected = expectations(scenario)
    carrier = carrier_keys(scenario, phase, [(HALF_DB, 0.0)] * 3)
    expected.update(carrier)
    with open(out / "expect.txt", "w", encoding="ascii") as handle:
        keys = ("nominal", "search_rate", "settle", "poll_gap", "lock_polls", "lock_clocks",
                "nco_reads", "update_clocks", "lock_settle_updates") + tuple(carrier)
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
        # The dwell covers the loop's transient after the handover, so that
        # the qualified intervals hold the carrier and not the pull-in.
        values["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=settled_dwell())
    return values


def held_rate_bound(pll_bn, cn0_dbhz, interval_s, alpha, beta, seed_rate_error=0.0):
    """Held-rate error bound of the holdover page, in Hz/s.

    |r_out - rho| <= |r1 - rho| + 4 (G sz / Ti + sr) + 0.0195, where sz is
    the error of an interval's mean frequency for a PLL with this noise
    bandwidth and G the largest |A^n[1,0]| of the tracker.
    """
    phase_rms = np.sqrt(pll_bn / 10 ** (cn0_dbhz / 10.0))
    sz = np.sqrt(2.0) * phase_rms / (2.0 * np.pi * interval_s)
    denominator = alpha * (4.0 - 2.0 * alpha - beta)
    sr = sz * np.sqrt(2.0 * beta**2 / interval_s**2 / denominator)
    a = np.array([[1.0 - alpha, 1.0 - alpha], [-beta, 1.0 - beta]])
    power = np.eye(2)
    largest = 0.0
    for _ in range(2000):
        largest = max(largest, abs(power[1, 0]))
        power = a @ power
    return abs(seed_rate_error) + 4.0 * (largest * sz / interval_s + sr) + 0.0195


def expected_power_db(scenario):
    """Channel-0 power against a full-scale complex loop sample.

    A real tone of amplitude a (of ADC full scale) reaches the loop at
    a 2^13 codes x 2^4 (mixer) x 2^6 (front end) / 2 (one sideband), and full
    scale is 2^23.
    """
    return 20.0 * np.log10(scenario_amplitude(scenario) * 2**22 * CHAIN_GAIN / 2**23)


def record_adc_file(path, scenario, seed):
    """Noise on channel 0 and none on channels 1 to 3, whose carrier the ADC model adds alone.

    Returns the carrier's start phase.
    """
    rng = signals.rng(seed)
    phase = rng.uniform(0, 2 * np.pi)
    sigma = scenario_sigma(scenario)
    words = np.zeros((FILE_SAMPLES, 4), np.uint16)
    words[:, 0] = signals.adc_words(signals.gaussian_noise(FILE_SAMPLES, sigma, rng))
    write_words(path, words)
    return phase


def write_record_stimulus(name, seed, out):
    """Register script, ADC files and expectations of one record or sequencer test."""
    scenario = RECORD_SCENARIOS[name]
    out = Path(out)
    values = record_settings(name, scenario)
    lines = [f"W {regs.addr(r):03x} {v & FULL:08x} f" for r, v in values.items()]
    lines.append(f"R {regs.addr('SHADOW_CHECK'):03x} 00000000 ffffffff")
    lines.append(f"W {regs.addr('COMMIT'):03x} 00000001 f")
    (out / "setup.txt").write_text("\n".join(lines) + "\n", encoding="ascii")
    phase = record_adc_file(out / "adc.txt", scenario, seed)

    expected = expectations(scenario)
    carrier = carrier_keys(scenario, phase)
    expected.update(carrier)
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
        # the test's limit, or the holdover page's bound where that is tighter
        "hold_rate_tolerance_hz_s": min(500.0, held_rate_bound(
            PLL_BN, scenario["cn0"], (decim << HOLD_INTERVAL_LOG2) / FS, 2.0**-2, 2.0**-5)),
        "hold_rate_bound_hz_s": held_rate_bound(
            PLL_BN, scenario["cn0"], (decim << HOLD_INTERVAL_LOG2) / FS, 2.0**-2, 2.0**-5),
        "lock_clocks": 9_000_000,
    })
    with open(out / "expect.txt", "w", encoding="ascii") as handle:
        keys = ("nominal", "search_rate", "settle", "poll_gap", "lock_polls", "lock_clocks",
                "nco_reads", "update_clocks", "lock_settle_updates", "meas_clocks",
                "interval_clocks", "lock_word_new", "lock_thresh_new", "carrier_freq") + tuple(carrier)
        for key in keys:
            handle.write(f"{key} {int(expected[key])}\n")
        if name == "seq_holdover":
            # the handover and the dwell, then two intervals under the lock
            dwell = HANDOVER + settled_dwell()
            qualify = dwell * expected["update_clocks"] + 2 * expected["interval_clocks"]
            handle.write(f"qualify_clocks {qualify}\n")
    (out / "expect.json").write_text(json.dumps(expected, indent=1), encoding="ascii")


# Sequencer scenarios
#
# Each one starts from the main-path settings and changes a few registers.
# The expectations are written as integers to expect.txt for the testbench
# and whole to expect.json for the checker.

SEQ_SCENARIOS = {
    "seq_verify_timeout": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "reset_first_commit": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "reset_first_enable": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    # fades at the ADC, with the carrier made by the ADC model
    "seq_reacquire": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "synth": True,
                      "timeout": 2, "settled_dwell": True},
    # the fastest settings: wide loop, shortest FLL dwell, one narrow sweep of one step
    "seq_reacq_search": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                         "timeout": 2, "wide": True, "fast": True, "reacq_limit": 1,
                         "narrow_steps": 0},
    "seq_enable_holdover": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                            "timeout": 8, "wide": True, "estimate": "fade"},
    "seq_enable_reacquire": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                             "timeout": 2, "wide": True, "estimate": "fade"},
    "seq_drift_beyond": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                         "timeout": 8, "wide": True, "estimate": "fade"},
    "seq_low_search": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                       "timeout": 8, "dark": True, "wide": True, "estimate": "locked"},
    # third-order loop on a 50 kHz/s ramp, which steps to 20 kHz/s in the handover.
    # At 80 dB-Hz the rate noise of the 500 Hz loop is 45 Hz/s RMS, against 300 allowed.
    "seq_third_order": {"grid_steps": 43, "cn0": 80.0, "search_rate_hz_s": 0.0, "synth": True,
                        "ramp_hz_s": 50e3, "third": True},
    # 200 kHz/s ramp from 3.6 kHz below the edge of the wide search to FMAX,
    # 0.4 kHz above it. The start sits a whole number of bins below the
    # earlier 1.6 kHz, which keeps the line in the same place within its bin.
    "seq_ramp_limit": {"offset_hz": -1600.0 - 2 * BIN_HZ, "cn0": 80.0, "search_rate_hz_s": 0.0,
                       "synth": True, "ramp_hz_s": 200e3, "third": True, "span": 0, "handover": 0},
    # every ADC word zero until the carrier and the noise come on together
    "acq_silent": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "synth": True,
                   "silent": True, "dark": True, "span": 1},
    # COMMIT in the clock of a loop update, and of a measurement result
    "seq_commit_update": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "seq_commit_restart_update": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0},
    "seq_commit_dump": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "quiet": True},
    # channel 1 30 dB above the faded channel 0, channel 2 a copy of channel 0,
    # channel 3 20 dB below it
    "agc_headroom": {"grid_steps": 43.5, "cn0": 70.0, "search_rate_hz_s": 0.0, "synth": True,
                     "channels": [(-5.0, 150.0), (0.0, 0.0), (-20.0, -60.0)], "fades": [1, 0, 1, 1],
                     "copy": 2, "low_cn0": 35.0},
}

SEQ_TRANSITIONS = {
    # two visits that time out at once, two after 1,024 loop samples, then a line verified
    "seq_verify_timeout": [(0, 1)] + [(1, 2), (2, 1)] * 2 + [(1, 2), (2, 3), (3, 0)],
    # The fade starts just after a C/N0 result. The lock detector falls
    # within a few updates, before the next result, so PLL returns to FLL
    # and the loss of that result then moves it to HOLDOVER.
    "seq_reacquire": _LOCK_PATH + [(4, 3), (3, 5), (5, 6), (6, 2), (2, 3), (3, 4)],
    "seq_reacq_search": _LOCK_PATH + [(4, 3), (3, 5), (5, 6), (6, 1), (1, 2), (2, 3), (3, 4)],
    "seq_enable_holdover": _LOCK_PATH + [(4, 3), (3, 5), (5, 0)],
    "seq_enable_reacquire": _LOCK_PATH + [(4, 3), (3, 5), (5, 6), (6, 0)],
    "seq_drift_beyond": _LOCK_PATH + [(4, 3), (3, 5), (5, 3), (3, 4)],
    "seq_low_search": _LOCK_PATH,
    "acq_silent": _LOCK_PATH,
    "seq_third_order": _LOCK_PATH,
    # ENABLE is cleared at the limit, in PLL or after a return to FLL
    "seq_ramp_limit": _LOCK_PATH,
    "agc_headroom": _LOCK_PATH,
    "seq_commit_update": _LOCK_PATH + [(4, 0)],
    # restart commits a few updates into FLL, before it can converge
    "seq_commit_restart_update": _LOCK_PATH[:3] + [(3, 1)] + _LOCK_PATH[1:3] + [(3, 1), (1, 0)],
    "seq_commit_dump": [],
}

# Loop update (sum_o.valid) to the loop's NCO write (TRACK_LATENCY less
# SUM_LATENCY), and on through the steering and the NCO to its status
LOOP_WRITE_CLOCKS = 56 - 2
STEER_LATENCY = 2
NCO_STATUS_LATENCY = 5
WRITE_CLOCKS = LOOP_WRITE_CLOCKS + STEER_LATENCY + NCO_STATUS_LATENCY
RESULT_LATENCY = 44
# A restart commit's flush pulse follows the access clock, and the sequencer
# changes state on the edge after it
RESTART_STATE_CLOCKS = 2
PREFIX_ONLY = ("seq_ramp_limit",)

THIRD_PLL_BN = 500.0
THIRD_FLL_BN = 500.0
# Two time constants of the FLL average (FLL_AVG_SHIFT = 4), so that the
# FLL hands over a rate that has settled as well as a frequency
THIRD_CONV_DWELL = 32
# Loop delay of the main-path design
THIRD_TAU = 50e-6
RATE_STEP_HZ_S = 20e3
RATE_STEP_UPDATES = 8
# Part of the rate tolerance left to the transient, the rest is for noise
RATE_SETTLE_HZ_S = 100.0
RATE_WINDOW_UPDATES = 16
NARROW_PLL_BN = 20.0
NARROW_SUM_LOG2 = 10
SEARCH_EDGE_MARGIN_HZ = 400.0
CLAMP_MARGIN_HZ = 150.0
CLAMP_TRIP_UNITS = 1 << 36
CLAMP_LOAD_UNITS = 1 << 37


def search_edge_hz(span_steps=0):
    """Highest carrier offset that the wide search can place a window on."""
    return (span_steps * STEP_BINS + INBAND_HI - WINDOW_HALF - 512 + 0.5) * BIN_HZ


def loop_words(order, pll_bn, fll_bn, sum_log2):
    """PLL and FLL coefficient words from the loop-design relations."""
    from . import loop_design as ld
    period = (1 << sum_log2) / LOOP_RATE
    c1, c2, c3 = ld.pll_coefficients(ld.analog_wn(pll_bn, order), period, order)
    cf1, cf2 = ld.fll_coefficients(ld.analog_wn(fll_bn, 2))
    return {
        "TRK_PLL_C1": ld.encode(c1, ld.FREQ_UNIT),
        "TRK_PLL_C2": ld.encode(c2, ld.FREQ_UNIT),
        "TRK_PLL_C3": ld.encode(c3, ld.RATE_UNIT) if order == 3 else 0,
        "TRK_FLL_C1": ld.encode(cf1, ld.FREQ_UNIT),
        "TRK_FLL_C2": ld.encode(cf2, ld.RATE_UNIT),
    }


def third_order_loop():
    """Coefficients and closed loop of the third-order PLL that loop_words encodes."""
    from . import loop_design as ld
    period = (1 << SUM_LOG2) / LOOP_RATE
    c = ld.pll_coefficients(ld.analog_wn(THIRD_PLL_BN, 3), period, 3)
    return c, period, ld.closed_loop(c, period, THIRD_TAU)


def third_order_settle_updates():
    """Updates after the handover until a rate error has decayed to RATE_SETTLE_HZ_S.

    The starting error is the largest rate step the loop takes without a
    slip (peak 0.336 dr / wn^2 within 0.22 turn, tracking page), and it
    decays with the slowest closed-loop pole.
    """
    from . import loop_design as ld
    _, period, (_, den) = third_order_loop()
    wn = ld.analog_wn(THIRD_PLL_BN, 3)
    largest_step = 0.22 * wn * wn / 0.336
    poles = np.roots(np.trim_zeros(den, "b"))
    slowest = max(np.log(z).real for z in poles if abs(z) > 0)
    return int(np.ceil(np.log(largest_step / RATE_SETTLE_HZ_S) / -slowest))


def rate_noise_rms(cn0_dbhz):
    """RMS of the written rate in lock, in Hz/s, from the discriminator noise.

    The noise of one sum has the variance 1 / (2 C/N0 T) rad^2 and reaches
    the rate through (c3 / u) / (1 + G).
    """
    from . import loop_design as ld
    c, period, _ = third_order_loop()
    g = ld.open_loop(c, period, THIRD_TAU)
    num = c[2] * g.den
    den = np.convolve(ld.U, ld._add(g.den, g.num))
    while True:
        a, b = ld._deflate_unit_root(num), ld._deflate_unit_root(den)
        if a is None or b is None:
            break
        num, den = a, b
    h = ld.impulse_response(num / den[0], den / den[0])
    sigma = 1.0 / (2.0 * np.pi * np.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) * period))
    return float(sigma * np.sqrt(np.sum(h * h)))


def third_order_lock_in_hz():
    from . import loop_design as ld
    return ld.THIRD_ORDER_A * ld.analog_wn(THIRD_PLL_BN, 3) / (2.0 * np.pi)


# Holdover settings for fades within a top-level run: 1.024 ms C/N0
# intervals and one interval to declare loss or recovery. The lock dwell is
# the shortest that COMMIT accepts for the loop in use.
# With 32 sub-block pairs an interval of noise alone reads up to about
# 40 dB-Hz (f_loop / 2^(b+1) = 45 dB-Hz times a spread of 0.35), so the
# reset thresholds of 30 and 33 dB-Hz would see loss and recovery in noise.
# The thresholds sit 10 dB above that and 20 dB below the 70 dB-Hz carrier.
HOLD_LOSS_DBHZ = 50.0
HOLD_REACQ_LIMIT = 2
HOLD_NARROW_STEPS = 1
DRIFT_RATE_HZ_S = 1.0e6
DRIFT_CLOCKS = 600_000
DARK_INTERVALS = 3


def holdover_settings(values, timeout):
    bw = 10.0 * np.log10(LOOP_RATE / 2 ** (HOLD_SUB_LOG2 + 1))
    values["CN0_CFG"] = regs.pack("CN0_CFG", SUB_LOG2=HOLD_SUB_LOG2,
                                  INTERVAL_LOG2=HOLD_INTERVAL_LOG2, BW_DB=q88(bw))
    values["HOLD_COUNT"] = regs.pack("HOLD_COUNT", LOSS_COUNT=1, RECOVERY_COUNT=1, TIMEOUT=timeout)
    values["HOLD_THRESH"] = regs.pack("HOLD_THRESH", LOSS_THRESH=q88(HOLD_LOSS_DBHZ),
                                      RECOVERY_THRESH=q88(HOLD_LOSS_DBHZ + 3.0))
    values["HOLD_QUALIFY"] = regs.pack("HOLD_QUALIFY", QUALIFY_THRESH=q88(HOLD_LOSS_DBHZ + 5.0))
    values["SEQ_RECOVERY"] = regs.pack("SEQ_RECOVERY", REACQ_LIMIT=HOLD_REACQ_LIMIT)
    values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=2, NARROW_STEPS=HOLD_NARROW_STEPS)
    return values


# Wide second-order PLL for the holdover tests. Bn T is 0.067 with 64-sample
# sums, inside the 0.07 of the tracking page for a loop delay under T, so
# that the shortest lock dwell COMMIT accepts is 64 updates (2.5 million
# clocks) and still covers four time constants of the slowest mode.
WIDE_PLL_BN = 1050.0
FAST_AVG_SHIFT = 2


def wide_loop():
    from . import loop_design as ld
    period = (1 << SUM_LOG2) / LOOP_RATE
    return ld.design(WIDE_PLL_BN, period, THIRD_TAU, 2)


def wide_settings(values):
    """PLL words of the wide loop and the shortest lock dwell that COMMIT accepts."""
    from . import loop_design as ld
    design = wide_loop()
    c = design["c"]
    values["TRK_PLL_C1"] = ld.encode(c[0], ld.FREQ_UNIT)
    values["TRK_PLL_C2"] = ld.encode(c[1], ld.FREQ_UNIT)
    values["TRK_PLL_C3"] = 0
    trial = regs.reset_values()
    trial.update(values)
    dwell = regs.shortest_lock_dwell(trial)
    num, den = ld.closed_loop(c, design["period"], THIRD_TAU)
    slowest = np.max(np.abs(np.roots(np.trim_zeros(den, "b"))))
    if dwell < 4.0 / -np.log(slowest):
        raise ValueError("the shortest legal dwell is under four time constants")
    values["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=dwell)
    return values


def scenario_dwell(name, scenario):
    word = seq_settings(name, scenario).get("SEQ_PLL", regs.BY_NAME["SEQ_PLL"].reset)
    return regs.unpack("SEQ_PLL", word)["LOCK_DWELL"]


def synth_expectations(scenario, expected):
    """Carrier of the ADC model: channel 0, and channels 1 to 3 6 dB down."""
    expected.update(carrier_keys(scenario))


AGC_SETTLE_UPDATES = 12
AGC_FLAG_RECORDS = 4
AGC_TRIALS = 20_000


def agc_gain_runs(scenario, lock_updates, narrow_updates, updates, trials=AGC_TRIALS, seed=2718):
    """AGC gain at the read before the fade, and its rise over the updates after it.

    Each trial runs the AGC loop of the tracking page from the load of
    GAIN_INIT, first on the 2^SUM_LOG2 sums of the lock (lock_updates), then
    on the 1 ms sums of the narrow loop (narrow_updates), where the gain is
    read, and then for `updates` 1 ms sums from the fade on. The carrier is
    at the chain's gain and the noise is that of the file, whose level the
    fade leaves alone. Half of the trials apply a new gain one sum late,
    which the tracking page allows. The fade falls at a uniform point of a
    sum, so the first sum after it mixes both levels. The detector is log2 in
    floating point rounded to Q8.8, within 5e-5 of mbt_log2, and the sample
    rounding of the gain is left out.
    """
    from . import track
    rng = np.random.default_rng(seed)
    high = scenario_amplitude(scenario) * 2**22 * CHAIN_GAIN
    low = high * 10 ** (-(scenario["cn0"] - scenario["low_cn0"]) / 20.0)
    sample_sigma = high / np.sqrt(2.0 * 10 ** (scenario["cn0"] / 10.0) / LOOP_RATE)
    table = np.array(track.EXP_TABLE, dtype=np.float64)
    config = regs.unpack("AGC_GAIN_CFG", main_settings(scenario)["AGC_GAIN_CFG"])
    limit_low, limit_high = -24 * 256, regs.to_signed(config["GAIN_MAX"], 16)
    late = np.arange(trials) % 2 == 1

    def detect(amplitude, gain, k):
        length = 1 << k
        sigma = np.sqrt(length) * sample_sigma
        linear = table[gain & 255] * 2.0 ** ((gain >> 8) - 17)
        re = (length * amplitude + rng.normal(0.0, sigma, trials)) * linear
        im = rng.normal(0.0, sigma, trials) * linear
        power = np.rint(256.0 * np.log2(re * re + im * im)).astype(np.int64)
        return power - 512 * k

    gain = np.full(trials, regs.to_signed(config["GAIN_INIT"], 16), dtype=np.int64)
    previous = gain.copy()

    def update(amplitude, k):
        nonlocal gain, previous
        power = detect(amplitude, np.where(late, previous, gain), k)
        previous = gain
        gain = np.clip(gain + ((q88(AGC_TARGET) - power) >> 3), limit_low, limit_high)

    for _ in range(lock_updates):
        update(high, SUM_LOG2)
    for _ in range(narrow_updates):
        update(high, NARROW_SUM_LOG2)
    start = gain.copy()
    before = rng.uniform(0.0, 1.0, trials)
    update(before * high + (1.0 - before) * low, NARROW_SUM_LOG2)
    for _ in range(updates - 1):
        update(low, NARROW_SUM_LOG2)
    return start, gain - start


def agc_expectations(scenario, expected):
    """Gain rise and statistics of the measurement records at the faded C/N0.

    The AGC levels the log2 power of each coherent sum, so in steady state the
    gain rises by half the fade in log2 units less a small noise term, and the
    noise of the file does not pull it back. The accepted range of each gain
    reading is the extremes of the model runs, widened by one standard
    deviation.

    The sum of N loop samples holds the carrier at C/N0 T against the noise,
    with T = N / f_loop, since the chain is flat over 1/T around DC. The mean
    of the linear channel-0 power over M records is then (1 + 1/snr) times
    the carrier's, with a variance of (2/snr + 1/snr^2) / M of it. The AGC
    gain cancels in every record, so records taken while it climbs count too.
    """
    low = scenario["low_cn0"]
    fade_db = scenario["cn0"] - low
    dump = regs.BY_NAME["MEAS_DUMP"].reset
    snr = 10 ** (low / 10.0) * dump / LOOP_RATE
    high_snr = 10 ** (scenario["cn0"] / 10.0) * dump / LOOP_RATE
    update_clocks = (1 << NARROW_SUM_LOG2) * int(FS / LOOP_RATE)
    settle_clocks = AGC_SETTLE_UPDATES * update_clocks
    flag_clocks = AGC_FLAG_RECORDS * dump * int(FS / LOOP_RATE)
    # the record that holds the fade is left out
    records = (settle_clocks + flag_clocks) // (dump * int(FS / LOOP_RATE)) - 2

    # AGC history before the read
    # The lock takes at least the FLL's convergence dwell and the lock polls
    # on 64-sample sums, far beyond the loop's memory, so the read does not
    # depend on how long the pull-in took. The sum running at the commit
    # keeps its length and ends first, so one 1 ms sum fewer than the wait
    # holds ends before the read.
    settings = main_settings(scenario)
    dwell = regs.unpack("TRK_FLL_CONV", settings["TRK_FLL_CONV"])["FLL_CONV_DWELL"]
    polled = (expected["lock_polls"] - 1) * expected["poll_gap"] // expected["update_clocks"]
    lock_updates = dwell + polled + 1
    pole = 1.0 - 2.0 ** -regs.unpack("AGC_TARGET", settings["AGC_TARGET"])["LOOP_SHIFT"]
    if pole**lock_updates > 1e-3:
        raise ValueError("the lock is too short for the AGC to forget GAIN_INIT")
    narrow_clocks = 2 * update_clocks
    narrow_updates = narrow_clocks // update_clocks - 1
    start, rise = agc_gain_runs(scenario, lock_updates, narrow_updates, AGC_SETTLE_UPDATES)
    faded = dict(scenario)
    faded["amplitude"] = scenario_amplitude(scenario) * 10 ** (-fade_db / 20.0)
    expected.update({
        "fade_level_ppm": int(round(1e6 * 10 ** (-fade_db / 20.0))),
        "narrow_clocks": narrow_clocks,
        "agc_settle_clocks": settle_clocks,
        "agc_settle_updates": AGC_SETTLE_UPDATES,
        "meas_clocks": flag_clocks,
        "meas_records_low": records,
        # a record interval plus the chain's delay of a few sets
        "fade_guard_clocks": (dump + 20) * int(FS / LOOP_RATE),
        "gain_start_lo": int(np.floor(start.min() - start.std())),
        "gain_start_hi": int(np.ceil(start.max() + start.std())),
        "gain_rise_lo": int(np.floor(rise.min() - rise.std())),
        "gain_rise_hi": int(np.ceil(rise.max() + rise.std())),
        "gain_rise_mean": float(rise.mean()),
        "low_power_db": expected_power_db(faded),
        "high_power_db": expected_power_db(scenario),
        # four standard deviations of one record at the full C/N0, and the noise bias
        "high_power_tolerance": 4.0 * np.sqrt(2.0 / high_snr) + 1.0 / high_snr,
        "sum_snr": snr,
        "power_mean_ratio": 1.0 + 1.0 / snr,
        "power_mean_tolerance": 4.0 * np.sqrt((2.0 / snr + 1.0 / snr**2) / records),
        "copy_channel": scenario["copy"],
        "cross_db": scenario["channels"][0][0] + fade_db,
        "cross_deg": scenario["channels"][0][1],
        "phase_tolerance_deg": np.degrees(4.0 / np.sqrt(2.0 * snr * records)),
    })


def narrow_script(path):
    """Live commit that narrows the PLL to 20 Hz with 1 ms sums and keeps lock declared."""
    words = loop_words(2, NARROW_PLL_BN, FLL_BN, NARROW_SUM_LOG2)
    lines = []
    values = {
        "TRK_SUM": regs.pack("TRK_SUM", FLL_SUM_LOG2=SUM_LOG2, PLL_SUM_LOG2=NARROW_SUM_LOG2,
                             LOCK_AVG_SHIFT=3, FLL_AVG_SHIFT=4),
        "TRK_PLL_C1": words["TRK_PLL_C1"],
        "TRK_PLL_C2": words["TRK_PLL_C2"],
        "TRK_LOCK": regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.85), UNLOCK_THRESH=0x8000),
    }
    for name, value in values.items():
        lines.append(f"W {regs.addr(name):03x} {value & FULL:08x} f")
    lines.append(f"R {regs.addr('SHADOW_CHECK'):03x} 00000000 ffffffff")
    lines.append(f"W {regs.addr('COMMIT'):03x} 00000001 f")
    Path(path).write_text("\n".join(lines) + "\n", encoding="ascii")


# Sweeps of silence before the carrier comes on, and the FFT's clocks a transform
SILENT_SWEEPS = 2
FFT_CLOCKS = 10_287


# Verification over four spectra outlasts a VERIFY_TIMEOUT of 1
VERIFY_SPECTRA = 4


def seq_settings(name, scenario):
    values = main_settings(scenario)
    if "timeout" in scenario:
        values = holdover_settings(values, scenario["timeout"])
    if scenario.get("wide"):
        values = wide_settings(values)
    if scenario.get("fast"):
        # the least FLL average and dwell that the FLL_DWELL check accepts
        trk = regs.unpack("TRK_SUM", values["TRK_SUM"])
        trk["FLL_AVG_SHIFT"] = FAST_AVG_SHIFT
        values["TRK_SUM"] = regs.pack("TRK_SUM", **trk)
        conv = regs.unpack("TRK_FLL_CONV", values["TRK_FLL_CONV"])
        values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=conv["FLL_CONV_THRESH"],
                                           FLL_CONV_DWELL=1 << (FAST_AVG_SHIFT + 1))
        values["SEQ_RECOVERY"] = regs.pack("SEQ_RECOVERY", REACQ_LIMIT=scenario["reacq_limit"])
        values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=2, NARROW_STEPS=scenario["narrow_steps"])
    if scenario.get("third"):
        values.update(loop_words(3, THIRD_PLL_BN, THIRD_FLL_BN, SUM_LOG2))
        values["TRK_SUM"] = regs.pack("TRK_SUM", FLL_SUM_LOG2=SUM_LOG2, PLL_SUM_LOG2=SUM_LOG2,
                                      PLL_THIRD_ORDER=1, LOCK_AVG_SHIFT=3, FLL_AVG_SHIFT=4)
        threshold = int(round(FLL_CONV_HZ * (1 << SUM_LOG2) / LOOP_RATE * 2**20))
        values["TRK_FLL_CONV"] = regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=threshold,
                                           FLL_CONV_DWELL=THIRD_CONV_DWELL)
        values["TRK_HANDOVER"] = scenario.get("handover", HANDOVER)
    if "span" in scenario:
        values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=scenario["span"], NARROW_STEPS=1)
    if name == "seq_ramp_limit":
        fmax = hz_to_freq(IF_HZ + search_edge_hz(0) + SEARCH_EDGE_MARGIN_HZ)
        fmin = hz_to_freq(IF_HZ - 1e6)
        values["FE_FMAX_LO"], values["FE_FMAX_HI"] = split64(fmax)
        values["FE_FMIN_LO"], values["FE_FMIN_HI"] = split64(fmin)
    if name == "seq_verify_timeout":
        values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=2, NARROW_STEPS=1,
                                       N_VERIFY_M1=VERIFY_SPECTRA - 1)
        values["SEQ_TIMEOUT"] = regs.pack("SEQ_TIMEOUT", VERIFY_TIMEOUT=0)
    return reacq_settings(scenario, values)


def seq_expectations(name, scenario):
    expected = expectations(scenario)
    expected["lock_clocks"] = 9_000_000
    if name in SEQ_TRANSITIONS:
        expected["transitions"] = SEQ_TRANSITIONS[name]
    if name == "seq_verify_timeout":
        expected["seq_timeout_1"] = regs.pack("SEQ_TIMEOUT", VERIFY_TIMEOUT=1)
        expected["verify_spectra"] = VERIFY_SPECTRA
        expected["seq_timeout_reset"] = regs.BY_NAME["SEQ_TIMEOUT"].reset
    if name == "reset_first_commit":
        expected["dec_cfg_legal"] = regs.pack("DEC_CFG", HB_COUNT=1, FIR_DECIM=2)
        expected["hb_legal"] = 1
    if scenario.get("synth"):
        synth_expectations(scenario, expected)
        interval = int(FS / LOOP_RATE) << HOLD_INTERVAL_LOG2
        update = expected["update_clocks"]
        dump = regs.BY_NAME["MEAS_DUMP"].reset * int(FS / LOOP_RATE)
        expected.update({
            "interval_clocks": interval,
            # the handover and the lock dwell, then two whole intervals under it
            "qualify_clocks": (HANDOVER + scenario_dwell(name, scenario)) * update + 2 * interval,
            "hold_clocks": (scenario.get("timeout", 8) + 3) * interval,
            "reacq_clocks": ((2 * scenario.get("narrow_steps", HOLD_NARROW_STEPS) + 1)
                             * scenario.get("reacq_limit", HOLD_REACQ_LIMIT) * 1200 * 600),
            "stop_watch_clocks": 200_000,
            "reacq_stop_clocks": 300_000,
            "drift_rate_hz_s": int(DRIFT_RATE_HZ_S),
            "drift_clocks": DRIFT_CLOCKS,
            "dark_clocks": DARK_INTERVALS * interval,
            "rejections_allowed": bool(scenario.get("dark")),
            "dump_clocks": dump,
            "hold_freq_tolerance_hz": 20.0,
            "lock_freq_tolerance_hz": FLL_CONV_HZ + 6.0 * expected["jitter_hz"],
        })
    if "estimate" in scenario:
        # second-order loop: the held rate starts from the seed, the search rate of 0
        interval_s = expected["interval_clocks"] / FS
        expected["estimate_label"] = scenario["estimate"]
        expected["hold_rate_bound_hz_s"] = held_rate_bound(WIDE_PLL_BN, scenario["cn0"], interval_s,
                                                           2.0**-2, 2.0**-5)
    if scenario.get("silent"):
        span = scenario["span"]
        step_clocks = (SETTLE + 1024) * int(FS / LOOP_RATE) + FFT_CLOCKS
        expected.update({
            "silent_sweeps": SILENT_SWEEPS,
            "sweep_steps": 2 * span + 1,
            # each sweep may run 10% long for the plan and the peak search
            "silent_clocks": int(SILENT_SWEEPS * (2 * span + 1) * step_clocks * 1.1),
            "sweep_end_event": 4,
        })
    if name == "seq_third_order":
        update = expected["update_clocks"]
        settle = HANDOVER - RATE_STEP_UPDATES + third_order_settle_updates()
        expected["step_updates"] = RATE_STEP_UPDATES
        expected["step_rate_mhz_s"] = int(RATE_STEP_HZ_S * 1e3)
        expected["settle_updates"] = settle
        expected["settle_clocks"] = settle * update
        expected["window_clocks"] = RATE_WINDOW_UPDATES * update
        expected["window_updates"] = RATE_WINDOW_UPDATES
        expected["rate_tolerance_hz_s"] = 0.01 * RATE_STEP_HZ_S + 100.0
        expected["rate_noise_hz_s"] = rate_noise_rms(scenario["cn0"])
    if name == "seq_ramp_limit":
        fmax = hz_to_freq(IF_HZ + search_edge_hz(0) + SEARCH_EDGE_MARGIN_HZ)
        expected["fmax"] = fmax
        expected["clamp_trip"] = fmax - CLAMP_TRIP_UNITS
        expected["clamp_load"] = fmax - CLAMP_LOAD_UNITS
        expected["fmax_mhz"] = int(round((IF_HZ + search_edge_hz(0) + SEARCH_EDGE_MARGIN_HZ) * 1e3))
        expected["edge_mhz"] = int(round((IF_HZ + search_edge_hz(0)) * 1e3))
        expected["clamp_margin_hz"] = int(CLAMP_MARGIN_HZ)
        # Tracked means inside the lock-in range at every update, without a new pull-in
        expected["track_tolerance_hz"] = third_order_lock_in_hz()
        expected["transitions_prefix"] = True
    if name == "agc_headroom":
        agc_expectations(scenario, expected)
    if name.startswith("seq_commit"):
        dump = regs.BY_NAME["MEAS_DUMP"].reset
        lock = regs.unpack("TRK_LOCK", seq_settings(name, scenario)["TRK_LOCK"])
        boundary_lock = regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.8),
                                  UNLOCK_THRESH=lock["UNLOCK_THRESH"])
        expected.update({
            "write_clocks": WRITE_CLOCKS,
            "loop_write_clocks": LOOP_WRITE_CLOCKS,
            "restart_state_clocks": RESTART_STATE_CLOCKS,
            "set_clocks": int(FS / LOOP_RATE),
            "dump_length": dump,
            "live_dump_length": dump + 1,
            "result_latency": RESULT_LATENCY,
            "lock_thresh_old": lock["LOCK_THRESH"],
            "lock_word_boundary": boundary_lock,
            "lock_thresh_boundary": boundary_lock & 0xFFFF,
            "lock_freq_tolerance_hz": FLL_CONV_HZ + 6.0 * expected["jitter_hz"],
            "conv_off_word": regs.pack("TRK_FLL_CONV", FLL_CONV_THRESH=0,
                                       FLL_CONV_DWELL=MAIN_CONV_DWELL),
        })
    if name == "seq_commit_dump":
        dump = regs.BY_NAME["MEAS_DUMP"].reset
        expected.update({
            "commit_outcomes": {
                # The first record after the commit and the one after it:
                # mask, sets in the interval, and whether the interval began
                # with the first set after reset or a flush, which has index
                # 0. The interval that restart_early cuts gives no record.
                "live_dump": [[0xF, dump, True], [0xF, dump + 1, False]],
                "restart_dump": [[0xF, dump + 1, False], [0x3, dump, True]],
                "restart_last": [[0x3, dump, True], [0xF, dump, True]],
                "restart_early": [[0x5, dump, True], [0x5, dump, False]],
            },
        })
    if name == "reset_first_enable":
        # one spectrum of 1,024 loop samples and its transform, twice over
        expected["first_event_clocks"] = 2 * (1024 * 600 + 20_000)
    reacq_expectations(name, scenario, expected)
    return expected


def write_setup(path, values):
    lines = [f"W {regs.addr(r):03x} {v & FULL:08x} f" for r, v in values.items()]
    lines.append(f"R {regs.addr('SHADOW_CHECK'):03x} 00000000 ffffffff")
    lines.append(f"W {regs.addr('COMMIT'):03x} 00000001 f")
    Path(path).write_text("\n".join(lines) + "\n", encoding="ascii")


def write_expectations(out, expected):
    out = Path(out)
    with open(out / "expect.txt", "w", encoding="ascii") as handle:
        for key, value in expected.items():
            if isinstance(value, (int, np.integer)) and not isinstance(value, bool):
                handle.write(f"{key} {int(value)}\n")
    (out / "expect.json").write_text(json.dumps(expected, indent=1, default=float), encoding="ascii")


def noise_file(path, scenario, seed):
    """Noise alone on every channel, for a carrier that the ADC model adds."""
    rng = signals.rng(seed)
    sigma = scenario_sigma(scenario)
    channels = [signals.gaussian_noise(FILE_SAMPLES, sigma, rng)]
    for c in range(1, 4):
        if scenario.get("copy") == c:
            channels.append(channels[0])
        else:
            channels.append(signals.gaussian_noise(FILE_SAMPLES, NOISE_SIGMA, rng))
    words = np.stack([signals.adc_words(c) for c in channels], axis=1)
    write_words(path, words)


def write_seq_stimulus(name, seed, out):
    scenario = SEQ_SCENARIOS[name]
    out = Path(out)
    write_setup(out / "setup.txt", seq_settings(name, scenario))
    if name == "agc_headroom":
        narrow_script(out / "narrow.txt")
    expected = seq_expectations(name, scenario)
    if scenario.get("silent"):
        write_words(out / "adc.txt", np.zeros((1 << 12, 4), np.int64))
        noise_file(out / "noise.txt", scenario, seed)
    elif scenario.get("synth"):
        noise_file(out / "adc.txt", scenario, seed)
    else:
        phase = adc_file(out / "adc.txt", scenario, seed)
        expected.update(carrier_keys(scenario, phase, [(HALF_DB, 0.0)] * 3))
    write_expectations(out, expected)


# VERIFY timeout boundary
#
# The carrier sits in the first spectrum of step 0, so every search ends in a
# candidate after one spectrum. Verification averages four spectra, so a
# VERIFY_TIMEOUT of 0 or 1 always ends the visit first, in a new search.
VERIFY_BOUND_SCENARIO = {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0}
VERIFY_BOUND_TIMEOUTS = (0, 1)
VERIFY_UNIT_SAMPLES = 1024


def write_verify_bound_stimulus(name, seed, out):
    scenario = VERIFY_BOUND_SCENARIO
    out = Path(out)
    sample_clocks = int(FS / LOOP_RATE)
    values = main_settings(scenario)
    values["ACQ_SPAN"] = regs.pack("ACQ_SPAN", SPAN_STEPS=2, NARROW_STEPS=1, N_SPECTRA_M1=0,
                                   N_VERIFY_M1=VERIFY_SPECTRA - 1)
    values["SEQ_TIMEOUT"] = regs.pack("SEQ_TIMEOUT", VERIFY_TIMEOUT=VERIFY_BOUND_TIMEOUTS[0])
    write_setup(out / "setup.txt", values)
    phase = adc_file(out / "adc.txt", scenario, seed)

    expected = expectations(scenario)
    expected.update(carrier_keys(scenario, phase, [(HALF_DB, 0.0)] * 3))
    expected["search_clocks"] = 2 * (VERIFY_UNIT_SAMPLES + SETTLE) * sample_clocks
    expected["visits"] = len(VERIFY_BOUND_TIMEOUTS)
    for index, timeout in enumerate(VERIFY_BOUND_TIMEOUTS):
        expected[f"seq_timeout_{index}"] = regs.pack("SEQ_TIMEOUT", VERIFY_TIMEOUT=timeout)
        expected[f"verify_timeout_{index}"] = timeout
        expected[f"verify_samples_{index}"] = timeout * VERIFY_UNIT_SAMPLES
        # room for one more timeout unit, well short of the verification
        expected[f"verify_leave_clocks_{index}"] = (
            (timeout + 1) * VERIFY_UNIT_SAMPLES * sample_clocks)
    # a timeout of 0 leaves VERIFY in its first clock
    expected["verify_clocks_0"] = 1
    expected["transitions"] = ([(_S["IDLE"], _S["SEARCH"])]
                               + [(_S["SEARCH"], _S["VERIFY"]), (_S["VERIFY"], _S["SEARCH"])]
                               * len(VERIFY_BOUND_TIMEOUTS)
                               + [(_S["SEARCH"], _S["IDLE"])])
    write_expectations(out, expected)


# Saturation flags at the top level

FLAG_MASK = 0xFF | 1 << regs.FLAG_BITS["AGC_GAIN_LIMIT"]
STEP_CODE = -8192
STEP_SETS = 100
# Loop-rate sets waited after a step for its flags to reach FLAGS
FLAG_WAIT_SETS = 40


def chain_flags(values, code=STEP_CODE, sets=STEP_SETS):
    """Saturation bits of a DC step on channel 0 through the front end and the chain.

    The NCO stands still in IDLE, so the mixer passes the DC code times the
    cosine of the phase word. The chain starts from cleared state at a reset
    or at the flush of a commit, and the mixer pipeline may hand it up to a
    decimation window of zeros first. Every such start is tried, and all
    must agree. Returns the bits seen over the run, the bits still seen in
    its last half, and the last set that holds an event of a bit that ends.
    """
    from . import decim, frontend, nco
    cfg = active_settings(values)
    ratio = cfg["cic_ratio"]
    theta = np.uint64(cfg["phase_word"] << 24)
    cos, nsin = nco.sincos(np.array([theta]))
    coef = [regs.to_signed(c, 18) for c in cfg["fir_coef"]]
    samples = sets * ratio * 2 * (1 << cfg["hb_count"]) * max(cfg["fir_decim"], 1)
    outcomes = set()
    last = 0
    for zeros in range(ratio):
        x = np.concatenate([np.zeros(zeros, np.int64), np.full(samples, code, np.int64)])
        mixed_i, mixed_q, flag = nco.mix(x, np.full(len(x), cos[0]), np.full(len(x), nsin[0]))
        bits = int(flag.any()) << decim.FLAG_MIXER
        steady = 0
        lanes = np.zeros((len(x) // ratio, decim.LANES), np.int64)
        for lane, mixed in enumerate((mixed_i, mixed_q)):
            if not mixed.any():
                continue
            data, comb, gain = frontend.cic_lane(mixed, cfg["cic_shift"], ratio, cfg["cic_gain"])
            lanes[:, lane] = data
            late = len(data) // 2
            bits |= int(comb.any()) << decim.FLAG_CIC_COMB | int(gain.any()) << decim.FLAG_CIC_GAIN
            steady |= int(comb[late:].any()) << decim.FLAG_CIC_COMB
            steady |= int(gain[late:].any()) << decim.FLAG_CIC_GAIN
        result = decim.run_chain(lanes, cfg["hb_count"], cfg["fir_decim"], coef)
        for bit, events in result.stage_events.items():
            if len(events):
                bits |= 1 << bit
                if events.max() >= len(result.sets) // 2:
                    steady |= 1 << bit
                else:
                    last = max(last, int(events.max()))
        outcomes.add((bits, steady))
    if len(outcomes) != 1:
        raise ValueError(f"flags depend on where the step falls: {outcomes}")
    bits, steady = outcomes.pop()
    return bits, steady, last


def flags_chain_settings():
    """The reset set, then a CIC gain above its trim, then a programmable FIR of gain 2.5."""
    base = regs.reset_values()
    gain = {"FE_CIC_GAIN": 0x3FFFF}
    fir = {"FE_CIC_GAIN": base["FE_CIC_GAIN"], "DEC_COEF30": regs.FIR_UNITY,
           "DEC_COEF32": regs.FIR_UNITY + 1 >> 1}
    return [("step", {}), ("gain", gain), ("fir", fir)]


def write_flags_chain_stimulus(out):
    """Full-scale DC on channel 0, and the flags of each register set after its step."""
    out = Path(out)
    words = np.zeros((FILE_SAMPLES >> 8, 4), np.int64)
    words[:, 0] = (STEP_CODE << 2) & 0xFFFF
    write_words(out / "adc.txt", words)
    values = regs.reset_values()
    set_clocks = int(FS / LOOP_RATE)
    expected = {"flag_mask": FLAG_MASK}
    steady_before = 0
    wait = 0
    for label, changes in flags_chain_settings():
        values.update(changes)
        bits, steady, last = chain_flags(values)
        # the steady bits of the set before stay, since the test clears none before a commit
        expected[f"flags_{label}"] = bits | steady_before
        expected[f"flags_{label}_steady"] = steady
        steady_before = steady
        wait = max(wait, last + 1)
        if changes:
            write_setup(out / f"{label}.txt", changes)
    if wait > FLAG_WAIT_SETS // 2:
        raise ValueError(f"step flags last until set {wait}")
    expected["flag_wait_clocks"] = FLAG_WAIT_SETS * set_clocks
    write_expectations(out, expected)


# Channel 0 at 70 dB-Hz in a quiet file, and channel 1 a crosspolar carrier
# 55.6 dB above it, far beyond the 45 dB of AGC headroom
FLAG_SCENARIOS = {
    "flags_agc": {"grid_steps": 43, "cn0": 70.0, "amplitude": 0.0015, "search_rate_hz_s": 0.0,
                  "synth": True,
                  "channels": [(20.0 * np.log10(0.9 / 0.0015), 90.0), (-20.0, 0.0), (-20.0, 0.0)]},
}
AGC_FLAG_GAIN = 2.0


def flags_agc_expectations(scenario, expected):
    """AGC flags with GAIN_INIT and GAIN_MAX both below the gain that levels channel 0.

    From SEARCH on the AGC holds GAIN_INIT, which lifts channel 1 past full
    scale in every set. The first update in FLL asks for more gain than
    GAIN_MAX, and so does every later one. The chain itself stays below half
    of full scale.
    """
    amplitude = scenario_amplitude(scenario) * 2**22 * CHAIN_GAIN
    level = (AGC_TARGET - np.log2(amplitude * amplitude)) / 2.0
    strong = amplitude * 10 ** (scenario["channels"][0][0] / 20.0)
    # the larger component of a complex sample is at least |z| / sqrt(2)
    if level < AGC_FLAG_GAIN + 0.25 or strong * 2**AGC_FLAG_GAIN / np.sqrt(2.0) < 2**23:
        raise ValueError("the AGC flag settings do not give both flags")
    if scenario_amplitude(scenario) * 10 ** (scenario["channels"][0][0] / 20.0) + 6.0 * scenario_sigma(scenario) > 1.0:
        raise ValueError("channel 1 clips at the ADC")
    sat_agc = 1 << regs.FLAG_BITS["SAT_AGC"]
    expected.update({
        "flag_mask": FLAG_MASK,
        "flag_wait_clocks": FLAG_WAIT_SETS * int(FS / LOOP_RATE),
        "flags_idle": 0,
        "flags_search": sat_agc,
        "flags_locked": sat_agc | 1 << regs.FLAG_BITS["AGC_GAIN_LIMIT"],
        "record_sat": sat_agc,
        "gain_max_q88": q88(AGC_FLAG_GAIN),
        "level_gain": level,
    })


def write_flags_agc_stimulus(name, seed, out):
    scenario = FLAG_SCENARIOS[name]
    out = Path(out)
    values = seq_settings(name, scenario)
    values["AGC_GAIN_CFG"] = regs.pack("AGC_GAIN_CFG", GAIN_INIT=q88(AGC_FLAG_GAIN),
                                       GAIN_MAX=q88(AGC_FLAG_GAIN))
    write_setup(out / "setup.txt", values)
    # the same low noise on every channel, so that channel 1 never clips at the ADC
    rng = signals.rng(seed)
    sigma = scenario_sigma(scenario)
    channels = [signals.gaussian_noise(FILE_SAMPLES, sigma, rng) for _ in range(4)]
    words = np.stack([signals.adc_words(c) for c in channels], axis=1)
    write_words(out / "adc.txt", words)
    expected = seq_expectations(name, scenario)
    flags_agc_expectations(scenario, expected)
    write_expectations(out, expected)


# Reacquisition and holdover exits
#
# Each scenario takes one rare sequencer move of the control page. A
# holdover estimate that the test reads needs a lock dwell that covers the
# loop's transient after the handover, so those scenarios set it from the
# loop rather than from HOLD_LOCK_DWELL.

def lock_dwell_updates(pll_bn=PLL_BN):
    """Four time constants of the second-order PLL's slowest closed-loop mode, in updates."""
    from . import loop_design as ld
    period = (1 << SUM_LOG2) / LOOP_RATE
    wn = wn_second_order(pll_bn)
    c = (2.0 * ZETA * wn - wn * wn * period / 2.0, wn * wn * period, 0.0)
    _, den = ld.closed_loop(c, period, ld.TRACK_LATENCY / ld.F_ADC)
    slowest = np.max(np.abs(np.roots(np.trim_zeros(den, "b"))))
    return int(np.ceil(-4.0 / np.log(slowest)))


def settled_dwell():
    """Lock dwell of the main-path loop: four time constants, or the shortest that COMMIT accepts."""
    values = regs.reset_values()
    values.update(main_settings(SCENARIOS["main_lock_centre"]))
    return max(lock_dwell_updates(), regs.shortest_lock_dwell(values))


# Clocks from a HOLDOVER entry to the NCO load: one loop sample, an
# interval's processing (400) and HOLD_LATENCY (29), and the steering
HOLD_LOAD_CLOCKS = 600 + 400 + 29 + 8
# FMAX moved below the held carrier in HOLDOVER, above the nominal frequency
LIMIT_BELOW_HZ = 2000.0
REACQ_FLL_TIMEOUT = 2

REACQ_SCENARIOS = {
    # lock declared through the fade, so the C/N0 loss ends PLL
    "seq_pll_holdover": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "synth": True,
                         "timeout": 8, "keep_lock": True, "settled_dwell": True},
    # a recovery budget of 0, so the first return from PLL ends in REACQUIRE
    "seq_reacq_budget": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0, "synth": True,
                         "timeout": 8, "budget": 0, "wide": True},
    "seq_fll_timeout": {"grid_steps": 43, "cn0": 70.0, "search_rate_hz_s": 0.0,
                        "fll_timeout": REACQ_FLL_TIMEOUT},
}

REACQ_TRANSITIONS = {
    # loss in PLL, FMAX below the estimate, then a restart commit
    "seq_pll_holdover": _LOCK_PATH + [(4, 5), (5, 1), (1, 0)],
    # return from PLL over the budget, then a narrow candidate that fades in VERIFY
    "seq_reacq_budget": _LOCK_PATH + [(4, 3), (3, 6), (6, 2), (2, 6), (6, 0)],
    "seq_fll_timeout": [(0, 1), (1, 2), (2, 3), (3, 1), (1, 0)],
}

SEQ_SCENARIOS.update(REACQ_SCENARIOS)
SEQ_TRANSITIONS.update(REACQ_TRANSITIONS)


def reacq_settings(scenario, values):
    if scenario.get("keep_lock"):
        values["TRK_LOCK"] = regs.pack("TRK_LOCK", LOCK_THRESH=q15(0.85), UNLOCK_THRESH=0x8000)
    if scenario.get("settled_dwell"):
        values["SEQ_PLL"] = regs.pack("SEQ_PLL", LOCK_DWELL=settled_dwell())
    if "budget" in scenario:
        values["SEQ_RECOVERY"] = regs.pack("SEQ_RECOVERY", RECOVERY_BUDGET=scenario["budget"],
                                           REACQ_LIMIT=HOLD_REACQ_LIMIT)
    if "fll_timeout" in scenario:
        values["SEQ_TIMEOUT"] = regs.pack("SEQ_TIMEOUT", FLL_TIMEOUT=scenario["fll_timeout"])
    return values


def reacq_expectations(name, scenario, expected):
    if scenario.get("settled_dwell"):
        dwell = settled_dwell()
        expected["lock_dwell"] = dwell
        expected["qualify_clocks"] = ((HANDOVER + dwell) * expected["update_clocks"]
                                      + 2 * expected["interval_clocks"])
    if name not in REACQ_SCENARIOS:
        return
    set_clocks = int(FS / LOOP_RATE)
    span = regs.unpack("ACQ_SPAN", regs.BY_NAME["ACQ_SPAN"].reset)
    expected.update({
        "set_clocks": set_clocks,
        "hold_load_clocks": HOLD_LOAD_CLOCKS,
        # the settle, the verification spectra and one more spectrum for the decision
        "verify_clocks": (SETTLE + (span["N_VERIFY_M1"] + 2) * 1024) * set_clocks,
    })
    if scenario.get("keep_lock"):
        limit = hz_to_freq(carrier_hz(scenario) - LIMIT_BELOW_HZ)
        expected["limit_lo"], expected["limit_hi"] = split64(limit)
        expected["limit_freq"] = limit
        interval_s = expected["interval_clocks"] / FS
        expected["hold_rate_bound_hz_s"] = held_rate_bound(PLL_BN, scenario["cn0"], interval_s,
                                                           2.0**-2, 2.0**-5)
    if "fll_timeout" in scenario:
        expected["fll_timeout"] = scenario["fll_timeout"]
        expected["fll_clocks"] = (scenario["fll_timeout"] + 1) * expected["update_clocks"]
