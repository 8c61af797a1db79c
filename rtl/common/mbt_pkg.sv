// Shared widths, types and unit interfaces
package mbt_pkg;

  // ---------------------------------------------------------------------------
  // Sample input
  // ---------------------------------------------------------------------------
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned LANES = 2 * CHANNELS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned ADC_WORD_W = 16;
  localparam int unsigned ADC_W = 14;

  typedef logic [ADC_WORD_W-1:0] adc_word_t;
  typedef logic signed [ADC_W-1:0] adc_sample_t;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  // Frequency is 48.16 fixed point in units of 600 MHz / 2^48 per sample.
  // Rate is in units of 2^-16 frequency LSB per sample, added every sample.
  localparam int unsigned PHASE_W = 48;
  localparam int unsigned FREQ_FRAC_W = 16;
  localparam int unsigned FREQ_W = PHASE_W + FREQ_FRAC_W;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned PHASE_WORD_W = 24;
  localparam int unsigned SINE_W = 22;  // signed sine unit output, 24-bit table
  localparam int unsigned SINE_ADDR_W = 9;
  localparam int unsigned MIX_W = 18;

  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [RATE_W-1:0] rate_t;
  typedef logic [PHASE_WORD_W-1:0] phase_word_t;

  typedef enum logic {
    NCO_LOAD = 1'b0,
    NCO_ADD  = 1'b1
  } nco_mode_e;

  // One steering write. In NCO_ADD mode freq and rate are signed offsets
  // added to the running values, so a ramp in progress is kept.
  typedef struct packed {
    logic      valid;
    nco_mode_e mode;
    logic      freq_en;
    logic      rate_en;
    freq_t     freq;
    rate_t     rate;
  } nco_cmd_t;

  // NCO state as seen by the writers, a fixed number of samples late
  typedef struct packed {
    freq_t freq;
    rate_t rate;
    logic  clamp_hit;  // pulse: a tracking limit was reached
    logic  valid_gap;  // pulse: adc_valid_i was low for a clock
  } nco_status_t;

  // ---------------------------------------------------------------------------
  // CIC and decimation chain
  // ---------------------------------------------------------------------------
  localparam int unsigned CIC_STAGES = 5;
  localparam int unsigned CIC_RATIO_W = 10;
  localparam int unsigned CIC_RATIO_MIN = 16;
  localparam int unsigned CIC_RATIO_MAX = 1000;
  localparam int unsigned CIC_ACC_W = 68;
  localparam int unsigned CIC_SHIFT_W = 6;
  localparam int unsigned GAIN_W = 18;

  localparam int unsigned DATA_W = 24;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned HB_MAX = 6;
  localparam int unsigned HB_COUNT_W = 3;
  localparam int unsigned FIR_TAPS = 63;
  localparam int unsigned FIR_DECIM_MAX = 8;
  localparam int unsigned FIR_DECIM_W = 4;
  localparam int unsigned SET_INDEX_W = 16;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    data_t re;
    data_t im;
  } cplx_t;

  // One lane sample of the time-shared stream. Lane 2c is channel c in-phase,
  // lane 2c+1 its quadrature.
  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    data_t             data;
  } lane_sample_t;

  // Saturation events, one bit per requantization stage
  typedef struct packed {
    logic agc;
    logic prog_fir;
    logic halfband;
    logic halfband1;
    logic comp_fir;
    logic cic_gain;
    logic cic_comb;
    logic mixer;
  } sat_flags_t;

  // Four channels of one loop-rate instant, delivered together
  typedef struct packed {
    logic                   valid;
    logic [SET_INDEX_W-1:0] index;
    sat_flags_t             flags;
    cplx_t [CHANNELS-1:0]   ch;
  } loop_set_t;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEQ_IDLE      = 3'd0,
    SEQ_SEARCH    = 3'd1,
    SEQ_VERIFY    = 3'd2,
    SEQ_FLL       = 3'd3,
    SEQ_PLL       = 3'd4,
    SEQ_HOLDOVER  = 3'd5,
    SEQ_REACQUIRE = 3'd6
  } seq_state_e;

  typedef enum logic [1:0] {
    OWNER_HOST     = 2'd0,
    OWNER_ACQ      = 2'd1,
    OWNER_TRACK    = 2'd2,
    OWNER_HOLDOVER = 2'd3
  } nco_owner_e;

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_W = 40;
  localparam int unsigned SUM_LOG2_W = 4;
  localparam int unsigned LOOP_COEF_W = 32;
  localparam int unsigned LOG2_W = 16;  // log2 values are Q8.8 unsigned

  typedef logic signed [LOOP_COEF_W-1:0] loop_coef_t;
  typedef logic [LOG2_W-1:0] log2_t;

  typedef enum logic [1:0] {
    TRK_OFF  = 2'd0,
    TRK_FLL  = 2'd1,
    TRK_PLL  = 2'd2,
    TRK_HOLD = 2'd3
  } track_mode_e;

  typedef struct packed {
    track_mode_e mode;
    logic        load;  // pulse: owner change, reload loop state from NCO
  } track_ctrl_t;

  // One coherent sum of channel 0, for the AGC and C/N0 detectors
  typedef struct packed {
    logic                    valid;
    logic [SUM_LOG2_W-1:0]   sum_log2;
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } coh_sum_t;

  typedef struct packed {
    logic               fll_converged;
    logic               handover_done;
    logic               pll_locked;
    logic               integrator_sat;  // pulse: a loop integrator saturated
    logic signed [15:0] lock_metric;     // running average of normalized I, Q1.15
    logic signed [15:0] phase_error;     // last phase discriminator, Q1.15 of pi
    logic               loop_rate_valid; // pulse: loop_rate updated by a PLL update
    rate_t              loop_rate;       // PLL filtered rate state as an NCO rate word
  } track_status_t;

  typedef struct packed {
    logic [SUM_LOG2_W-1:0] fll_sum_log2;
    logic [SUM_LOG2_W-1:0] pll_sum_log2;
    loop_coef_t            fll_c1;
    loop_coef_t            fll_c2;
    loop_coef_t            pll_c1;
    loop_coef_t            pll_c2;
    loop_coef_t            pll_c3;
    logic                  pll_third_order;
    logic [15:0]           handover_updates;
    logic [15:0]           fll_conv_thresh;
    logic [15:0]           fll_conv_dwell;
    logic [15:0]           lock_thresh;
    logic [15:0]           unlock_thresh;
    logic [3:0]            lock_avg_shift;
    logic [3:0]            fll_avg_shift;
    logic [19:0]           loop_decim;        // ADC samples per loop sample
    freq_t                 limit_lo;          // tracking limits, as for the NCO clamp
    freq_t                 limit_hi;
  } track_cfg_t;

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  typedef struct packed {
    log2_t                    target;      // carrier power per sample after the AGC, log2 Q8.8
    logic [3:0]               loop_shift;  // loop gain is 2^-loop_shift
    logic signed [LOG2_W-1:0] gain_init;   // log2 amplitude gain, signed Q8.8
    logic signed [LOG2_W-1:0] gain_max;
  } agc_cfg_t;

  typedef struct packed {
    logic signed [LOG2_W-1:0] gain_log2;   // applied gain, log2 amplitude, signed Q8.8
    logic                     frozen;
    logic                     gain_limit;  // pulse: gain integrator was limited
  } agc_status_t;

  // ---------------------------------------------------------------------------
  // C/N0 and holdover
  // ---------------------------------------------------------------------------
  localparam int unsigned CN0_SUB_LOG2_W = 4;
  localparam int unsigned CN0_INTERVAL_LOG2_W = 5;
  localparam int unsigned TIME_W = 48;  // sample labels, ADC samples modulo 2^48

  typedef logic signed [15:0] cn0_db_t;  // dB-Hz, signed Q8.8

  typedef struct packed {
    logic [CN0_SUB_LOG2_W-1:0]      sub_log2;       // sub-block of 2^b loop samples
    logic [CN0_INTERVAL_LOG2_W-1:0] interval_log2;  // interval of 2^I loop samples
    cn0_db_t                        bw_db;          // 10 log10(f_loop / 2^(b+1))
  } cn0_cfg_t;

  typedef struct packed {
    logic                           tick;           // pulse: one clock after each set
    logic                           last;           // with tick: last sample of an interval
    logic [CN0_INTERVAL_LOG2_W-1:0] interval_log2;  // with tick
    logic                           valid;          // pulse: result of the interval that ended
    cn0_db_t                        cn0;
    logic                           no_signal;
    logic                           sat;
  } cn0_status_t;

  typedef struct packed {
    cn0_db_t     loss_thresh;
    cn0_db_t     recovery_thresh;
    cn0_db_t     qualify_thresh;
    logic [7:0]  loss_count;
    logic [7:0]  recovery_count;
    logic [15:0] timeout;          // C/N0 results in HOLDOVER before REACQUIRE
    logic [3:0]  alpha_shift;
    logic [3:0]  beta_shift;
    logic [19:0] loop_decim;       // ADC samples per loop sample
  } holdover_cfg_t;

  typedef struct packed {
    logic    low;        // last interval below the loss threshold
    logic    loss;
    logic    recovered;
    logic    timeout;
    logic    loaded;     // the NCO load of this HOLDOVER visit was written
    logic    seeded;
    logic    fresh;      // estimates still extrapolated from the seed
    logic    updated;    // pulse: an interval was processed
    logic    qualified;  // with updated: the interval corrected the estimates
    logic    sat;        // pulse: an estimate or the rate was limited
    freq_t   freq;       // frequency estimate at its reference time
    rate_t   rate;       // rate estimate, NCO units
    cn0_db_t cn0;        // last C/N0 result
  } holdover_status_t;

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  localparam int unsigned FFT_POINTS = 1024;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned OFFSET_W = 20;
  localparam int unsigned LINE_RATIO_W = 16;
  localparam int unsigned ACQ_GUARD_W = 2;

  typedef enum logic [2:0] {
    ACQ_EV_NONE           = 3'd0,
    ACQ_EV_CANDIDATE      = 3'd1,
    ACQ_EV_VERIFIED       = 3'd2,
    ACQ_EV_REJECTED       = 3'd3,
    ACQ_EV_SWEEP_END      = 3'd4,
    ACQ_EV_SIDE_CANDIDATE = 3'd5,  // candidate in a sideband step
    ACQ_EV_LINE_HELD      = 3'd6,  // line verified and held during the sideband search
    ACQ_EV_SIDE_REJECTED  = 3'd7
  } acq_event_e;

  typedef struct packed {
    logic start;   // pulse: start a wide search
    logic narrow;  // with start: narrow search around the NCO (REACQUIRE)
    logic cancel;  // pulse: stop at once, NCO left where it is
  } acq_ctrl_t;

  typedef struct packed {
    acq_event_e                 event_kind;   // pulse when not ACQ_EV_NONE
    logic                       verifying;
    logic                       busy;
    freq_t                      freq;         // absolute NCO frequency of the line
    logic signed [15:0]         frac_bin;     // interpolated offset from the peak bin, 1/64 bin
    logic [BIN_W-1:0]           peak_bin;
    log2_t                      peak_log2;    // window power over noise density, log2 Q8.8
    logic signed [OFFSET_W-1:0] line_offset;  // line offset from the frame, bins
    logic [15:0]                sweep_count;
  } acq_status_t;

  typedef struct packed {
    logic [BIN_W-1:0] step_bins;       // sweep step in bins
    logic [31:0]      bin_freq;        // one bin in NCO frequency LSBs
    logic [7:0]       span_steps;      // steps each side of centre
    rate_t            search_rate;
    logic [7:0]       n_spectra_m1;    // spectra averaged, minus one
    logic [7:0]       n_verify_m1;
    logic [1:0]       window_half;     // peak window is 2M+1 bins
    logic [BIN_W-1:0] inband_lo;       // in-band bins, natural order, 512 is DC
    logic [BIN_W-1:0] inband_hi;
    logic [15:0]      settle;          // loop samples dropped after a retune
    log2_t            cand_thresh;
    log2_t            verify_thresh;
    logic [7:0]       verify_window;   // bins from centre
    logic [7:0]       excl_bins;       // exclusion half-width in bins
    logic [7:0]       excl_sweeps;
    logic [7:0]       narrow_steps;    // steps each side in REACQUIRE
    logic [7:0]       sideband_steps;  // steps searched each side of a verified line, 0 off
    logic [LINE_RATIO_W-1:0] line_ratio;  // window over guard power, unsigned 8.8
    logic [ACQ_GUARD_W-1:0]  guard_gap;   // bins between the window and its guard bins
    logic [ACQ_GUARD_W-1:0]  guard_bins;  // guard bins on each side, 0 turns the line test off
  } acq_cfg_t;

  // ---------------------------------------------------------------------------
  // Front end and chain configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CIC_RATIO_W-1:0] cic_ratio;
    logic [CIC_SHIFT_W-1:0] cic_shift;
    logic [GAIN_W-1:0]      cic_gain;    // unsigned 1.17
    phase_word_t            phase_word;
    freq_t                  limit_lo;
    freq_t                  limit_hi;
  } frontend_cfg_t;

  typedef struct packed {
    logic [HB_COUNT_W-1:0]           hb_count;
    logic [FIR_DECIM_W-1:0]          fir_decim;
    logic [FIR_TAPS-1:0][COEF_W-1:0] fir_coef;
  } decim_cfg_t;

  localparam int unsigned RECOVERY_COUNT_W = 9;

  typedef struct packed {
    freq_t       nominal;          // host NCO frequency and search centre
    rate_t       nominal_rate;
    logic [15:0] verify_timeout;   // loop samples x 1024
    logic [15:0] fll_timeout;      // tracking updates
    logic [15:0] pll_timeout;
    logic [15:0] lock_dwell;       // tracking updates in PLL lock that clear the budget
    logic [7:0]  recovery_budget;  // HOLDOVER entries and PLL-to-FLL returns before REACQUIRE
    logic [7:0]  reacq_limit;      // failed narrow searches before SEARCH
  } seq_cfg_t;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REC_MEASUREMENT = 4'd1,
    REC_EVENT       = 4'd2,
    REC_STATUS      = 4'd3
  } record_type_e;

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  localparam int unsigned DB_W = 16;  // dB values are signed Q8.8
  localparam int unsigned ANGLE_W = 16;  // angles are signed, pi = 2^15
  localparam int unsigned DUMP_W = 20;  // loop samples per output interval
  localparam int unsigned MEAS_SUM_W = 44;  // channel sum per component, never overflows
  localparam int unsigned MEAS_GAIN_SUM_W = 85;  // gain sum in units of 2^-41

  typedef logic signed [DB_W-1:0] db_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  typedef struct packed {
    logic [CHANNELS-1:0] active;
    logic [DUMP_W-1:0]   dump_length;  // loop samples per record
  } meas_cfg_t;

  // One measurement interval. Channel 0 power is in dB relative to a full-scale
  // complex sample; channels 1 to 3 are relative to channel 0.
  typedef struct packed {
    logic                   valid;       // pulse, one per interval
    logic [CHANNELS-1:0]    active;
    logic [SET_INDEX_W-1:0] last_index;  // set index of the last loop sample
    db_t                    power_db;
    db_t [CHANNELS-1:1]     rel_db;
    angle_t [CHANNELS-1:1]  rel_phase;
    sat_flags_t             flags;       // every saturation in the interval
    logic                   sat;         // a gain term or a result was limited
  } meas_result_t;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  localparam int unsigned SECONDS_W = 32;
  localparam int unsigned TICKS_W = 30;

  typedef struct packed {
    logic [SECONDS_W-1:0] seconds;
    logic [TICKS_W-1:0]   ticks;         // clocks since the last second
    logic                 free_running;  // no PPS accepted since the flywheel took over
  } timestamp_t;

endpackage
