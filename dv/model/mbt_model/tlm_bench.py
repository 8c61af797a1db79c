"""The demodulator bench in Python, around the model, writing the files the simulated bench writes."""

# Decisions are taken once a sample, where the simulated bench takes them once a clock.

import math
from pathlib import Path

from . import tlm_demod as dm
from . import tlm_loopback as lb
from . import tlm_sequencer as seq

IDLE, PULL_IN, SWEEP, LOCK, TRACK, HOLD = range(6)
NAMES = ("TLM_IDLE", "TLM_PULL_IN", "TLM_SWEEP", "TLM_LOCK", "TLM_TRACK", "TLM_HOLD")
CONTROL = {
    IDLE: dict(run=0, fll=0, costas=0, hold=0),
    PULL_IN: dict(run=1, fll=1, costas=0, hold=0),
    SWEEP: dict(run=1, fll=0, costas=0, hold=0),
    LOCK: dict(run=1, fll=1, costas=1, hold=0),
    TRACK: dict(run=1, fll=0, costas=1, hold=0),
    HOLD: dict(run=1, fll=0, costas=0, hold=1),
}
SWEEP_CLOCKS = 32


def read_settings(path):
    out = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            out[words[0]] = int(words[1])
    return out


def read_events(path):
    events = []
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 3:
            events.append((int(words[0]), words[1], int(words[2])))
    return events


class Bench:
    def __init__(self, cfg, out):
        self.cfg = cfg
        self.out = Path(out)
        k = cfg["clocks_per_sample"]
        self.k = k
        self.nominal = cfg.get("nco_freq", 0)
        self.nominal_rate = cfg.get("nco_rate", 0)
        self.loop = lb.Loopback(k, cfg["delay"], cfg.get("carrier_freq", 0), cfg.get("carrier_rate", 0),
                                cfg.get("carrier_phase", 0), self.nominal, self.nominal_rate)
        self.demod = dm.Demod(cfg)
        self.state = IDLE
        self.entry = 0
        self.clear_clock = 0
        self.started = False
        self.sweep_index = 0
        self.frame = (self.nominal, self.nominal_rate, 0)
        self.pulses = {}
        self.symbols = 0
        self.logs = {name: open(self.out / f"{name}.txt", "w", encoding="ascii")
                     for name in ("symbols", "writes", "status", "esn0", "phase", "states")}
        self.last_status = None
        self.locked = False
        self.run_only = False

    def clock(self, index):
        return index * self.k

    def enter(self, state, cause, index):
        self.logs["states"].write(f"{index} {self.clock(index)} {self.symbols} {NAMES[state]} {cause}\n")
        self.state = state
        self.entry = self.clock(index)

    def write(self, index, source, mode, freq_en, rate_en, freq, rate):
        self.loop.write(lb.Write(mode, freq_en, rate_en, freq, rate))
        self.logs["writes"].write(f"{index} {self.clock(index)} {source} {mode} {int(freq_en)} "
                                  f"{int(rate_en)} {freq} {rate}\n")

    def enter_pull_in(self, cause, index, clear=False):
        self.enter(PULL_IN, cause, index)
        self.pulses["load"] = True
        if clear:
            self.pulses["clear"] = True
            self.clear_clock = self.clock(index)

    def sequencer(self, index):
        cfg = self.cfg
        d = self.demod
        now = self.clock(index)
        ctrl = CONTROL[self.state]
        waited = now - self.entry
        symbols = waited // cfg["symbol_clocks"]
        updates = waited // cfg["be_clocks"]
        settled = (now - self.clear_clock) // cfg["symbol_clocks"] >= cfg.get("timing_settle", 0)
        if self.state == IDLE:
            if self.started:
                self.frame = (self.nominal, self.nominal_rate, now)
                self.sweep_index = 0
                self.enter_pull_in("enable", index, clear=True)
        elif self.state == PULL_IN:
            if d.fll_converged(ctrl) and settled and updates >= 1:
                self.enter(LOCK, "converged", index)
                self.pulses["handover"] = True
            elif updates >= cfg.get("fll_timeout", 0) and cfg.get("fll_timeout", 0):
                self.enter(SWEEP, "fll_timeout", index)
                self.sweep_step(index)
        elif self.state == SWEEP:
            if waited >= SWEEP_CLOCKS:
                self.enter_pull_in("step_done", index)
        elif self.state == LOCK:
            if d.be_alarm():
                self.enter_pull_in("band_edge", index)
            elif seq.locked("LOCK", self.locked, d.confirmed, d.handover_done(ctrl)):
                self.enter(TRACK, "locked", index)
            elif symbols >= cfg.get("lock_timeout", 0):
                self.enter_pull_in("lock_timeout", index)
        elif self.state == TRACK:
            if d.be_alarm():
                self.enter_pull_in("band_edge", index)
            elif not self.locked:
                self.enter(HOLD, "lock_lost", index)
        elif self.state == HOLD:
            if seq.locked("HOLD", self.locked, d.confirmed, False):
                self.enter(LOCK, "locked", index)
            elif symbols >= cfg.get("hold_timeout", 0):
                self.frame = (self.loop.nco_freq, self.loop.nco_rate, now)
                self.sweep_index = 0
                self.enter_pull_in("hold_timeout", index)

    def sweep_step(self, index):
        steps = self.cfg.get("sweep_steps", 0)
        self.sweep_index = (self.sweep_index + 1) % (2 * steps + 1)
        i = self.sweep_index
        k = (i + 1) // 2 if i % 2 else -(i // 2)
        freq0, rate, since = self.frame
        frame = freq0 + rate * (self.clock(index) - since)
        freq = frame + k * self.cfg.get("sweep_step", 0) * 2**32 - self.loop.nco_freq
        self.write(index, "sweep", lb.ADD, True, True, freq, rate - self.loop.nco_rate)

    def run(self, samples, events, phase_every=64):
        events = sorted(events)
        position = 0
        for index, (re, im) in enumerate(samples):
            while position < len(events) and events[position][0] <= index:
                _, kind, value = events[position]
                position += 1
                if kind == "enable":
                    self.started = bool(value)
                    if not value and self.state != IDLE:
                        self.enter(IDLE, "disable", index)
                elif kind == "nco_freq":
                    self.nominal = value
                    self.write(index, "host", lb.LOAD, True, False, value, 0)
                elif kind == "nco_rate":
                    self.nominal_rate = value
                    self.write(index, "host", lb.LOAD, False, True, 0, value)
                elif kind == "run_only":
                    self.run_only = bool(value)
                elif kind == "force_lock":
                    if self.state == PULL_IN:
                        self.enter(LOCK, "forced", index)
                        self.pulses["handover"] = True
                elif kind == "carrier_freq":
                    self.loop.carrier_freq = value
                elif kind == "carrier_rate":
                    self.loop.carrier_rate = value
                elif kind == "carrier_phase":
                    self.loop.carrier_phase = (self.loop.carrier_phase + value) & lb.MASK
            phase = self.loop.phase()
            if phase_every and index % phase_every == 0:
                self.logs["phase"].write(f"{index} {phase} {self.loop.nco_freq} {self.loop.nco_rate}\n")
            self.sequencer(index)
            ctrl = dict(CONTROL[self.state], **self.pulses)
            if self.state == PULL_IN and self.run_only:
                ctrl["fll"] = 0
            self.pulses = {}
            self.demod.control(ctrl)
            if ctrl.get("clear") or ctrl.get("load") or ctrl.get("handover"):
                self.locked = self.locked and not ctrl.get("clear")

            rotation = complex(re, im) * complex(*_unit(phase))
            x_re, x_im = _quantize(rotation.real), _quantize(rotation.imag)

            status = lambda: (self.loop.nco_freq, self.loop.nco_rate)  # noqa: E731
            symbols, writes, found = self.demod.sample(x_re, x_im, ctrl, self.clock(index), status)
            for value in symbols:
                self.logs["symbols"].write(f"{index} {self.state} {int(value.real)} {int(value.imag)}\n")
                self.symbols += 1
            owner = self.state in (PULL_IN, LOCK, TRACK)
            for freq, rate in writes:
                if owner:
                    self.write(index, "loop", lb.LOAD, True, True, freq, rate)
            be_error = None
            for kind, value in found:
                if kind == "esn0":
                    self.logs["esn0"].write(f"{index} {self.symbols} {int(round(value * 256))}\n")
                elif kind == "be_error":
                    be_error = value
            self.locked = self.demod.locked
            self.log_status(index, be_error, ctrl)
            self.loop.step()

        for handle in self.logs.values():
            handle.close()
        with open(self.out / "bench.txt", "w", encoding="ascii") as handle:
            handle.write(f"samples {len(samples)}\nsymbols {self.symbols}\n"
                         f"nco_freq {self.loop.nco_freq}\nnco_rate {self.loop.nco_rate}\n"
                         f"carrier_freq {self.loop.carrier_freq}\nstate {self.state}\n")

    def log_status(self, index, be_error, ctrl):
        d = self.demod
        row = (int(d.fll_converged(ctrl)), int(d.handover_done(ctrl)), 0, int(abs(d.nu_t) > self.cfg["int_flag"]),
               int(d.locked), int(d.be_alarm()), 0, 0, 0, 0,
               (be_error >> 8) if be_error is not None else (self.last_status[10] if self.last_status else 0),
               d.lock_average >> 7, d.nu_t, d.gain, 0, int(d.confirmed))
        last = self.last_status or (None,) * 16
        if row[:6] != last[:6] or row[15] != last[15] or be_error is not None:
            self.logs["status"].write(f"{index} {self.symbols} " + " ".join(str(v) for v in row) + "\n")
        self.last_status = row


def _unit(phase):
    angle = 2.0 * math.pi * phase / 2.0**64
    return math.cos(angle), math.sin(angle)


def _quantize(value):
    rounded = math.floor(abs(value) + 0.5) * (1 if value >= 0 else -1)
    return max(-(1 << 23), min((1 << 23) - 1, int(rounded)))
