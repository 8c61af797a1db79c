// APB4 register file with shadowed configuration and commit checks.
// Every transfer has one wait state: the access takes place in the first
// access clock and the response is registered into the second. A legal COMMIT
// copies the shadow set to the units, restart-class fields at once with a
// flush, live-class fields through a pending copy at the next loop sample.
module mbt_apb_regs
  import mbt_pkg::*;
  import mbt_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Timing and sequencer
    input logic                              loop_strobe_i,
    input seq_state_e                        seq_state_i,
    input nco_owner_e                        owner_i,
    input logic       [RECOVERY_COUNT_W-1:0] recovery_count_i,

    // Unit status
    input nco_status_t   nco_status_i,
    input sat_flags_t    frontend_sat_i,
    input sat_flags_t    decim_flags_i,
    input logic          agc_set_valid_i,
    input sat_flags_t    agc_flags_i,
    input agc_status_t   agc_status_i,
    input track_status_t track_status_i,
    input acq_status_t   acq_status_i,
    input logic          steer_clamp_i,
    input logic          pps_i,

    // Active configuration and control
    output frontend_cfg_t frontend_cfg_o,
    output decim_cfg_t    decim_cfg_o,
    output track_cfg_t    track_cfg_o,
    output agc_cfg_t      agc_cfg_o,
    output acq_cfg_t      acq_cfg_o,
    output seq_cfg_t      seq_cfg_o,
    output logic          enable_o,
    output logic          flush_o,
    output logic          restart_o,
    output nco_cmd_t      host_cmd_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHECKS = 6;
  localparam int unsigned FLAG_W = 14;
  localparam logic [11:0] COEF_BASE = 12'h200;
  localparam int unsigned LOOP_DECIM_W = 20;

  localparam logic [31:0] ID_VALUE = 32'h4D42_5452;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Reset values of the configuration
  localparam logic [CIC_RATIO_W-1:0] RESET_CIC_RATIO = 10'd75;
  localparam logic [CIC_SHIFT_W-1:0] RESET_CIC_SHIFT = 6'd18;
  localparam logic [GAIN_W-1:0] RESET_CIC_GAIN = 18'h39EAB;
  localparam logic [HB_COUNT_W-1:0] RESET_HB_COUNT = 3'd2;
  localparam logic [FIR_DECIM_W-1:0] RESET_FIR_DECIM = 4'd1;
  localparam int unsigned RESET_CENTRE_TAP = 31;
  localparam logic [COEF_W-1:0] RESET_CENTRE_COEF = 18'h1FFFF;
  localparam logic [31:0] RESET_BIN_FREQ = 32'h1B4E_81B5;
  localparam logic [BIN_W-1:0] RESET_INBAND_HI = 10'd1023;

  typedef struct packed {
    phase_word_t phase_word;
    freq_t       limit_lo;
    freq_t       limit_hi;
  } frontend_live_t;

  typedef struct packed {
    frontend_live_t frontend;
    track_cfg_t     track;
    agc_cfg_t       agc;
    seq_cfg_t       seq;
  } live_cfg_t;

  function automatic frontend_cfg_t frontend_reset();
    frontend_cfg_t value;
    value           = '0;
    value.cic_ratio = RESET_CIC_RATIO;
    value.cic_shift = RESET_CIC_SHIFT;
    value.cic_gain  = RESET_CIC_GAIN;
    value.limit_lo  = {1'b1, {(FREQ_W - 1) {1'b0}}};
    value.limit_hi  = {1'b0, {(FREQ_W - 1) {1'b1}}};
    return value;
  endfunction

  function automatic decim_cfg_t decim_reset();
    decim_cfg_t value;
    value                            = '0;
    value.hb_count                   = RESET_HB_COUNT;
    value.fir_decim                  = RESET_FIR_DECIM;
    value.fir_coef[RESET_CENTRE_TAP] = RESET_CENTRE_COEF;
    return value;
  endfunction

  function automatic acq_cfg_t acq_reset();
    acq_cfg_t value;
    value           = '0;
    value.bin_freq  = RESET_BIN_FREQ;
    value.inband_hi = RESET_INBAND_HI;
    return value;
  endfunction

  function automatic seq_cfg_t seq_reset();
    seq_cfg_t value;
    value                 = '0;
    value.verify_timeout  = 16'h0010;
    value.fll_timeout     = 16'h0400;
    value.pll_timeout     = 16'h0400;
    value.lock_dwell      = 16'h0400;
    value.recovery_budget = 8'h04;
    return value;
  endfunction

  function automatic live_cfg_t live_reset();
    live_cfg_t value;
    value                   = '0;
    value.frontend.limit_lo = {1'b1, {(FREQ_W - 1) {1'b0}}};
    value.frontend.limit_hi = {1'b0, {(FREQ_W - 1) {1'b1}}};
    value.seq               = seq_reset();
    return value;
  endfunction

  // Configuration state
  frontend_cfg_t fe_shadow_q, fe_shadow_d;
  decim_cfg_t dec_shadow_q, dec_shadow_d;
  track_cfg_t trk_shadow_q, trk_shadow_d;
  agc_cfg_t agc_shadow_q, agc_shadow_d;
  acq_cfg_t acq_shadow_q, acq_shadow_d;
  seq_cfg_t seq_shadow_q, seq_shadow_d;

  frontend_cfg_t fe_restart_q;
  decim_cfg_t    dec_active_q;
  acq_cfg_t      acq_active_q;
  live_cfg_t live_pending_q, live_active_q, live_shadow;
  logic                    pending_q;
  logic                    apply_live;
  logic                    restart_dirty_q;

  // Bus decode
  logic [11:0]             addr;
  logic [31:0]             strobe_mask;
  logic [31:0]             read_word;
  logic [31:0]             write_word;
  logic                    mapped;
  logic                    read_only;
  logic                    coef_hit;
  logic [ 5:0]             coef_index;
  logic [63:0][COEF_W-1:0] coef_table;
  logic                    access;
  logic                    write_en;
  logic                    read_en;
  logic                    commit_request;
  logic                    commit_ok;
  logic                    commit_refused;
  logic                    restart_commit;
  logic                    error;

  logic                    pready_q;
  logic [31:0]             prdata_q;
  logic                    pslverr_q;

  // Status capture
  logic                    enable_q;
  logic                    enable_rise;
  logic [FLAG_W-1:0] flags_q, flags_set, flags_clear;
  logic                        pps_q;
  logic                        restart_hit;
  logic     [      CHECKS-1:0] check_fail_q;
  logic     [             7:0] recovery_shown;

  logic     [            31:0] nco_freq_hi_word;
  logic     [            31:0] nco_rate_word;
  logic     [            31:0] acq_freq_lo_word;
  logic     [            31:0] acq_freq_hi_word;
  logic     [            31:0] acq_peak_word;
  logic     [            31:0] acq_metric_word;
  logic     [            31:0] acq_offset_word;
  logic                        flush_q;
  nco_cmd_t                    host_cmd_q;
  logic     [LOOP_DECIM_W-1:0] loop_decim_q;

  // -------------------------------------------------------------------------
  // Address decode and read mux
  // -------------------------------------------------------------------------
  // The master holds address, direction, data and strobes from the setup
  // phase to the end of the access, so the access works on copies taken one
  // clock earlier and the port delay stays out of the decode. The copies have
  // no reset because they must also follow a transfer started during reset.
  logic                        pwrite_q;
  logic     [            11:0] paddr_q;
  logic     [            31:0] pwdata_q;
  logic     [             3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    pwrite_q <= pwrite_i;
    paddr_q  <= paddr_i;
    pwdata_q <= pwdata_i;
    pstrb_q  <= pstrb_i;
  end

  assign addr = {paddr_q[11:2], 2'b00};
  assign strobe_mask = {{8{pstrb_q[3]}}, {8{pstrb_q[2]}}, {8{pstrb_q[1]}}, {8{pstrb_q[0]}}};
  assign coef_hit = (addr >= COEF_BASE) && (addr < COEF_BASE + 12'(4 * FIR_TAPS));
  assign coef_index = addr[7:2];
  assign coef_table = {{COEF_W{1'b0}}, dec_shadow_q.fir_coef};
  assign recovery_shown = (recovery_count_i > RECOVERY_COUNT_W'(8'hFF)) ? 8'hFF :
      recovery_count_i[7:0];

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    if (coef_hit) begin
      read_word[COEF_W-1:0] = coef_table[coef_index];
    end else begin
      unique case (addr)
        ADDR_ID: begin
          read_word = ID_VALUE;
          read_only = 1'b1;
        end
        ADDR_VERSION: begin
          read_word = VERSION_VALUE;
          read_only = 1'b1;
        end
        ADDR_CONTROL: read_word[0] = enable_q;
        ADDR_COMMIT: read_word = '0;
        ADDR_STATUS: begin
          read_word[2:0]   = seq_state_i;
          read_word[5:4]   = owner_i;
          read_word[8]     = track_status_i.fll_converged;
          read_word[9]     = track_status_i.handover_done;
          read_word[10]    = track_status_i.pll_locked;
          read_word[11]    = agc_status_i.frozen;
          read_word[12]    = acq_status_i.busy;
          read_word[13]    = acq_status_i.verifying;
          read_word[16]    = pending_q;
          read_word[31:24] = recovery_shown;
          read_only        = 1'b1;
        end
        ADDR_FLAGS: read_word[FLAG_W-1:0] = flags_q;
        ADDR_AGC_STATUS: begin
          read_word[15:0] = agc_status_i.gain_log2;
          read_only       = 1'b1;
        end
        ADDR_TRK_STATUS: begin
          read_word = {track_status_i.phase_error, track_status_i.lock_metric};
          read_only = 1'b1;
        end
        ADDR_NCO_FREQ_LO: begin
          read_word = nco_status_i.freq[31:0];
          read_only = 1'b1;
        end
        ADDR_NCO_FREQ_HI: begin
          read_word = nco_freq_hi_word;
          read_only = 1'b1;
        end
        ADDR_NCO_RATE: begin
          read_word = nco_rate_word;
          read_only = 1'b1;
        end
        ADDR_ACQ_FREQ_LO: begin
          read_word = acq_freq_lo_word;
          read_only = 1'b1;
        end
        ADDR_ACQ_FREQ_HI: begin
          read_word = acq_freq_hi_word;
          read_only = 1'b1;
        end
        ADDR_ACQ_PEAK: begin
          read_word = acq_peak_word;
          read_only = 1'b1;
        end
        ADDR_ACQ_METRIC: begin
          read_word = acq_metric_word;
          read_only = 1'b1;
        end
        ADDR_SHADOW_CHECK: begin
          read_word[CHECKS-1:0] = check_fail_q;
          read_only             = 1'b1;
        end
        ADDR_ACQ_OFFSET: begin
          read_word = acq_offset_word;
          read_only = 1'b1;
        end
        ADDR_FE_CIC: begin
          read_word[CIC_RATIO_W-1:0] = fe_shadow_q.cic_ratio;
          read_word[21:16]           = fe_shadow_q.cic_shift;
        end
        ADDR_FE_CIC_GAIN: read_word[GAIN_W-1:0] = fe_shadow_q.cic_gain;
        ADDR_FE_PHASE: read_word[PHASE_WORD_W-1:0] = fe_shadow_q.phase_word;
        ADDR_FE_FMIN_LO: read_word = fe_shadow_q.limit_lo[31:0];
        ADDR_FE_FMIN_HI: read_word = fe_shadow_q.limit_lo[63:32];
        ADDR_FE_FMAX_LO: read_word = fe_shadow_q.limit_hi[31:0];
        ADDR_FE_FMAX_HI: read_word = fe_shadow_q.limit_hi[63:32];
        ADDR_DEC_CFG: begin
          read_word[HB_COUNT_W-1:0] = dec_shadow_q.hb_count;
          read_word[11:8]           = dec_shadow_q.fir_decim;
        end
        ADDR_TRK_SUM: begin
          read_word[3:0]   = trk_shadow_q.fll_sum_log2;
          read_word[11:8]  = trk_shadow_q.pll_sum_log2;
          read_word[16]    = trk_shadow_q.pll_third_order;
          read_word[23:20] = trk_shadow_q.lock_avg_shift;
          read_word[27:24] = trk_shadow_q.fll_avg_shift;
        end
        ADDR_TRK_FLL_C1: read_word = trk_shadow_q.fll_c1;
        ADDR_TRK_FLL_C2: read_word = trk_shadow_q.fll_c2;
        ADDR_TRK_PLL_C1: read_word = trk_shadow_q.pll_c1;
        ADDR_TRK_PLL_C2: read_word = trk_shadow_q.pll_c2;
        ADDR_TRK_PLL_C3: read_word = trk_shadow_q.pll_c3;
        ADDR_TRK_HANDOVER: read_word[15:0] = trk_shadow_q.handover_updates;
        ADDR_TRK_FLL_CONV: read_word = {trk_shadow_q.fll_conv_dwell, trk_shadow_q.fll_conv_thresh};
        ADDR_TRK_LOCK: read_word = {trk_shadow_q.unlock_thresh, trk_shadow_q.lock_thresh};
        ADDR_AGC_TARGET: begin
          read_word[15:0]  = agc_shadow_q.target;
          read_word[19:16] = agc_shadow_q.loop_shift;
        end
        ADDR_AGC_GAIN_CFG: read_word = {agc_shadow_q.gain_max, agc_shadow_q.gain_init};
        ADDR_ACQ_BIN_FREQ: read_word = acq_shadow_q.bin_freq;
        ADDR_ACQ_STEP: begin
          read_word[BIN_W-1:0] = acq_shadow_q.step_bins;
          read_word[23:16]     = acq_shadow_q.excl_bins;
          read_word[31:24]     = acq_shadow_q.excl_sweeps;
        end
        ADDR_ACQ_SPAN: begin
          read_word = {
            acq_shadow_q.n_verify_m1,
            acq_shadow_q.n_spectra_m1,
            acq_shadow_q.narrow_steps,
            acq_shadow_q.span_steps
          };
        end
        ADDR_ACQ_RATE: read_word = acq_shadow_q.search_rate;
        ADDR_ACQ_BAND: begin
          read_word[BIN_W-1:0] = acq_shadow_q.inband_lo;
          read_word[25:16]     = acq_shadow_q.inband_hi;
          read_word[29:28]     = acq_shadow_q.window_half;
        end
        ADDR_ACQ_SETTLE: begin
          read_word[15:0]  = acq_shadow_q.settle;
          read_word[23:16] = acq_shadow_q.verify_window;
          read_word[31:24] = acq_shadow_q.sideband_steps;
        end
        ADDR_ACQ_THRESH: read_word = {acq_shadow_q.verify_thresh, acq_shadow_q.cand_thresh};
        ADDR_SEQ_NOMINAL_LO: read_word = seq_shadow_q.nominal[31:0];
        ADDR_SEQ_NOMINAL_HI: read_word = seq_shadow_q.nominal[63:32];
        ADDR_SEQ_NOMINAL_RATE: read_word = seq_shadow_q.nominal_rate;
        ADDR_SEQ_TIMEOUT: read_word = {seq_shadow_q.fll_timeout, seq_shadow_q.verify_timeout};
        ADDR_SEQ_PLL: read_word = {seq_shadow_q.lock_dwell, seq_shadow_q.pll_timeout};
        ADDR_SEQ_RECOVERY: read_word[7:0] = seq_shadow_q.recovery_budget;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Bytes without a strobe keep the value that is there now
  assign write_word = (read_word & ~strobe_mask) | (pwdata_q & strobe_mask);

  // -------------------------------------------------------------------------
  // Transfer control
  // -------------------------------------------------------------------------
  assign access = psel_i && penable_i && !pready_q;
  assign commit_request = access && pwrite_q && (addr == ADDR_COMMIT) && pstrb_q[0] && pwdata_q[0];
  assign commit_ok = commit_request && (check_fail_q == '0);
  assign commit_refused = commit_request && (check_fail_q != '0);
  assign restart_commit = commit_ok && (restart_dirty_q || (pstrb_q[0] && pwdata_q[1]));
  assign error = !mapped || (pwrite_q && read_only) || commit_refused;
  assign write_en = access && pwrite_q && mapped && !read_only;
  assign read_en = access && !pwrite_q && mapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      prdata_q  <= (read_en && !error) ? read_word : '0;
      pslverr_q <= access && error;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // -------------------------------------------------------------------------
  // Shadow writes
  // -------------------------------------------------------------------------
  always_comb begin
    fe_shadow_d  = fe_shadow_q;
    dec_shadow_d = dec_shadow_q;
    trk_shadow_d = trk_shadow_q;
    agc_shadow_d = agc_shadow_q;
    acq_shadow_d = acq_shadow_q;
    seq_shadow_d = seq_shadow_q;
    if (write_en && coef_hit) begin
      for (int k = 0; k < FIR_TAPS; k++) begin
        if (coef_index == 6'(k)) begin
          dec_shadow_d.fir_coef[k] = write_word[COEF_W-1:0];
        end
      end
    end else if (write_en) begin
      unique case (addr)
        ADDR_FE_CIC: begin
          fe_shadow_d.cic_ratio = write_word[CIC_RATIO_W-1:0];
          fe_shadow_d.cic_shift = write_word[21:16];
        end
        ADDR_FE_CIC_GAIN:      fe_shadow_d.cic_gain = write_word[GAIN_W-1:0];
        ADDR_FE_PHASE:         fe_shadow_d.phase_word = write_word[PHASE_WORD_W-1:0];
        ADDR_FE_FMIN_LO:       fe_shadow_d.limit_lo[31:0] = write_word;
        ADDR_FE_FMIN_HI:       fe_shadow_d.limit_lo[63:32] = write_word;
        ADDR_FE_FMAX_LO:       fe_shadow_d.limit_hi[31:0] = write_word;
        ADDR_FE_FMAX_HI:       fe_shadow_d.limit_hi[63:32] = write_word;
        ADDR_DEC_CFG: begin
          dec_shadow_d.hb_count  = write_word[HB_COUNT_W-1:0];
          dec_shadow_d.fir_decim = write_word[11:8];
        end
        ADDR_TRK_SUM: begin
          trk_shadow_d.fll_sum_log2    = write_word[3:0];
          trk_shadow_d.pll_sum_log2    = write_word[11:8];
          trk_shadow_d.pll_third_order = write_word[16];
          trk_shadow_d.lock_avg_shift  = write_word[23:20];
          trk_shadow_d.fll_avg_shift   = write_word[27:24];
        end
        ADDR_TRK_FLL_C1:       trk_shadow_d.fll_c1 = write_word;
        ADDR_TRK_FLL_C2:       trk_shadow_d.fll_c2 = write_word;
        ADDR_TRK_PLL_C1:       trk_shadow_d.pll_c1 = write_word;
        ADDR_TRK_PLL_C2:       trk_shadow_d.pll_c2 = write_word;
        ADDR_TRK_PLL_C3:       trk_shadow_d.pll_c3 = write_word;
        ADDR_TRK_HANDOVER:     trk_shadow_d.handover_updates = write_word[15:0];
        ADDR_TRK_FLL_CONV: begin
          trk_shadow_d.fll_conv_thresh = write_word[15:0];
          trk_shadow_d.fll_conv_dwell  = write_word[31:16];
        end
        ADDR_TRK_LOCK: begin
          trk_shadow_d.lock_thresh   = write_word[15:0];
          trk_shadow_d.unlock_thresh = write_word[31:16];
        end
        ADDR_AGC_TARGET: begin
          agc_shadow_d.target     = write_word[15:0];
          agc_shadow_d.loop_shift = write_word[19:16];
        end
        ADDR_AGC_GAIN_CFG: begin
          agc_shadow_d.gain_init = write_word[15:0];
          agc_shadow_d.gain_max  = write_word[31:16];
        end
        ADDR_ACQ_BIN_FREQ:     acq_shadow_d.bin_freq = write_word;
        ADDR_ACQ_STEP: begin
          acq_shadow_d.step_bins   = write_word[BIN_W-1:0];
          acq_shadow_d.excl_bins   = write_word[23:16];
          acq_shadow_d.excl_sweeps = write_word[31:24];
        end
        ADDR_ACQ_SPAN: begin
          acq_shadow_d.span_steps   = write_word[7:0];
          acq_shadow_d.narrow_steps = write_word[15:8];
          acq_shadow_d.n_spectra_m1 = write_word[23:16];
          acq_shadow_d.n_verify_m1  = write_word[31:24];
        end
        ADDR_ACQ_RATE:         acq_shadow_d.search_rate = write_word;
        ADDR_ACQ_BAND: begin
          acq_shadow_d.inband_lo   = write_word[BIN_W-1:0];
          acq_shadow_d.inband_hi   = write_word[25:16];
          acq_shadow_d.window_half = write_word[29:28];
        end
        ADDR_ACQ_SETTLE: begin
          acq_shadow_d.settle         = write_word[15:0];
          acq_shadow_d.verify_window  = write_word[23:16];
          acq_shadow_d.sideband_steps = write_word[31:24];
        end
        ADDR_ACQ_THRESH: begin
          acq_shadow_d.cand_thresh   = write_word[15:0];
          acq_shadow_d.verify_thresh = write_word[31:16];
        end
        ADDR_SEQ_NOMINAL_LO:   seq_shadow_d.nominal[31:0] = write_word;
        ADDR_SEQ_NOMINAL_HI:   seq_shadow_d.nominal[63:32] = write_word;
        ADDR_SEQ_NOMINAL_RATE: seq_shadow_d.nominal_rate = write_word;
        ADDR_SEQ_TIMEOUT: begin
          seq_shadow_d.verify_timeout = write_word[15:0];
          seq_shadow_d.fll_timeout    = write_word[31:16];
        end
        ADDR_SEQ_PLL: begin
          seq_shadow_d.pll_timeout = write_word[15:0];
          seq_shadow_d.lock_dwell  = write_word[31:16];
        end
        ADDR_SEQ_RECOVERY:     seq_shadow_d.recovery_budget = write_word[7:0];
        default:               ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_shadow_q  <= frontend_reset();
      dec_shadow_q <= decim_reset();
      trk_shadow_q <= '0;
      agc_shadow_q <= '0;
      acq_shadow_q <= acq_reset();
      seq_shadow_q <= seq_reset();
    end else begin
      fe_shadow_q  <= fe_shadow_d;
      dec_shadow_q <= dec_shadow_d;
      trk_shadow_q <= trk_shadow_d;
      agc_shadow_q <= agc_shadow_d;
      acq_shadow_q <= acq_shadow_d;
      seq_shadow_q <= seq_shadow_d;
    end
  end

  // -------------------------------------------------------------------------
  // Commit checks
  // -------------------------------------------------------------------------
  mbt_commit_check u_check (
      .clk_i,
      .rst_ni,
      .cic_ratio_i  (fe_shadow_q.cic_ratio),
      .hb_count_i   (dec_shadow_q.hb_count),
      .fir_decim_i  (dec_shadow_q.fir_decim),
      .step_bins_i  (acq_shadow_q.step_bins),
      .inband_lo_i  (acq_shadow_q.inband_lo),
      .inband_hi_i  (acq_shadow_q.inband_hi),
      .window_half_i(acq_shadow_q.window_half),
      .limit_lo_i   (fe_shadow_q.limit_lo),
      .limit_hi_i   (fe_shadow_q.limit_hi),
      .fail_o       (check_fail_q)
  );

  // -------------------------------------------------------------------------
  // Active sets
  // -------------------------------------------------------------------------
  always_comb begin
    live_shadow.frontend.phase_word = fe_shadow_q.phase_word;
    live_shadow.frontend.limit_lo   = fe_shadow_q.limit_lo;
    live_shadow.frontend.limit_hi   = fe_shadow_q.limit_hi;
    live_shadow.track               = trk_shadow_q;
    live_shadow.agc                 = agc_shadow_q;
    live_shadow.seq                 = seq_shadow_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_dirty_q <= 1'b0;
    end else if (commit_ok) begin
      restart_dirty_q <= 1'b0;
    end else if (write_en && (pstrb_q != '0) && restart_hit) begin
      restart_dirty_q <= 1'b1;
    end
  end

  assign restart_hit = coef_hit || addr == ADDR_FE_CIC || addr == ADDR_FE_CIC_GAIN ||
      addr == ADDR_DEC_CFG || (addr >= ADDR_ACQ_BIN_FREQ && addr <= ADDR_ACQ_THRESH);

  // Restart fields go straight to the units. The shadow only differs from the
  // active copy when a restart register was written, so copying on every
  // commit is the same as copying on restart commits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_restart_q <= frontend_reset();
      dec_active_q <= decim_reset();
      acq_active_q <= acq_reset();
    end else if (commit_ok) begin
      fe_restart_q <= fe_shadow_q;
      dec_active_q <= dec_shadow_q;
      acq_active_q <= acq_shadow_q;
    end
  end

  // A boundary in the commit clock applies only what was pending before it.
  // In IDLE and after a restart commit there is no loop to disturb, and the
  // new search must start from the new nominal frequency, so the pending set
  // goes through at once.
  assign apply_live = loop_strobe_i || seq_state_i == SEQ_IDLE || flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      live_pending_q <= live_reset();
      live_active_q  <= live_reset();
    end else begin
      if (pending_q && apply_live) begin
        live_active_q <= live_pending_q;
      end
      if (commit_ok) begin
        live_pending_q <= live_shadow;
        pending_q      <= 1'b1;
      end else if (apply_live) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    frontend_cfg_o            = fe_restart_q;
    frontend_cfg_o.phase_word = live_active_q.frontend.phase_word;
    frontend_cfg_o.limit_lo   = live_active_q.frontend.limit_lo;
    frontend_cfg_o.limit_hi   = live_active_q.frontend.limit_hi;
  end

  // ADC samples per loop sample, R x 2^(H+1) x D, below 2^17 for every
  // legal set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_decim_q <= '0;
    end else begin
      loop_decim_q <= (LOOP_DECIM_W'(fe_restart_q.cic_ratio) * LOOP_DECIM_W'(dec_active_q.fir_decim))
          << (dec_active_q.hb_count + HB_COUNT_W'(1));
    end
  end

  // The loop limits its own states to the NCO tracking limits
  always_comb begin
    track_cfg_o            = live_active_q.track;
    track_cfg_o.loop_decim = loop_decim_q;
    track_cfg_o.limit_lo   = live_active_q.frontend.limit_lo;
    track_cfg_o.limit_hi   = live_active_q.frontend.limit_hi;
  end

  assign decim_cfg_o = dec_active_q;
  assign agc_cfg_o = live_active_q.agc;
  assign acq_cfg_o = acq_active_q;
  assign seq_cfg_o = live_active_q.seq;

  // -------------------------------------------------------------------------
  // Control, flush and host NCO values
  // -------------------------------------------------------------------------
  assign enable_rise = write_en && (addr == ADDR_CONTROL) && pstrb_q[0] && pwdata_q[0] && !enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      flush_q    <= 1'b0;
      host_cmd_q <= '0;
    end else begin
      if (write_en && addr == ADDR_CONTROL && pstrb_q[0]) begin
        enable_q <= pwdata_q[0];
      end
      flush_q         <= restart_commit;
      host_cmd_q      <= '0;
      host_cmd_q.mode <= NCO_LOAD;
      if ((commit_ok || enable_rise) && seq_state_i == SEQ_IDLE) begin
        host_cmd_q.valid <= 1'b1;
        host_cmd_q.freq_en <= 1'b1;
        host_cmd_q.rate_en <= 1'b1;
        host_cmd_q.freq <= commit_ok ? seq_shadow_q.nominal : live_active_q.seq.nominal;
        host_cmd_q.rate <= commit_ok ? seq_shadow_q.nominal_rate : live_active_q.seq.nominal_rate;
      end
    end
  end

  assign enable_o   = enable_q;
  assign flush_o    = flush_q;
  assign restart_o  = flush_q;
  assign host_cmd_o = host_cmd_q;

  // -------------------------------------------------------------------------
  // Sticky flags
  // -------------------------------------------------------------------------
  always_comb begin
    flags_set = '0;
    flags_set[7:0] = frontend_sat_i | (loop_strobe_i ? decim_flags_i : '0) |
        (agc_set_valid_i ? agc_flags_i : '0);
    flags_set[FLAG_VALID_GAP] = nco_status_i.valid_gap;
    flags_set[FLAG_CLAMP_HIT] = nco_status_i.clamp_hit || steer_clamp_i;
    flags_set[FLAG_COMMIT_REFUSED] = commit_refused;
    flags_set[FLAG_INTEGRATOR_SAT] = track_status_i.integrator_sat;
    flags_set[FLAG_PPS] = pps_i && !pps_q;
    flags_set[FLAG_AGC_GAIN_LIMIT] = agc_status_i.gain_limit;
    flags_clear = (write_en && addr == ADDR_FLAGS) ? pwdata_q[FLAG_W-1:0] &
        strobe_mask[FLAG_W-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      pps_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
      pps_q   <= pps_i;
    end
  end

  // -------------------------------------------------------------------------
  // Coherent 64-bit reads and acquisition results
  // -------------------------------------------------------------------------
  mbt_status_capture u_capture (
      .clk_i,
      .rst_ni,
      .snapshot_nco_i(read_en && addr == ADDR_NCO_FREQ_LO),
      .snapshot_acq_i(read_en && addr == ADDR_ACQ_FREQ_LO),
      .nco_freq_hi_i (nco_status_i.freq[63:32]),
      .nco_rate_i    (nco_status_i.rate),
      .acq_status_i,
      .nco_freq_hi_o (nco_freq_hi_word),
      .nco_rate_o    (nco_rate_word),
      .acq_freq_lo_o (acq_freq_lo_word),
      .acq_freq_hi_o (acq_freq_hi_word),
      .acq_peak_o    (acq_peak_word),
      .acq_metric_o  (acq_metric_word),
      .acq_offset_o  (acq_offset_word)
  );

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // Setup is followed by access, and the master holds still while we wait
  `MBT_ASSERT(apb_setup_then_access_a, (psel_i && !penable_i) |=> (psel_i && penable_i), clk_i,
              rst_ni)
  `MBT_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i, clk_i, rst_ni)
  `MBT_ASSERT(
      apb_stable_a,
      (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && pwrite_i == pwrite_q && paddr_i == paddr_q && (!pwrite_i || (pwdata_i == pwdata_q && pstrb_i == pstrb_q))),
      clk_i, rst_ni)
  `MBT_ASSERT(
      apb_access_uses_copy_a,
      access |-> (pwrite_i == pwrite_q && paddr_i == paddr_q && (!pwrite_i || (pwdata_i == pwdata_q && pstrb_i == pstrb_q))),
      clk_i, rst_ni)
  `MBT_ASSERT(apb_one_wait_a, (psel_i && penable_i && !pready_o) |=> pready_o, clk_i, rst_ni)
  `MBT_ASSERT(apb_ready_in_access_a, pready_o |-> (psel_i && penable_i), clk_i, rst_ni)
  `MBT_ASSERT(apb_quiet_outputs_a, !pready_o |-> (prdata_o == '0 && !pslverr_o), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(apb_ready_known_a, pready_o, clk_i, rst_ni)

  // W1C: a flag is only lost by a clear of that bit without a set
  for (genvar i = 0; i < FLAG_W; i++) begin : g_flag_checks
    `MBT_ASSERT(flag_set_wins_a, flags_set[i] |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_kept_a, (flags_q[i] && !flags_clear[i]) |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_cleared_a, (flags_clear[i] && !flags_set[i]) |=> !flags_q[i], clk_i, rst_ni)
  end

  // A refused commit leaves the units alone
  `MBT_ASSERT(refused_keeps_active_a, commit_refused |=> ($stable(fe_restart_q) && $stable
                                      (dec_active_q) && $stable(acq_active_q) && $stable
                                      (live_pending_q)), clk_i, rst_ni)
  `MBT_ASSERT(commit_only_when_legal_a, commit_ok |-> check_fail_q == '0, clk_i, rst_ni)

endmodule
