// APB4 register file. Every transfer has one wait state: the access takes
// place in the first access clock and the response is registered into the
// second. The configuration sets and the COMMIT live in mbt_reg_config, and the
// time and record registers here are not shadowed and act when written.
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
    input logic       [                 7:0] reacq_failed_i,

    // Unit status
    input nco_status_t      nco_status_i,
    input sat_flags_t       frontend_sat_i,
    input sat_flags_t       decim_flags_i,
    input logic             agc_set_valid_i,
    input sat_flags_t       agc_flags_i,
    input agc_status_t      agc_status_i,
    input track_status_t    track_status_i,
    input acq_status_t      acq_status_i,
    input logic             steer_clamp_i,
    input logic             pps_i,
    input cn0_status_t      cn0_status_i,
    input holdover_status_t holdover_status_i,

    // Output unit
    input timestamp_t       time_i,
    input logic       [7:0] fifo_level_i,
    input logic             pps_reject_i,
    input logic             pps_missing_i,
    input logic             record_drop_i,

    // Active configuration and control
    output frontend_cfg_t frontend_cfg_o,
    output decim_cfg_t    decim_cfg_o,
    output track_cfg_t    track_cfg_o,
    output agc_cfg_t      agc_cfg_o,
    output acq_cfg_t      acq_cfg_o,
    output seq_cfg_t      seq_cfg_o,
    output cn0_cfg_t      cn0_cfg_o,
    output holdover_cfg_t holdover_cfg_o,
    output meas_cfg_t     meas_cfg_o,
    output logic          enable_o,
    output logic          flush_o,
    output logic          restart_o,
    output nco_cmd_t      host_cmd_o,

    // Output unit control, not shadowed
    output logic [  TICKS_W-1:0] pps_period_o,
    output logic [  TICKS_W-1:0] pps_window_o,
    output logic                 pps_rearm_o,
    output logic                 seconds_load_o,
    output logic [SECONDS_W-1:0] seconds_o,
    output logic [          2:0] record_enable_o,
    output logic                 status_req_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHECKS = COMMIT_CHECKS;
  localparam int unsigned FLAG_W = 18;
  localparam logic [11:0] COEF_BASE = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h4D42_5452;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [TICKS_W-1:0] RESET_PPS_PERIOD = 30'd600_000_000;
  localparam logic [TICKS_W-1:0] RESET_PPS_WINDOW = 30'd60_000;

  // Shadow set
  frontend_cfg_t                            fe_shadow_q;
  decim_cfg_t                               dec_shadow_q;
  track_cfg_t                               trk_shadow_q;
  agc_cfg_t                                 agc_shadow_q;
  acq_cfg_t                                 acq_shadow_q;
  seq_cfg_t                                 seq_shadow_q;
  cn0_cfg_t                                 cn0_shadow_q;
  holdover_cfg_t                            hold_shadow_q;
  logic          [CHANNELS-1:0]             active_shadow_q;
  logic          [  DUMP_W-1:0]             dump_shadow_q;
  logic                                     pending_q;

  // Bus decode
  logic          [        11:0]             addr;
  logic          [        31:0]             strobe_mask;
  logic          [        31:0]             read_word;
  logic          [        31:0]             write_word;
  logic                                     mapped;
  logic                                     read_only;
  logic                                     coef_hit;
  logic          [         5:0]             coef_index;
  logic          [        63:0][COEF_W-1:0] coef_table;
  logic                                     access;
  logic                                     write_en;
  logic                                     read_en;
  logic                                     commit_request;
  logic                                     commit_ok;
  logic                                     commit_refused;
  logic                                     error;

  logic                                     pready_q;
  logic          [        31:0]             prdata_q;
  logic                                     pslverr_q;

  // Status capture
  logic                                     enable_q;
  logic                                     enable_rise;
  logic                                     load_wait_q;
  logic                                     commit_load;
  logic [FLAG_W-1:0] flags_q, flags_set, flags_clear;
  logic                     pps_q;
  logic     [   CHECKS-1:0] check_fail_q;
  logic     [          7:0] recovery_shown;

  logic     [         31:0] nco_freq_hi_word;
  logic     [         31:0] nco_rate_word;
  logic     [         31:0] acq_freq_lo_word;
  logic     [         31:0] acq_freq_hi_word;
  logic     [         31:0] acq_peak_word;
  logic     [         31:0] acq_metric_word;
  logic     [         31:0] acq_offset_word;
  logic     [         31:0] hold_freq_hi_word;
  logic     [         31:0] hold_rate_word;
  logic     [         31:0] time_ticks_word;
  logic     [         31:0] time_ticks_live;
  cn0_db_t                  cn0_q;
  logic                     cn0_no_signal_q;
  logic                     cn0_sat_q;
  logic     [  TICKS_W-1:0] pps_period_q;
  logic     [  TICKS_W-1:0] pps_window_q;
  logic     [          2:0] record_enable_q;
  logic                     pps_rearm_q;
  logic                     seconds_load_q;
  logic     [SECONDS_W-1:0] seconds_q;
  logic                     status_req_q;
  logic                     flush_q;
  nco_cmd_t                 host_cmd_q;

  // -------------------------------------------------------------------------
  // Address decode and read mux
  // -------------------------------------------------------------------------
  // The master holds address, direction, data and strobes from the setup
  // phase to the end of the access, so the access works on copies taken one
  // clock earlier and the port delay stays out of the decode. The copies have
  // no reset because they must also follow a transfer started during reset.
  logic                     pwrite_q;
  logic     [         11:0] paddr_q;
  logic     [         31:0] pwdata_q;
  logic     [          3:0] pstrb_q;
  logic                     cic_addressed_q;
  logic                     dec_addressed_q;

  // The two addresses of the COMMIT check's R x D are compared here as well,
  // so that its operands start at a register
  always_ff @(posedge clk_i) begin
    pwrite_q        <= pwrite_i;
    paddr_q         <= paddr_i;
    pwdata_q        <= pwdata_i;
    pstrb_q         <= pstrb_i;
    cic_addressed_q <= paddr_i[11:2] == ADDR_FE_CIC[11:2];
    dec_addressed_q <= paddr_i[11:2] == ADDR_DEC_CFG[11:2];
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
        ADDR_CN0_STATUS: begin
          read_word[15:0] = cn0_q;
          read_word[16]   = cn0_no_signal_q;
          read_word[17]   = cn0_sat_q;
          read_only       = 1'b1;
        end
        ADDR_HOLD_STATUS: begin
          read_word[0]    = holdover_status_i.low;
          read_word[1]    = holdover_status_i.loss;
          read_word[2]    = holdover_status_i.recovered;
          read_word[3]    = holdover_status_i.timeout;
          read_word[4]    = holdover_status_i.loaded;
          read_word[5]    = holdover_status_i.seeded;
          read_word[6]    = holdover_status_i.fresh;
          read_word[15:8] = reacq_failed_i;
          read_only       = 1'b1;
        end
        ADDR_HOLD_FREQ_LO: begin
          read_word = holdover_status_i.freq[31:0];
          read_only = 1'b1;
        end
        ADDR_HOLD_FREQ_HI: begin
          read_word = hold_freq_hi_word;
          read_only = 1'b1;
        end
        ADDR_HOLD_RATE: begin
          read_word = hold_rate_word;
          read_only = 1'b1;
        end
        ADDR_PPS_PERIOD: read_word[TICKS_W-1:0] = pps_period_q;
        ADDR_PPS_WINDOW: read_word[TICKS_W-1:0] = pps_window_q;
        ADDR_PPS_REARM: read_word = '0;
        ADDR_SECONDS: read_word = '0;
        ADDR_RECORD_ENABLE: read_word[2:0] = record_enable_q;
        ADDR_STATUS_REQUEST: read_word = '0;
        ADDR_TIME_SECONDS: begin
          read_word = time_i.seconds;
          read_only = 1'b1;
        end
        ADDR_TIME_TICKS: begin
          read_word = time_ticks_word;
          read_only = 1'b1;
        end
        ADDR_FIFO_LEVEL: begin
          read_word[7:0] = fifo_level_i;
          read_only      = 1'b1;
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
        ADDR_ACQ_LINE: begin
          read_word[LINE_RATIO_W-1:0] = acq_shadow_q.line_ratio;
          read_word[17:16]            = acq_shadow_q.guard_gap;
          read_word[21:20]            = acq_shadow_q.guard_bins;
        end
        ADDR_CN0_CFG: begin
          read_word[3:0]   = cn0_shadow_q.sub_log2;
          read_word[12:8]  = cn0_shadow_q.interval_log2;
          read_word[31:16] = cn0_shadow_q.bw_db;
        end
        ADDR_HOLD_THRESH: read_word = {hold_shadow_q.recovery_thresh, hold_shadow_q.loss_thresh};
        ADDR_HOLD_QUALIFY: begin
          read_word[15:0]  = hold_shadow_q.qualify_thresh;
          read_word[19:16] = hold_shadow_q.alpha_shift;
          read_word[23:20] = hold_shadow_q.beta_shift;
        end
        ADDR_HOLD_COUNT: begin
          read_word = {
            hold_shadow_q.timeout, hold_shadow_q.recovery_count, hold_shadow_q.loss_count
          };
        end
        ADDR_MEAS_ACTIVE: read_word[CHANNELS-1:0] = active_shadow_q;
        ADDR_MEAS_DUMP: read_word[DUMP_W-1:0] = dump_shadow_q;
        ADDR_SEQ_NOMINAL_LO: read_word = seq_shadow_q.nominal[31:0];
        ADDR_SEQ_NOMINAL_HI: read_word = seq_shadow_q.nominal[63:32];
        ADDR_SEQ_NOMINAL_RATE: read_word = seq_shadow_q.nominal_rate;
        ADDR_SEQ_TIMEOUT: read_word = {seq_shadow_q.fll_timeout, seq_shadow_q.verify_timeout};
        ADDR_SEQ_PLL: read_word = {seq_shadow_q.lock_dwell, seq_shadow_q.pll_timeout};
        ADDR_SEQ_RECOVERY: begin
          read_word[7:0]  = seq_shadow_q.recovery_budget;
          read_word[15:8] = seq_shadow_q.reacq_limit;
        end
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
  // Configuration sets
  // -------------------------------------------------------------------------
  mbt_reg_config u_config (
      .clk_i,
      .rst_ni,
      .write_en_i       (write_en),
      .strobed_i        (pstrb_q != '0),
      .addr_i           (addr),
      .write_word_i     (write_word),
      .bus_write_i      (access && pwrite_q),
      .cic_addressed_i  (cic_addressed_q),
      .dec_addressed_i  (dec_addressed_q),
      .write_data_i     (pwdata_q[11:0]),
      .write_strobe_i   (pstrb_q[1:0]),
      .coef_hit_i       (coef_hit),
      .coef_index_i     (coef_index),
      .commit_request_i (commit_request),
      .restart_request_i(pstrb_q[0] && pwdata_q[1]),
      .loop_strobe_i,
      .seq_state_i,
      .fe_shadow_o      (fe_shadow_q),
      .dec_shadow_o     (dec_shadow_q),
      .trk_shadow_o     (trk_shadow_q),
      .agc_shadow_o     (agc_shadow_q),
      .acq_shadow_o     (acq_shadow_q),
      .seq_shadow_o     (seq_shadow_q),
      .cn0_shadow_o     (cn0_shadow_q),
      .hold_shadow_o    (hold_shadow_q),
      .active_shadow_o  (active_shadow_q),
      .dump_shadow_o    (dump_shadow_q),
      .check_fail_o     (check_fail_q),
      .commit_ok_o      (commit_ok),
      .commit_refused_o (commit_refused),
      .pending_o        (pending_q),
      .frontend_cfg_o,
      .decim_cfg_o,
      .track_cfg_o,
      .agc_cfg_o,
      .acq_cfg_o,
      .seq_cfg_o,
      .cn0_cfg_o,
      .holdover_cfg_o,
      .meas_cfg_o,
      .flush_o          (flush_q)
  );

  // -------------------------------------------------------------------------
  // Control, flush and host NCO values
  // -------------------------------------------------------------------------
  assign enable_rise = write_en && (addr == ADDR_CONTROL) && pstrb_q[0] && pwdata_q[0] && !enable_q;

  // A COMMIT in IDLE loads the NCO from the active nominal values once its set
  // is active. The steering clamps against the active limits, and a load sent
  // any earlier would meet the limits from before the COMMIT.
  assign commit_load = load_wait_q && !pending_q && !commit_ok && seq_state_i == SEQ_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b0;
      load_wait_q <= 1'b0;
      host_cmd_q  <= '0;
    end else begin
      if (write_en && addr == ADDR_CONTROL && pstrb_q[0]) begin
        enable_q <= pwdata_q[0];
      end

      if (commit_ok && seq_state_i == SEQ_IDLE) begin
        load_wait_q <= 1'b1;
      end else if (commit_load || seq_state_i != SEQ_IDLE) begin
        load_wait_q <= 1'b0;
      end

      host_cmd_q      <= '0;
      host_cmd_q.mode <= NCO_LOAD;
      if (commit_load || (enable_rise && seq_state_i == SEQ_IDLE)) begin
        host_cmd_q.valid   <= 1'b1;
        host_cmd_q.freq_en <= 1'b1;
        host_cmd_q.rate_en <= 1'b1;
        host_cmd_q.freq    <= seq_cfg_o.nominal;
        host_cmd_q.rate    <= seq_cfg_o.nominal_rate;
      end
    end
  end

  // Output unit settings act when written, without a COMMIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_period_q    <= RESET_PPS_PERIOD;
      pps_window_q    <= RESET_PPS_WINDOW;
      record_enable_q <= 3'b111;
      pps_rearm_q     <= 1'b0;
      seconds_load_q  <= 1'b0;
      seconds_q       <= '0;
      status_req_q    <= 1'b0;
    end else begin
      if (write_en && addr == ADDR_PPS_PERIOD) begin
        pps_period_q <= write_word[TICKS_W-1:0];
      end
      if (write_en && addr == ADDR_PPS_WINDOW) begin
        pps_window_q <= write_word[TICKS_W-1:0];
      end
      if (write_en && addr == ADDR_RECORD_ENABLE) begin
        record_enable_q <= write_word[2:0];
      end
      pps_rearm_q    <= write_en && addr == ADDR_PPS_REARM && pstrb_q[0] && pwdata_q[0];
      seconds_load_q <= write_en && addr == ADDR_SECONDS && pstrb_q != '0;
      status_req_q   <= write_en && addr == ADDR_STATUS_REQUEST && pstrb_q[0] && pwdata_q[0];
      if (write_en && addr == ADDR_SECONDS) begin
        seconds_q <= write_word;
      end
    end
  end

  assign pps_period_o    = pps_period_q;
  assign pps_window_o    = pps_window_q;
  assign pps_rearm_o     = pps_rearm_q;
  assign seconds_load_o  = seconds_load_q;
  assign seconds_o       = seconds_q;
  assign record_enable_o = record_enable_q;
  assign status_req_o    = status_req_q;

  assign enable_o        = enable_q;
  assign flush_o         = flush_q;
  assign restart_o       = flush_q;
  assign host_cmd_o      = host_cmd_q;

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
    flags_set[FLAG_PPS_REJECT] = pps_reject_i;
    flags_set[FLAG_PPS_MISSING] = pps_missing_i;
    flags_set[FLAG_RECORD_DROP] = record_drop_i;
    flags_set[FLAG_HOLDOVER_SAT] = holdover_status_i.sat;
    flags_clear = (write_en && addr == ADDR_FLAGS) ? pwdata_q[FLAG_W-1:0] &
        strobe_mask[FLAG_W-1:0] : '0;
  end

  // The PPS sample resets high, as in the timestamp unit, so no edge is
  // flagged before the input has been low since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      pps_q   <= 1'b1;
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
      .snapshot_nco_i (read_en && addr == ADDR_NCO_FREQ_LO),
      .snapshot_acq_i (read_en && addr == ADDR_ACQ_FREQ_LO),
      .snapshot_hold_i(read_en && addr == ADDR_HOLD_FREQ_LO),
      .snapshot_time_i(read_en && addr == ADDR_TIME_SECONDS),
      .nco_freq_hi_i  (nco_status_i.freq[63:32]),
      .nco_rate_i     (nco_status_i.rate),
      .acq_status_i,
      .hold_freq_hi_i (holdover_status_i.freq[63:32]),
      .hold_rate_i    (holdover_status_i.rate),
      .time_ticks_i   (time_ticks_live),
      .nco_freq_hi_o  (nco_freq_hi_word),
      .nco_rate_o     (nco_rate_word),
      .acq_freq_lo_o  (acq_freq_lo_word),
      .acq_freq_hi_o  (acq_freq_hi_word),
      .acq_peak_o     (acq_peak_word),
      .acq_metric_o   (acq_metric_word),
      .acq_offset_o   (acq_offset_word),
      .hold_freq_hi_o (hold_freq_hi_word),
      .hold_rate_o    (hold_rate_word),
      .time_ticks_o   (time_ticks_word)
  );

  assign time_ticks_live = {1'b0, time_i.free_running, time_i.ticks};

  // Ticks, intervals and estimates are not shown in registers, and the
  // derived loop decimation and limit fields of the shadow set have none
  logic unused_shadow;
  assign unused_shadow = ^{
    trk_shadow_q.loop_decim,
    trk_shadow_q.limit_lo,
    trk_shadow_q.limit_hi,
    hold_shadow_q.loop_decim
  };

  logic unused_status;
  assign unused_status = ^{
    cn0_status_i.tick,
    cn0_status_i.last,
    cn0_status_i.interval_log2,
    holdover_status_i.updated,
    holdover_status_i.qualified,
    holdover_status_i.cn0
  };

  // Last C/N0 result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q           <= '0;
      cn0_no_signal_q <= 1'b0;
      cn0_sat_q       <= 1'b0;
    end else if (cn0_status_i.valid) begin
      cn0_q           <= cn0_status_i.cn0;
      cn0_no_signal_q <= cn0_status_i.no_signal;
      cn0_sat_q       <= cn0_status_i.sat;
    end
  end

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

`ifndef SYNTHESIS
  // A COMMIT load meets the limits and the nominal values of its own COMMIT,
  // taken from the shadow set in the access clock
  freq_t committed_lo_q;
  freq_t committed_hi_q;
  freq_t committed_nominal_q;
  rate_t committed_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_lo_q      <= '0;
      committed_hi_q      <= '0;
      committed_nominal_q <= '0;
      committed_rate_q    <= '0;
    end else if (commit_ok) begin
      committed_lo_q      <= fe_shadow_q.limit_lo;
      committed_hi_q      <= fe_shadow_q.limit_hi;
      committed_nominal_q <= seq_shadow_q.nominal;
      committed_rate_q    <= seq_shadow_q.nominal_rate;
    end
  end

  `MBT_ASSERT(
      commit_load_limits_a,
      host_cmd_q.valid && $past(commit_load)
      |-> frontend_cfg_o.limit_lo == committed_lo_q && frontend_cfg_o.limit_hi == committed_hi_q && host_cmd_q.freq == committed_nominal_q && host_cmd_q.rate == committed_rate_q,
      clk_i, rst_ni)
`endif
  `MBT_ASSERT(idle_commit_loads_a,
              commit_ok && seq_state_i == SEQ_IDLE |-> ##[1:3] host_cmd_q.valid, clk_i, rst_ni)

  // W1C: a flag is only lost by a clear of that bit without a set
  for (genvar i = 0; i < FLAG_W; i++) begin : g_flag_checks
    `MBT_ASSERT(flag_set_wins_a, flags_set[i] |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_kept_a, (flags_q[i] && !flags_clear[i]) |=> flags_q[i], clk_i, rst_ni)
    `MBT_ASSERT(flag_cleared_a, (flags_clear[i] && !flags_set[i]) |=> !flags_q[i], clk_i, rst_ni)
  end

endmodule
