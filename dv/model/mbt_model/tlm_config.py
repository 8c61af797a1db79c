"""Demodulator settings from link parameters, as the host would compute them."""

import dataclasses
import functools
import math
from dataclasses import dataclass

from . import tlm_demod as dm
from . import tlm_design as td
from . import tlm_loopback as lb
from . import tlm_signal as ts

F_CLOCK = 600e6
LEVEL = 2.0**19  # chain signal plus noise, rms per component


@dataclass
class Link:
    modulation: int = ts.BPSK
    alpha: float = 0.35
    symbol_rate: float = 1e6
    ratio: int = 38  # CIC ratio R
    halfbands: int = 0  # H
    esn0_db: float = 4.0  # Es/N0 the loop gains are designed for
    floor_ebn0_db: float = 4.0  # lowest Eb/N0 of the link, which sets the thresholds
    timing_bn: float = 0.002  # Bn Ts
    costas_bn: float = 0.01  # Bn T
    fll_bn: float = 0.001  # Bn T_f
    third_order: bool = True
    be_block_log2: int = 2
    fll_avg_shift: int = 6
    lock_avg_shift: int = 8
    esn0_block_log2: int = 6
    agc_block_log2: int = 7
    agc_loop_shift: int = 2
    handover_updates: int = 128
    clocks: int = 0  # clocks between samples at the bench, 0 for 2 R 2^H

    @property
    def clocks_per_sample(self):
        return self.clocks or 2 * self.ratio * 2**self.halfbands

    @property
    def samples_per_symbol(self):
        return F_CLOCK / (2 * self.ratio * 2**self.halfbands) / self.symbol_rate

    @property
    def symbol_clocks(self):
        return self.clocks_per_sample * self.samples_per_symbol

    @property
    def delay(self):
        return lb.chain_delay_samples(self.ratio, self.halfbands)

    @property
    def order(self):
        return ts.ORDER[self.modulation]


@functools.lru_cache(maxsize=64)
def band_edge_figures(alpha, sps, esn0_db, block_log2, order):
    """Slope K per unit df/Rs, block spread at zero offset and S(Rs/2M), over the signal power."""
    slope = td.band_edge_slope(alpha, sps)
    means, spreads = td.band_edge_stats(alpha, sps, (0.0, 1.0 / (2 * order)), esn0_db=esn0_db,
                                        symbols=12000, block_log2=block_log2)
    return slope, spreads[0], means[1]


def agc_signal_power(link):
    """AGC output signal power per sample with the matched filter at the target."""
    snr = 10.0 ** (link.esn0_db / 10.0)
    sps = link.samples_per_symbol
    return 2.0 ** (td.AGC_TARGET / 256.0) / (sps * (1.0 - link.alpha / 4.0) + sps / snr)


def agc_gain(link):
    """Q8.8 log2 gain that puts the chain level at the target."""
    snr = 10.0 ** (link.esn0_db / 10.0)
    total = agc_signal_power(link) * (1.0 + link.samples_per_symbol / snr)
    chain = 2.0 * LEVEL**2 / 2.0**16
    return int(round(256 * 0.5 * math.log2(total / chain)))


def loop_delays(link):
    """Costas delay in symbols and FLL delay in band-edge blocks, from an NCO write on."""
    k = link.clocks_per_sample
    sps = link.samples_per_symbol
    block = td.BE_DECIM * 2**link.be_block_log2
    write = 0.5 + link.delay
    costas = (write + 32 + 2) + (dm.AGC_LATENCY + dm.MF_LATENCY + dm.TIMING_LATENCY + dm.SYMBOL_TO_WRITE) / k
    fll = (write + 16 + block) + (dm.AGC_LATENCY + dm.BE_LATENCY + dm.BE_TO_WRITE) / k
    return costas / sps, fll / block


def settings(link):
    """Register values and bench settings of one link."""
    sps = link.samples_per_symbol
    if not 4.0 <= sps <= 8.0:
        raise ValueError(f"{sps:.3f} samples per symbol")
    k = link.clocks_per_sample
    step, step_recip = td.step_words(sps)
    block = td.BE_DECIM * 2**link.be_block_log2
    if block < sps:
        raise ValueError("the band-edge block must be at least one symbol")
    symbol_clocks = int(round(link.symbol_clocks))
    be_clocks = k * block

    # filters and AGC
    out = {"modulation": link.modulation, "clocks_per_sample": k, "gap": k, "delay": link.delay}
    for index, value in enumerate(td.mf_taps(link.alpha, sps)):
        out[f"mf_coef_{index}"] = value
    be_re, be_im = td.be_taps(link.alpha, sps)
    for index in range(td.BE_TAPS):
        out[f"be_re_{index}"] = be_re[index]
        out[f"be_im_{index}"] = be_im[index]
    out.update(agc_target=td.AGC_TARGET, agc_block_log2=link.agc_block_log2,
               agc_loop_shift=link.agc_loop_shift, agc_gain_init=agc_gain(link) & 0xFFFF,
               agc_gain_max=6143, be_block_log2=link.be_block_log2)

    # timing
    timing = td.timing_coefficients(link.alpha, sps, link.timing_bn, esn0_db=link.esn0_db)
    out.update(step=step, step_recip=step_recip, kp=timing["kp"], ki=timing["ki"])
    out.update(td.timing_limits(step))

    # carrier loops
    tau_costas, tau_fll = loop_delays(link)
    costas = td.design_loop("costas3" if link.third_order else "costas2", link.costas_bn, tau_costas)
    fll = td.design_loop("fll", link.fll_bn, tau_fll)
    power = agc_signal_power(link)
    floor_esn0 = ts.esn0_from_ebn0(link.floor_ebn0_db, link.modulation)
    slope, _spread, false_lock = band_edge_figures(link.alpha, round(sps, 6), link.esn0_db,
                                                   link.be_block_log2, link.order)
    _slope, spread, _false = band_edge_figures(link.alpha, round(sps, 6), floor_esn0,
                                               link.be_block_log2, link.order)
    k_be = slope * power / 2.0**10
    out.update(td.carrier_registers(costas, fll, symbol_clocks, be_clocks, k_be))
    out.update(third_order=int(link.third_order), handover_updates=link.handover_updates,
               symbol_clocks=symbol_clocks, be_clocks=be_clocks)

    # FLL convergence and band-edge alarm in units of x = e_be >>> 1, thresholds in 8 x. The
    # averages settle below zero by the floor of their shift, so both thresholds clear that
    # offset as well as 4.5 of their spreads; convergence then allows Rs/100 on top.
    shift = link.fll_avg_shift
    floor_power = agc_signal_power(dataclasses.replace(link, esn0_db=floor_esn0))
    sigma_x = spread * floor_power / 2.0**10 / 2.0
    bias, spread_average = td.floor_average(sigma_x, shift)
    floor = abs(bias) + 4.5 * spread_average
    converge = floor + 0.01 * k_be / 2.0
    false_x = abs(false_lock) * power / 2.0**10 / 2.0
    alarm = max(1, math.ceil(floor / 8.0))
    out.update(conv_thresh=max(1, math.ceil(converge / 8.0)), conv_dwell=2 ** (shift + 2),
               fll_avg_shift=shift, alarm_thresh=alarm, alarm_dwell=2 ** (shift + 2))

    # lock detector
    mean, sd = td.cos_m_stats(link.modulation, floor_esn0, 50000)
    metric = math.sqrt(2.0**-link.lock_avg_shift / 2.0)
    lock = mean - 4.0 * sd * metric
    unlock = max(4.0 * 0.71 * metric, lock / 2.0)
    out.update(lock_thresh=td.q15(lock), unlock_thresh=td.q15(unlock),
               lock_dwell=2 ** (link.lock_avg_shift + 1), unlock_dwell=2 ** (link.lock_avg_shift + 1),
               lock_avg_shift=link.lock_avg_shift, esn0_block_log2=link.esn0_block_log2)

    design = {
        "samples_per_symbol": sps, "tau_costas": tau_costas, "tau_fll": tau_fll,
        "costas_gains": costas["gains"], "fll_gains": fll["gains"], "k_be": k_be,
        "average_bias_x": bias, "average_spread_x": spread_average, "alarm_level_x": 8.0 * alarm,
        "false_lock_x": false_x, "alarm_rule_2": 8.0 * alarm <= false_x / 2.0 - abs(bias), "lock_mean": mean,
        "kd_timing": timing["kd"], "agc_signal_power": power,
    }
    return out, design


def sequencer(link, fll_timeout=4000, timing_settle=1000, lock_timeout=4000, hold_timeout=1000,
              sweep_step_rs=0.0, sweep_steps=0):
    """Sequencer waits (FLL updates and symbols) and the sweep in SWEEP_STEP units."""
    step_word = int(round(sweep_step_rs / link.symbol_clocks * 2.0**32))
    return {"fll_timeout": fll_timeout, "timing_settle": timing_settle, "lock_timeout": lock_timeout,
            "hold_timeout": hold_timeout, "sweep_step": step_word, "sweep_steps": sweep_steps}


def scaled_rate(link, hz_per_s, real_rate=None):
    """NCO rate word for a Doppler ramp, kept at its value per symbol squared when the bench
    compresses time (`real_rate` is the true symbol rate of the case)."""
    real_rate = real_rate or link.symbol_rate
    clocks_symbol = link.symbol_clocks
    per_symbol2 = hz_per_s / real_rate**2  # Rs per symbol
    turns_per_clock2 = per_symbol2 / clocks_symbol**2
    return int(round(turns_per_clock2 * 2.0**64))


def offset_word(link, rs_fraction):
    """NCO frequency word of an offset given as a fraction of Rs."""
    return int(round(rs_fraction / link.symbol_clocks * 2.0**64))
