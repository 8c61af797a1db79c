Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no part
in it and who saw only the requirements and the plan. They worked concrete
cases through it and reported only the faults they could show with a failing
case. Later readings of the plan added the cases in the other tables. Each
row gives the fix that went into the specification and the test or run that
covers it. A row whose test is not written yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Discriminators on single loop samples. At 35 dB-Hz a loop sample is
       -2 dB SNR at 5 kSPS and -25 dB at 1 MSPS, the arctangent loses most
       of its slope and its noise is about twice linear theory.
     - high
     - A coherent accumulator of M samples feeds the CORDIC, with separate M
       for FLL and PLL. The loop updates once per sum and its coefficients are
       designed for the discrete loop with its update period and delay.
     - ``make test-track``: RMS phase error against Bn/(C/N0).
   * - The candidate goes stale under Doppler rate. A 21-step sweep at
       125 kSPS lasts 2.8 s, so a 5 kHz/s carrier is 110 bins away by
       verification. Absolute NCO loads also drop the search ramp.
     - high
     - The sweep is relative to a frame frequency that advances at the search
       rate, every retune is an add-mode write, and a candidate is verified
       straight after the step that found it.
     - ``make test-acq``: Doppler ramp with a search rate 1% wrong.
   * - Holdover holds a lagged frequency. An exponential average of a
       5 kHz/s ramp lags by up to 1.5 kHz, and a power-of-two interval in
       loop samples is not a shift in NCO rate units.
     - high
     - Alpha-beta tracker referred to the interval midpoint, corrected only
       by intervals wholly in lock with good C/N0, on an ADC-sample time base,
       with the rate conversion done by the shared divider.
     - ``make test-holdover_ind``: ``ramp_fade`` (5 kHz/s ramp, 5 s fade),
       ``drift_recover``, ``drift_timeout``.
   * - The NCO clamp equals the search window, so a LEO pass with +850 kHz
       Doppler and a +/-20 kHz window is lost within seconds.
     - high
     - Separate host tracking limits clamp the NCO in every state. The search
       window only bounds the sweep.
     - ``make test-frontend``: ``clamp_limits``. ``make test-track``:
       ``track_limits`` (the loop's own clamp on both sides of zero).
   * - The clamp inside the one-clock frequency recurrence needs about 3.5 ns
       against 1.667 ns, and a recurrence cannot be pipelined.
     - medium
     - A pipelined late comparator against each limit minus a guard, which
       then zeroes the rate and loads a value inside the limit through the
       skewed write path.
     - ``make test-frontend``: ``clamp_limits``, ``clamp_release``. Timing:
       ``make synth`` (the NCO paths still miss, see the README).
   * - HOLDOVER and FLL can alternate forever under scintillation, each visit
       inside its own counter.
     - medium
     - A recovery budget counts HOLDOVER entries and is cleared only after
       PLL lock has held for a dwell. When it runs out the sequencer leaves
       for REACQUIRE.
     - ``make formal``: ``sequencer_holdover`` proves the bound from HOLDOVER
       entry at small settings. ``make test-holdover_ind``: ``scintillation``.
   * - SEARCH and VERIFY can loop on a strong spurious line that wins every
       sweep and seldom verifies.
     - medium
     - A four-entry exclusion list of failed candidates, held for a host-set
       number of sweeps, and the sweep goes on from the next step.
     - ``make test-acq``: beacon beside a stronger wideband hump.
   * - A missing or early PPS makes timestamps repeat, and a glitch edge
       advances the seconds for good.
     - medium
     - Flywheel at the last measured period with a free-running flag, and an
       acceptance window around the expected edge.
     - ``make test-output``: ``pps_missing``, ``pps_glitch``, ``rearm``.
       ``make test-top``: ``rec_pps_time``.
   * - The 100-seed acquisition statistic at the top level would take
       5e8 to 2e9 clocks.
     - high
     - The statistic runs at the acquisition bench, fed back to back. One or
       two seeds run at the top level.
     - ``make test-acq`` (statistic) and ``make test-top`` (main path).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Once the NCO clamp trips it reloads the limit, so the comparator stays
       tripped and stale results undo every later in-range write.
     - high
     - The clamp loads a value inside the trip threshold and discards
       comparator results older than the latest frequency write.
     - ``make test-frontend``: clamp release test.
   * - FLL and PLL can alternate forever outside the recovery budget when
       lock breaks before the dwell while C/N0 is good.
     - medium
     - PLL-to-FLL returns count against the same recovery budget, which is
       cleared only after the lock dwell. FLL leaves for the search when it
       runs out.
     - ``make formal``: ``sequencer_holdover``, with the assertions
       ``holdover_cycle_bounded_a`` and ``fll_pll_cycle_bounded_a``. No
       directed test of a repeated lock loss yet.
   * - Holdover keeps the estimates of an earlier carrier after a new
       acquisition.
     - medium
     - A successful verification loads both estimates from the NCO, and the
       first qualifying interval loads the measured values.
     - ``make test-holdover_ind``: ``verify_seed``. ``make test-holdover``:
       ``verify_seed``.
   * - A PPS edge one clock late is counted twice or makes time repeat.
     - medium
     - A PPS is declared missing only when its window closes, and the count
       is then preset to the clocks elapsed since the expected edge.
     - ``make test-output``: ``pps_late`` (with a window of 50 clocks and of
       0).
   * - The AGC headroom is used up by noise at low C/N0, so channel 0 clips
       and ratios between channels change.
     - medium
     - The AGC target and maximum gain leave about 45 dB above the levelled
       carrier.
     - The levels are stated in the tracking specification. ``make
       test-meas``: ``crosspolar``. No test plays noise at 35 dB-Hz through
       the AGC at 1 MSPS yet.
   * - A steady telemetry sideband passes verification while the carrier is
       outside the band.
     - medium
     - Line discrimination checks the steps within a host-set distance of a
       verified line and hands over the strongest.
     - ``make test-acq``: ``sideband``.

Third review
------------

A later round changed the architecture in six places: the halfband histories
moved into RAM, the record stream gained a prefetch buffer, the loops got a
new third-order prototype and handover rules, holdover and the sequencer got
new counting and lock rules, the sine was redesigned for one rounding, and the
acquisition takes the noise density off the window bins. These changes were
reviewed from the documents alone in the same way. The reviewers recomputed
the bank accesses per pass at R = 16, the sine error budget and spur bound,
the third-order noise bandwidth and coefficient table, the largest Bn T table,
the held-rate bound and the acquisition bias table, and found them right. They
worked the prefetch buffer through steady streaming, TREADY falling in a
refill clock, a long stall and a shared RAM, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A C/N0 interval that was mostly SEARCH and VERIFY ends just after the
       seed. With LOSS_COUNT = 1 its low result counts, because the owner was
       only checked in the result's clock, and a newly verified carrier goes
       to HOLDOVER.
     - medium
     - Each interval carries an owner flag, cleared by any tick that neither
       a loop nor the holdover unit owns. Only results of intervals with the
       flag set count.
     - ``make test-holdover_ind`` with the updated model; ``make test-top``:
       ``seq_low_search``.
   * - With a long handover (2,000 updates) and the reset lock dwell, the
       lock level rises while the FLL terms are still in, so an interval from
       the handover qualifies and loads the held rate.
     - medium
     - The lock level rises only after the handover has ended, with the dwell
       counted from the later of lock and handover end.
     - ``make formal``: ``sequencer_holdover`` (``locked_after_dwell``);
       ``make test-holdover_ind``.
   * - The lock dwell was sized from the second-order transient, while the
       held rate comes from the loop only with the third-order loop, whose
       slowest mode is slower.
     - low
     - The holdover document sizes the dwell from the third-order loop (four
       time constants of 128 ms).
     - Document only.
   * - Nothing bounded the noise of the rate that the FLL hands to the
       third-order PLL, which the PLL sees as a rate step.
     - low
     - A FLL design rule in the tracking document: three times the RMS rate
       noise of the converged FLL stays below the PLL's rate-step limit.
     - Document only; ``make test-track``: ``rate_step_handover``.
   * - The product correction of the multiply-accumulate, as written, did not
       restore the signed product for a negative coefficient.
     - low
     - The text was incomplete, not the design. The decimation document now
       states that the row of coefficient bit 17 is inverted and gives a
       worked example.
     - ``make test-decim`` (bit-exact).
   * - The interface document used a dump delay that was defined nowhere, and
       the measurement document still named a COMMIT as the only restart.
     - low
     - The defined result latency is named, and the restart on entry to IDLE
       is listed.
     - Document only.
   * - The sine is wider than the 18 bits that the requirements name, and no
       document said so.
     - low
     - Kept at 22 bits, because the error budget needs it for 110 dBc. The
       front-end document and the README state the departure.
     - ``make test-frontend``: the spur searches.

Fourth review
-------------

Three later changes were reviewed from the documents in the same way: the
line test and the silent-input rule of the acquisition, the COMMIT checks on
the CIC pre-shift and the two dwells, and the rule that a seed clears the
owner flag of its interval. The reviewers recomputed the false-rejection
figures of the line test from the statistics of averaged periodogram bins with
the exact 1,024-point kernel and by Monte Carlo, the CIC pre-shift bound from
the register frames and the lock-dwell inequalities from the coefficient
formats, and found them right. They worked a line near a band edge, beside an
exclusion range, a hump edge, a silent and a noise-only input, a COMMIT beside
a shadow write and the reset set.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The dwell checks were bypassed whenever ``FLL_CONV_THRESH`` was 0, on
       the premise that the FLL then never converges. With
       ``FLL_CONV_DWELL`` at 0 too it converges on its first update, so a
       narrow loop with a short lock dwell was accepted. The reset set was
       that case.
     - medium
     - Both dwell checks are bypassed only for a zero threshold with a
       nonzero dwell, and ``FLL_CONV_DWELL`` resets to 1, so the reset set
       still passes and never converges.
     - ``make test-top``: ``reg_reset``, ``reg_commit``,
       ``commit_lock_dwell``. The zero-threshold, zero-dwell set is not
       played by a test.
   * - With the line test on, most noise-only spectra hold no window that
       passes it, so a noise-only sweep also ends with ``peak_log2`` at 0,
       while the document said the host could tell it from silence.
     - medium
     - The claim is gone. A sweep end with ``peak_log2`` at 0 means no
       signal, silence or noise without a line.
     - ``make test-acq``: ``silent``, ``silent_line``, ``noise_only``.
   * - Two lines M + GAP + 1 to M + GAP + G bins apart and within a factor
       ``LINE_RATIO`` in power sit in each other's guard bins, so neither
       window passes. A carrier with a line 4 bins away and 3 dB down at
       125 kSPS was the peak in none of 4,000 spectra.
     - medium
     - None in the design. The acquisition document states the blind zone,
       also for excluded and held lines.
     - Document only.
   * - The recommended line-test settings were derived for M = 1 only. At
       M = 0 a 40 dB-Hz line midway between bins fails the test in 87% of
       spectra, and at M = 3 noise windows pass it 36% of the time.
     - low
     - The document says the settings hold for M = 1 and gives the rule for
       other widths.
     - Document only.
   * - The leading-one rounding of the lock-dwell rule was given as a factor
       of about three. A 2.5 Hz third-order loop at 64 us updates is refused
       for every 16-bit dwell.
     - low
     - The factor is stated as 2.8 (second order) and 3.6 (third order), and
       the refused narrow loop is named as a limit of the rule.
     - Document only.
   * - The 10 Hz third-order example coefficient was not the design
       procedure's value, and the control page stated the dwell guarantee
       without its condition on the loop's damping.
     - low
     - The example takes the procedure's coefficient, and the control page
       names the condition.
     - Document only.
   * - A seed tick late in its interval leaves chain samples mixed under the
       acquisition's NCO in the next interval, which still counts. No case
       was found where this changes a loss or recovery count.
     - undecided
     - None. Listed in the README's known issues.
     - Not tested.

Changes after the review
------------------------

Two departures from the plan were made during the design, and one state
machine transition was changed after the top-level tests. They are listed
here with the case that led to them.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Case
     - Severity
     - Change
     - Covered by
   * - A 45 degree twiddle after a pass scaled by 2 bits can push the FFT past
       full scale, because the butterfly grows by 4 and the twiddle adds a
       factor of up to the square root of 2.
     - medium
     - Block floating point scales each pass by 0 to 3 bits, not 0 to 2.
     - ``make test-acq``: ``fft_numpy`` with a full-scale input.
   * - An 18-bit sine with an odd amplitude puts a coherent half-LSB error on
       cos 60 degrees, so a tone at fs/12 has a spur at -108.7 dBc.
     - medium
     - The table holds 18-bit magnitudes (a 19-bit signed sine) and the mixer
       rounds one more bit. Some frequency and phase-word pairs still miss the
       target (see the README).
     - ``make test-frontend``: ``spur_fs12``, ``spur_worst``.
   * - A fade that times out in HOLDOVER leaves ``loss`` high through
       REACQUIRE and VERIFY. The holdover counts clear on the edge after
       ``seed``, so the reacquired line saw the old ``loss`` in its first FLL
       clock and went to HOLDOVER before it could pull in.
     - medium
     - The sequencer ignores ``loss`` in the ``seed`` clock, and the
       assertion ``new_line_not_held_a`` checks that no seed is followed by
       HOLDOVER.
     - ``make test-top``: ``seq_reacquire``, ``seq_reacq_search``.
   * - A PLL exit to HOLDOVER while ``locked`` is high cleared the recovery
       count on the ``locked`` level in the same clock as its increment, so
       HOLDOVER began with a count of 0 and the recovery budget lost one
       cycle.
     - medium
     - The clock that leaves PLL sets the count to 1, and the assertion
       ``pll_exit_counts_a`` checks every such exit.
     - ``make test-top``: ``seq_pll_holdover``, ``seq_reacq_budget``.
   * - A loop write that the steering limits to ``FMAX`` kept the loop's
       outward rate, and a fresh write holds off the NCO's trip for four
       samples, so the frequency passed ``FMAX`` for four clocks before the
       clamp load.
     - low
     - The steering gives every write that it clamps to a limit a zero rate
       (assertion ``clamped_write_stops_a``).
     - ``make test-top``: ``seq_ramp_limit``.

Telemetry demodulator
---------------------

The plan of the telemetry demodulator was reviewed in the same way before its
RTL was written, by a reviewer who saw only the requirements and that plan,
and the plan was changed for each finding. The reviewer also recomputed two
budgets that hold: a 65-tap matched filter at 8 samples per symbol and
roll-off 0.35 leaves inter-symbol interference near -42 dB, and the cubic
Farrow error at 4 samples per symbol is near -51 dB.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The FLL handover window has no margin. A one-zero double-integrator
       FLL overshoots a frequency step by about 21% at damping 0.707, so a
       carrier 0.060 Rs off peaks at 0.072 Rs, past an Rs/16 window, and a
       carrier between two Rs/8 sweep steps is refused at both. At most
       about 83 of 100 seeds acquire.
     - high
     - No handover window. The FLL is a band-edge detector whose pull-in
       range sets the largest sweep step, and the handover waits for its
       averaged error to fall under a threshold.
     - ``make test-long``: ``acq_100_runs``, ``acq_20_runs`` and
       ``acq_between_steps`` of the demodulator bench (the first two are
       known failures, see the README); ``make test``: ``sweep_steps`` and
       ``sweep_between`` at the top level (the second is a known failure).
   * - A false lock at Rs/M passes the planned checks. QPSK 0.20 Rs off with
       a fourth-power FLL settles 0.25 Rs off, where the lock detector reads
       0.64 at 15 dB Es/N0 (a true lock at 7 dB reads 0.43), so no threshold
       separates them.
     - high
     - A band-edge FLL on the matched-filter input, which has no false-lock
       points, runs before the Costas loop starts, and its error stays
       watched in LOCK and TRACK, where a sustained error counts as loss of
       lock.
     - ``make test-long``: ``false_bpsk_rs2``, ``false_bpsk_rs4``,
       ``false_qpsk_rs4``, ``false_qpsk_rs8`` and their forced forms;
       ``make test``: ``false_bpsk_rs2_forced`` and the carrier bench's
       ``alarm``.
   * - A timing filter clamped at the tracked offset walks off. With a true
       +200 ppm offset and the whole output clamped there, the Gardner noise
       passes in one direction only, about 4e-4 of a symbol per symbol at
       4 dB, so the timing slips a quarter symbol in about 600 symbols.
     - high
     - The integrator saturates near 250 ppm with a flag at 200 ppm, and the
       proportional path is limited only near 2,000 ppm.
     - ``make test-long``: ``track_1m_1e6``, ``track_1k_1e6`` and
       ``timing_pullin``; ``make test``: ``track_1m``.
   * - An open symbol packet never closes. QPSK with N = 1,024 at 1 ksym/s
       leaves TRACK at symbol 600 in a fade, the reservation cannot fill, the
       event packet waits behind it, clearing ENABLE hangs the stream, a
       re-lock hides a 3 s gap under one timestamp, and a COMMIT from BPSK to
       QPSK overruns the reservation.
     - high
     - The modulation and N are latched at open. The packet closes early on
       leaving TRACK, on ENABLE cleared and before a restart COMMIT takes
       effect, its header is written last with the true count, and the
       unused reservation is returned. Status and event packets have a queue
       of their own, and the stream switches queues only at packet
       boundaries.
     - ``make test``: ``fade_hold``, ``enable_clear`` and ``restart_commit``
       at the top level, the output bench; ``make formal``: the ``life`` task
       of ``tlm_symbol_fifo``.
   * - R = 16 with H = 0 runs the matched filter at 18.75 MSPS, which the
       timing-step check alone accepts for 2.3 to 4.7 Msym/s, and asks for
       1.24 billion products a second of a MAC that gives 600 million.
     - medium
     - COMMIT also refuses R 2^H below 38. R = 16 stays legal with H of 2 or
       more.
     - ``make test``: ``reg_commit`` at the top level and ``commit_checks``
       of the control bench.
