Control
=======

The control unit (``rtl/ctrl/``) holds the register file, the sequencer that
decides what the receiver is doing, and the steering mux that gives the NCO to
exactly one unit at a time. The registers are specified in :doc:`interface`.
``mbt_apb_regs`` serves the bus, the status and the flags, and
``mbt_reg_config`` inside it keeps the shadow and active configuration sets
and runs the commit checks (``mbt_commit_check``). This page covers the
sequencer (``mbt_sequencer``) and the steering (``mbt_nco_steer``).

Sequencer
---------

The sequencer is a state machine on the active configuration and on events
from the acquisition, tracking and holdover units. Its state decides the NCO
owner, the tracking mode and whether the AGC may move. The C/N0 estimator and
the holdover unit that drive HOLDOVER are described in :doc:`holdover`.

.. list-table::
   :header-rows: 1
   :widths: 14 8 14 12 10 42

   * - State
     - Code
     - NCO owner
     - Tracking mode
     - AGC
     - Waits for
   * - IDLE
     - 0
     - host
     - ``TRK_OFF``
     - frozen
     - ``ENABLE``
   * - SEARCH
     - 1
     - acquisition
     - ``TRK_OFF``
     - frozen
     - a candidate
   * - VERIFY
     - 2
     - acquisition
     - ``TRK_OFF``
     - frozen
     - verified or rejected, at most ``VERIFY_TIMEOUT`` x 1,024 loop samples
       per verification
   * - FLL
     - 3
     - tracking
     - ``TRK_FLL``
     - running
     - FLL convergence, at most ``FLL_TIMEOUT`` updates
   * - PLL
     - 4
     - tracking
     - ``TRK_PLL``
     - running
     - first lock within ``PLL_TIMEOUT`` updates, then lock loss
   * - HOLDOVER
     - 5
     - holdover
     - ``TRK_HOLD``
     - frozen
     - the holdover load, then recovery or timeout, at most
       (``timeout`` + 2) C/N0 intervals and one loop sample
   * - REACQUIRE
     - 6
     - acquisition
     - ``TRK_OFF``
     - frozen
     - a candidate, at most ``REACQ_LIMIT`` narrow sweeps

Three time bases are used. A loop sample is a clock in which the decimation
chain delivers a set (``u_decim.set_o.valid``). A tracking update is a clock in
which the tracking unit completes a channel-0 coherent sum
(``u_track.sum_o.valid``). The loop's NCO write for that update follows 54
clocks later (``TRACK_LATENCY`` less ``SUM_LATENCY``, see :doc:`tracking`). A C/N0
interval is 2^I loop samples (``CN0_CFG.INTERVAL_LOG2``), at the end of which
the holdover unit updates its ``loss``, ``recovered`` and ``timeout`` levels.

Transitions
~~~~~~~~~~~

The sequencer looks at its inputs in every clock and changes state on the
next edge. The rows below are tried in order, and the first one that applies
wins, so for example clearing ``ENABLE`` beats an acquisition event in the
same clock.

.. list-table::
   :header-rows: 1
   :widths: 18 42 16 24

   * - From
     - Condition
     - To
     - Kind
   * - any but IDLE
     - ``ENABLE`` is 0
     - IDLE
     - stop
   * - any but IDLE
     - restart commit (flush pulse)
     - SEARCH
     - new search
   * - IDLE
     - ``ENABLE`` is 1
     - SEARCH
     - new search
   * - SEARCH
     - candidate event
     - VERIFY
     -
   * - VERIFY
     - verified event
     - FLL
     - stop acquisition, seed
   * - VERIFY
     - rejected event, VERIFY entered from REACQUIRE
     - REACQUIRE
     - narrow sweep goes on
   * - VERIFY
     - rejected event, VERIFY entered from SEARCH
     - SEARCH
     - sweep goes on
   * - VERIFY
     - ``VERIFY_TIMEOUT`` x 1,024 loop samples since entry
     - SEARCH
     - new search
   * - FLL
     - recovery count above ``RECOVERY_BUDGET``
     - REACQUIRE
     - narrow start
   * - FLL
     - ``loss``, except in the ``seed`` clock
     - HOLDOVER
     - count + 1
   * - FLL
     - ``fll_converged`` high, after at least one update in this visit
     - PLL
     -
   * - FLL
     - ``FLL_TIMEOUT`` updates since entry
     - SEARCH
     - new search
   * - PLL
     - ``loss``
     - HOLDOVER
     - count + 1
   * - PLL
     - ``pll_locked`` falls after it was high in this visit, with ``low``
     - HOLDOVER
     - count + 1
   * - PLL
     - ``pll_locked`` falls after it was high in this visit, or
       ``PLL_TIMEOUT`` updates since entry without ``pll_locked``
     - FLL
     - return, count + 1
   * - HOLDOVER
     - ``loaded``, and recovery count above ``RECOVERY_BUDGET``
     - REACQUIRE
     - narrow start
   * - HOLDOVER
     - ``loaded`` and ``recovered``
     - FLL
     -
   * - HOLDOVER
     - ``loaded`` and ``timeout``
     - REACQUIRE
     - narrow start
   * - REACQUIRE
     - candidate event
     - VERIFY
     -
   * - REACQUIRE
     - sweep-end event with the failed count at ``REACQ_LIMIT`` - 1 or more
     - SEARCH
     - new search

A timeout counts from zero at the entry to the state, so a timeout value of 0
leaves the state on its first clock. The VERIFY count also restarts from zero
at every sideband candidate and line-held event of the acquisition unit,
because the sideband search verifies up to 2 x ``SIDEBAND_STEPS`` further
lines before it reports ``VERIFIED`` or ``REJECTED``, and each of them gets a
full wait. A timeout in the same clock as such an event still ends VERIFY.
A count reaches its limit in the clock after the last update it needs, and
the state changes on the edge after that.
``fll_converged``, ``pll_locked`` and ``handover_done`` are taken as levels.
The FLL ignores
``fll_converged`` until the first update of the visit, so a level left from an
earlier visit cannot skip the FLL.

``low``, ``loss``, ``recovered``, ``timeout`` and ``loaded`` are levels of the
holdover unit's status (see :doc:`holdover`).

The failed count counts the sweep-end events of the acquisition unit in
REACQUIRE and in a VERIFY entered from REACQUIRE. It is cleared by every narrow
start, and it is shown in ``HOLD_STATUS.REACQ_FAILED``. A sweep end in
REACQUIRE that brings it to ``REACQ_LIMIT`` ends the narrow search, so with a
limit of 3 the third narrow sweep without a verified line goes to SEARCH. A
limit of 0 acts as 1. A sweep end counted in VERIFY never leaves VERIFY, and
if it reaches the limit, the first sweep end after the return to REACQUIRE
ends the narrow search.

The holdover unit counts loss and recovery only while a loop or the holdover
unit owns the NCO (FLL, PLL and HOLDOVER), and it clears both counts on the
``seed`` pulse of an entry to FLL from VERIFY. A newly verified line therefore
starts with ``low``, ``loss`` and ``recovered`` low, whatever the C/N0 was
during the search. The clear takes effect on the edge after ``seed``, so in
the ``seed`` clock itself ``loss`` can still show the last carrier, and the
FLL row for ``loss`` does not apply in that clock. A loss that is reported in
the first clock of FLL after a return from PLL or a recovery from HOLDOVER
still sends the sequencer to HOLDOVER in the next clock.

The handover from FLL to PLL happens inside the tracking unit. The sequencer
only changes the mode from ``TRK_FLL`` to ``TRK_PLL``, and the owner stays the
same.

Unit control
~~~~~~~~~~~~

A new search (the rows marked so above) cancels the acquisition unit in the
first clock of SEARCH and starts it in the second, so the unit never sees
start and cancel in the same clock. The same new search pulses
``reset_gain`` to the AGC in the first clock of SEARCH. A narrow start does the
same in REACQUIRE with ``narrow`` set on the start, and it leaves the AGC gain
as it was. The acquisition unit then searches around the NCO, which the
holdover load has left at the extrapolated frequency ramping at the held rate.
A rejected candidate does not restart the unit, because the acquisition unit
carries on with its sweep by itself. A stop (IDLE) and the move from VERIFY to
FLL cancel the acquisition unit in the first clock of the new state.

Clearing ``ENABLE`` ends every state in IDLE in the next clock, HOLDOVER and
REACQUIRE included. In IDLE the host owns the NCO and the steering issues its
rate-zero write, so the NCO stays at the frequency it had. The tracking mode
is ``TRK_OFF`` and the holdover unit sees ``hold`` low, so neither the loop
nor the holdover unit writes the NCO again, even a holdover load whose
computation had started. The top level restarts the measurement unit in the
first clock of IDLE, which drops the measurement interval in progress, so no
measurement record holds samples from before the stop. An interval whose last
set came before the stop is still recorded. The assertions
``idle_releases_nco_a`` and ``idle_no_loop_write_a`` in ``mbt_top`` check the
owner and the writes.

The tracking mode follows the state as in the table. ``track_ctrl.load``
pulses in the first clock of every change of NCO owner to tracking or
acquisition, so the loop reloads its frequency and rate from the NCO when it
takes over, and the FLL after a HOLDOVER visit starts from the held frequency
and rate. The move to the holdover owner needs no load, because the holdover
unit writes the NCO itself. The AGC is frozen in every state but FLL and PLL.

The sequencer drives three signals of the holdover unit:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Signal
     - Meaning
   * - ``hold``
     - High while the state is HOLDOVER. Its rise arms the single NCO load of
       the visit.
   * - ``seed``
     - One-clock pulse in the first clock of FLL when FLL was entered from
       VERIFY, so the estimates of a new carrier start from the verified line
   * - ``locked``
     - High in PLL once ``pll_locked`` and ``handover_done`` have both held
       for ``LOCK_DWELL`` tracking updates, counted from the later of the
       two, and low from the clock in which either falls. Its rise clears the
       recovery count. Only C/N0 intervals spent wholly under it can correct
       the estimates, so the FLL pull-in and the handover never reach them.

COMMIT refuses a ``LOCK_DWELL`` shorter than about four time constants of the
PLL's slowest mode, as the ``LOCK_DWELL`` check of :doc:`interface` computes
them from the PLL coefficients. For loops of the design procedure in
:doc:`tracking` (damping 0.7071), ``locked`` therefore does not rise while the
loop is still settling from the handover. A loop of lower damping or of
another prototype settles more slowly than its coefficients show, and the
host must size the dwell for it. The check lets any dwell through when
``FLL_CONV_THRESH`` is 0 and ``FLL_CONV_DWELL`` is not, because
``fll_converged`` then stays low and the sequencer does not reach PLL. A zero
threshold with a zero convergence dwell does not do this, since a dwell of 0
is met from the first FLL update.

Recovery budget and bounds
--------------------------

Each visit to FLL, PLL and HOLDOVER is bounded by its own counter, but without
more they could alternate forever. A carrier that keeps reaching lock for a
few updates and losing it would send the sequencer from PLL to FLL and back
again without ever searching, and a scintillating carrier could do the same
through HOLDOVER. The recovery count stops that. Every HOLDOVER entry and
every return from PLL to FLL adds one. The count is cleared when ``locked``
rises, and on every entry to IDLE,
SEARCH or REACQUIRE, and nothing else clears it. When the count is above
``RECOVERY_BUDGET``, the next clock in FLL, or in HOLDOVER once the NCO load
has been written, goes to REACQUIRE. The count is shown in
``STATUS.RECOVERY_COUNT``. For example, with a budget of 2 the third return or
HOLDOVER entry in a row without a held lock ends in REACQUIRE.

Let B be ``RECOVERY_BUDGET``, F ``FLL_TIMEOUT``, P ``PLL_TIMEOUT``, H
``HANDOVER_UPDATES`` and L ``LOCK_DWELL``. A visit to FLL takes at most F + 1
updates. A visit to PLL that does not reach the dwell takes at most P + 1
updates before its first lock, at most H more until the handover ends, and
fewer than L + 1 after that, because a lock loss ends the visit. At most B + 1
PLL visits can end in a return before the count passes the budget. So:

   From any entry to FLL, within (B + 1)(F + P + H + L + 3) + 1 tracking
   updates, the sequencer has left FLL and PLL for another state, or
   ``locked`` is high.

The other state is IDLE, SEARCH, REACQUIRE or HOLDOVER, and the bound from
HOLDOVER entry below takes over from there. With the reset values (B = 4,
F = P = L = 1,024, H = 0) the bound is 15,376 updates. The settings are live,
so the bound is counted from the last change of the sequencer settings. The
assertion ``fll_pll_cycle_bounded_a`` in ``mbt_sequencer`` checks this in
simulation with its own counter. The sequencer does not see H, so that
counter skips the updates in which the lock is held and the handover has not
yet ended, and checks the bound with H = 0. The assertions
``verify_bounded_a``, ``fll_bounded_a`` and ``pll_bounded_a`` check the bound of
each wait.

The bound from HOLDOVER entry covers the cycles through HOLDOVER. Let Th be
``HOLD_COUNT.TIMEOUT``, Ni = 2^I the loop samples of a C/N0 interval and
Nu = 2^max(``FLL_SUM_LOG2``, ``PLL_SUM_LOG2``) the loop samples of a tracking
update. A HOLDOVER visit lasts at most (Th + 2) Ni + 1 loop samples. The NCO
load is written within one loop sample and one interval's processing of the
entry, and a timeout of Th results needs at most Th + 1 interval ends after
it. A FLL visit lasts at most (F + 1) Nu loop samples and a PLL visit that does
not reach the dwell at most (P + H + L + 2) Nu. Every HOLDOVER visit is followed by
at most one FLL and one PLL visit before the count grows again, so after at
most B + 1 such rounds the count passes B:

   From any HOLDOVER entry, within
   (B + 1) ((Th + 2) Ni + 1 + (F + P + H + L + 3) Nu) + 2 loop samples, the
   sequencer is in IDLE, SEARCH or REACQUIRE, or ``locked`` is high.

For example, at 1 MSPS with the reset values (B = 4, Th = 16, I = 15,
F = P = L = 1,024) and ``FLL_SUM_LOG2`` = ``PLL_SUM_LOG2`` = 4, this is
5 (18 x 32,768 + 1 + 3,075 x 16) + 2 = 3,195,127 loop samples, about 3.2 s.
Clock cycles between loop samples do not matter, because every wait counts
loop samples, updates or intervals. The settings are live, so the bound holds
from the last change of the sequencer, C/N0, holdover or sum-length settings.

The top level checks both HOLDOVER bounds in simulation with its own loop
sample counters, restarted at every change of those settings:
``holdover_visit_bounded_a`` for one visit and ``holdover_cycle_bounded_a``
for the bound above. The cycle counter stops when the recovery count returns to
zero, which happens only through the held lock or an entry to IDLE, SEARCH or
REACQUIRE, since the count is at least 1 from the HOLDOVER entry until then.
For Ni it uses the larger of the interval setting and the interval that the
C/N0 estimator reported last, because a new interval length takes effect only
at the next interval.

States without a bound are IDLE (until the host sets ``ENABLE``), SEARCH
(while no candidate is found, since the sweep repeats until a line verifies)
and PLL once lock holds. REACQUIRE is bounded by ``REACQ_LIMIT`` narrow
sweeps, whose length is set by the acquisition settings
(see :doc:`acquisition`).

NCO steering
------------

``mbt_nco_steer`` passes the writes of the owner of the current state and
drops the writes of every other unit, without a flag. A write is judged in the
clock in which it reaches the steering, by the owner in that clock, so a write
that is already inside the steering when the owner changes still reaches the
NCO. The steering adds two clocks of latency.

The holdover unit owns the NCO in HOLDOVER and writes it once per visit, in
load mode with frequency and rate. Its frequency is clamped like every other
load.

The host owns the NCO in IDLE. It writes through the nominal frequency and
rate, in load mode, on a COMMIT accepted in IDLE and when ``ENABLE`` is set
(see :doc:`interface`). When the sequencer enters IDLE from another state, the
steering issues one write of its own in that first clock: load mode with only
the rate enabled and a rate of zero, so the NCO stays at the frequency it had.

Every load-mode write that carries a frequency is clamped to the tracking
limits ``FMIN`` and ``FMAX``. A frequency exactly at a limit counts as
clamped, because the loop filters limit their own written frequency to the
tracking limits and keep their rate. In the first clock the frequency of every
writer is compared with both limits as two 32-bit halves, and the owner then
picks the results of its own writer, so the compares do not wait for the
sequencer state. The clamp is applied in the second clock. A clamped write also
loads a zero rate. Its own rate would carry the NCO past the limit, because
the NCO ignores its trip point for four clocks after a frequency write (see
:doc:`frontend`). The limit lies past the NCO's own trip point, which is 2^36
inside it, so the NCO's clamp then trips and loads ``FMAX - 2^37`` (or
``FMIN + 2^37`` on the low side), and the NCO ends there with zero rate, as
the front end's clamp table gives. A clamped write raises
``FLAGS.CLAMP_HIT``. Add-mode writes pass unchanged, since only the NCO knows
the frequency they land on, and the NCO clamps its own running frequency (see
:doc:`frontend`).

The assertions ``one_owner_a`` and ``only_owner_passes_a`` check that no more
than one unit gets through and only the owner. ``load_inside_limits_a``
checks the clamp and ``clamped_write_stops_a`` its zero rate.
