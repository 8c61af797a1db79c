"""Demodulator model, one matched-filter sample at a time."""

# The loops, the Farrow filter, the Gardner detector and the averages keep the design's integer
# rules. The AGC detector, the filters, the CORDIC and the Es/N0 estimate are floating point, so
# the model is close to the design but not bit exact.

import math

import numpy as np

from . import tlm_design as td

# latencies in clocks
AGC_LATENCY = 9
MF_LATENCY = 76
TIMING_LATENCY = 20
BE_LATENCY = 211
SYMBOL_TO_WRITE = 54
BE_TO_WRITE = 30
WRITE_DELAY = 28
LOAD_LEAD = 35

FREQ_MIN, FREQ_MAX = -(1 << 63), (1 << 63) - 1
RHO_MIN, RHO_MAX = -(1 << 47), (1 << 47) - 1
INT24_MIN, INT24_MAX = -(1 << 23), (1 << 23) - 1
COS_TABLE = [td.round_away(32767 * math.cos(2 * math.pi * (j + 0.5) / 1024)) for j in range(256)]


def clamp(value, low, high):
    return min(max(value, low), high)


def sat16(value):
    return clamp(value, -32768, 32767)


def apply_coef(word, error, extra=0):
    """floor(m e 2^extra / 2^s) of a register word."""
    word &= 0xFFFFFFFF
    m = word >> 6
    if m >> 25:
        m -= 1 << 26
    return (m * error << extra) >> (word & 63)


def rhe(values):
    return np.round(values)


def lock_dwell(dwell, avg_shift):
    """Metrics at or above the lock threshold that lock or confirm: at least 2^(avg_shift+2)."""
    return max(dwell, min(4 << avg_shift, 65535))


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cosine(index):
    quadrant, j = index >> 8, index & 255
    return (COS_TABLE[j], -COS_TABLE[255 - j], -COS_TABLE[j], COS_TABLE[255 - j])[quadrant]


class Demod:
    """State of the demodulator for one configuration (a settings dict of register values)."""

    # The averages shift towards minus infinity. Set this to try the
    # FLL tests and alarm with rounded averages instead.
    round_average = False

    def __init__(self, cfg):
        self.cfg = cfg
        self.qpsk = int(cfg["modulation"]) == 1
        self.mf = td.mf_full([cfg[f"mf_coef_{k}"] for k in range(33)])
        self.be = (np.array([cfg[f"be_re_{k}"] for k in range(33)], dtype=float),
                   np.array([cfg[f"be_im_{k}"] for k in range(33)], dtype=float))
        self.clear(True)

    # -------------------------------------------------------------------------
    # clears
    # -------------------------------------------------------------------------
    def clear(self, full):
        """A full clear (ctrl.clear) or a load (ctrl.load)."""
        cfg = self.cfg
        if full:
            gain_max = max(sign_extend(cfg["agc_gain_max"], 16), -2048)
            self.gain = clamp(sign_extend(cfg["agc_gain_init"], 16), -2048, min(gain_max, 6143))
            self.agc_sum = 0.0
            self.agc_count = 0
            self.eta = 0
            self.nu_t = 0
            self.v = 0
            self.mf_history = [0j] * 4
            self.on_next = True
            self.mid = None
            self.previous_on = None
            self.pending_v = None
            self.window_count = 0
            self.window_sum = 0
            self.window_start = 0
            self.esn0_p2 = 0.0
            self.esn0_p4 = 0.0
            self.esn0_count = 0
            self.agc_history = np.zeros(65, dtype=complex)
            self.nu = 0
            self.rho = 0
            self.rho_w = 0
            self.last_update = None
            self.locked = False

        # the band-edge unit restarts on both, so a block after a load starts from the new NCO
        self.be_count = 0
        self.be_sum = 0
        self.be_outputs = 0
        self.reload = True
        self.handover_count = 0
        self.fll_average = None
        self.fll_dwell = 0
        self.alarm_average = None
        self.alarm_count = 0
        self.clear_lock()

    def clear_lock(self):
        self.lock_average = 0
        self.lock_count = 0
        self.unlock_count = 0
        self.confirmed = False

    def control(self, ctrl):
        """Pulses and the levels that arm a reload, once per sample ahead of it."""
        if ctrl.get("clear"):
            self.clear(True)
        elif ctrl.get("load"):
            self.clear(False)
        if ctrl.get("handover"):
            self.handover_count = 0
            self.clear_lock()
        if ctrl["hold"] or not (ctrl["fll"] or ctrl["costas"]):
            self.reload = True
        if not ctrl["costas"]:
            self.handover_count = 0
            self.alarm_average = None
            self.alarm_count = 0
        if not (ctrl["fll"] and not ctrl["costas"] and not ctrl["hold"]):
            self.fll_average = None
            self.fll_dwell = 0

    # -------------------------------------------------------------------------
    # one input sample
    # -------------------------------------------------------------------------
    def sample(self, re, im, ctrl, clock, status):
        """Run one chain sample; returns (symbols, writes, events) it gives.

        ctrl is a dict of the loop control levels, clock the virtual clock of the
        sample's arrival and status a callable giving the NCO (freq, rate).
        """
        cfg = self.cfg
        out_symbols, writes, events = [], [], []

        # AGC
        gm = 2.0 ** ((self.gain & 255) / 256.0) * 2.0**17
        gs = self.gain >> 8
        scale = round(gm) / 2.0 ** (25 - gs)
        x = complex(sat16(rhe(re * scale)), sat16(rhe(im * scale)))
        self.agc_history = np.roll(self.agc_history, 1)
        self.agc_history[0] = x

        # matched filter
        acc = np.dot(self.mf, self.agc_history)
        y = complex(sat16(rhe(acc.real)), sat16(rhe(acc.imag)))
        self.agc_sum += y.real * y.real + y.imag * y.imag
        self.agc_count += 1
        if self.agc_count == 1 << cfg["agc_block_log2"]:
            b = cfg["agc_block_log2"]
            power = 256 * math.log2(self.agc_sum) - 256 * b if self.agc_sum > 0 else -256 * b
            power = int(math.floor(power + 0.5))
            if ctrl["run"] and not ctrl["hold"]:
                step = (cfg["agc_target"] - power) >> (cfg["agc_loop_shift"] + 1)
                gain_max = max(sign_extend(cfg["agc_gain_max"], 16), -2048)
                self.gain = clamp(self.gain + step, -2048, min(gain_max, 6143))
            self.agc_sum = 0.0
            self.agc_count = 0

        # band edge
        self.be_count += 1
        if self.be_count == 4:
            self.be_count = 0
            window = self.agc_history[:33]
            a = np.dot(self.be[0], window) / 2.0**17
            b = np.dot(self.be[1], window) / 2.0**17
            a_re, a_im = sat16(rhe(a.real)), sat16(rhe(a.imag))
            b_re, b_im = sat16(rhe(b.real)), sat16(rhe(b.imag))
            self.be_sum += int(a_im * b_re - a_re * b_im)
            self.be_outputs += 1
            if self.be_outputs == 1 << cfg["be_block_log2"]:
                shift = cfg["be_block_log2"] + 8
                error = clamp((self.be_sum + (1 << shift >> 1)) >> shift, INT24_MIN, INT24_MAX)
                self.be_sum = 0
                self.be_outputs = 0
                events.append(("be_error", error))
                write = self.fll_update(error, ctrl, clock + AGC_LATENCY + BE_LATENCY + BE_TO_WRITE
                                        - WRITE_DELAY, status)
                if write:
                    writes.append(write)

        # timing loop
        if self.pending_v is not None:
            self.v = self.pending_v
            self.pending_v = None
        self.mf_history = self.mf_history[1:] + [y]
        step = cfg["step"] + self.v
        self.window_sum += self.v - self.window_start
        if self.eta < step:
            mu = min(65535, ((self.eta >> 8) * cfg["step_recip"]) >> 29)
            value = self.farrow(mu)
            if self.on_next:
                out_symbols.append(value)
                self.on_time(value, ctrl, clock, status, writes, events)
            else:
                self.mid = value
            self.on_next = not self.on_next
        self.eta = (self.eta - step) % (1 << 32)
        return out_symbols, writes, events

    def farrow(self, mu):
        result = []
        for part in ("real", "imag"):
            x3, x2, x1, x0 = (int(getattr(v, part)) for v in self.mf_history)
            v3 = -x3 + 3 * x2 - 3 * x1 + x0
            v2 = 3 * x3 - 6 * x2 + 3 * x1
            v1 = -2 * x3 - 3 * x2 + 6 * x1 - x0
            v0 = 6 * x2
            t2 = v2 + ((mu * v3) >> 16)
            t1 = v1 + ((mu * t2) >> 16)
            y = v0 + ((mu * t1) >> 16)
            result.append(sat16(int(rhe(y * 43691 / 2.0**18))))
        return complex(*result)

    # -------------------------------------------------------------------------
    # per symbol
    # -------------------------------------------------------------------------
    def on_time(self, value, ctrl, clock, status, writes, events):
        cfg = self.cfg

        # Gardner and PI
        if self.previous_on is not None and self.mid is not None:
            diff = value - self.previous_on
            raw = int(self.mid.real) * int(diff.real) + int(self.mid.imag) * int(diff.imag)
            error = raw >> 10
            if ctrl["run"] and not ctrl["hold"]:
                prop = clamp(apply_coef(cfg["kp"], error), -cfg["prop_limit"], cfg["prop_limit"])
                self.nu_t = clamp(self.nu_t + apply_coef(cfg["ki"], error), -cfg["int_limit"], cfg["int_limit"])
                self.pending_v = self.nu_t + prop
            else:
                self.pending_v = self.nu_t
        self.previous_on = value

        # slip window
        self.window_count += 1
        if self.window_count == 1024:
            if abs(self.window_sum) >= 1 << 32:
                events.append(("symbol_slip", 1))
            self.window_sum = 0
            self.window_count = 0
            self.window_start = self.nu_t

        # Costas detector
        if value == 0:
            z = 0
        else:
            z = int(round(math.atan2(value.imag, value.real) / (2 * math.pi) * 2**24)) % (1 << 24)
        if self.qpsk:
            e = sign_extend((z - (1 << 21)) % (1 << 24), 22)
            index = (e >> 12) & 1023
        else:
            e = sign_extend(z, 23)
            index = (e >> 13) & 1023
        c = cosine(index) if value != 0 else 0

        # lock detector
        if ctrl["run"]:
            self.lock_average += (c * 128 - self.lock_average) >> cfg["lock_avg_shift"]
            metric = self.lock_average >> 7
            events.append(("lock_metric", metric))
            # A lock from out of lock is confirmed at once, a lock kept
            # through a load or a handover once the dwell passes again
            steady = self.locked and self.confirmed
            if not steady:
                self.lock_count = min(self.lock_count + 1, 65535) if metric >= cfg["lock_thresh"] else 0
            if self.locked:
                self.unlock_count = min(self.unlock_count + 1, 65535) if metric < cfg["unlock_thresh"] else 0
            if not steady and self.lock_count >= lock_dwell(cfg["lock_dwell"], cfg["lock_avg_shift"]):
                self.locked, self.confirmed, self.lock_count, self.unlock_count = True, True, 0, 0
            elif self.locked and self.unlock_count >= max(cfg["unlock_dwell"], 1):
                self.locked, self.confirmed, self.lock_count, self.unlock_count = False, False, 0, 0

            # Es/N0
            p = int(value.real) ** 2 + int(value.imag) ** 2
            self.esn0_p2 += p
            self.esn0_p4 += p * p
            self.esn0_count += 1
            if self.esn0_count == 1 << (cfg["esn0_block_log2"] + 6):
                m2 = self.esn0_p2 / self.esn0_count
                m4 = self.esn0_p4 / self.esn0_count
                ratio = m4 / (m2 * m2) if m2 > 0 else 2.0
                root = math.sqrt(max(0.0, 2.0 - ratio))
                estimate = 10.0 * math.log10(root / (1.0 - root)) if 0.0 < root < 1.0 else -10.0
                events.append(("esn0", clamp(estimate, -10.0, 40.0)))
                self.esn0_p2 = self.esn0_p4 = 0.0
                self.esn0_count = 0

        # Costas update
        if ctrl["costas"] and not ctrl["hold"]:
            start = clock + AGC_LATENCY + MF_LATENCY + TIMING_LATENCY + SYMBOL_TO_WRITE - WRITE_DELAY
            write = self.costas_update(e, start, status)
            self.handover_count = min(self.handover_count + 1, 65535)
            if write:
                writes.append(write)

    # -------------------------------------------------------------------------
    # loop engine
    # -------------------------------------------------------------------------
    def fll_update(self, error, ctrl, start, status):
        cfg = self.cfg
        if ctrl["hold"]:
            return None
        alone = ctrl["fll"] and not ctrl["costas"]
        handover = ctrl["costas"] and self.handover_count < cfg["handover_updates"]
        x = error >> 1
        shift = cfg["fll_avg_shift"]
        half = (1 << shift >> 1) if self.round_average else 0
        if alone:
            self.fll_average = x if self.fll_average is None else \
                self.fll_average + ((x - self.fll_average + half) >> shift)
            passing = abs(self.fll_average) < 8 * cfg["conv_thresh"]
            self.fll_dwell = min(self.fll_dwell + 1, 65535) if passing else 0
        if ctrl["costas"]:
            self.alarm_average = x if self.alarm_average is None else \
                self.alarm_average + ((x - self.alarm_average + half) >> shift)
            failing = abs(self.alarm_average) > 8 * cfg["alarm_thresh"]
            self.alarm_count = min(self.alarm_count + 1, 65535) if failing else 0
        if not (alone or handover):
            return None
        drho = apply_coef(cfg["fll_c2"], error, 16)
        if handover and not cfg["third_order"]:
            drho = 0
        return self.update(start, status, 0, apply_coef(cfg["fll_c1"], error, 16), drho, False)

    def costas_update(self, error, start, status):
        cfg = self.cfg
        third = bool(cfg["third_order"])
        p = apply_coef(cfg["costas_c1"], error, 16)
        dnu = apply_coef(cfg["costas_c2"], error, 16)
        drho = apply_coef(cfg["costas_c3"], error, 16) if third else 0
        return self.update(start, status, p, dnu, drho, True)

    def update(self, start, status, p, dnu, drho, costas):
        if self.reload or self.last_update is None:
            freq, rate = status()
            self.rho = rate << 16
            self.rho_w = rate
            base = freq + rate * LOAD_LEAD
            self.reload = False
        else:
            base = self.nu + self.rho_w * (start - self.last_update)
        self.last_update = start
        rho = self.rho + drho
        self.rho = clamp(rho, RHO_MIN, RHO_MAX)
        nu = base + dnu
        self.nu = clamp(nu, FREQ_MIN, FREQ_MAX)
        if nu != self.nu:
            self.rho = 0
        if costas and not self.cfg["third_order"]:
            self.rho = 0
        self.rho_w = self.rho >> 16
        return (clamp(self.nu + p, FREQ_MIN, FREQ_MAX), self.rho_w)

    # -------------------------------------------------------------------------
    # status
    # -------------------------------------------------------------------------
    def fll_converged(self, ctrl):
        alone = ctrl["fll"] and not ctrl["costas"] and not ctrl["hold"]
        return alone and self.fll_average is not None and self.fll_dwell >= self.cfg["conv_dwell"]

    def be_alarm(self):
        return self.alarm_count >= max(self.cfg["alarm_dwell"], 1)

    def handover_done(self, ctrl):
        return ctrl["costas"] and self.handover_count >= self.cfg["handover_updates"]
