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
   * - ``track``
     - ``mbt_track``, ``mbt_agc``
     - FLL pull-in, handover, second-order lock, continuous first write after
       an owner change, integrator saturation, lock detector, AGC step and
       freeze, and RMS phase error against Bn/(C/N0). Fed at loop rate with a
       behavioural NCO.
   * - ``track_long``
     - ``mbt_track``
     - The phase-error target over runs long enough to measure a variance to
       a few percent. Outside ``make test``.
   * - ``acq``
     - ``mbt_acq``
     - The FFT against NumPy, a carrier within half a bin, a carrier between
       sweep steps and at the span edge, a Doppler ramp with a search rate 1%
       wrong, a beacon beside a stronger wideband hump, sideband search,
       narrow search, averaging, cancel in mid-FFT, a silent input whose
       verified window lies on the floor, and the 100-seed detection
       statistic. Fed back to back with a behavioural NCO.
   * - ``acq_long``
     - ``mbt_acq``
     - The detection statistic at 1 MSPS with 8 spectra per step. Outside
       ``make test``.
   * - ``holdover``
     - ``mbt_holdover``, ``mbt_cn0_est``
     - Written together with the unit from the same document, so it is not
       an independent check.
   * - ``holdover_ind``
     - ``mbt_holdover``, ``mbt_cn0_est``
     - C/N0 against the model from 30 to 65 dB-Hz and with a frequency
       offset, a 5 kHz/s ramp through a 5 s fade, a fade that ends after the
       Doppler has drifted beyond the held frequency (recovery and timeout),
       scintillation, and estimates seeded at verification.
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
       mid-traffic.
   * - ``top``
     - ``mbt_top``
     - Every register's reset value, read-back, PSTRB, PSLVERR, COMMIT legal
       and illegal, W1C and a flag set in the clock of its clear; reset alone,
       in mid-traffic and an access in the first clock after it; a silent
       record stream; the main path from a carrier at the ADC through search,
       verification, FLL and PLL, with the NCO frequency read over APB; ENABLE
       cleared during an FFT.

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
     - ``gain_constant_in_set_a`` in ``mbt_agc``, ``meas`` ``agc_steps``.
   * - Every overflow saturates and raises its flag
     - ``sat_extreme_a`` in ``mbt_round_sat`` and the unit assertions,
       ``frontend`` ``cic_saturation``, ``decim`` ``sat_*``, ``track``
       ``integrator_sat``, ``meas`` ``saturation``.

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
wall-clock limits never count as a catch. Waived survivors and their reasons
are in ``dv/mutants/waivers.tsv``.

Coverage
--------

``make coverage`` runs benches under Verilator with line and branch coverage
and reports each unit against 90%. Over the unit benches every unit it reached
had 96% or more of its lines and branches. The control unit is reached only by
the top bench, which has not been run under coverage. Exclusions, each with
its reason, would go in ``dv/coverage_exclusions.tsv``; there are none.

Proofs
------

``make formal`` runs the SymbiYosys proofs in ``formal/``, which
``formal/README.rst`` describes: the record FIFO keeps order and loses and
duplicates nothing, the stream holds its beats while stalled, and the
sequencer leaves HOLDOVER for SEARCH, REACQUIRE or a held lock within the
bound that :doc:`control` derives. Each property is also a concurrent
assertion in the proof harness.
