Telemetry control
=================

The control unit of the telemetry demodulator (``rtl/tlm_ctrl/``) holds the
register file, the sequencer that decides what the demodulator is doing, and
the steering mux that gives the NCO to one writer at a time. The registers,
the commit checks and the restart handshake are specified in the telemetry
section of :doc:`interface`. ``mbt_tlm_regs`` serves the bus, the status and
the flags, ``mbt_tlm_reg_config`` inside it keeps the shadow, pending and
active sets, and ``mbt_tlm_commit_check`` runs the checks. This page covers
the sequencer (``mbt_tlm_sequencer``) and the steering with its sweep
(``mbt_tlm_nco_steer`` and ``mbt_tlm_sweep``).

Sequencer
---------

We start the demodulator by writing the predicted carrier frequency and rate
to ``SEQ_NOMINAL_*``, committing, and setting ``ENABLE``. The host load puts
the prediction into the NCO, and the sequencer enters PULL_IN, where the
timing loop and the band-edge FLL start together. Once the FLL has converged
and the timing loop has settled, LOCK starts the Costas loop through the
handover, and the carrier lock detector takes the sequencer to TRACK, the only
state in which symbol packets are sent. If the FLL does not converge in time,
SWEEP moves the NCO to the next step of a centre-out sweep and PULL_IN starts
again there.

.. list-table::
   :header-rows: 1
   :widths: 12 6 10 30 42

   * - State
     - Code
     - NCO owner
     - Loop control
     - Waits for
   * - IDLE
     - 0
     - host
     - nothing runs
     - ``ENABLE``, then ``TLM_NCO_SETTLE`` (16) clocks
   * - PULL_IN
     - 1
     - loops
     - ``run``, ``fll``
     - FLL convergence and a settled timing loop, at most ``FLL_TIMEOUT``
       FLL updates
   * - SWEEP
     - 2
     - sweep
     - ``run``
     - the sweep write, exactly ``TLM_SWEEP_CLOCKS`` (32) clocks
   * - LOCK
     - 3
     - loops
     - ``run``, ``costas``, ``fll``
     - carrier lock confirmed after the handover, at most ``LOCK_TIMEOUT``
       symbols
   * - TRACK
     - 4
     - loops
     - ``run``, ``costas``
     - loss of lock or a band-edge alarm
   * - HOLD
     - 5
     - none
     - ``run``, ``hold``
     - lock regained, at most ``HOLD_TIMEOUT`` symbols

The names in the loop control column are fields of ``tlm_loop_ctrl_t``. A
field not listed is low. ``fll`` stays high in LOCK so that the FLL terms can
still be added during the handover, which the carrier unit ends by itself
after ``HANDOVER_UPDATES`` Costas updates.

Time base
~~~~~~~~~

Every wait of the sequencer is counted in clocks, so its bound does not depend
on the data path delivering anything. A symbol is ``SYMBOL_CLOCKS`` clocks and
an FLL update is ``BE_CLOCKS`` clocks, both the nominal values that the host
writes. Two prescalers count these clocks and restart at every state entry, so
a wait of n symbols lasts exactly n x ``SYMBOL_CLOCKS`` clocks after the entry,
and a wait of 0 leaves in the first clock of the state. At 1 Msym/s the
reset values give a symbol every 600 clocks and an FLL update every 400.

The settle count runs apart from the states. It counts symbols from the last
``clear`` of the loops, holds at 65,535, and the timing loop counts as settled
once it has reached ``TIMING_SETTLE`` (``STATUS.SETTLED``). A sweep step does
not restart it, because the timing loop does not depend on the carrier.

Transitions
~~~~~~~~~~~

The sequencer looks at its inputs in every clock and changes state on the
next edge. The rows are tried in order, and the first that applies wins.
Each transition sends one event to the output unit with the old state, the
new state and the cause, and ``STATUS.CAUSE`` keeps the last cause.

.. list-table::
   :header-rows: 1
   :widths: 14 44 12 30

   * - From
     - Condition
     - To
     - Cause (``tlm_cause_e``)
   * - any but IDLE
     - ``ENABLE`` is 0
     - IDLE
     - 2 ``DISABLE``
   * - any but IDLE
     - restart applied (flush pulse)
     - PULL_IN
     - 3 ``RESTART``
   * - IDLE
     - ``ENABLE`` is 1 and ``TLM_NCO_SETTLE`` clocks have passed since it
       was seen
     - PULL_IN
     - 1 ``ENABLE``
   * - PULL_IN
     - ``fll_converged`` and settled, after at least one FLL update in this
       visit
     - LOCK
     - 4 ``CONVERGED``
   * - PULL_IN
     - ``FLL_TIMEOUT`` FLL updates since entry
     - SWEEP
     - 5 ``FLL_TIMEOUT``
   * - SWEEP
     - ``TLM_SWEEP_CLOCKS`` clocks since entry
     - PULL_IN
     - 6 ``STEP_DONE``
   * - LOCK
     - ``be_alarm``
     - PULL_IN
     - 10 ``BAND_EDGE``
   * - LOCK
     - ``carrier_locked``, ``lock_confirmed`` and ``handover_done``
     - TRACK
     - 7 ``LOCKED``
   * - LOCK
     - ``LOCK_TIMEOUT`` symbols since entry
     - PULL_IN
     - 8 ``LOCK_TIMEOUT``
   * - TRACK
     - ``be_alarm``
     - PULL_IN
     - 10 ``BAND_EDGE``
   * - TRACK
     - ``carrier_locked`` is 0
     - HOLD
     - 9 ``LOCK_LOST``
   * - HOLD
     - ``carrier_locked``
     - LOCK
     - 7 ``LOCKED``
   * - HOLD
     - ``HOLD_TIMEOUT`` symbols since entry
     - PULL_IN
     - 11 ``HOLD_TIMEOUT``

``fll_converged``, ``carrier_locked``, ``lock_confirmed``, ``handover_done``
and ``be_alarm`` are levels of the demodulator status. PULL_IN ignores
``fll_converged`` until the first FLL update of the visit has passed, so a
level left from before a sweep step cannot skip the FLL. A restart applied in
PULL_IN gives the event PULL_IN to PULL_IN.

A handover, or a load that comes without ``clear``, restarts the lock average
and clears ``lock_confirmed`` but keeps ``carrier_locked`` (see
:doc:`tlm_carrier`). LOCK therefore needs the lock confirmed on the new
average, that is, the lock dwell D of the carrier page of consecutive
metrics at or above ``LOCK_THRESH`` while the Costas loop steers. A lock seen
in PULL_IN while only the FLL steered cannot carry the sequencer into TRACK,
and with a ``LOCK_DWELL`` sized by the carrier page's rule (section "Lock
dwell and Costas pull-in") neither can the beat of a Costas loop that still
slips cycles while it pulls in. The same holds after a band-edge alarm.
Because the restarted average must first reach ``LOCK_THRESH`` and then hold
for D metrics, ``LOCK_TIMEOUT`` must exceed D by the symbols of that rise, or
every LOCK visit from PULL_IN ends in its timeout.
The detector clears the confirmation one clock after the handover pulse, so
LOCK does not go to TRACK in the clock of the pulse. The assertions
``track_needs_confirmed_a`` and ``no_track_on_handover_a`` check that TRACK is
entered from LOCK only with a confirmed lock and never in that clock.

The loops get these pulses of ``tlm_loop_ctrl_t``:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Pulse
     - When
   * - ``clear``
     - First clock of PULL_IN entered from IDLE or by a restart. Every loop
       state, the AGC gain and the settle count start again.
   * - ``load``
     - First clock of every entry to PULL_IN, so the loops take the NCO
       frequency and rate that the host, the sweep or HOLD left
   * - ``handover``
     - First clock of LOCK entered from PULL_IN. A LOCK entered from HOLD
       gets no pulse and keeps the loop state. The carrier unit clears its
       handover count while ``costas`` is low, so it counts the handover again
       there (see :doc:`tlm_carrier`).

The writes that ``load`` relies on have landed by then. IDLE waits
``TLM_NCO_SETTLE`` clocks after ``ENABLE`` for the host load, and SWEEP ends
10 clocks after its write leaves the sweep, which covers the two clocks of the
steering and the four of the NCO status. The assertions ``enable_to_idle_a``,
``owner_per_state_a`` and ``one_owner_a`` in ``mbt_tlm_sequencer`` check the
first rows and the owner table.

Loss of lock and false lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Costas detector repeats every Rs/M, so a Costas loop can settle a whole
multiple of Rs/M away from the carrier with the lock detector reading high.
Two things keep such a lock from lasting. The Costas loop only starts after
the band-edge FLL has centred the spectrum, and the band-edge error stays
watched in LOCK and TRACK. A carrier that sits off centre keeps the averaged
error above ``ALARM_THRESH``, the carrier unit raises ``be_alarm`` after
``ALARM_DWELL`` FLL updates, and the sequencer goes back to PULL_IN from the
NCO frequency in use. If the FLL cannot pull in from there, the sweep carries
on with its next step around the centre, which is kept.

A lock lost in TRACK enters HOLD. The loop filters are frozen there, the loops
write nothing and the NCO runs on with the frequency and rate it had, so a
short fade costs no re-acquisition. If the lock detector reads locked again
within ``HOLD_TIMEOUT`` symbols, the sequencer returns to TRACK through LOCK,
which needs ``handover_done`` and a confirmed ``carrier_locked`` and checks
the band-edge alarm once more. A relock in HOLD takes the same lock dwell and
is confirmed in the same update. Otherwise PULL_IN starts again from the held
frequency, and the sweep centre moves there (below). Note that with the Costas loop frozen
the lock detector reads high again only when the held frequency and phase
still fit the carrier, so HOLD serves short fades.

Bounds
~~~~~~

Every state but IDLE and TRACK has a bound in clocks, measured from its entry
with the settings that were active at the entry:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Longest visit in clocks
   * - IDLE after ``ENABLE``
     - ``TLM_NCO_SETTLE`` + 1
   * - PULL_IN
     - (``FLL_TIMEOUT`` + 1) x ``BE_CLOCKS`` + 1
   * - SWEEP
     - ``TLM_SWEEP_CLOCKS`` + 1
   * - LOCK
     - (``LOCK_TIMEOUT`` + 1) x ``SYMBOL_CLOCKS`` + 1
   * - HOLD
     - (``HOLD_TIMEOUT`` + 1) x ``SYMBOL_CLOCKS`` + 1

IDLE waits for the host, and TRACK lasts as long as the lock holds. A cycle of
PULL_IN and SWEEP has no end while no carrier is found, since the sweep starts
again from the centre after its last step, in the way the receiver's search
repeats. With the reset values a PULL_IN visit is at most 410,001 clocks
(0.68 ms) and a LOCK or HOLD visit at most 615,001 clocks. The settings are
live, so each bound holds from the last change of the sequencer or carrier
settings. The assertions ``pull_in_bounded_a``, ``sweep_bounded_a``,
``lock_bounded_a``, ``hold_bounded_a`` and ``idle_settle_bounded_a`` check
them in simulation with counters of their own.

NCO steering
------------

``mbt_tlm_nco_steer`` passes the writes of the owner of the current state and
drops every other write without a flag. A write is judged in the clock in
which it reaches the steering, by the owner in that clock, and the steering
adds two clocks of latency, as in the receiver.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Owner
     - States
     - Writes
   * - host
     - IDLE
     - The host load (load mode, frequency and rate), and one write of a zero
       rate in the first clock of IDLE after another state, so the NCO stays
       where it was
   * - sweep
     - SWEEP
     - One add-mode write per visit
   * - loops
     - PULL_IN, LOCK, TRACK
     - The demodulator's ``nco_cmd_o``
   * - none
     - HOLD
     - Nothing passes

A load-mode write that carries a frequency at or beyond a tracking limit is
clamped to it in two stages as in the receiver, with the compares of each writer split into
32-bit halves ahead of the owner select. A clamped write also loads a zero
rate and sets ``FLAGS.CLAMP_HIT``. As in the receiver, the NCO's own clamp
then moves the frequency 2^37 inside the limit, where it stays with zero
rate. Add-mode writes pass unchanged, and the NCO
clamps its own running frequency. The assertions ``one_owner_a`` and
``only_owner_passes_a`` check the select, ``none_in_hold_a`` checks HOLD and
``load_inside_limits_a`` the clamp.

Sweep
~~~~~

The sweep steps the NCO around a frame that moves like the predicted carrier.
The frame frequency is loaded with ``NOMINAL`` and its rate with
``NOMINAL_RATE`` at every host load (see :doc:`interface`), and from then on
it advances by its rate one clock after every clock with ``adc_valid_i``
high, as the NCO does when nobody writes it. A
timeout in HOLD moves the frame to the NCO's frequency and rate at the
entry to PULL_IN, so a lost carrier is searched for around the place where it
was held.

Step i of the sweep sits k steps from the frame, in centre-out order. A step
is ``SWEEP_STEP`` placed at bit 32 of the 64-bit frequency word, that is,
``SWEEP_STEP`` x 2^16 NCO frequency units of 600 MHz / 2^48 (0.1397 Hz):

.. code-block:: text

   i   0   1   2   3   4  ...  2S-1  2S
   k   0  +1  -1  +2  -2  ...   +S   -S

where S is ``SWEEP_STEPS``. ENABLE, a restart and a HOLD timeout start at
step 0. Each FLL timeout moves on to the next step, and after step 2S the
sweep starts again at step 0. With S = 0 every step is the centre, so a SWEEP
visit only takes back what the FLL moved. ``STATUS.SWEEP_INDEX`` shows i. A
LOCK timeout and a band-edge alarm keep i, so the next FLL timeout goes on
from there.

The write of step i is an add-mode write of both words:

.. code-block:: text

   freq = frame + k x SWEEP_STEP x 2^32 - nco_freq     (64-bit words)
   rate = frame_rate - nco_rate

where ``nco_freq`` and ``nco_rate`` are the NCO status. The NCO then sits at
the frame plus the offset and ramps at the frame rate, whatever the loops did
in the last PULL_IN, and the Doppler ramp since ``ENABLE`` is kept. The sweep
takes the status 17 clocks after the SWEEP entry, long after every loop write
that was inside the steering at the owner change has reached the NCO, and the
status is 4 clocks old. The frequency of the write is thus off by the rate
times about 4 clocks. The frame also stands still for 2 clocks of each
step while its partial carries settle, so it falls behind the predicted
carrier by twice its rate per step. At the 5 kHz/s Doppler rate the rate is
about 4 frequency units (8.3 uHz) a clock, so both errors are some tens of
micro-hertz. The 64-bit sums are formed 22 bits at a time over three clocks.

The step must be at most the FLL's pull-in range, which :doc:`tlm_carrier`
derives, so that a carrier lies well inside the range of some step, including
a carrier exactly between two steps, which is half a step from both. The
register file does not check this rule (see :doc:`interface`), so the host
must follow it. For example, at 1 Msym/s a step of Rs/16 = 62.5 kHz is
``SWEEP_STEP`` = 447,392 (0x6D3A0), and 8 steps each side cover plus or minus
0.5 MHz.
