// Carrier recovery: band-edge FLL and Costas loop on one shared loop state
//
// Costas requests come with the on-time symbols and FLL requests with the
// band-edge errors. One engine runs them in turn, each update advancing the
// shared frequency by the ramp since the previous write, and writes an
// absolute frequency and rate to the NCO. A reload from the NCO status is
// armed whenever the loops lose the NCO or the NCO clamps.
module mbt_tlm_carrier
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter int unsigned LOAD_LEAD = 35
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  tlm_carrier_cfg_t   cfg_i,
    input  tlm_loop_ctrl_t     ctrl_i,
    input  tlm_interp_t        symbol_i,
    input  tlm_be_error_t      be_error_i,
    input  nco_status_t        nco_status_i,
    output nco_cmd_t           nco_cmd_o,
    output logic               lock_valid_o,
    output logic signed [15:0] lock_cos_o,
    output logic               fll_converged_o,
    output logic               be_alarm_o,
    output logic               handover_done_o,
    output logic               loop_sat_o,
    output freq_t              loop_freq_o,
    output rate_t              loop_rate_o
);

  `include "mbt_assert.svh"

  localparam int unsigned ENGINE_CLOCKS = 28;
  localparam int unsigned ENGINE_W = $clog2(ENGINE_CLOCKS);
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = 8;
  localparam int unsigned INTERVAL_W = LOW_W + HIGH_W;
  localparam freq_t FREQ_MIN = {1'b1, {(FREQ_W - 1) {1'b0}}};
  localparam freq_t FREQ_MAX = {1'b0, {(FREQ_W - 1) {1'b1}}};

  // Who steers
  logic        restart;
  logic [15:0] handover_count_q;
  logic        handover_active;
  logic        costas_steers;
  logic        fll_steers;
  logic        fll_alone;

  assign restart         = ctrl_i.clear || ctrl_i.load;
  assign handover_active = handover_count_q < cfg_i.handover_updates;
  assign costas_steers   = ctrl_i.costas && !ctrl_i.hold;
  assign fll_alone       = ctrl_i.fll && !ctrl_i.costas && !ctrl_i.hold;
  assign fll_steers      = fll_alone || (costas_steers && handover_active);

  // Costas detector
  logic               costas_valid;
  logic signed [23:0] costas_error;

  mbt_tlm_costas u_costas (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .modulation_i(cfg_i.modulation),
      .symbol_i    (symbol_i),
      .valid_o     (costas_valid),
      .error_o     (costas_error),
      .lock_valid_o(lock_valid_o),
      .lock_cos_o  (lock_cos_o)
  );

  // Band-edge error capture
  logic signed [23:0] be_error_q;
  logic               be_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_error_q <= '0;
      be_valid_q <= 1'b0;
    end else begin
      be_valid_q <= be_error_i.valid;
      if (be_error_i.valid) begin
        be_error_q <= be_error_i.error;
      end
    end
  end

  // Pending requests and the engine
  logic                costas_pending_q;
  logic                fll_pending_q;
  logic signed [ 23:0] phase_q;
  logic [ENGINE_W-1:0] engine_count_q;
  logic                start;
  logic                start_costas;

  assign start        = engine_count_q == '0 && (costas_pending_q || fll_pending_q) && !restart;
  assign start_costas = costas_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      costas_pending_q <= 1'b0;
      fll_pending_q    <= 1'b0;
      phase_q          <= '0;
      engine_count_q   <= '0;
    end else begin
      if (restart || !costas_steers) begin
        costas_pending_q <= 1'b0;
      end else if (costas_valid) begin
        costas_pending_q <= 1'b1;
        phase_q          <= costas_error;
      end else if (start && start_costas) begin
        costas_pending_q <= 1'b0;
      end

      if (restart || !fll_steers) begin
        fll_pending_q <= 1'b0;
      end else if (be_valid_q) begin
        fll_pending_q <= 1'b1;
      end else if (start && !start_costas) begin
        fll_pending_q <= 1'b0;
      end

      if (start) begin
        engine_count_q <= ENGINE_W'(ENGINE_CLOCKS - 1);
      end else if (engine_count_q != '0) begin
        engine_count_q <= engine_count_q - ENGINE_W'(1);
      end
    end
  end

  // Clocks since the previous start
  // The high part steps in the clock where the low part wraps, from a flag
  // registered a clock ahead, so no carry runs across the two parts.
  logic [ LOW_W-1:0] interval_low_q;
  logic [HIGH_W-1:0] interval_high_q;
  logic              wrap_next_q;
  logic              interval_full;
  logic [ LOW_W-1:0] interval_low_next;
  logic              unused_low_carry;

  assign interval_full = &{interval_high_q, interval_low_q};

  mbt_prefix_add #(
      .WIDTH(LOW_W)
  ) u_interval_add (
      .a_i    (interval_low_q),
      .b_i    ('0),
      .carry_i(1'b1),
      .sum_o  (interval_low_next),
      .carry_o(unused_low_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_low_q  <= '0;
      interval_high_q <= '0;
      wrap_next_q     <= 1'b0;
    end else if (start) begin
      interval_low_q  <= LOW_W'(1);
      interval_high_q <= '0;
      wrap_next_q     <= 1'b0;
    end else if (!interval_full) begin
      interval_low_q <= interval_low_next;
      wrap_next_q    <= interval_low_q == {{(LOW_W - 1) {1'b1}}, 1'b0};
      if (wrap_next_q) begin
        interval_high_q <= interval_high_q + HIGH_W'(1);
      end
    end
  end

  // Handover count and reload
  logic reload_q;
  logic reload_arm;

  assign reload_arm = restart || nco_status_i.clamp_hit || ctrl_i.hold
                   || !(ctrl_i.fll || ctrl_i.costas);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_count_q <= '0;
      reload_q         <= 1'b1;
    end else begin
      if (ctrl_i.handover || restart || !ctrl_i.costas) begin
        handover_count_q <= '0;
      end else if (start && start_costas && handover_count_q != 16'hffff) begin
        handover_count_q <= handover_count_q + 16'd1;
      end

      if (reload_arm) begin
        reload_q <= 1'b1;
      end else if (start) begin
        reload_q <= 1'b0;
      end
    end
  end

  // FLL
  logic signed [71:0] fll_freq_step;
  logic signed [71:0] fll_rate_step;
  logic               fll_converged;

  mbt_tlm_fll u_fll (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fll_c1_i        (cfg_i.fll_c1),
      .fll_c2_i        (cfg_i.fll_c2),
      .avg_shift_i     (cfg_i.fll_avg_shift),
      .conv_thresh_i   (cfg_i.conv_thresh),
      .conv_dwell_i    (cfg_i.conv_dwell),
      .alarm_thresh_i  (cfg_i.alarm_thresh),
      .alarm_dwell_i   (cfg_i.alarm_dwell),
      .start_i         (start),
      .apply_i         (!start_costas),
      .keep_rate_i     (cfg_i.third_order || !ctrl_i.costas),
      .error_i         (be_error_q),
      .error_valid_i   (be_valid_q),
      .converge_run_i  (fll_alone),
      .converge_clear_i(restart || !fll_alone),
      .alarm_run_i     (costas_steers),
      .alarm_clear_i   (restart || !ctrl_i.costas),
      .freq_step_o     (fll_freq_step),
      .rate_step_o     (fll_rate_step),
      .converged_o     (fll_converged),
      .alarm_o         (be_alarm_o)
  );

  assign fll_converged_o = fll_alone && fll_converged;

  // Shared loop filter
  nco_cmd_t           filter_cmd;
  logic signed [47:0] rate_state;

  mbt_pll_filter #(
      .LOAD_LEAD(LOAD_LEAD),
      .DECIM_W  (INTERVAL_W)
  ) u_filter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .pll_i          (start_costas),
      .third_order_i  (cfg_i.third_order),
      .phase_i        (phase_q),
      .pll_c1_i       (cfg_i.costas_c1),
      .pll_c2_i       (cfg_i.costas_c2),
      .pll_c3_i       (cfg_i.costas_c3),
      .fll_freq_step_i(fll_freq_step),
      .fll_rate_step_i(fll_rate_step),
      .reload_i       (reload_q),
      .nco_status_i   (nco_status_i),
      .sum_log2_i     ('0),
      .loop_decim_i   ({interval_high_q, interval_low_q}),
      .limit_lo_i     (FREQ_MIN),
      .limit_hi_i     (FREQ_MAX),
      .nco_cmd_o      (filter_cmd),
      .sat_o          (loop_sat_o),
      .freq_state_o   (loop_freq_o),
      .rate_state_o   (rate_state)
  );

  assign loop_rate_o     = RATE_W'(rate_state >>> 16);

  // The clocks and the run level serve the register file's checks and the
  // other units
  logic unused_cfg;
  assign unused_cfg = ^{ctrl_i.run, cfg_i.symbol_clocks, cfg_i.be_clocks};
  assign handover_done_o = ctrl_i.costas && !handover_active;

  // NCO write
  // A write is dropped when a restart came after its start or its loop no
  // longer steers. Its states are committed by then, which is harmless
  // because the loops reload before they steer again.
  logic update_costas_q;
  logic update_live_q;
  logic write_allowed;

  assign write_allowed = update_live_q && !restart
                      && (update_costas_q ? costas_steers : fll_steers);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_costas_q <= 1'b0;
      update_live_q   <= 1'b0;
      nco_cmd_o       <= '0;
    end else begin
      if (start) begin
        update_costas_q <= start_costas;
        update_live_q   <= 1'b1;
      end else if (restart) begin
        update_live_q <= 1'b0;
      end
      nco_cmd_o       <= filter_cmd;
      nco_cmd_o.valid <= filter_cmd.valid && write_allowed;
    end
  end

  `MBT_ASSERT_KNOWN(cmd_valid_known_a, nco_cmd_o.valid, clk_i, rst_ni)
  `MBT_ASSERT(costas_slot_free_a, (costas_valid && costas_steers && !restart) |-> !costas_pending_q,
              clk_i, rst_ni)
  `MBT_ASSERT(fll_slot_free_a, (be_valid_q && fll_steers && !restart) |-> !fll_pending_q, clk_i,
              rst_ni)
  `MBT_ASSERT(no_write_in_hold_a, nco_cmd_o.valid |-> !$past(ctrl_i.hold), clk_i, rst_ni)
  `MBT_ASSERT(write_is_load_a, nco_cmd_o.valid |-> nco_cmd_o.mode == NCO_LOAD
              && nco_cmd_o.freq_en && nco_cmd_o.rate_en, clk_i, rst_ni)
  `MBT_ASSERT(one_update_at_a_time_a, start |-> engine_count_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(write_in_last_engine_clock_a, filter_cmd.valid |-> engine_count_q == ENGINE_W'(1),
              clk_i, rst_ni)
  `MBT_ASSERT(second_order_no_rate_a,
              (!cfg_i.third_order && $past(filter_cmd.valid) && $past(update_costas_q))
              |-> rate_state == '0, clk_i, rst_ni)
  `MBT_COVER(both_pending_c, costas_pending_q && fll_pending_q, clk_i, rst_ni)
  `MBT_COVER(handover_fll_write_c, nco_cmd_o.valid && !update_costas_q && ctrl_i.costas, clk_i,
             rst_ni)

endmodule
