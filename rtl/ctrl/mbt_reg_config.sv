// Shadow and active configuration sets. Host writes land in the shadow set,
// and a COMMIT that passes the checks copies it on. Restart-class fields reach
// the units at once with a flush, live-class fields wait as a pending set for
// the next loop sample.
module mbt_reg_config
  import mbt_pkg::*;
  import mbt_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes and COMMIT
    input logic        write_en_i,
    input logic        strobed_i,
    input logic [11:0] addr_i,
    input logic [31:0] write_word_i,
    input logic        bus_write_i,
    input logic        cic_addressed_i,
    input logic        dec_addressed_i,
    input logic [11:0] write_data_i,
    input logic [ 1:0] write_strobe_i,
    input logic        coef_hit_i,
    input logic [ 5:0] coef_index_i,
    input logic        commit_request_i,
    input logic        restart_request_i,

    input logic       loop_strobe_i,
    input seq_state_e seq_state_i,

    // Shadow set for readback
    output frontend_cfg_t                     fe_shadow_o,
    output decim_cfg_t                        dec_shadow_o,
    output track_cfg_t                        trk_shadow_o,
    output agc_cfg_t                          agc_shadow_o,
    output acq_cfg_t                          acq_shadow_o,
    output seq_cfg_t                          seq_shadow_o,
    output cn0_cfg_t                          cn0_shadow_o,
    output holdover_cfg_t                     hold_shadow_o,
    output logic          [     CHANNELS-1:0] active_shadow_o,
    output logic          [       DUMP_W-1:0] dump_shadow_o,
    output logic          [COMMIT_CHECKS-1:0] check_fail_o,
    output logic                              commit_ok_o,
    output logic                              commit_refused_o,
    output logic                              pending_o,

    // Active set
    output frontend_cfg_t frontend_cfg_o,
    output decim_cfg_t    decim_cfg_o,
    output track_cfg_t    track_cfg_o,
    output agc_cfg_t      agc_cfg_o,
    output acq_cfg_t      acq_cfg_o,
    output seq_cfg_t      seq_cfg_o,
    output cn0_cfg_t      cn0_cfg_o,
    output holdover_cfg_t holdover_cfg_o,
    output meas_cfg_t     meas_cfg_o,
    output logic          flush_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LOOP_DECIM_W = 20;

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
  localparam logic [DUMP_W-1:0] RESET_DUMP_LENGTH = 20'd1000;
  localparam logic [CN0_SUB_LOG2_W-1:0] RESET_SUB_LOG2 = 4'd8;
  localparam int unsigned RESET_INTERVAL = 15;

  typedef struct packed {
    phase_word_t phase_word;
    freq_t       limit_lo;
    freq_t       limit_hi;
  } frontend_live_t;

  typedef struct packed {
    frontend_live_t    frontend;
    track_cfg_t        track;
    agc_cfg_t          agc;
    seq_cfg_t          seq;
    cn0_cfg_t          cn0;
    holdover_cfg_t     holdover;
    logic [DUMP_W-1:0] dump_length;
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

  // A convergence dwell of 1 with the zero threshold keeps the FLL from ever
  // converging, which lets the dwell checks pass on the reset set
  function automatic track_cfg_t track_reset();
    track_cfg_t value;
    value                = '0;
    value.fll_conv_dwell = 16'd1;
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
    value.reacq_limit     = 8'h04;
    return value;
  endfunction

  // 0.256 ms sub-blocks and 33 ms intervals at 1 MSPS. An interval of 2^15 loop
  // samples keeps the holdover check passing at every legal loop rate.
  function automatic cn0_cfg_t cn0_reset();
    cn0_cfg_t value;
    value.sub_log2      = RESET_SUB_LOG2;
    value.interval_log2 = CN0_INTERVAL_LOG2_W'(RESET_INTERVAL);
    value.bw_db         = 16'h20E8;
    return value;
  endfunction

  function automatic holdover_cfg_t holdover_reset();
    holdover_cfg_t value;
    value                 = '0;
    value.loss_thresh     = 16'h1E00;
    value.recovery_thresh = 16'h2100;
    value.qualify_thresh  = 16'h2300;
    value.loss_count      = 8'd2;
    value.recovery_count  = 8'd2;
    value.timeout         = 16'h0010;
    value.alpha_shift     = 4'd2;
    value.beta_shift      = 4'd5;
    return value;
  endfunction

  function automatic live_cfg_t live_reset();
    live_cfg_t value;
    value                   = '0;
    value.frontend.limit_lo = {1'b1, {(FREQ_W - 1) {1'b0}}};
    value.frontend.limit_hi = {1'b0, {(FREQ_W - 1) {1'b1}}};
    value.track             = track_reset();
    value.seq               = seq_reset();
    value.cn0               = cn0_reset();
    value.holdover          = holdover_reset();
    value.dump_length       = RESET_DUMP_LENGTH;
    return value;
  endfunction


  // Configuration state
  frontend_cfg_t fe_shadow_q, fe_shadow_d;
  decim_cfg_t dec_shadow_q, dec_shadow_d;
  track_cfg_t trk_shadow_q, trk_shadow_d;
  agc_cfg_t agc_shadow_q, agc_shadow_d;
  acq_cfg_t acq_shadow_q, acq_shadow_d;
  seq_cfg_t seq_shadow_q, seq_shadow_d;
  cn0_cfg_t cn0_shadow_q, cn0_shadow_d;
  holdover_cfg_t hold_shadow_q, hold_shadow_d;
  logic [CHANNELS-1:0] active_shadow_q, active_shadow_d;
  logic [DUMP_W-1:0] dump_shadow_q, dump_shadow_d;
  logic [CHANNELS-1:0] active_q;

  frontend_cfg_t fe_restart_q;
  decim_cfg_t dec_active_q;
  acq_cfg_t acq_active_q;
  live_cfg_t live_pending_q, live_active_q, live_shadow;
  logic pending_q;
  logic apply_live;
  logic restart_dirty_q;
  logic restart_hit;
  logic [COMMIT_CHECKS-1:0] check_fail_q;
  logic commit_ok;
  logic commit_refused;
  logic restart_commit;
  logic flush_q;
  logic [LOOP_DECIM_W-1:0] loop_decim_q;

  logic write_en;
  logic [11:0] addr;
  logic [31:0] write_word;
  logic coef_hit;
  logic [5:0] coef_index;

  assign write_en = write_en_i;
  assign addr = addr_i;
  assign write_word = write_word_i;
  assign coef_hit = coef_hit_i;
  assign coef_index = coef_index_i;

  assign commit_ok = commit_request_i && (check_fail_q == '0);
  assign commit_refused = commit_request_i && (check_fail_q != '0);
  assign restart_commit = commit_ok && (restart_dirty_q || restart_request_i);

  // -------------------------------------------------------------------------
  // Shadow writes
  // -------------------------------------------------------------------------
  always_comb begin
    fe_shadow_d = fe_shadow_q;
    dec_shadow_d = dec_shadow_q;
    trk_shadow_d = trk_shadow_q;
    agc_shadow_d = agc_shadow_q;
    acq_shadow_d = acq_shadow_q;
    seq_shadow_d = seq_shadow_q;
    cn0_shadow_d = cn0_shadow_q;
    hold_shadow_d = hold_shadow_q;
    active_shadow_d = active_shadow_q;
    dump_shadow_d = dump_shadow_q;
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
        ADDR_ACQ_LINE: begin
          acq_shadow_d.line_ratio = write_word[LINE_RATIO_W-1:0];
          acq_shadow_d.guard_gap  = write_word[17:16];
          acq_shadow_d.guard_bins = write_word[21:20];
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
        ADDR_SEQ_RECOVERY: begin
          seq_shadow_d.recovery_budget = write_word[7:0];
          seq_shadow_d.reacq_limit     = write_word[15:8];
        end
        ADDR_CN0_CFG: begin
          cn0_shadow_d.sub_log2      = write_word[3:0];
          cn0_shadow_d.interval_log2 = write_word[12:8];
          cn0_shadow_d.bw_db         = write_word[31:16];
        end
        ADDR_HOLD_THRESH: begin
          hold_shadow_d.loss_thresh     = write_word[15:0];
          hold_shadow_d.recovery_thresh = write_word[31:16];
        end
        ADDR_HOLD_QUALIFY: begin
          hold_shadow_d.qualify_thresh = write_word[15:0];
          hold_shadow_d.alpha_shift    = write_word[19:16];
          hold_shadow_d.beta_shift     = write_word[23:20];
        end
        ADDR_HOLD_COUNT: begin
          hold_shadow_d.loss_count     = write_word[7:0];
          hold_shadow_d.recovery_count = write_word[15:8];
          hold_shadow_d.timeout        = write_word[31:16];
        end
        ADDR_MEAS_ACTIVE:      active_shadow_d = write_word[CHANNELS-1:0];
        ADDR_MEAS_DUMP:        dump_shadow_d = write_word[DUMP_W-1:0];
        default:               ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_shadow_q <= frontend_reset();
      dec_shadow_q <= decim_reset();
      trk_shadow_q <= track_reset();
      agc_shadow_q <= '0;
      acq_shadow_q <= acq_reset();
      seq_shadow_q <= seq_reset();
      cn0_shadow_q <= cn0_reset();
      hold_shadow_q <= holdover_reset();
      active_shadow_q <= '1;
      dump_shadow_q <= RESET_DUMP_LENGTH;
    end else begin
      fe_shadow_q <= fe_shadow_d;
      dec_shadow_q <= dec_shadow_d;
      trk_shadow_q <= trk_shadow_d;
      agc_shadow_q <= agc_shadow_d;
      acq_shadow_q <= acq_shadow_d;
      seq_shadow_q <= seq_shadow_d;
      cn0_shadow_q <= cn0_shadow_d;
      hold_shadow_q <= hold_shadow_d;
      active_shadow_q <= active_shadow_d;
      dump_shadow_q <= dump_shadow_d;
    end
  end

  // -------------------------------------------------------------------------
  // Commit checks
  // -------------------------------------------------------------------------
  // The check's R x D takes the ratio and decimation that a write to the
  // present address would leave. They are formed from registers alone (the
  // bus copies, their address compares and the shadow), because write_word
  // comes through the read mux and leaves no time for the product. The
  // write itself is decoded from the bus write and the address, since the
  // map decode in write_en is as deep as the read mux. Both registers are
  // mapped and writable, so the shadow takes the same values.
  logic                   operand_write;
  logic [           11:0] write_mask;
  logic [CIC_RATIO_W-1:0] ratio_written;
  logic [FIR_DECIM_W-1:0] decim_written;

  assign operand_write = bus_write_i && (cic_addressed_i || dec_addressed_i);
  assign write_mask = {{4{write_strobe_i[1]}}, {8{write_strobe_i[0]}}};

  always_comb begin
    ratio_written = fe_shadow_q.cic_ratio;
    decim_written = dec_shadow_q.fir_decim;
    if (cic_addressed_i) begin
      ratio_written = (fe_shadow_q.cic_ratio & ~write_mask[CIC_RATIO_W-1:0]) |
          (write_data_i[CIC_RATIO_W-1:0] & write_mask[CIC_RATIO_W-1:0]);
    end
    if (dec_addressed_i) begin
      decim_written = (dec_shadow_q.fir_decim & ~write_mask[11:8]) |
          (write_data_i[11:8] & write_mask[11:8]);
    end
  end

  mbt_commit_check #(
      .RESET_RATIO_DECIM(int'(RESET_CIC_RATIO) * int'(RESET_FIR_DECIM)),
      .RESET_HB_COUNT   (int'(RESET_HB_COUNT)),
      .RESET_DUMP_LENGTH(int'(RESET_DUMP_LENGTH)),
      .RESET_INTERVAL   (RESET_INTERVAL)
  ) u_check (
      .clk_i,
      .rst_ni,
      .cic_ratio_i           (fe_shadow_q.cic_ratio),
      .hb_count_i            (dec_shadow_q.hb_count),
      .fir_decim_i           (dec_shadow_q.fir_decim),
      .step_bins_i           (acq_shadow_q.step_bins),
      .inband_lo_i           (acq_shadow_q.inband_lo),
      .inband_hi_i           (acq_shadow_q.inband_hi),
      .window_half_i         (acq_shadow_q.window_half),
      .guard_gap_i           (acq_shadow_q.guard_gap),
      .guard_bins_i          (acq_shadow_q.guard_bins),
      .cic_shift_i           (fe_shadow_q.cic_shift),
      .limit_lo_i            (fe_shadow_q.limit_lo),
      .limit_hi_i            (fe_shadow_q.limit_hi),
      .operand_write_i       (operand_write),
      .ratio_written_i       (ratio_written),
      .decim_written_i       (decim_written),
      .hb_count_next_i       (dec_shadow_d.hb_count),
      .dump_length_next_i    (dump_shadow_d),
      .sub_log2_i            (cn0_shadow_q.sub_log2),
      .interval_log2_i       (cn0_shadow_q.interval_log2),
      .loss_thresh_i         (hold_shadow_q.loss_thresh),
      .recovery_thresh_i     (hold_shadow_q.recovery_thresh),
      .loss_count_i          (hold_shadow_q.loss_count),
      .recovery_count_i      (hold_shadow_q.recovery_count),
      .alpha_shift_i         (hold_shadow_q.alpha_shift),
      .beta_shift_i          (hold_shadow_q.beta_shift),
      .pll_c2_next_i         (trk_shadow_d.pll_c2),
      .pll_c3_next_i         (trk_shadow_d.pll_c3),
      .pll_third_order_next_i(trk_shadow_d.pll_third_order),
      .pll_sum_log2_next_i   (trk_shadow_d.pll_sum_log2),
      .lock_dwell_next_i     (seq_shadow_d.lock_dwell),
      .fll_conv_thresh_i     (trk_shadow_q.fll_conv_thresh),
      .fll_conv_dwell_i      (trk_shadow_q.fll_conv_dwell),
      .fll_avg_shift_i       (trk_shadow_q.fll_avg_shift),
      .fail_o                (check_fail_q)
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
    live_shadow.cn0                 = cn0_shadow_q;
    live_shadow.holdover            = hold_shadow_q;
    live_shadow.dump_length         = dump_shadow_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_dirty_q <= 1'b0;
    end else if (commit_ok) begin
      restart_dirty_q <= 1'b0;
    end else if (write_en && strobed_i && restart_hit) begin
      restart_dirty_q <= 1'b1;
    end
  end

  assign restart_hit = coef_hit || addr == ADDR_FE_CIC || addr == ADDR_FE_CIC_GAIN ||
      addr == ADDR_DEC_CFG || (addr >= ADDR_ACQ_BIN_FREQ && addr <= ADDR_ACQ_LINE) ||
      addr == ADDR_MEAS_ACTIVE;

  // Restart fields go straight to the units. The shadow only differs from the
  // active copy when a restart register was written, so copying on every
  // commit is the same as copying on restart commits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_restart_q <= frontend_reset();
      dec_active_q <= decim_reset();
      acq_active_q <= acq_reset();
      active_q     <= '1;
    end else if (commit_ok) begin
      fe_restart_q <= fe_shadow_q;
      dec_active_q <= dec_shadow_q;
      acq_active_q <= acq_shadow_q;
      active_q     <= active_shadow_q;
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
  assign cn0_cfg_o = live_active_q.cn0;
  assign meas_cfg_o.active = active_q;
  assign meas_cfg_o.dump_length = live_active_q.dump_length;

  always_comb begin
    holdover_cfg_o            = live_active_q.holdover;
    holdover_cfg_o.loop_decim = loop_decim_q;
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= restart_commit;
    end
  end

  assign fe_shadow_o = fe_shadow_q;
  assign dec_shadow_o = dec_shadow_q;
  assign trk_shadow_o = trk_shadow_q;
  assign agc_shadow_o = agc_shadow_q;
  assign acq_shadow_o = acq_shadow_q;
  assign seq_shadow_o = seq_shadow_q;
  assign cn0_shadow_o = cn0_shadow_q;
  assign hold_shadow_o = hold_shadow_q;
  assign active_shadow_o = active_shadow_q;
  assign dump_shadow_o = dump_shadow_q;
  assign check_fail_o = check_fail_q;
  assign commit_ok_o = commit_ok;
  assign commit_refused_o = commit_refused;
  assign pending_o = pending_q;
  assign flush_o = flush_q;

  // A refused commit leaves the units alone
  `MBT_ASSERT(refused_keeps_active_a, commit_refused |=> ($stable(fe_restart_q) && $stable
                                      (dec_active_q) && $stable(acq_active_q) && $stable
                                      (live_pending_q) && $stable(active_q)), clk_i, rst_ni)
  `MBT_ASSERT(commit_only_when_legal_a, commit_ok |-> check_fail_q == '0, clk_i, rst_ni)

  // The check's operands agree with the shadow writes
  `MBT_ASSERT(operand_addresses_a, cic_addressed_i == (addr == ADDR_FE_CIC) &&
              dec_addressed_i == (addr == ADDR_DEC_CFG), clk_i, rst_ni)
  `MBT_ASSERT(operand_write_mapped_a, operand_write |-> write_en, clk_i, rst_ni)
  `MBT_ASSERT(operands_written_a, operand_write |-> fe_shadow_d.cic_ratio == ratio_written &&
              dec_shadow_d.fir_decim == decim_written, clk_i, rst_ni)
  `MBT_ASSERT(operands_kept_a, !operand_write |-> fe_shadow_d.cic_ratio == fe_shadow_q.cic_ratio &&
              dec_shadow_d.fir_decim == dec_shadow_q.fir_decim, clk_i, rst_ni)

endmodule
