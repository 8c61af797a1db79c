// Telemetry demodulator widths, types and unit interfaces
package mbt_tlm_pkg;

  import mbt_pkg::*;

  // ---------------------------------------------------------------------------
  // Front end and decimation
  // ---------------------------------------------------------------------------
  // One channel is mixed to baseband, so the CIC, the comb and the chain carry
  // two lanes: lane 0 is I and lane 1 is Q of mbt_pkg::lane_sample_t.
  localparam int unsigned TLM_LANES = 2;
  localparam int unsigned TLM_RATIO_HB_MIN = 38;  // least R x 2^H that COMMIT accepts

  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [CIC_RATIO_W-1:0] cic_ratio;
    logic [CIC_SHIFT_W-1:0] cic_shift;
    logic [GAIN_W-1:0]      cic_gain;    // unsigned 1.17
    phase_word_t            phase_word;
    freq_t                  limit_lo;    // tracking limits of the NCO clamp
    freq_t                  limit_hi;
    logic [HB_COUNT_W-1:0]  hb_count;    // active halfbands after the compensating FIR
  } tlm_front_cfg_t;

  // Saturation events of the front end and the chain
  typedef struct packed {
    logic halfband;
    logic halfband1;
    logic comp_fir;
    logic cic_gain;
    logic cic_comb;
    logic mixer;
  } tlm_chain_flags_t;

  // One complex chain sample at the matched-filter rate, both lanes together
  typedef struct packed {
    logic             valid;
    tlm_chain_flags_t flags;  // pulses seen since the previous sample
    cplx_t            data;   // 24-bit I and Q
  } tlm_chain_sample_t;

  // ---------------------------------------------------------------------------
  // Demodulator data path
  // ---------------------------------------------------------------------------
  // After the AGC the data path is 16 bits per component.
  localparam int unsigned TLM_W = 16;
  localparam int unsigned MF_TAPS = 65;
  localparam int unsigned MF_UNIQUE = 33;  // symmetric taps h[k] = h[64-k], k = 0 to 32
  localparam int unsigned BE_TAPS = 33;
  localparam int unsigned BE_DECIM = 4;  // band-edge outputs on every fourth sample
  localparam int unsigned SOFT_W = 8;

  typedef logic signed [TLM_W-1:0] tlm_data_t;

  typedef struct packed {
    tlm_data_t re;
    tlm_data_t im;
  } tlm_cplx_t;

  // One 16-bit complex sample (AGC output, matched-filter output)
  typedef struct packed {
    logic      valid;
    tlm_cplx_t data;
  } tlm_sample_t;

  // One interpolant of the timing loop. On-time and mid-symbol interpolants
  // alternate; only on-time ones carry a symbol.
  typedef struct packed {
    logic      valid;
    logic      on_time;
    tlm_cplx_t data;
  } tlm_interp_t;

  // Averaged band-edge frequency error, one per block
  typedef struct packed {
    logic               valid;
    logic signed [23:0] error;  // upper minus lower edge power, full scale is +-2^23
  } tlm_be_error_t;

  typedef enum logic {
    TLM_BPSK = 1'b0,
    TLM_QPSK = 1'b1
  } tlm_mod_e;

  // ---------------------------------------------------------------------------
  // Demodulator configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    log2_t                    target;      // matched-filter output power, log2 Q8.8
    logic [3:0]               block_log2;  // detector block of 2^k matched-filter samples
    logic [3:0]               loop_shift;  // loop gain is 2^-loop_shift
    logic signed [LOG2_W-1:0] gain_init;   // log2 amplitude gain, signed Q8.8
    logic signed [LOG2_W-1:0] gain_max;
  } tlm_agc_cfg_t;

  typedef struct packed {
    logic [MF_UNIQUE-1:0][COEF_W-1:0] mf_coef;  // signed Q1.17, h[0] to h[32]
    logic [BE_TAPS-1:0][COEF_W-1:0]   be_re;    // band-edge taps of the upper filter, Q1.17;
    logic [BE_TAPS-1:0][COEF_W-1:0]   be_im;    // the lower filter uses their conjugates
    logic [3:0]                       be_block_log2;  // band-edge outputs per error
  } tlm_filter_cfg_t;

  typedef struct packed {
    logic [31:0] step;        // nominal timing step W, unsigned Q0.32, 0.25 to 0.5
    logic [23:0] step_recip;  // 1 / W, unsigned Q3.21
    loop_coef_t  kp;          // proportional gain, Q-format in the specification
    loop_coef_t  ki;          // integral gain
    logic [23:0] int_limit;   // integrator limit, Q0.32 step units (about 250 ppm of W)
    logic [23:0] int_flag;    // integrator flag level (about 200 ppm of W)
    logic [23:0] prop_limit;  // proportional path limit (about 2,000 ppm of W)
  } tlm_timing_cfg_t;

  typedef struct packed {
    tlm_mod_e    modulation;
    loop_coef_t  fll_c1;
    loop_coef_t  fll_c2;
    loop_coef_t  costas_c1;
    loop_coef_t  costas_c2;
    loop_coef_t  costas_c3;
    logic        third_order;
    logic [15:0] handover_updates;  // Costas updates with the FLL error added
    logic [15:0] conv_thresh;       // FLL converged below this averaged |error|
    logic [15:0] conv_dwell;        // for this many FLL updates
    logic [3:0]  fll_avg_shift;
    logic [15:0] alarm_thresh;      // band-edge alarm above this averaged |error|
    logic [15:0] alarm_dwell;       // for this many FLL updates
    logic [19:0] symbol_clocks;     // nominal clocks per symbol, 600 MHz / Rs
    logic [19:0] be_clocks;         // nominal clocks per band-edge error
  } tlm_carrier_cfg_t;

  typedef struct packed {
    logic [15:0] lock_thresh;    // Q1.15 of the lock metric
    logic [15:0] unlock_thresh;
    logic [15:0] lock_dwell;     // symbols
    logic [15:0] unlock_dwell;
    logic [3:0]  avg_shift;      // running mean of 2^-avg_shift
    logic [3:0]  esn0_block_log2;  // Es/N0 block of 2^(k+6) symbols
  } tlm_lock_cfg_t;

  typedef struct packed {
    tlm_agc_cfg_t     agc;
    tlm_filter_cfg_t  filter;
    tlm_timing_cfg_t  timing;
    tlm_carrier_cfg_t carrier;
    tlm_lock_cfg_t    lock;
  } tlm_demod_cfg_t;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TLM_IDLE    = 3'd0,
    TLM_PULL_IN = 3'd1,
    TLM_SWEEP   = 3'd2,
    TLM_LOCK    = 3'd3,
    TLM_TRACK   = 3'd4,
    TLM_HOLD    = 3'd5
  } tlm_state_e;

  typedef enum logic [1:0] {
    TLM_OWNER_HOST  = 2'd0,
    TLM_OWNER_SWEEP = 2'd1,
    TLM_OWNER_LOOP  = 2'd2,
    TLM_OWNER_NONE  = 2'd3
  } tlm_owner_e;

  // Why the sequencer left a state, carried in event packets
  typedef enum logic [3:0] {
    TLM_CAUSE_NONE       = 4'd0,
    TLM_CAUSE_ENABLE     = 4'd1,
    TLM_CAUSE_DISABLE    = 4'd2,
    TLM_CAUSE_RESTART    = 4'd3,
    TLM_CAUSE_CONVERGED  = 4'd4,
    TLM_CAUSE_FLL_TIMEOUT = 4'd5,
    TLM_CAUSE_STEP_DONE  = 4'd6,
    TLM_CAUSE_LOCKED     = 4'd7,
    TLM_CAUSE_LOCK_TIMEOUT = 4'd8,
    TLM_CAUSE_LOCK_LOST  = 4'd9,
    TLM_CAUSE_BAND_EDGE  = 4'd10,
    TLM_CAUSE_HOLD_TIMEOUT = 4'd11
  } tlm_cause_e;

  typedef struct packed {
    freq_t       nominal;         // predicted carrier, loaded on ENABLE
    rate_t       nominal_rate;
    logic [31:0] sweep_step;      // sweep step, NCO frequency LSBs (integer part)
    logic [7:0]  sweep_steps;     // steps on each side of the centre
    logic [15:0] fll_timeout;     // FLL updates in PULL_IN before the next step
    logic [15:0] timing_settle;   // symbols before the timing loop counts as settled
    logic [15:0] lock_timeout;    // symbols in LOCK before PULL_IN
    logic [15:0] hold_timeout;    // symbols in HOLD before PULL_IN
  } tlm_seq_cfg_t;

  // Sequencer to demodulator
  typedef struct packed {
    logic run;        // timing loop, AGC and band-edge detector run
    logic fll;        // the FLL steers the NCO
    logic costas;     // the Costas loop steers the NCO (with the FLL during handover)
    logic handover;   // pulse: start the handover
    logic hold;       // loop filters frozen, no NCO writes
    logic load;       // pulse: reload the loop state from the NCO status
    logic clear;      // pulse: clear every loop state (restart, ENABLE)
  } tlm_loop_ctrl_t;

  typedef struct packed {
    logic       valid;  // pulse, one per transition
    tlm_state_e from;
    tlm_state_e to;
    tlm_cause_e cause;
  } tlm_event_t;

  // ---------------------------------------------------------------------------
  // Demodulator status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [LOG2_W-1:0] agc_gain;        // log2 amplitude gain, signed Q8.8
    logic                     agc_limit;       // pulse
    logic                     sat;             // pulse: AGC, filter or soft value saturated
    logic signed [15:0]       be_error;        // last averaged band-edge error, top 16 bits
    logic                     fll_converged;
    logic                     be_alarm;        // sustained band-edge error in LOCK or TRACK
    logic                     handover_done;
    logic                     timing_settled;
    logic                     timing_flag;     // integrator past its flag level
    logic                     timing_sat;      // pulse: integrator limited
    logic signed [31:0]       rate_offset;     // timing integrator, Q0.32 step units
    logic                     carrier_locked;  // lock detector with hysteresis and dwells
    logic                     lock_confirmed;  // lock dwell passed since the last restart
    logic signed [15:0]       lock_metric;     // running mean, Q1.15
    logic                     loop_sat;        // pulse: an FLL or Costas integrator limited
    logic                     esn0_valid;      // pulse: a block ended
    logic signed [15:0]       esn0_db;         // Es/N0 in dB, signed Q8.8
    logic                     symbol_slip;     // pulse: the timing NCO skipped or repeated a symbol
    freq_t                    loop_freq;       // loop frequency state
    rate_t                    loop_rate;       // loop rate state
  } tlm_demod_status_t;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  localparam int unsigned PACKET_SYMBOLS_MIN = 64;
  localparam int unsigned PACKET_SYMBOLS_MAX = 1024;
  localparam int unsigned PACKET_COUNT_W = 11;

  typedef enum logic [3:0] {
    TLM_PKT_SYMBOL = 4'd4,
    TLM_PKT_STATUS = 4'd5,
    TLM_PKT_EVENT  = 4'd6
  } tlm_packet_e;

  typedef struct packed {
    logic [PACKET_COUNT_W-1:0] packet_symbols;   // N, 64 to 1,024
    logic [3:0]                soft_shift;       // soft value = on-time sample >> shift, rounded
    logic [31:0]               status_interval;  // symbols between status packets, 0 off
    logic                      symbol_enable;
    logic                      status_enable;
    logic                      event_enable;
  } tlm_out_cfg_t;

endpackage
