// Formal harness of the sequencer bound from HOLDOVER entry at small settings
module mbt_sequencer_props
  import mbt_pkg::*;
#(
    parameter int unsigned SETTING_MAX       = 1,
    parameter int unsigned INTERVAL_LOG2_MAX = 2,
    parameter int unsigned UPDATE_LOG2_MAX   = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,
    input logic             restart_i,
    input logic             loop_strobe_i,
    input logic             update_strobe_i,
    input acq_event_e       acq_event_i,
    input logic             fll_converged_i,
    input logic             pll_locked_i,
    input logic             hold_low_i,
    input logic             hold_loss_i,
    input logic             hold_recovered_i,
    input logic             hold_timeout_i,
    input logic             hold_loaded_i,
    input logic       [1:0] budget_i,
    input logic       [1:0] fll_timeout_i,
    input logic       [1:0] pll_timeout_i,
    input logic       [1:0] lock_dwell_i,
    input logic       [1:0] handover_updates_i,
    input logic       [1:0] hold_timeout_cfg_i,
    input logic       [1:0] interval_log2_i,
    input logic             update_log2_i,
    input logic       [1:0] verify_timeout_i,
    input logic       [1:0] reacq_limit_i,
    input logic             watch_i
);

  `include "mbt_assert.svh"

  localparam int unsigned COUNT_W = 8;

  seq_cfg_t                           cfg;
  seq_state_e                         state;
  nco_owner_e                         owner;
  acq_ctrl_t                          acq_ctrl;
  track_ctrl_t                        track_ctrl;
  logic                               agc_freeze;
  logic                               agc_reset_gain;
  logic        [RECOVERY_COUNT_W-1:0] recovery_count;
  logic        [                 7:0] reacq_failed;
  logic                               hold;
  logic                               seed;
  logic                               locked;
  logic                               handover_done;

  always_comb begin
    cfg                 = '0;
    cfg.verify_timeout  = 16'(verify_timeout_i);
    cfg.fll_timeout     = 16'(fll_timeout_i);
    cfg.pll_timeout     = 16'(pll_timeout_i);
    cfg.lock_dwell      = 16'(lock_dwell_i);
    cfg.recovery_budget = 8'(budget_i);
    cfg.reacq_limit     = 8'(reacq_limit_i);
  end

  mbt_sequencer u_sequencer (
      .clk_i,
      .rst_ni,
      .enable_i,
      .restart_i,
      .loop_strobe_i,
      .update_strobe_i,
      .cfg_i           (cfg),
      .acq_event_i,
      .fll_converged_i,
      .pll_locked_i,
      .handover_done_i (handover_done),
      .hold_low_i,
      .hold_loss_i,
      .hold_recovered_i,
      .hold_timeout_i,
      .hold_loaded_i,
      .state_o         (state),
      .owner_o         (owner),
      .acq_ctrl_o      (acq_ctrl),
      .track_ctrl_o    (track_ctrl),
      .agc_freeze_o    (agc_freeze),
      .agc_reset_gain_o(agc_reset_gain),
      .recovery_count_o(recovery_count),
      .reacq_failed_o  (reacq_failed),
      .hold_o          (hold),
      .seed_o          (seed),
      .locked_o        (locked)
  );

  // Outputs outside these properties
  logic unused_outputs;

  assign unused_outputs = ^{owner, acq_ctrl, track_ctrl, agc_freeze, agc_reset_gain, recovery_count,
                            reacq_failed, seed, locked};

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // Settings hold still
  logic [18:0] settings;
  logic [18:0] settings_q;

  assign settings = {
    budget_i,
    fll_timeout_i,
    pll_timeout_i,
    lock_dwell_i,
    handover_updates_i,
    hold_timeout_cfg_i,
    interval_log2_i,
    update_log2_i,
    verify_timeout_i,
    reacq_limit_i
  };

  always_ff @(posedge clk_i) settings_q <= settings;

  always @(posedge clk_i) begin
    if (started_q) assume (settings == settings_q);
    assume (32'(budget_i) <= SETTING_MAX);
    assume (32'(fll_timeout_i) <= SETTING_MAX);
    assume (32'(pll_timeout_i) <= SETTING_MAX);
    assume (32'(lock_dwell_i) <= SETTING_MAX);
    assume (32'(handover_updates_i) <= SETTING_MAX);
    assume (32'(hold_timeout_cfg_i) <= SETTING_MAX);
    assume (32'(interval_log2_i) <= INTERVAL_LOG2_MAX);
    assume (32'(update_log2_i) <= UPDATE_LOG2_MAX);
  end

  // Loop samples per interval and per update
  logic [COUNT_W-1:0] interval_samples;
  logic [COUNT_W-1:0] update_samples;

  assign interval_samples = COUNT_W'(1) << interval_log2_i;
  assign update_samples   = COUNT_W'(1) << update_log2_i;

  // Tracking updates come at least once per update_samples loop samples
  logic [COUNT_W-1:0] since_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_update_q <= '0;
    end else if (update_strobe_i) begin
      since_update_q <= '0;
    end else if (loop_strobe_i) begin
      since_update_q <= since_update_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni)
      assume (!(loop_strobe_i && since_update_q + 1'b1 >= update_samples) || update_strobe_i);
  end

  // Holdover unit: a result at the end of every interval, the timeout after
  // hold_timeout_cfg_i results in HOLDOVER, and the load within one interval
  // and one loop sample of the entry, kept until HOLDOVER ends
  logic [COUNT_W-1:0] interval_pos_q;
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] hold_samples_q;
  logic               loaded_seen_q;
  logic               result;

  assign result = loop_strobe_i && interval_pos_q + 1'b1 == interval_samples;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_pos_q <= '0;
      held_q         <= '0;
      hold_samples_q <= '0;
      loaded_seen_q  <= 1'b0;
    end else begin
      if (loop_strobe_i) begin
        interval_pos_q <= result ? '0 : interval_pos_q + 1'b1;
      end
      if (!hold) begin
        held_q         <= '0;
        hold_samples_q <= '0;
        loaded_seen_q  <= 1'b0;
      end else begin
        held_q         <= held_q + COUNT_W'(result);
        hold_samples_q <= hold_samples_q + COUNT_W'(loop_strobe_i);
        loaded_seen_q  <= loaded_seen_q || hold_loaded_i;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!(hold && held_q >= COUNT_W'(hold_timeout_cfg_i)) || hold_timeout_i);
      assume (!(hold && hold_samples_q > interval_samples) || hold_loaded_i);
      assume (!(hold && loaded_seen_q) || hold_loaded_i);
    end
  end

  // Handover as the tracking unit ends it, counted in updates from PLL entry
  logic [COUNT_W-1:0] handover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_q <= '0;
    end else if (state != SEQ_PLL) begin
      handover_q <= '0;
    end else begin
      handover_q <= handover_q + COUNT_W'(update_strobe_i && handover_q != '1);
    end
  end

  assign handover_done = state == SEQ_PLL && handover_q >= COUNT_W'(handover_updates_i);

  // Lock held for the dwell after the handover
  logic [COUNT_W-1:0] lock_updates_q;
  logic               dwell_done;

  assign dwell_done = state == SEQ_PLL && pll_locked_i && handover_done &&
      lock_updates_q >= COUNT_W'(lock_dwell_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_updates_q <= '0;
    end else if (state == SEQ_PLL && pll_locked_i && handover_done) begin
      lock_updates_q <= lock_updates_q + COUNT_W'(update_strobe_i && lock_updates_q != '1);
    end else begin
      lock_updates_q <= '0;
    end
  end

  // Bounds
  logic [COUNT_W-1:0] visit_bound;
  logic [COUNT_W-1:0] round_bound;
  logic [COUNT_W-1:0] cycle_bound;

  assign visit_bound =
      (COUNT_W'(hold_timeout_cfg_i) + COUNT_W'(2)) * interval_samples + COUNT_W'(1);
  assign round_bound = visit_bound +
      (COUNT_W'(fll_timeout_i) + COUNT_W'(pll_timeout_i) + COUNT_W'(handover_updates_i) +
       COUNT_W'(lock_dwell_i) + COUNT_W'(3)) * update_samples;
  assign cycle_bound = (COUNT_W'(budget_i) + COUNT_W'(1)) * round_bound + COUNT_W'(2);

  // Watched HOLDOVER entry
  seq_state_e               state_prev_q;
  logic                     armed_q;
  logic                     done_q;
  logic       [COUNT_W-1:0] samples_q;
  logic       [COUNT_W-1:0] samples_now;
  logic       [COUNT_W-1:0] visit_now;
  logic                     entry;
  logic                     goal;
  logic                     active;

  assign entry = state == SEQ_HOLDOVER && state_prev_q != SEQ_HOLDOVER;
  assign goal = state == SEQ_IDLE || state == SEQ_SEARCH || state == SEQ_REACQUIRE || dwell_done;
  assign active = (armed_q && !done_q && !goal) || (watch_i && !armed_q && entry);
  assign samples_now = (armed_q ? samples_q : '0) + COUNT_W'(loop_strobe_i);
  assign visit_now = hold_samples_q + COUNT_W'(loop_strobe_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= SEQ_IDLE;
      armed_q      <= 1'b0;
      done_q       <= 1'b0;
      samples_q    <= '0;
    end else begin
      state_prev_q <= state;
      if (watch_i && !armed_q && entry) begin
        armed_q   <= 1'b1;
        samples_q <= samples_now;
      end else if (armed_q && !done_q) begin
        if (goal) begin
          done_q <= 1'b1;
        end else if (samples_q != '1) begin
          samples_q <= samples_now;
        end
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      holdover_visit_bounded_f : assert (!hold || visit_now <= visit_bound);
      holdover_cycle_bounded_f : assert (!active || samples_now <= cycle_bound);
      locked_after_dwell_f : assert (locked == dwell_done);
      locked_after_handover_f : assert (!locked || handover_done);
    end
  end

  // Reachability
  always @(posedge clk_i) begin
    if (rst_ni) begin
      budget_ends_cycle_c :
      cover (armed_q && !done_q && state == SEQ_REACQUIRE && 32'(budget_i) == SETTING_MAX &&
             state_prev_q == SEQ_FLL);
      timeout_ends_visit_c :
      cover (state_prev_q == SEQ_HOLDOVER && state == SEQ_REACQUIRE &&
             32'(hold_timeout_cfg_i) == SETTING_MAX);
      dwell_ends_cycle_c :
      cover (armed_q && !done_q && dwell_done && 32'(lock_dwell_i) == SETTING_MAX);
      handover_delays_lock_c :
      cover (state == SEQ_PLL && pll_locked_i && !handover_done &&
             lock_updates_q == '0 && 32'(handover_updates_i) == SETTING_MAX);
    end
  end

  // Concurrent forms for simulation
  `MBT_ASSERT(holdover_visit_bounded_a, hold |-> visit_now <= visit_bound, clk_i, rst_ni)
  `MBT_ASSERT(holdover_cycle_bounded_a, active |-> samples_now <= cycle_bound, clk_i, rst_ni)
  `MBT_ASSERT(locked_after_dwell_a, locked == dwell_done, clk_i, rst_ni)
  `MBT_ASSERT(locked_after_handover_a, locked |-> handover_done, clk_i, rst_ni)

endmodule
