// Carrier tracking loop on channel 0
//
// Coherent sums of the normalized channel-0 samples go through the CORDIC
// discriminators, and each sum that started and ends in FLL or PLL mode is one
// loop update that writes frequency and rate to the NCO in load mode. A load
// pulse restarts the sum and reloads the loop from the NCO at the next update.
module mbt_track
  import mbt_pkg::*;
#(
    parameter int unsigned LOAD_LEAD = 34
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  track_cfg_t    cfg_i,
    input  track_ctrl_t   ctrl_i,
    input  loop_set_t     set_i,
    input  nco_status_t   nco_status_i,
    output nco_cmd_t      nco_cmd_o,
    output coh_sum_t      sum_o,
    output track_status_t status_o
);

  `include "mbt_assert.svh"

  logic tracking;
  logic in_fll;
  logic in_pll;

  assign in_fll   = ctrl_i.mode == TRK_FLL;
  assign in_pll   = ctrl_i.mode == TRK_PLL;
  assign tracking = in_fll || in_pll;

  // Owner change
  logic [1:0] epoch_q;
  logic       reload_armed_q;
  logic       start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q        <= '0;
      reload_armed_q <= 1'b0;
    end else if (ctrl_i.load) begin
      epoch_q        <= epoch_q + 2'd1;
      reload_armed_q <= 1'b1;
    end else if (start) begin
      reload_armed_q <= 1'b0;
    end
  end

  // Coherent sum
  track_mode_e sum_mode;

  mbt_coherent_sum u_sum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (ctrl_i.load),
      .mode_i        (ctrl_i.mode),
      .fll_sum_log2_i(cfg_i.fll_sum_log2),
      .pll_sum_log2_i(cfg_i.pll_sum_log2),
      .set_i         (set_i),
      .sum_o         (sum_o),
      .sum_mode_o    (sum_mode)
  );

  // Discriminators
  logic                         disc_valid;
  logic signed [          23:0] phase;
  logic signed [          23:0] freq_error;
  logic                         freq_valid;
  logic signed [          15:0] cosine;
  logic        [SUM_LOG2_W-1:0] disc_log2;
  track_mode_e                  disc_mode;

  mbt_discriminator u_disc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (ctrl_i.load),
      .epoch_i     (epoch_q),
      .sum_i       (sum_o),
      .sum_mode_i  (sum_mode),
      .valid_o     (disc_valid),
      .phase_o     (phase),
      .freq_o      (freq_error),
      .freq_valid_o(freq_valid),
      .cos_o       (cosine),
      .sum_log2_o  (disc_log2),
      .mode_o      (disc_mode)
  );

  // Update decision
  logic        pll_sum;
  logic        fll_sum;
  logic        handover;
  logic        fll_apply;
  logic [15:0] handover_q;

  assign pll_sum   = disc_mode == TRK_PLL;
  assign fll_sum   = disc_mode == TRK_FLL;
  assign start     = disc_valid && tracking && (pll_sum || fll_sum) && !ctrl_i.load;
  assign handover  = pll_sum && handover_q < cfg_i.handover_updates;
  assign fll_apply = freq_valid && (fll_sum || handover);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_q <= '0;
    end else if (!in_pll || ctrl_i.load) begin
      handover_q <= '0;
    end else if (start && pll_sum && handover_q != 16'hffff) begin
      handover_q <= handover_q + 16'd1;
    end
  end

  // Filters
  logic               unused_fll_done;
  logic signed [71:0] fll_freq_step;
  logic signed [71:0] fll_rate_step;
  logic               fll_converged;
  nco_cmd_t           filter_cmd;
  logic               integrator_sat;
  logic        [ 1:0] write_epoch_q;
  logic               write_rate_q;
  freq_t              unused_freq_state;
  logic signed [47:0] unused_rate_state;

  mbt_fll_filter u_fll (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .apply_i      (fll_apply),
      .freq_i       (freq_error),
      .fll_c1_i     (cfg_i.fll_c1),
      .fll_c2_i     (cfg_i.fll_c2),
      .clear_i      (!in_fll || ctrl_i.load),
      .average_i    (start && fll_sum && freq_valid),
      .avg_shift_i  (cfg_i.fll_avg_shift),
      .conv_thresh_i(cfg_i.fll_conv_thresh),
      .conv_dwell_i (cfg_i.fll_conv_dwell),
      .done_o       (unused_fll_done),
      .freq_step_o  (fll_freq_step),
      .rate_step_o  (fll_rate_step),
      .converged_o  (fll_converged)
  );

  mbt_pll_filter #(
      .LOAD_LEAD(LOAD_LEAD)
  ) u_pll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .pll_i          (pll_sum),
      .third_order_i  (cfg_i.pll_third_order),
      .phase_i        (phase),
      .pll_c1_i       (cfg_i.pll_c1),
      .pll_c2_i       (cfg_i.pll_c2),
      .pll_c3_i       (cfg_i.pll_c3),
      .fll_freq_step_i(fll_freq_step),
      .fll_rate_step_i(fll_rate_step),
      .reload_i       (reload_armed_q),
      .nco_status_i   (nco_status_i),
      .sum_log2_i     (disc_log2),
      .loop_decim_i   (cfg_i.loop_decim),
      .limit_lo_i     (cfg_i.limit_lo),
      .limit_hi_i     (cfg_i.limit_hi),
      .nco_cmd_o      (filter_cmd),
      .sat_o          (integrator_sat),
      .freq_state_o   (unused_freq_state),
      .rate_state_o   (unused_rate_state)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_epoch_q <= '0;
      write_rate_q  <= 1'b0;
    end else if (start) begin
      write_epoch_q <= epoch_q;
      write_rate_q  <= pll_sum && cfg_i.pll_third_order;
    end
  end

  // A write overtaken by a load or by a change to OFF or HOLD is dropped
  always_comb begin
    nco_cmd_o       = filter_cmd;
    nco_cmd_o.valid = filter_cmd.valid && tracking && write_epoch_q == epoch_q && !ctrl_i.load;
  end

  // Lock
  logic signed [15:0] lock_metric;
  logic               locked;

  mbt_lock_detect u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (!in_pll || ctrl_i.load),
      .update_i       (start && pll_sum),
      .cos_i          (cosine),
      .avg_shift_i    (cfg_i.lock_avg_shift),
      .lock_thresh_i  ($signed(cfg_i.lock_thresh)),
      .unlock_thresh_i($signed(cfg_i.unlock_thresh)),
      .metric_o       (lock_metric),
      .locked_o       (locked)
  );

  // Loop rate for the holdover tracker, taken from third-order PLL writes
  logic  loop_rate_valid;
  rate_t loop_rate_q;

  assign loop_rate_valid = nco_cmd_o.valid && write_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_rate_q <= '0;
    end else if (loop_rate_valid) begin
      loop_rate_q <= nco_cmd_o.rate;
    end
  end

  // Status
  logic signed [15:0] phase_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_error_q <= '0;
    end else if (disc_valid) begin
      phase_error_q <= phase[23:8];
    end
  end

  always_comb begin
    status_o.fll_converged   = in_fll && fll_converged;
    status_o.handover_done   = in_pll && handover_q >= cfg_i.handover_updates;
    status_o.pll_locked      = locked;
    status_o.integrator_sat  = integrator_sat;
    status_o.lock_metric     = lock_metric;
    status_o.phase_error     = phase_error_q;
    status_o.loop_rate_valid = loop_rate_valid;
    status_o.loop_rate       = loop_rate_valid ? nco_cmd_o.rate : loop_rate_q;
  end

  `MBT_ASSERT(write_only_tracking_a, nco_cmd_o.valid |-> tracking, clk_i, rst_ni)
  `MBT_ASSERT(
      write_is_load_a,
      nco_cmd_o.valid |-> (nco_cmd_o.mode == NCO_LOAD && nco_cmd_o.freq_en && nco_cmd_o.rate_en),
      clk_i, rst_ni)
  `MBT_ASSERT(handover_bounded_a,
              (start && pll_sum && fll_apply) |-> handover_q < cfg_i.handover_updates, clk_i,
              rst_ni)
  `MBT_ASSERT(loop_rate_third_order_a,
              status_o.loop_rate_valid |-> nco_cmd_o.valid && write_rate_q, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(cmd_valid_known_a, nco_cmd_o.valid, clk_i, rst_ni)

endmodule
