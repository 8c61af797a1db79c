Verification
============

The block has one Python reference model (``dv/model/mbt_model``), written
from these documents with NumPy and SciPy, and module-based SystemVerilog
benches that compare the RTL with it. The model writes the stimulus (tones,
Doppler ramps, fades, Gaussian noise) into each test's build folder and checks
what the simulation logged. The benches were written from the documents and the
port lists, without reading the RTL bodies, except where this page says
otherwise. Expected values come from the model or from NumPy and SciPy, never
from the design.

Every test has a fixed seed, a cycle watchdog and assertions on, and starts
the simulator with a random register state. ``dv/run.py`` builds a bench, runs
its tests in parallel and prints ``N passed, N failed``. A test marked
``known-fail`` in its ``tests.list`` still runs and is reported, and it is
listed in the README's known issues.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bench
     - Device under test
     - What it checks
   * - ``frontend``
     - ``mbt_frontend``
     - NCO spurs with NumPy's FFT on the sine unit's own output at a typical
       word, at the worst words that the model finds, over 160 random phase
       words each at fs/3, fs/5, fs/8 and fs/12, and through the CIC; phase
       continuity across load, add, rate and phase-word
       writes; each tracking limit and the release of the clamp; CIC at
       R = 16, 75 and 1,000, bit-exact; a retune inside a CIC decimation;
       saturation of every stage with its flag; flush; valid gaps.
   * - ``decim``
     - ``mbt_decim``
     - Bit-exact sets for H = 0, 1, 2, 6 and D = 1, 3, 8; tone gains of every
       stage and of the chain against ``scipy.signal.freqz``; saturation of
       every stage; rounding ties; flush in mid-stream, and a flush and a
       reset in mid-traffic with halfbands 2 to 6 running from their RAM.
       ``write_arbitration`` (H = 6, D = 1) and ``write_arbitration_h4``
       (H = 4, D = 2) run R = 16 with every instant in a burst, bit-exact,
       and fail unless both write buffers of the halfband engine wait for one
       free bank at least once (with H = 3 that burst schedule never does
       this). The cover points ``cp_writes_wait_together`` and
       ``cp_write_arbitrated`` count those clocks, because line coverage
       cannot tell one waiting write from two. In each such clock the bench
       also checks that the word from halfband 1 is written first, an order
       that changes no set. The probes read the engine's write buffers by
       their internal names. The faults of ``dv/mutants/assertion_faults.tsv``
       (``make mutants-assert``, outside CI) were planted on engine lines read
       for the purpose, and each must fire its own rate assertion by name in
       ``write_arbitration``.
   * - ``track``
     - ``mbt_track``, ``mbt_agc``
     - FLL pull-in, handover, second-order lock, continuous first write after
       an owner change, integrator saturation, lock detector, AGC step and
       freeze, the loop rate output and its writes dropped by a hold or a
       load, PLL entry from the FLL with no handover and with the longest one
       for both orders (static carrier and a 40 Hz/s ramp), cycle slips on a
       5 kHz/s ramp and on a rate step in the handover, and the RMS phase
       error against the square root of Bn/(C/N0) for both orders. Fed at
       loop rate with a behavioural NCO.
   * - ``track_long``
     - ``mbt_track``
     - The phase-error target over runs long enough to measure the RMS error
       to a few percent. Outside ``make test``.
   * - ``acq``
     - ``mbt_acq``
     - The FFT against NumPy, a carrier within half a bin, a carrier between
       sweep steps and at the span edge, a Doppler ramp with a search rate 1%
       wrong, a beacon beside a stronger wideband hump with the line test on
       (``hump``, ``hump_edge``) and off (``hump_exclusion``, where the hump
       is rejected and excluded), sideband search, narrow search, averaging,
       cancel in mid-FFT, and the 100-seed detection statistic with the line
       test on. A silent input with the line test off and on, and noise
       alone, must give sweep ends with no candidate and the ``peak_log2``
       summary of :doc:`acquisition`. Synthetic spectra put a window exactly
       on the guard threshold (``line_equal``, no candidate) and one step of
       ``line_ratio`` above it (``line_above``), and a flat spectrum puts
       every window exactly on the noise density with a zero candidate
       threshold (``count_equal``) and one log step above it
       (``count_above``). Every test replays the model over the logged sets
       and compares every NCO write and event, the statistic on its first
       seed. Fed back to back with a behavioural NCO.
   * - ``acq_long``
     - ``mbt_acq``
     - The detection statistic at 1 MSPS with 8 spectra per step and the
       line test on. Outside ``make test``.
   * - ``holdover``
     - ``mbt_holdover``, ``mbt_cn0_est``
     - Written together with the unit from the same document, so it is not
       an independent check.
   * - ``holdover_ind``
     - ``mbt_holdover``, ``mbt_cn0_est``
     - C/N0 against the model from 30 to 65 dB-Hz and with a frequency
       offset, a 5 kHz/s ramp through a 5 s fade, a fade that ends after the
       Doppler has drifted beyond the held frequency (recovery and timeout),
       scintillation, estimates seeded at verification, a held ramp that
       reaches either tracking limit, loss and recovery counts held through a
       search and cleared by a seed (also one in the clock of a C/N0 result),
       faded intervals that start while the search or the host owns the NCO
       and end while a loop owns it, and one spent in the loops whose result
       comes after a stop (none of them may count), a stop in HOLDOVER before
       its load is written, and the first qualifying interval
       after the lock dwell, counted from the end of the handover, with the
       rate of the third-order loop or the seed, against the held-rate bound.
       A faded interval spent wholly in FLL and PLL does not count when its
       seed tick lies inside it (``seed_owned_interval``), and does count when
       the seed tick is the first tick after it (``seed_after_interval``).
       The reduced sequencer raises ``locked_i`` as :doc:`control` describes,
       with the handover end taken a fixed number of loop samples after PLL
       entry.
   * - ``meas``
     - ``mbt_meas``
     - Channel-0 power over 60 dB, a channel 35 dB below channel 0,
       crosspolar stronger than copolar, AGC steps inside an interval,
       saturation, inactive channels, restart, spacing and latency.
   * - ``output``
     - ``mbt_output``
     - Records bit-exact, backpressure with stalls of every length, random
       ready runs on three seeds with nothing lost, duplicated or reordered,
       one beat per clock while a queue of records drains with TREADY high, a
       full FIFO with whole records dropped and counted, PPS removed, a
       glitch edge, an edge one clock late, re-arm, and reset in
       mid-traffic. The ``drop_*`` tests compare every ``DROPPED`` and every
       clock of ``record_drop_o`` with a clock-by-clock model of the queue
       and the admission (``dv/output/admission.py``): drops in the clock of
       an admission and of a refusal, a count saturated at 65,535 and
       restarted, and records admitted back to back with drops between them.
       The model tries each timing that :doc:`records` leaves open, and a run
       passes when one of them matches it in full.
   * - ``top``
     - ``mbt_top``
     - Every register's reset value, read-back, PSTRB, PSLVERR, COMMIT legal
       and illegal with each commit check at both of its edges, W1C and a
       flag set in the clock of its clear; reset alone,
       in mid-traffic and an access in the first clock after it; a silent
       record stream; the main path from a carrier at the ADC through search,
       verification, FLL and PLL, with the NCO frequency read over APB; ENABLE
       cleared during an FFT and in every sequencer state; the waits, fades,
       reacquisition, ramps, COMMIT races and AGC headroom of the list below.

The acquisition bench runs ``hump``, ``hump_edge``, ``silent_line``,
``noise_only`` and the statistic with the line test at the settings that
:doc:`acquisition` recommends for their loop rate and averaging. The
synthetic spectra come from a block of 1,024 samples that the bench replays
from the first captured set after each NCO write, turned by the NCO offset
from the frame, so that the spectrum of step 0 is exactly the one that the
model built.

Top-level tests
---------------

Every top-level test runs the chain at its fastest loop rate (1 MSPS, R = 75,
H = 2, D = 1) and plays its carrier through the ADC model
(``dv/tb/mbt_adc_player.sv``) as a tone that the ADC model adds to a noise
file, so that it can fade, drift and ramp for as long as the test runs.
``check.py`` compares the transition records with the model's list, checks
every verified line within half a bin, and compares the NCO, the held
frequency and rate and the measurement records with the model's tolerances.
A monitor on the output unit's ``seq_state_i`` counts the clocks, loop
samples and tracking updates of every visit.

The noise file holds 2^20 sample sets (1.75 ms). Played in a plain loop, its
spectrum would be a set of lines 572 Hz apart, and the loops and the records
would see the same few lines near the carrier for the whole test. The ADC
model therefore starts every pass through the file at a new offset and with
a new sign. At the first sample of a pass it draws one word from a splitmix64
generator seeded with the test seed: the word modulo the file length is the
offset, and bit 63 negates every code of the pass (a negated -8192 plays as
8191). All four channels share the draw, so that a channel written as a copy
of channel 0 stays a sample-exact copy. The carrier is added after the
scrambling, in double precision, and rounded to the 14-bit code. The ADC
model logs the start sample, offset and sign of every pass, and ``check.py``
compares each with the draw of the model's own generator
(``signals.NoisePasses``), so the model knows every sample that was played.
Only ``flags_chain``, whose file is a DC step rather than noise, plays its
file as written.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it plays and checks
   * - ``main_lock_centre``, ``main_lock_sweep``
     - A 70 dB-Hz carrier found in step 0 or step +1, verified, pulled in and
       locked. The NCO in lock within the handover transient and six times
       the written-frequency jitter. The sweep's add-mode writes land inside
       CIC decimations, at one phase of the 75-clock period.
   * - ``main_line_test``
     - The same carrier found with the line test on, at the settings that
       :doc:`acquisition` recommends for 1 MSPS (``GUARD_GAP`` 1,
       ``GUARD_BINS`` 3, ``LINE_RATIO`` 1.25, 8 spectra a step), then
       verified, pulled in and locked with the same checks.
   * - ``acq_silent``
     - Every ADC word zero after ENABLE. The sequencer stays in SEARCH, and
       at least two sweeps end with ``SWEEP_END`` records numbered from 1, a
       metric, peak bin and fractional bin of 0, ``ACQ_BUSY`` high and
       ``ACQ_VERIFYING`` low, with no other acquisition event. Then the
       carrier and the noise come on together, and the line is verified
       within half a bin and locked.
   * - ``rec_lock_meas``, ``rec_crosspolar``
     - Measurement records in lock against the model, channel 1 35 dB below
       channel 0, and in ``rec_crosspolar`` a crosspolar channel 10 dB
       stronger than the copolar one.
   * - ``seq_enable_states``, ``seq_enable_holdover``, ``seq_enable_reacquire``
     - ENABLE cleared in SEARCH, VERIFY, FLL, PLL, HOLDOVER (before the
       holdover load) and REACQUIRE: IDLE within two clocks, the NCO at its
       frequency with zero rate and no further write, no event record and no
       measurement record holding samples from before the stop.
   * - ``seq_verify_timeout``
     - Verification over four spectra with a ``VERIFY_TIMEOUT`` of 0 and 1:
       VERIFY lasts no loop sample and exactly 1,024 loop samples, then a new
       search. The reset timeout then lets the line verify.
   * - ``seq_verify_bound``
     - The same two timeouts on a carrier found in the first spectrum, in two
       short visits (one clock, then exactly 1,024 loop samples), without
       the final lock. It is the short test of the VERIFY bound for the
       planted faults.
   * - ``seq_holdover``
     - A fade after lock: PLL, FLL, HOLDOVER and recovery through FLL. The
       lock dwell is the shortest that COMMIT accepts for the 500 Hz loop,
       128 updates, which covers four time constants of its slowest mode
       (90 updates), as :doc:`holdover` requires of the first qualifying
       interval. The held frequency within 20 Hz and the held rate within
       500 Hz/s or the bound of :doc:`holdover` (held rate after lock),
       whichever is tighter.
   * - ``seq_pll_holdover``
     - A fade after lock with the lock detector held, so that PLL goes
       straight to HOLDOVER. ``RECOVERY_COUNT`` reads 1 in HOLDOVER, the
       holdover load lies within the held-rate bound, ``FMAX`` lowered below
       the estimate sets ``HOLDOVER_SAT`` with the estimate at ``FMAX`` and a
       zero rate, and a restart COMMIT goes from HOLDOVER to SEARCH with the
       count cleared and the NCO at the nominal frequency.
   * - ``seq_reacq_budget``
     - A recovery budget of 0: FLL leaves for REACQUIRE within two clocks of
       its entry, and a narrow candidate faded during VERIFY is rejected back
       to REACQUIRE, with exactly one narrow acquisition start.
   * - ``seq_fll_timeout``
     - An ``FLL_TIMEOUT`` of 2: the FLL visit holds exactly two updates and
       ends in a new search that loads the nominal frequency.
   * - ``seq_reacquire``
     - A fade past the holdover timeout. The narrow search starts within
       20 Hz of the held carrier, finds it as it returns, and the loop locks
       again.
   * - ``seq_reacq_search``
     - The carrier stays away through ``REACQ_LIMIT`` narrow sweeps, the
       sequencer falls back to SEARCH and locks when the carrier returns.
       It runs the fastest legal settings: the wide loop below, an FLL
       average shift of 2 with the FLL dwell of 8 updates that COMMIT then
       asks for, a ``REACQ_LIMIT`` of 1 and a ``NARROW_STEPS`` of 0, so the
       narrow search is one sweep of one step.
       In both reacquisition tests the verified line goes from FLL to PLL
       with no HOLDOVER visit, because a new line starts with the loss
       cleared.
   * - ``seq_drift_beyond``
     - The carrier drifts at 1 MHz/s during the fade and returns more than
       1 kHz from the held frequency. Recovery is declared, the FLL pulls in
       from the held frequency and the PLL locks on the new one.
   * - ``seq_low_search``
     - A search through three C/N0 intervals with no carrier, each below the
       loss threshold, then the carrier. The verified line must reach PLL,
       and after the lock dwell and two intervals the holdover estimate is
       checked as below.
   * - ``commit_cic_shift``
     - COMMIT at R = 16, 17, 75, 100, 333, 999 and 1,000 (with a halfband
       count that keeps the loop rate legal) is accepted with the largest
       ``CIC_SHIFT`` of the host formula and refused with one more:
       ``PSLVERR``, ``COMMIT_REFUSED``, ``SHADOW_CHECK`` showing the
       ``CIC_SHIFT`` bit alone, and the active set unchanged.
   * - ``commit_lock_dwell``
     - The shortest ``LOCK_DWELL`` that the check allows, and one update
       less, for second- and third-order loops of the design procedure:
       500 Hz with 64-sample sums and 20 Hz with 1,024-sample sums at
       1 MSPS, and 5 Hz with 16-sample sums at 5 kSPS. The shorter dwell is
       refused with the ``LOCK_DWELL`` bit alone and is accepted once
       ``FLL_CONV_THRESH`` is 0.
   * - ``commit_loop_rate``, ``commit_output_rate``,
       ``commit_holdover_rate``, ``commit_dwell_rate``
     - The checks that take N = R x 2^(H+1) x D, each at its exact bound and
       one step of R, H, D, P or I past it: N of 600 and 120,000, P x N of
       600,000 and 600,000,000, N x 2^I just below 2^32 and at it, and an
       ``LOCK_DWELL`` with no margin left where one step of R or D lowers
       lg(N). The cases include R = 1,000 with D = 8, R = 16 with D = 1 and
       D = 8, D of 0, every field at its largest, and a P x N that is legal
       modulo 2^32. Each COMMIT follows its writes with no idle clock, and
       the register written last decides it, so a check one write behind
       decides the other way. Some of these writes carry byte strobes with
       the other bytes inverted. A ``SHADOW_CHECK`` read also follows a
       write directly. Every COMMIT is checked for ``PSLVERR``,
       ``COMMIT_REFUSED``, the exact ``SHADOW_CHECK`` and the active set.
       The ratio, shift, halfband count and decimation must reach the units
       in the clock after the access clock, and ``DUMP_LENGTH`` one clock
       later. The expected bits come from the register model and from a
       second calculation from the check table in ``stim.py``.
   * - ``seq_third_order``
     - The third-order loop at 80 dB-Hz on a 50 kHz/s ramp that steps to
       20 kHz/s eight updates into the handover. The FLL dwell is the 32
       updates that :doc:`tracking` requires. Lock, and from 299 updates
       after the step (the handover's remainder and the time its slowest
       pole needs to bring 200 kHz/s down to 100 Hz/s) every NCO rate of a
       16-update window within 300 Hz/s of the carrier's, with no integrator
       saturation.
   * - ``seq_ramp_limit``
     - A 200 kHz/s ramp that carries the tracked carrier past the edge of the
       wide search (span 0) and on to ``FMAX``, 400 Hz beyond it. The PLL
       locks before the edge and the NCO stays within the lock-in range past
       it. ``CLAMP_HIT`` and ``INTEGRATOR_SAT`` stay clear until the limit.
       Every NCO clamp follows the front end's clamp rule and loads
       ``FMAX`` - 2^37 with a zero rate, the NCO never stands above
       ``FMAX``, at least one clamp comes in PLL, and past the limit both
       flags are set.
   * - ``seq_commit_update``
     - Live COMMITs in PLL after the handover, one on a loop-sample boundary
       and one in the clock of a loop update. The boundary leaves the new
       lock threshold pending until the next one. The update's write reaches
       the NCO with the old gains, in the clock that the latencies of
       :doc:`control` and :doc:`frontend` give, and the new gains (zero) hold
       the NCO still from the next update on.
   * - ``seq_commit_restart_update``
     - Restart COMMITs a few updates into FLL, one in the clock of the loop's
       NCO write and one in the clock of a loop update. The first write
       reaches the NCO and the second is dropped. SEARCH follows in the
       second clock after each access clock, and the search loads the
       nominal frequency.
   * - ``seq_commit_dump``
     - COMMIT in the clock of a measurement result (live ``DUMP_LENGTH`` and
       restart with a new mask), and a restart whose flush falls in the clock
       after, or in the clock of, the last set of an interval. The masks and
       set counts of the records around each follow :doc:`interface`.
   * - ``agc_headroom``
     - Lock at 70 dB-Hz, a live commit to a 20 Hz loop with 1 ms sums, then
       the copolar channels fade to 35 dB-Hz with a crosspolar channel 30 dB
       above them. The AGC gain at 70 dB-Hz, read after one 1 ms sum and so
       still set by the 64-sample sums of the lock, and its rise over the 12
       updates after the fade lie within the model's runs of the AGC loop,
       which follow the same sums from the load of ``GAIN_INIT`` (about 5.7
       in log2 units, so the noise does not hold the gain back), no
       saturation flag is seen once the gain has settled, a sample-exact
       copy of channel 0 reads 0 dB and 0 degrees in every record, and the
       mean channel-0 power and crosspolar ratio over the records after the
       fade, taken while the gain climbs and after, lie within four standard
       deviations of the model.
   * - ``flags_chain``
     - Full-scale DC on channel 0 with the NCO standing still. The step out
       of reset overshoots in the compensating FIR and both halfbands, a CIC
       gain word of 0x3FFFF saturates the gain stage on the level itself, and
       a programmable FIR of gain 2.5 saturates that stage. FLAGS is read
       after each step and again after a clear, and must show exactly the
       bits that the bit-exact chain model gives for every start of the step.
   * - ``flags_agc``
     - A crosspolar channel 55.6 dB above channel 0, beyond the AGC headroom,
       with GAIN_INIT and GAIN_MAX at 2.0, below the gain that levels
       channel 0. ``SAT_AGC`` is set from SEARCH on, ``AGC_GAIN_LIMIT`` from
       the first FLL update, the gain reads GAIN_MAX in lock, both flags
       come back after a clear, and every record in PLL carries the AGC's
       set flag alone.
   * - ``reset_first_commit``, ``reset_first_enable``
     - COMMIT, a ``SHADOW_CHECK`` read, or ENABLE as the first access after
       reset, with the setup phase in the first clock after the release.
   * - ``reset_pps_held``, ``reset_pps_held_traffic``
     - ``pps_i`` high from before the reset until 1,500 to 4,500 clocks
       after the release, at power-on and after a reset in mid-operation,
       then low and one real rising edge. ``FLAGS.PPS`` stays 0,
       ``FREE_RUNNING`` 1 and the ticks run on until the real edge, which
       is accepted. ``TIME_SECONDS`` is read in the first clock after the
       release.
   * - ``commit_idle_limits``
     - A COMMIT in IDLE that moves both tracking limits above the previous
       ``FMAX`` (and, in a second case, below the previous ``FMIN``) with a
       nominal inside the new ones. ``NCO_FREQ`` reads the nominal with a
       zero rate and ``CLAMP_HIT`` stays clear.
   * - ``agc_gain_floor``, ``agc_gain_ceiling``
     - ``GAIN_INIT`` of -24.004, and of 52.0 and 112.0 with ``GAIN_MAX``
       0x7FFF, with a 3,000-LSB tone. The gain loaded in SEARCH reads -24.0
       and 23.996, no assertion fires, and the AGC output of every set
       follows the gain application of :doc:`tracking` at that gain, with
       ``SAT_AGC`` set where it saturates.

The statistical tolerances of ``agc_headroom`` are wide, because at
35 dB-Hz a 1 ms coherent sum holds the carrier only 5 dB above the noise.

The main-path settings keep an FLL dwell of 32 updates, two time constants
of the FLL average (``FLL_AVG_SHIFT`` = 4), which the ``FLL_DWELL`` check
requires. ``seq_enable_holdover``, ``seq_enable_reacquire``,
``seq_drift_beyond``, ``seq_low_search``, ``seq_reacq_budget`` and
``seq_reacq_search`` track with a wide second-order PLL of Bn = 1,050 Hz
(Bn T = 0.067 with 64-sample sums, inside the 0.07 of :doc:`tracking` for a
loop delay below T), designed with ``loop_design.py``. Its shortest legal lock
dwell is 64 updates (2.5 million clocks), above the 51 updates of four time
constants of its slowest mode, where the 500 Hz loop needs 128. These tests
run at 80 dB-Hz, except ``seq_reacq_budget`` at 70 dB-Hz. All but
``seq_reacq_budget`` and ``seq_reacq_search`` read ``HOLD_FREQ`` and
``HOLD_RATE`` after two C/N0 intervals under the dwell (before the fade, or
in lock in ``seq_low_search``), and check the frequency within 20 Hz of the
carrier and the rate within the held-rate bound of :doc:`holdover` for a
seeded second-order loop, 364 Hz/s here.

Tests outside CI
----------------

The top-level tests simulate the whole design with the line and branch
counters on, and in a CI run (``.ci/run``) with all 48 of them they took
27,900 of the run's 35,580 core-seconds, most of it in the sequence tests of
10 to 38 million clocks. To keep CI within its time, ``make test`` leaves
out the top-level tests marked ``long`` in ``dv/top/tests.list``, and ``make
test-long`` runs them. Every release runs ``make test-long``, so every test
of the list runs before a release. A long test keeps its seed, its watchdog
and its checks, but its run does not count towards ``make coverage``.

A test is marked long only when a unit bench, or a shorter top-level test,
makes its checks in CI. The table gives those tests and what only the long
test adds.

.. list-table::
   :header-rows: 1
   :widths: 20 48 32

   * - Long test
     - Checks made in CI by
     - Only in the long test
   * - ``main_lock_sweep``
     - ``main_lock_centre`` (the main path), ``frontend`` ``cic_retune`` (a
       retune inside a CIC decimation, bit-exact), ``acq``
       ``between_steps`` and ``found_half_bin`` (the sweep's add-mode writes
       against the model)
     - A line found at step +1, whose add-mode writes land inside CIC
       decimations of the whole chain.
   * - ``main_line_test``
     - ``acq`` ``hump``, ``hump_edge``, ``silent_line``, ``line_equal`` and
       ``line_above`` (the line test replayed against the model), ``top``
       ``reg_commit`` (the ``ACQ_LINE`` fields reach the acquisition unit)
     - Lock with the line test on at the 1 MSPS settings.
   * - ``rec_crosspolar``
     - ``meas`` ``crosspolar``, ``top`` ``rec_lock_meas`` (measurement
       records in lock against the model)
     - A crosspolar channel 10 dB above the copolar one through the chain.
   * - ``seq_verify_timeout``
     - ``top`` ``seq_verify_bound`` (both VERIFY bounds, with the live
       COMMIT in SEARCH), ``main_lock_centre`` (verification with the reset
       timeout)
     - The line found again and verified after the two short visits.
   * - ``seq_drift_beyond``
     - ``holdover_ind`` ``drift_recover`` and ``drift_timeout``, ``track``
       ``fll_pullin``, ``top`` ``seq_holdover`` (HOLDOVER, FLL and PLL with
       the real sequencer)
     - Recovery more than 1 kHz from the held frequency, pulled in by the
       FLL of the chain.
   * - ``seq_low_search``
     - ``holdover_ind`` ``owner_interval`` and ``reacquire_seed`` (no loss
       counted while the search owns the NCO)
     - Three weak C/N0 intervals of a search at the top level.
   * - ``agc_headroom``
     - ``track`` ``agc_step`` and ``agc_freeze``, ``meas`` ``agc_steps`` and
       ``crosspolar``, ``top`` ``flags_agc`` (the AGC at its limit), and
       ``gain_constant_in_set_a`` in every test
     - The gain's rise after a fade to 35 dB-Hz with a crosspolar channel
       30 dB above, against the model's runs.
   * - ``acq_silent``
     - ``acq`` ``silent``, ``silent_line`` and ``noise_only`` (sweep ends
       with no candidate, replayed against the model)
     - ``SWEEP_END`` read over APB, then lock once the input comes on.

No cover point of the list below is hit by a long test alone, as read from
the tests and the cover properties. Each sequence test of more than ten
million clocks that stays in CI is, read the same way, the only CI test to
hit one of those cover points, and ``main_lock_centre`` and
``rec_lock_meas`` stay as the CI checks of the main path and of measurement
records in lock.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Checks
   * - NCO phase continuous
     - ``mbt_nco`` assertions, ``frontend`` ``phase_continuity`` and
       ``cic_retune``, ``top`` first tracking write after an owner change.
   * - AGC never changes a ratio
     - ``gain_constant_in_set_a`` in ``mbt_agc``, ``meas`` ``agc_steps``,
       ``top`` ``agc_headroom`` in ``make test-long`` (a sample-exact copy
       of channel 0 reads 0 dB and 0 degrees while the gain climbs).
   * - Every overflow saturates and raises its flag
     - ``sat_extreme_a`` in ``mbt_round_sat`` and the unit assertions,
       ``frontend`` ``cic_saturation``, ``decim`` ``sat_*``, ``track``
       ``integrator_sat``, ``meas`` ``saturation``, ``top`` ``flags_chain``,
       ``flags_agc``, ``seq_ramp_limit`` and ``seq_pll_holdover`` (each flag
       read over APB).

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds one-line faults planted in copies of the RTL.
The lines were drawn with ``shuf`` by ``dv/mutants/draw.py``: six per unit for
the first five units (three in control logic, three in the data path), four
for each later unit, and three more front-end data-path lines after the first
three were rewritten. The fault on a line is one operator of a fixed list that
applies to it. A row leaves the table only when its line no longer exists.
``make mutants`` applies each fault of an enabled unit (``enabled.txt``) to a
copy and runs the named test, which must fail on it. Build errors and
wall-clock limits never count as a catch. A survivor may instead be proved
equivalent with eqy (``dv/mutants/equiv/``). Those proofs run in the same
``make mutants`` and count only when they pass in that run, each beside
control faults that are not equivalent and that it must reject. M40 and M45
are proved this way. At most two survivors may be waived, each with its
reason in ``dv/mutants/waivers.tsv``, and one is: M30.
``run_mutants.py --only M25,M26`` runs the named rows alone, enabled or not,
with the proofs of those rows only.

Every unit is enabled, the control unit included. Its faults all run on the
top bench, so each one costs a top-bench build. M25 and M26 change the VERIFY
timeout, and they run against ``seq_verify_bound`` rather than the
30-million-clock ``seq_verify_timeout``. In ``seq_verify_bound`` the carrier
is found in the first spectrum of the first step, and verification averages
four spectra, so a VERIFY_TIMEOUT of 0 and then of 1 each ends the visit in a
new search. The test checks that the first visit lasts one clock and the
second exactly 1,024 loop samples, the rule of :doc:`control`, and it ends
after about 1.9 million clocks.

M30 resets the acquisition cancel high, so the acquisition unit sees one
cancel in the first clock after reset. Every block of that unit is still at
its reset values then, and the cancel writes the same values, so no output
can differ. This is argued from the code and the fault is waived. An eqy
proof over the sequencer and the acquisition unit together has not closed,
for the reason given in the waiver.

The table gives the control rows with the wall time of each, build
included, from a ``make mutants`` run before the release, in which each
faulty copy rebuilt the top bench through the compiler cache (M25 and M26
from ``run_mutants.py --only M25,M26``). ``make mutants`` fails on any fault
that is not killed, proved equivalent in the same run or waived, so every CI
run checks the results, but the wall times were not measured again:

======= =========================== ====================== ===================================== ==========
Row     Fault                       Test                   Result                                Wall time
======= =========================== ====================== ===================================== ==========
M25     VERIFY timeout ``>=`` to    ``seq_verify_bound``   killed, ``verify_bounded_a`` in       422 s
        ``>``                                              ``mbt_sequencer``
M26     VERIFY wait counted outside ``seq_verify_bound``   killed, ``verify_bounded_a``          499 s
        VERIFY
M28     ``pslverr_q`` set to 1      ``reg_slverr``         killed, ``apb_quiet_outputs_a`` in    39 s
                                                           ``mbt_apb_regs``
M29     commit-check reset value    ``reset_first_commit`` killed, the reset set's first COMMIT  34 s
                                                           refused
M30     acquisition cancel reset    ``main_enable_abort``  survived, waived                      84 s
        value
======= =========================== ====================== ===================================== ==========

M25 and M26 trip the sequencer's own VERIFY bound before the test reaches its
sample count. With the design unchanged, ``seq_verify_bound`` takes about two
minutes without coverage.

The telemetry demodulator's rows, M46 to M75, come from one more draw (seed
``mbt-tlm-mutants-1``) of three control and three data-path lines in each of
its five units. The ids M70 and M75 are unused, and M76 and M77 come from a
second draw over the steering (seed ``mbt-tlm-mutants-2``, ``--first-id 76``,
so that no id is used twice). ``rtl/tlm_top`` only wires the units together and is not
drawn from. The carrier unit's rows run on the carrier bench ``tlm_carrier``,
which does not hold the unit's wrapper ``mbt_tlm_demod.sv``. None of the
wrapper's seven candidate lines was drawn. Each row names the shortest test of
its unit's bench that catches it, and ``run_mutants.py --units tlm_sync,tlm_ctrl``
runs the rows of the named units. ``--copies`` and ``--sim-jobs`` set how many
faulty copies and how many tests in each run at once (4 and 2 in
``make mutants``).

===== ======= ======== ======================================== ==================== ======================================
Row   Unit    Class    Fault                                    Test                 Result
===== ======= ======== ======================================== ==================== ======================================
M46   front   control  CIC phase count steps down               ``sat_gain``         killed, too few chain samples
M47   front   control  CIC take on every sample but one         ``sat_gain``         killed, ``no_overlap_a``
M48   front   control  chain valid held high                    ``sat_gain``         killed, ``tlm_decim_one_valid_a``
M49   front   data     sample delay loop never runs             ``sat_gain``         killed, no gain flag
M50   front   data     reset loop past the delay's end          ``sat_gain``         equivalent, ``M50.eqy``
M51   front   data     flush leaves the I half held             ``sat_gain``         killed, ``tlm_decim_no_overwrite_a``
M52   sync    control  AGC block-end flag reset value           ``open_loop_4sps``   equivalent, ``M52.eqy``
M53   sync    control  Farrow valid reset value                 ``open_loop_4sps``   killed, one interpolant too many
M54   sync    control  loop pending flag kept after a product   ``open_loop_4sps``   killed, ``loop_one_error_at_a_time_a``
M55   sync    data     first interpolant after reset mid-symbol ``open_loop_reset``  killed, on-time flags
M56   sync    data     ``!=`` in ``mf_sat_extreme_a``           ``open_loop_4sps``   killed, the changed check fires
M57   sync    data     Gardner low carry in set                 ``gardner_exact``    killed, 998 errors one high
M58   demod   control  FLL request kept after its start         ``handover_busy``    killed, ``fll_slot_free_a``
M59   demod   control  Es/N0 block-end reset value              ``handover_busy``    equivalent, ``M59.eqy``
M60   demod   control  FLL request dropped on a busy engine     ``handover_busy``    killed, 543 writes for 600
M61   demod   data     write gate reset value                   ``handover_busy``    equivalent, ``M61.eqy``
M62   demod   data     alarm step flag set while cleared        ``alarm``            killed, alarm status
M63   demod   data     write gate never opened                  ``handover_busy``    killed, no write
M64   output  control  full close needs DISABLED too            ``track_only``       killed, ``count_bound_a``
M65   output  control  status interval runs only at 0           ``mixed``            killed, packets
M66   output  control  packet check's start flags set           ``track_only``       killed, ``sequence_order_a``
M67   output  data     arbiter beat count steps up              ``track_only``       killed, packets left behind
M68   output  data     status interval counts up                ``mixed``            killed, packets
M69   output  data     arbiter's first offer after reset        ``track_only``       survived, waived
M71   ctrl    control  sweep never busy                         ``sweep``            killed, NCO after the step
M72   ctrl    control  W1C flag checks removed                  ``sequencer``        equivalent, ``M72.eqy``
M73   ctrl    data     TIME_SECONDS writable                    ``loads``            killed, no PSLVERR
M74   ctrl    data     TIME_TICKS bit 31 set                    ``loads``            killed, TIME_TICKS
M76   ctrl    control  sweep load or recentre needs both        ``sweep``            killed, NCO after the step
M77   ctrl    data     sweep rate adds the NCO rate             ``sweep``            killed, ``delta_matches_a``
===== ======= ======== ======================================== ==================== ======================================

Five rows are caught only by tests written for them: ``open_loop_reset`` runs the open-loop case from reset without
a clear, ``gardner_exact`` drives the Gardner detector alone with 3,000
errors, a third of them with the ten dropped bits all ones, ``handover_busy``
sends the band-edge errors 20 to 28 clocks after a symbol during the handover,
so that FLL requests meet a Costas request in the same clock or a busy engine,
and ``loads`` writes every read-only register, checks the capture of
``TIME_TICKS`` and makes 39 host loads one unit and one 32-bit half on either
side of committed limits.
Their expected values come from the formulas of the unit pages in ``check.py``
and ``stim.py``. M50, M52, M59, M61 and M72 are equivalent, and their proofs
read the submodules that the fault does not touch as black boxes, which keeps
each proof to a few dozen partitions. M72 only removes three checks of the W1C
flags, so its proof shows that the design is unchanged and says nothing about
those checks. M56 and M66 also sit in checks (an operand of
``mf_sat_extreme_a`` and the packet checker of ``mbt_tlm_output``), and each
is caught because the changed check fires on the unchanged design.

M69 is waived, for the reason in ``waivers.tsv``: it moves the arbiter's first
offer after reset, which :doc:`tlm_output` leaves open.

With three faulty copies and one test each at a time,
``python3 dv/mutants/run_mutants.py --units tlm_front,tlm_sync,tlm_demod,tlm_output,tlm_ctrl``
(the demodulator's part of ``make mutants``) took 9.9 CPU-minutes in the
faulty copies, builds included, and 27.8 CPU-minutes in all with the five
proofs, their controls and the five benches' own builds, in a run before the
release with an empty compiler cache, as in CI. With the cache filled, the
same rows took 3.9 and 16.5 CPU-minutes.

Coverage
--------

``make test`` builds every bench with Verilator's line, branch and user
coverage and runs every test not marked long, and ``make coverage`` reads
that run (or runs the tests itself when
there is none for the same clean commit). It reports each unit and the whole
design against 90% of lines and branches, and each cover point below as hit
or missed. A unit or cover point that misses fails the target unless it is
listed, with its reason, in ``dv/coverage_known.tsv``, and every such entry is
also a known issue in the README. Exclusions of lines, each with its reason,
would go in ``dv/coverage_exclusions.tsv``. There are none.

Cover points
------------

The top bench has an SVA ``cover property`` for each point below
(``dv/top/top_cover.svh``), named ``cp_<name>``, so that Verilator's user
coverage counts them and ``make coverage`` reports each as hit or missed.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover points
     - Covered when
   * - ``state_idle`` to ``state_reacquire``
     - The sequencer is in each of its seven states.
   * - ``idle_to_search``, ``search_to_verify``, ``verify_to_fll``,
       ``verify_to_search``, ``verify_to_reacquire``, ``fll_to_pll``,
       ``fll_to_holdover``, ``fll_to_reacquire``, ``fll_to_search``,
       ``pll_to_fll``, ``pll_to_holdover``, ``pll_to_search``,
       ``holdover_to_fll``, ``holdover_to_reacquire``,
       ``holdover_to_search``, ``reacquire_to_verify``,
       ``reacquire_to_search``
     - Each transition of :doc:`control`, the restart commits included.
   * - ``search_to_idle`` to ``reacquire_to_idle``
     - ENABLE cleared in each state.
   * - ``verify_one_clock``
     - VERIFY left in its first clock (a timeout of 0).
   * - ``commit_at_update``, ``commit_at_result``, ``commit_at_boundary``
     - A COMMIT access clock on a loop update in PLL, on a measurement
       result, and on a loop-sample boundary.
   * - ``commit_refused``
     - A COMMIT answered with PSLVERR.
   * - ``clamp_in_pll``, ``third_order_lock``, ``third_order_handover``,
       ``holdover_load``, ``first_access_commit``
     - A clamp while the PLL tracks, the third-order loop locked and in its
       handover, a holdover NCO load, and a COMMIT as the first access after
       reset.
   * - ``fifo_full``, ``record_drop``, ``pps_reject``, ``pps_missing``
     - The record FIFO without room for a record, a record dropped, and a
       PPS edge rejected or missing.
   * - ``flag_sat_cic_gain`` to ``flag_sat_agc``, ``flag_clamp_hit``,
       ``flag_integrator_sat``, ``flag_agc_gain_limit``,
       ``flag_record_drop``, ``flag_holdover_sat``
     - A FLAGS read that shows the flag.

``SAT_MIXER`` and ``SAT_CIC_COMB`` cannot be set with legal settings, so they
have assertions in place of cover points, checked in every top-level test.
The largest mixer product is exactly (2^17 - 1) * 2^17, which rounds to the
largest 18-bit value without saturating. With a CIC shift no larger than the
host formula the last comb holds at most 131,071 * 2^9 = 2^26 - 512 plus a
truncation error, which the pruning table bounds at 62 LSB (worst at
R = 512), while the rounding to 24 bits saturates only from 2^26 - 4. A larger
shift is accepted by the commit and wraps undetected, so the comb assertion
holds off until a legal shift has been active for 100 clocks.

Proofs
------

``make formal`` runs the SymbiYosys proofs in ``formal/``, which
``formal/README.rst`` describes: the record FIFO keeps order and loses and
duplicates nothing, the stream holds its beats while stalled, and the
sequencer leaves HOLDOVER for SEARCH, REACQUIRE or a held lock within the
bound that :doc:`control` derives. Each property is also a concurrent
assertion in the proof harness, and after the proofs ``make formal`` runs
every harness in the simulator from a random-stimulus testbench
(``formal/sim/``) that keeps to the harness's assumptions, so those
concurrent forms are checked too. The joined FIFO-and-stream proof is bounded
(depth 18); the others are unbounded at the sizes that ``formal/README.rst``
gives.

The exact sums of the prefix adders and the carry-save trees are proved too,
at every size that the elaborated receiver uses. ``formal/adder_sizes.py`` lists
those sizes from the elaboration, and ``make formal`` fails when the proof file
misses one. The top-level testbench defines ``MBT_ADDERS_PROVED`` in
``dv/top/bench.f``, which leaves out the RTL's two immediate assertions
``sum_exact_a`` and ``tree_exact_a``, because the proofs cover them and they
were evaluated on every input change of several hundred adders and trees. The
unit testbenches keep them. The demodulator's top-level testbenches define it
too (``dv/tlm_top/bench.f`` and ``dv/tlm_top_long/bench.f``), but the proofs
do not elaborate the demodulator, and 4 adder sizes and 11 tree sizes that
only it uses (for example the 8- and 12-bit adds of the band-edge block sum)
are checked only by the immediate assertions in its other testbenches.

Gate level
----------

The synthesized netlist of the whole design is simulated with the ASAP7 cell
models and our own models of the RAM macros, outside CI. ``make gl-reset``
starts every register at x and checks in four states that the netlist leaves
reset with every control output known and answers APB reads. ``make gl-top``
runs one test of the top-level testbench on the netlist in two states, with
the testbench's own stimulus and checks and ``check.py``, and ``make gl`` runs
both with the main-path test ``main_lock_centre`` as the release run.
``dv/gl/mbt_top_gl.sv`` takes the place of ``mbt_top``. It gives the
testbench the block ports that it reads by name, and it passes the
testbench's reset to the netlist on the next falling clock edge, which the
compiled simulation needs. The run times and the last results are in
``tools/README.rst``.

Telemetry demodulator
---------------------

The demodulator has its own part of the model (``tlm_*.py`` in
``dv/model/mbt_model``), written from :doc:`telemetry` and its unit pages
and from the register map. It makes BPSK and QPSK with root-raised-cosine
shaping, symbol-rate and carrier offsets, Doppler ramps, fades and Gaussian
noise at a set Eb/N0, designs the loop coefficients and taps the way the
pages do, and holds the packet formats, the commit checks and the sequencer
rules. The demodulator bench and the top-level bench were written from the
pages and the port lists only. The five unit benches were written together
with their units, to check bit-exact formats that the pages state, so they
are not independent checks.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bench
     - Device under test
     - What it checks
   * - ``tlm_front``
     - ``mbt_tlm_frontend``, ``mbt_tlm_decim``
     - Chain level, frequency and group delay of a tone on the selected
       channel against the filter responses at R 2^H = 38, R = 16 with
       H = 2 and R = 250 with H = 6, tones of the other channels kept out,
       and the CIC gain saturation flag.
   * - ``tlm_sync``
     - AGC, matched filter, band-edge detector and timing loop
     - Matched-filter and band-edge outputs and the Farrow interpolants bit
       for bit against ``scipy.signal.lfilter`` and the page's formulas, and
       the timing loop pulling in 100 ppm with the AGC at its target.
   * - ``tlm_carrier``
     - ``mbt_tlm_carrier``, lock detector, Es/N0
     - Every NCO write, lock metric, lock state, convergence and alarm flag
       and Es/N0 value bit for bit against the page's formulas, with a
       behavioural NCO closing the loop at symbol rate.
   * - ``tlm_output``
     - ``mbt_tlm_output``
     - Every packet against the packet model under random TREADY, with
       early closes of every cause, short packets with their true count and
       drops of both kinds.
   * - ``tlm_ctrl``
     - registers, commit checks, sequencer, steering and sweep
     - 221 register sets against a table of the commit rules, the
       sequencer's transitions and exact waits, the sweep offsets, the
       register map and the host loads.
   * - ``tlm_demod``
     - ``mbt_tlm_demod``
     - From the matched-filter input with a behavioural NCO that applies the
       loop writes across the chain delay, and the sequencer played by the
       bench: BER against theory, acquisition, false lock at Rs/M, tracking
       of a Doppler ramp with no slip, Es/N0 and noise alone. The
       statistics of the targets are in ``tlm_demod_long``.
   * - ``tlm_top``
     - ``mbt_tlm_top``
     - IF samples from the model through the whole block: lock at 1 Msym/s
       for BPSK and QPSK and at 7.9 samples a symbol with zero decision
       errors, early closes on loss of lock, ENABLE cleared and a restart
       COMMIT, backpressure with drops, the sweep, HOLD, every register,
       W1C races, PSLVERR, reset in mid-traffic and the first access after
       reset. Longer runs are in ``tlm_top_long``.

The symbol FIFO's order through its reservation and late header, and the
bounded life of an open packet, are proved in ``formal/tlm_symbol_fifo.sby``
(:doc:`tlm_output`). The demodulator's planted faults are rows of the same
table, drawn by ``dv/mutants/draw.py`` from its own directories, each run
against the named test of its unit's bench.
