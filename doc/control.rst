Control
=======

The control unit (``rtl/ctrl/``) holds the register file, the sequencer that
decides what the receiver is doing, and the steering mux that gives the NCO to
exactly one unit at a time. The registers are specified in :doc:`interface`.
This page covers the sequencer (``mbt_sequencer``) and the steering
(``mbt_nco_steer``).

Sequencer
---------

The sequencer is a state machine on the active configuration and on events
from the acquisition and tracking units. Its state decides the NCO owner, the
tracking mode and whether the AGC may move.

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
     - not entered in this release
   * - REACQUIRE
     - 6
     - acquisition
     - ``TRK_OFF``
     - frozen
     - not entered in this release

Two time bases are used. A loop sample is a clock in which the decimation
chain delivers a set (``u_decim.set_o.valid``). A tracking update is a clock in
which the tracking unit completes a channel-0 coherent sum
(``u_track.sum_o.valid``), which is also when the loop writes the NCO.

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
     - stop acquisition
   * - VERIFY
     - rejected event
     - SEARCH
     - sweep goes on
   * - VERIFY
     - ``VERIFY_TIMEOUT`` x 1,024 loop samples since entry
     - SEARCH
     - new search
   * - FLL
     - recovery count above ``RECOVERY_BUDGET``
     - SEARCH
     - new search
   * - FLL
     - ``fll_converged`` high, after at least one update in this visit
     - PLL
     -
   * - FLL
     - ``FLL_TIMEOUT`` updates since entry
     - SEARCH
     - new search
   * - PLL
     - ``pll_locked`` falls after it was high in this visit
     - FLL
     - return, count + 1
   * - PLL
     - ``PLL_TIMEOUT`` updates since entry without ``pll_locked``
     - FLL
     - return, count + 1

A timeout counts from zero at the entry to the state, so a timeout value of 0
leaves the state on its first clock. The VERIFY count also restarts from zero
at every sideband candidate and line-held event of the acquisition unit,
because the sideband search verifies up to 2 x ``SIDEBAND_STEPS`` further
lines before it reports ``VERIFIED`` or ``REJECTED``, and each of them gets a
full wait. A timeout in the same clock as such an event still ends VERIFY.
A count reaches its limit in the clock after the last update it needs, and
the state changes on the edge after that.
``fll_converged`` and ``pll_locked`` are taken as levels. The FLL ignores
``fll_converged`` until the first update of the visit, so a level left from an
earlier visit cannot skip the FLL.

The handover from FLL to PLL happens inside the tracking unit. The sequencer
only changes the mode from ``TRK_FLL`` to ``TRK_PLL``, and the owner stays the
same.

Unit control
~~~~~~~~~~~~

A new search (the rows marked so above) cancels the acquisition unit in the
first clock of SEARCH and starts it in the second, so the unit never sees
start and cancel in the same clock. The same new search pulses
``reset_gain`` to the AGC in the first clock of SEARCH. A rejected candidate
does not restart the unit, because the acquisition unit carries on with its
sweep by itself. A stop (IDLE) and the move from VERIFY to FLL cancel the
acquisition unit in the first clock of the new state. ``narrow`` is set only
with a start in REACQUIRE.

The tracking mode follows the state as in the table, and ``track_ctrl.load``
pulses in the first clock of every change of NCO owner, so the loop reloads its
frequency and rate from the NCO when it takes over. The AGC is frozen in every
state but FLL and PLL.

Recovery budget and the FLL/PLL bound
-------------------------------------

Each visit to FLL and PLL is bounded by its own counter, but without more the
two could alternate forever: a carrier that keeps reaching lock for a few
updates and losing it would send the sequencer from PLL to FLL and back again
without ever searching. The recovery count stops that. Every return from PLL
to FLL adds one. The count is cleared when PLL lock has held for
``LOCK_DWELL`` consecutive updates, and on every entry to SEARCH or IDLE, and
nothing else clears it. When a return takes the count above
``RECOVERY_BUDGET``, the sequencer leaves FLL for SEARCH in the next clock.
The count is shown in ``STATUS.RECOVERY_COUNT``. For example, with a budget of
2 the third return in a row without a held lock ends in SEARCH.

Let B be ``RECOVERY_BUDGET``, F ``FLL_TIMEOUT``, P ``PLL_TIMEOUT`` and L
``LOCK_DWELL``. A visit to FLL takes at most F + 1 updates. A visit to PLL that
does not reach the dwell takes at most P + 1 updates before its first lock and
fewer than L + 1 after it, because a lock loss ends the visit. At most B + 1
PLL visits can end in a return before the count passes the budget. So:

   From any entry to FLL, within (B + 1)(F + P + L + 3) + 1 tracking updates,
   the sequencer has left FLL and PLL for SEARCH or IDLE, or has held PLL lock
   for L updates.

With the reset values (B = 4, F = P = L = 1,024) the bound is 15,376 updates.
The settings are live, so the bound is counted from the last change of the
sequencer settings. The assertion ``fll_pll_cycle_bounded_a`` in
``mbt_sequencer`` checks this in simulation with its own counter, and
``verify_bounded_a``, ``fll_bounded_a`` and ``pll_bounded_a`` check the bound of
each wait. The same bound will also count HOLDOVER entries once that state
exists, and the exit will then be REACQUIRE instead of SEARCH.

States without a bound are IDLE (until the host sets ``ENABLE``), SEARCH
(while no candidate is found, since the sweep repeats until a line verifies)
and PLL once lock holds.

NCO steering
------------

``mbt_nco_steer`` passes the writes of the owner of the current state and
drops the writes of every other unit, without a flag. A write is judged in the
clock in which it reaches the steering, by the owner in that clock, so a write
that is already inside the steering when the owner changes still reaches the
NCO. The steering adds two clocks of latency.

The host owns the NCO in IDLE. It writes through the nominal frequency and
rate, in load mode, on a COMMIT accepted in IDLE and when ``ENABLE`` is set
(see :doc:`interface`). When the sequencer enters IDLE from another state, the
steering issues one write of its own in that first clock: load mode with only
the rate enabled and a rate of zero, so the NCO stays at the frequency it had.

Every load-mode write that carries a frequency is clamped to the tracking
limits ``FMIN`` and ``FMAX``. The compare runs as two 32-bit halves in the
first clock and the clamp is applied in the second. A clamped write raises
``FLAGS.CLAMP_HIT``. Add-mode writes pass unchanged, since only the NCO knows
the frequency they land on, and the NCO clamps its own running frequency (see
:doc:`frontend`).

The assertions ``one_owner_a`` and ``only_owner_passes_a`` check that no more
than one unit gets through and only the owner, and ``load_inside_limits_a``
checks the clamp.
