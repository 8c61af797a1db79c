Design
======

Mashhad-BTR is one synchronous block clocked at 600 MHz by the ADC sample
clock. Four real-IF channels enter at one 14-bit sample per channel per clock.
A single 48-bit NCO mixes all four to baseband, so every channel sees the same
local carrier and the phase between channels survives the whole chain. Each of
the eight real lanes (four channels, in-phase and quadrature) has its own CIC
integrators at the full rate. From the CIC combs onward every engine is
time-shared across the lanes.

The chain delivers one loop-rate sample set, four complex samples of the same
instant, to the AGC. The AGC applies one gain to all eight lanes of a set and
changes it only between sets, so it never changes a ratio between channels.
The normalized sets feed the carrier tracking loop, the acquisition FFT, the
C/N0 estimator and the measurement integrators. The sequencer decides which
unit owns the NCO at any time (host, acquisition, tracking or holdover), and
the steering mux passes exactly that unit's writes. Measurements, sequencer
events and status leave as timestamped records on the AXI4-Stream port.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Rate
     - Specification
   * - Mixer and CIC
     - ``mbt_nco``, ``mbt_sincos``, ``mbt_mixer``, ``mbt_cic_integrator``,
       ``mbt_cic_comb``, ``mbt_frontend``
     - 600 MSPS per lane
     - :doc:`frontend`
   * - Decimation chain
     - ``mbt_comp_fir``, ``mbt_halfband``, ``mbt_halfband_engine``,
       ``mbt_prog_fir``, ``mbt_decim``
     - 37.5 MSPS per lane down to the loop rate
     - :doc:`decimation`
   * - Carrier tracking, AGC and lock
     - ``mbt_coherent_sum``, ``mbt_cordic``, ``mbt_discriminator``,
       ``mbt_fll_filter``, ``mbt_pll_filter``, ``mbt_lock_detect``,
       ``mbt_track``, ``mbt_agc``, ``mbt_log2``
     - loop rate, one update per coherent sum
     - :doc:`tracking`
   * - Acquisition
     - ``mbt_fft``, ``mbt_spectrum_accum``, ``mbt_peak_search``,
       ``mbt_freq_interp``, ``mbt_acq_capture``, ``mbt_acq_plan``,
       ``mbt_acq_exclusion``, ``mbt_acq_freq``, ``mbt_acq``
     - loop rate in, bursts at 600 MHz
     - :doc:`acquisition`
   * - C/N0 and holdover
     - ``mbt_cn0_est``, ``mbt_holdover``
     - loop rate and C/N0 interval
     - :doc:`holdover`
   * - Measurement
     - ``mbt_integrate_dump``, ``mbt_log_db``, ``mbt_meas``
     - output rate
     - :doc:`measurement`
   * - Output
     - ``mbt_timestamp``, ``mbt_record_builder``, ``mbt_record_fifo``,
       ``mbt_axis_tx``, ``mbt_output``
     - records and PPS
     - :doc:`records`
   * - Control
     - ``mbt_apb_regs``, ``mbt_reg_config``, ``mbt_commit_check``,
       ``mbt_status_capture``, ``mbt_sequencer``, ``mbt_nco_steer``
     - APB and loop rate
     - :doc:`interface`, :doc:`control`
   * - Shared
     - ``mbt_pkg``, ``mbt_ram_sp``, ``mbt_sync``, ``mbt_reset_sync``,
       ``mbt_round_sat``, ``mbt_divider``, ``mbt_carry_save_tree``,
       ``mbt_lane_delay``, ``mbt_prefix_add``
     -
     -

Units talk only through the packed structs of ``mbt_pkg``. The loop-rate set
(``loop_set_t``) is always delivered whole, never as separate lanes, so every
consumer sees the four channels of one instant together.

Pipelining
----------

Every adder wider than 24 bits is split into registered chunks of at most 24
bits, and every multiply takes two register stages, because the whole block
runs at 600 MHz. Time-shared engines are pipelines that accept a new operation
every clock or every few clocks. Only the iterative divider and the FFT pass
sequencing are sequential, and both are fast enough for their rates. No
multicycle path is used.

Invariants
----------

Three invariants carry the correctness of the block, and each has assertions
in the RTL and directed tests:

#. The NCO phase is continuous across every retune, freeze and release.
   ``mbt_nco`` asserts that every phase step equals the previous frequency
   word unless a phase-word change is applied.
#. The AGC never changes a ratio between channels. ``mbt_agc`` asserts that
   the applied gain is constant within a set.
#. Every overflow saturates and raises its flag. ``mbt_round_sat`` and every
   saturating integrator assert it.
