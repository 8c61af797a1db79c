// Mashhad-BTR beacon tracking receiver, top level
module mbt_top
  import mbt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ADC samples
    input logic                     adc_valid_i,
    input adc_word_t [CHANNELS-1:0] adc_data_i,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Records
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

    // Time
    input logic pps_i
);

  `include "mbt_assert.svh"

  // A reload makes the first tracking write continue the NCO ramp, so the
  // loop must know how many samples lie between the status it samples and the
  // sample that takes its write. The status is four samples old, the loop
  // writes 27 clocks after it samples it, and the steering adds two clocks
  // before the NCO applies the write on the following sample.
  localparam int unsigned NCO_STATUS_LAG = 4;
  localparam int unsigned TRACK_WRITE_DELAY = 27;
  localparam int unsigned STEER_LATENCY = 2;
  localparam int unsigned TRACK_LOAD_LEAD = NCO_STATUS_LAG + TRACK_WRITE_DELAY + STEER_LATENCY + 1;

  logic                                    rst_n;
  logic                                    pps;

  frontend_cfg_t                           frontend_cfg;
  decim_cfg_t                              decim_cfg;
  track_cfg_t                              track_cfg;
  agc_cfg_t                                agc_cfg;
  acq_cfg_t                                acq_cfg;
  seq_cfg_t                                seq_cfg;
  cn0_cfg_t                                cn0_cfg;
  holdover_cfg_t                           holdover_cfg;
  meas_cfg_t                               meas_cfg;
  logic                                    enable;
  logic                                    flush;
  logic                                    restart;

  nco_cmd_t                                host_cmd;
  nco_cmd_t                                acq_cmd;
  nco_cmd_t                                track_cmd;
  nco_cmd_t                                holdover_cmd;
  nco_cmd_t                                nco_cmd;
  nco_status_t                             nco_status;
  logic                                    steer_clamp;
  logic             [         PHASE_W-1:0] nco_phase;

  lane_sample_t                            lane;
  sat_flags_t                              frontend_sat;
  loop_set_t                               decim_set;
  loop_set_t                               agc_set;
  logic signed      [          LOG2_W-1:0] agc_set_gain;
  coh_sum_t                                coh_sum;
  agc_status_t                             agc_status;
  track_status_t                           track_status;
  acq_status_t                             acq_status;
  cn0_status_t                             cn0_status;
  holdover_status_t                        holdover_status;
  meas_result_t                            meas_result;

  seq_state_e                              seq_state;
  nco_owner_e                              owner;
  acq_ctrl_t                               acq_ctrl;
  track_ctrl_t                             track_ctrl;
  logic                                    agc_freeze;
  logic                                    agc_reset_gain;
  logic             [RECOVERY_COUNT_W-1:0] recovery_count;
  logic             [                 7:0] reacq_failed;
  logic                                    hold;
  logic                                    seed;
  logic                                    seq_locked;

  logic             [         TICKS_W-1:0] pps_period;
  logic             [         TICKS_W-1:0] pps_window;
  logic                                    pps_rearm;
  logic                                    seconds_load;
  logic             [       SECONDS_W-1:0] seconds;
  logic             [                 2:0] record_enable;
  logic                                    status_req;
  timestamp_t                              time_now;
  logic                                    pps_accept;
  logic                                    pps_reject;
  logic                                    pps_missing;
  logic                                    record_drop;
  logic             [                 7:0] fifo_level;

  // Reset and PPS
  mbt_reset_sync u_reset_sync (
      .clk_i,
      .rst_ni,
      .rst_no(rst_n)
  );

  mbt_sync u_pps_sync (
      .clk_i,
      .rst_ni (rst_n),
      .async_i(pps_i),
      .sync_o (pps)
  );

  // Registers and control
  mbt_apb_regs u_regs (
      .clk_i,
      .rst_ni           (rst_n),
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .loop_strobe_i    (decim_set.valid),
      .seq_state_i      (seq_state),
      .owner_i          (owner),
      .recovery_count_i (recovery_count),
      .reacq_failed_i   (reacq_failed),
      .nco_status_i     (nco_status),
      .frontend_sat_i   (frontend_sat),
      .decim_flags_i    (decim_set.flags),
      .agc_set_valid_i  (agc_set.valid),
      .agc_flags_i      (agc_set.flags),
      .agc_status_i     (agc_status),
      .track_status_i   (track_status),
      .acq_status_i     (acq_status),
      .steer_clamp_i    (steer_clamp),
      .pps_i            (pps),
      .cn0_status_i     (cn0_status),
      .holdover_status_i(holdover_status),
      .time_i           (time_now),
      .fifo_level_i     (fifo_level),
      .pps_reject_i     (pps_reject),
      .pps_missing_i    (pps_missing),
      .record_drop_i    (record_drop),
      .frontend_cfg_o   (frontend_cfg),
      .decim_cfg_o      (decim_cfg),
      .track_cfg_o      (track_cfg),
      .agc_cfg_o        (agc_cfg),
      .acq_cfg_o        (acq_cfg),
      .seq_cfg_o        (seq_cfg),
      .cn0_cfg_o        (cn0_cfg),
      .holdover_cfg_o   (holdover_cfg),
      .meas_cfg_o       (meas_cfg),
      .enable_o         (enable),
      .flush_o          (flush),
      .restart_o        (restart),
      .host_cmd_o       (host_cmd),
      .pps_period_o     (pps_period),
      .pps_window_o     (pps_window),
      .pps_rearm_o      (pps_rearm),
      .seconds_load_o   (seconds_load),
      .seconds_o        (seconds),
      .record_enable_o  (record_enable),
      .status_req_o     (status_req)
  );

  mbt_sequencer u_sequencer (
      .clk_i,
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .restart_i       (restart),
      .loop_strobe_i   (decim_set.valid),
      .update_strobe_i (coh_sum.valid),
      .cfg_i           (seq_cfg),
      .acq_event_i     (acq_status.event_kind),
      .fll_converged_i (track_status.fll_converged),
      .pll_locked_i    (track_status.pll_locked),
      .handover_done_i (track_status.handover_done),
      .hold_low_i      (holdover_status.low),
      .hold_loss_i     (holdover_status.loss),
      .hold_recovered_i(holdover_status.recovered),
      .hold_timeout_i  (holdover_status.timeout),
      .hold_loaded_i   (holdover_status.loaded),
      .state_o         (seq_state),
      .owner_o         (owner),
      .acq_ctrl_o      (acq_ctrl),
      .track_ctrl_o    (track_ctrl),
      .agc_freeze_o    (agc_freeze),
      .agc_reset_gain_o(agc_reset_gain),
      .recovery_count_o(recovery_count),
      .reacq_failed_o  (reacq_failed),
      .hold_o          (hold),
      .seed_o          (seed),
      .locked_o        (seq_locked)
  );

  mbt_nco_steer u_nco_steer (
      .clk_i,
      .rst_ni        (rst_n),
      .owner_i       (owner),
      .host_cmd_i    (host_cmd),
      .acq_cmd_i     (acq_cmd),
      .track_cmd_i   (track_cmd),
      .holdover_cmd_i(holdover_cmd),
      .limit_lo_i    (frontend_cfg.limit_lo),
      .limit_hi_i    (frontend_cfg.limit_hi),
      .nco_cmd_o     (nco_cmd),
      .clamp_o       (steer_clamp)
  );

  // Signal path
  mbt_frontend u_frontend (
      .clk_i,
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .cfg_i       (frontend_cfg),
      .adc_valid_i,
      .adc_data_i,
      .nco_cmd_i   (nco_cmd),
      .nco_status_o(nco_status),
      .nco_phase_o (nco_phase),
      .lane_o      (lane),
      .sat_o       (frontend_sat)
  );

  mbt_decim u_decim (
      .clk_i,
      .rst_ni (rst_n),
      .flush_i(flush),
      .cfg_i  (decim_cfg),
      .lane_i (lane),
      .sat_i  (frontend_sat),
      .set_o  (decim_set)
  );

  mbt_agc u_agc (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (agc_cfg),
      .freeze_i    (agc_freeze),
      .reset_gain_i(agc_reset_gain),
      .set_i       (decim_set),
      .sum_i       (coh_sum),
      .set_o       (agc_set),
      .set_gain_o  (agc_set_gain),
      .status_o    (agc_status)
  );

  mbt_track #(
      .LOAD_LEAD(TRACK_LOAD_LEAD)
  ) u_track (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (track_cfg),
      .ctrl_i      (track_ctrl),
      .set_i       (agc_set),
      .nco_status_i(nco_status),
      .nco_cmd_o   (track_cmd),
      .sum_o       (coh_sum),
      .status_o    (track_status)
  );

  mbt_acq u_acq (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (acq_cfg),
      .centre_i    (seq_cfg.nominal),
      .ctrl_i      (acq_ctrl),
      .set_i       (agc_set),
      .nco_status_i(nco_status),
      .nco_cmd_o   (acq_cmd),
      .status_o    (acq_status)
  );

  // C/N0 and holdover
  mbt_cn0_est u_cn0 (
      .clk_i,
      .rst_ni(rst_n),
      .cfg_i (cn0_cfg),
      .set_i (agc_set),
      .cn0_o (cn0_status)
  );

  mbt_holdover u_holdover (
      .clk_i,
      .rst_ni           (rst_n),
      .cfg_i            (holdover_cfg),
      .limit_lo_i       (frontend_cfg.limit_lo),
      .limit_hi_i       (frontend_cfg.limit_hi),
      .third_order_i    (track_cfg.pll_third_order),
      .cn0_i            (cn0_status),
      .nco_status_i     (nco_status),
      .loop_rate_i      (track_status.loop_rate),
      .loop_rate_valid_i(track_status.loop_rate_valid),
      .owner_i          (owner),
      .locked_i         (seq_locked),
      .seed_i           (seed),
      .hold_i           (hold),
      .nco_cmd_o        (holdover_cmd),
      .status_o         (holdover_status)
  );

  // Measurement and records. A stop drops the interval in progress, as a
  // restart does.
  logic idle_q;
  logic idle_entry;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= seq_state == SEQ_IDLE;
    end
  end

  assign idle_entry = seq_state == SEQ_IDLE && !idle_q;

  mbt_meas u_meas (
      .clk_i,
      .rst_ni    (rst_n),
      .cfg_i     (meas_cfg),
      .restart_i (flush || idle_entry),
      .set_i     (agc_set),
      .set_gain_i(agc_set_gain),
      .result_o  (meas_result)
  );

  mbt_output u_output (
      .clk_i,
      .rst_ni        (rst_n),
      .pps_i         (pps),
      .period_i      (pps_period),
      .window_i      (pps_window),
      .rearm_i       (pps_rearm),
      .seconds_load_i(seconds_load),
      .seconds_i     (seconds),
      .enable_i      (record_enable),
      .set_valid_i   (agc_set.valid),
      .set_index_i   (agc_set.index),
      .meas_i        (meas_result),
      .seq_state_i   (seq_state),
      .acq_status_i  (acq_status),
      .status_req_i  (status_req),
      .nco_status_i  (nco_status),
      .agc_status_i  (agc_status),
      .track_status_i(track_status),
      .cn0_i         (cn0_status.cn0),
      .m_axis_tvalid_o,
      .m_axis_tready_i,
      .m_axis_tdata_o,
      .m_axis_tlast_o,
      .time_o        (time_now),
      .pps_accept_o  (pps_accept),
      .pps_reject_o  (pps_reject),
      .pps_missing_o (pps_missing),
      .record_drop_o (record_drop),
      .fifo_level_o  (fifo_level)
  );

  // The NCO phase is only observed by testbenches, and the protection bits
  // are ignored
  logic unused_inputs;
  assign unused_inputs = ^{nco_phase, pprot_i, pps_accept};

  `MBT_ASSERT(ready_low_in_reset_a, !rst_n |-> !pready_o, clk_i, rst_ni)
  `MBT_ASSERT(holdover_writes_only_in_holdover_a, holdover_cmd.valid |-> hold, clk_i, rst_n)

  // A stop, from HOLDOVER and REACQUIRE as from any state
  `MBT_ASSERT(idle_releases_nco_a, seq_state == SEQ_IDLE |-> owner == OWNER_HOST && !hold, clk_i,
              rst_n)
  `MBT_ASSERT(idle_no_loop_write_a,
              seq_state == SEQ_IDLE |-> !track_cmd.valid && !holdover_cmd.valid, clk_i, rst_n)
  `MBT_COVER(stop_in_holdover_c, seq_state == SEQ_HOLDOVER && !enable, clk_i, rst_n)
  `MBT_COVER(stop_in_reacquire_c, seq_state == SEQ_REACQUIRE && !enable, clk_i, rst_n)

`ifndef SYNTHESIS
  // Bounds from HOLDOVER entry, counted in loop samples. The watch restarts
  // when a setting it depends on changes, since the bounds follow the settings.
  localparam int unsigned WATCH_W = 64;
  localparam int unsigned INTERVAL_MAX = 24;
  localparam int unsigned SUB_MAX = 10;

  logic          [WATCH_W-1:0] hold_visit_q;
  logic          [WATCH_W-1:0] hold_cycle_q;
  logic                        hold_cycle_on_q;
  logic          [WATCH_W-1:0] interval_samples;
  logic          [WATCH_W-1:0] update_samples;
  logic          [WATCH_W-1:0] visit_bound;
  logic          [WATCH_W-1:0] cycle_bound;
  logic          [        4:0] interval_cfg;
  logic          [        4:0] interval_seen_q;
  logic          [        4:0] interval_used;
  logic          [        4:0] sub_cfg;
  logic          [        3:0] update_log2;
  seq_cfg_t                    seq_cfg_q;
  holdover_cfg_t               holdover_cfg_q;
  cn0_cfg_t                    cn0_cfg_q;
  logic          [        7:0] sum_log2_q;
  logic                        watch_cfg_changed;
  logic                        hold_entry;
  logic                        hold_q;
  logic                        cycle_done;

  // Interval in use, the larger of the setting and the last one ticked
  assign sub_cfg = (cn0_cfg.sub_log2 > 4'(SUB_MAX)) ? 5'(SUB_MAX) : 5'(cn0_cfg.sub_log2);
  assign interval_cfg = (cn0_cfg.interval_log2 <= sub_cfg) ? sub_cfg + 5'd1 :
      (cn0_cfg.interval_log2 > 5'(INTERVAL_MAX)) ? 5'(INTERVAL_MAX) : cn0_cfg.interval_log2;
  assign interval_used = (interval_seen_q > interval_cfg) ? interval_seen_q : interval_cfg;
  assign update_log2 = (track_cfg.fll_sum_log2 > track_cfg.pll_sum_log2) ?
      track_cfg.fll_sum_log2 : track_cfg.pll_sum_log2;
  assign interval_samples = WATCH_W'(1) << interval_used;
  assign update_samples = WATCH_W'(1) << update_log2;

  assign visit_bound = (WATCH_W'(holdover_cfg.timeout) + WATCH_W'(2)) * interval_samples +
      WATCH_W'(1);
  assign cycle_bound = (WATCH_W'(seq_cfg.recovery_budget) + WATCH_W'(1)) *
      ((WATCH_W'(holdover_cfg.timeout) + WATCH_W'(2)) * interval_samples + WATCH_W'(1) +
       (WATCH_W'(seq_cfg.fll_timeout) + WATCH_W'(seq_cfg.pll_timeout) +
        WATCH_W'(seq_cfg.lock_dwell) + WATCH_W'(3)) * update_samples) + WATCH_W'(2);

  assign watch_cfg_changed = seq_cfg != seq_cfg_q || holdover_cfg != holdover_cfg_q ||
      cn0_cfg != cn0_cfg_q || {track_cfg.fll_sum_log2, track_cfg.pll_sum_log2} != sum_log2_q;
  assign hold_entry = hold && !hold_q;

  // A held lock clears the recovery count, and the count is at least one from
  // the HOLDOVER entry until then, so a zero count ends the cycle
  assign cycle_done = seq_state == SEQ_IDLE || seq_state == SEQ_SEARCH ||
      seq_state == SEQ_REACQUIRE || recovery_count == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seq_cfg_q       <= '0;
      holdover_cfg_q  <= '0;
      cn0_cfg_q       <= '0;
      sum_log2_q      <= '0;
      interval_seen_q <= '0;
      hold_q          <= 1'b0;
      hold_visit_q    <= '0;
      hold_cycle_q    <= '0;
      hold_cycle_on_q <= 1'b0;
    end else begin
      seq_cfg_q      <= seq_cfg;
      holdover_cfg_q <= holdover_cfg;
      cn0_cfg_q      <= cn0_cfg;
      sum_log2_q     <= {track_cfg.fll_sum_log2, track_cfg.pll_sum_log2};
      hold_q         <= hold;

      if (cn0_status.tick && cn0_status.interval_log2 > interval_seen_q) begin
        interval_seen_q <= cn0_status.interval_log2;
      end else if (watch_cfg_changed) begin
        interval_seen_q <= '0;
      end

      if (!hold || watch_cfg_changed) begin
        hold_visit_q <= '0;
      end else if (decim_set.valid) begin
        hold_visit_q <= hold_visit_q + WATCH_W'(1);
      end

      if (hold_entry && !hold_cycle_on_q) begin
        hold_cycle_on_q <= 1'b1;
        hold_cycle_q    <= '0;
      end else if (cycle_done) begin
        hold_cycle_on_q <= 1'b0;
        hold_cycle_q    <= '0;
      end else if (watch_cfg_changed) begin
        hold_cycle_q <= '0;
      end else if (hold_cycle_on_q && decim_set.valid) begin
        hold_cycle_q <= hold_cycle_q + WATCH_W'(1);
      end
    end
  end

  `MBT_ASSERT(holdover_visit_bounded_a, hold_visit_q <= visit_bound, clk_i, rst_n)
  `MBT_ASSERT(holdover_cycle_bounded_a, hold_cycle_q <= cycle_bound, clk_i, rst_n)
`endif

  `MBT_COVER(holdover_entered_c, hold && !$past(hold), clk_i, rst_n)

`ifndef SYNTHESIS
  // Raw PPS input seen low at a clock edge since rst_ni rose. The
  // synchronizer samples through the reset, so that is the earliest sample an
  // edge detector can see after the release.
  logic pps_low_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_low_seen_q <= 1'b0;
    end else if (!pps_i) begin
      pps_low_seen_q <= 1'b1;
    end
  end

  `MBT_ASSERT(pps_edge_after_low_a, pps_accept || pps_reject |-> pps_low_seen_q, clk_i, rst_n)
`endif

endmodule
