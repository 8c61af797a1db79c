"""Sequencer rules of the telemetry demodulator: transitions, owners, loop control and waits."""

from .tlm_regs import CAUSE, CAUSES, STATE, STATES

NCO_SETTLE = 16
SWEEP_CLOCKS = 32

# (from, cause) -> to; "any" stands for every state but IDLE
TRANSITIONS = {
    ("any", "DISABLE"): "IDLE",
    ("any", "RESTART"): "PULL_IN",
    ("IDLE", "ENABLE"): "PULL_IN",
    ("PULL_IN", "CONVERGED"): "LOCK",
    ("PULL_IN", "FLL_TIMEOUT"): "SWEEP",
    ("SWEEP", "STEP_DONE"): "PULL_IN",
    ("LOCK", "BAND_EDGE"): "PULL_IN",
    ("LOCK", "LOCKED"): "TRACK",
    ("LOCK", "LOCK_TIMEOUT"): "PULL_IN",
    ("TRACK", "BAND_EDGE"): "PULL_IN",
    ("TRACK", "LOCK_LOST"): "HOLD",
    ("HOLD", "LOCKED"): "LOCK",
    ("HOLD", "HOLD_TIMEOUT"): "PULL_IN",
}

OWNER = {"IDLE": 0, "PULL_IN": 2, "SWEEP": 1, "LOCK": 2, "TRACK": 2, "HOLD": 3}

# Loop control levels (run, fll, costas, hold) in each state
LEVELS = {
    "IDLE": (0, 0, 0, 0),
    "PULL_IN": (1, 1, 0, 0),
    "SWEEP": (1, 0, 0, 0),
    "LOCK": (1, 1, 1, 0),
    "TRACK": (1, 0, 1, 0),
    "HOLD": (1, 0, 0, 1),
}
STATE_OF_LEVELS = {levels: state for state, levels in LEVELS.items()}


def locked(state, carrier_locked, lock_confirmed, handover_done):
    """Whether the LOCKED cause fires in a state, from the demodulator status levels.

    HOLD returns to LOCK on the lock alone. LOCK goes on to TRACK only on a lock
    confirmed after the handover, because a lock carried from PULL_IN through the
    handover can come from the FLL alone.
    """
    if state == "HOLD":
        return bool(carrier_locked)
    if state == "LOCK":
        return bool(carrier_locked and lock_confirmed and handover_done)
    return False


def legal(source, cause, target):
    """Whether an event (codes) is a row of the transition table."""
    if not (0 <= source < len(STATES) and 0 <= target < len(STATES) and 0 <= cause < len(CAUSES)):
        return False
    s, c, t = STATES[source], CAUSES[cause], STATES[target]
    if s != "IDLE" and ("any", c) in TRANSITIONS:
        return TRANSITIONS[("any", c)] == t
    return TRANSITIONS.get((s, c)) == t


def wait_clocks(source, cause, settings):
    """Clocks from the entry to the exit of a visit that ends by a counted wait, or None."""
    if source == STATE["SWEEP"] and cause == CAUSE["STEP_DONE"]:
        return SWEEP_CLOCKS
    if source == STATE["PULL_IN"] and cause == CAUSE["FLL_TIMEOUT"]:
        return settings["fll_timeout"] * settings["be_clocks"]
    if source == STATE["LOCK"] and cause == CAUSE["LOCK_TIMEOUT"]:
        return settings["lock_timeout"] * settings["symbol_clocks"]
    if source == STATE["HOLD"] and cause == CAUSE["HOLD_TIMEOUT"]:
        return settings["hold_timeout"] * settings["symbol_clocks"]
    return None


def sweep_offset(index):
    """Step offset k of sweep step i in centre-out order."""
    return 0 if index == 0 else ((index + 1) // 2 if index % 2 else -(index // 2))


SETTLE_MAX = 65535


def settled(clocks_since_clear, settings):
    """STATUS.SETTLED, which the status packet repeats as TIMING_SETTLED.

    The settle count adds one every SYMBOL_CLOCKS clocks from the last clear of
    the loops and holds at 65,535. A sweep step does not restart it.
    """
    count = min(clocks_since_clear // settings["symbol_clocks"], SETTLE_MAX)
    return count >= settings["timing_settle"]
