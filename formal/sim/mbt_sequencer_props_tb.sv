// Random stimulus for the sequencer harness
module mbt_sequencer_props_tb
  import mbt_pkg::*;
#(
    parameter int unsigned SETTING_MAX       = 1,
    parameter int unsigned INTERVAL_LOG2_MAX = 2,
    parameter int unsigned UPDATE_LOG2_MAX   = 1
);

  localparam int unsigned EPISODES = 100;
  localparam int unsigned EPISODE_CLOCKS = 2000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b1;
  logic             enable = 1'b0;
  logic             restart = 1'b0;
  logic             loop_strobe = 1'b0;
  logic             update_strobe = 1'b0;
  acq_event_e       acq_event = ACQ_EV_NONE;
  logic             fll_converged = 1'b0;
  logic             pll_locked = 1'b0;
  logic             hold_low = 1'b0;
  logic             hold_loss = 1'b0;
  logic             hold_recovered = 1'b0;
  logic             hold_timeout = 1'b0;
  logic             hold_loaded = 1'b0;
  logic       [1:0] budget;
  logic       [1:0] fll_timeout;
  logic       [1:0] pll_timeout;
  logic       [1:0] lock_dwell;
  logic       [1:0] handover_updates;
  logic       [1:0] hold_timeout_cfg;
  logic       [1:0] interval_log2;
  logic             update_log2;
  logic       [1:0] verify_timeout;
  logic       [1:0] reacq_limit;
  logic             watch = 1'b0;

  always #5 clk = !clk;

  // Settings hold for the whole run, as the harness assumes
  initial begin
    budget           = 2'($urandom_range(SETTING_MAX));
    fll_timeout      = 2'($urandom_range(SETTING_MAX));
    pll_timeout      = 2'($urandom_range(SETTING_MAX));
    lock_dwell       = 2'($urandom_range(SETTING_MAX));
    handover_updates = 2'($urandom_range(SETTING_MAX));
    hold_timeout_cfg = 2'($urandom_range(SETTING_MAX));
    interval_log2    = 2'($urandom_range(INTERVAL_LOG2_MAX));
    update_log2      = 1'($urandom_range(UPDATE_LOG2_MAX));
    verify_timeout   = 2'($urandom_range(3));
    reacq_limit      = 2'($urandom_range(3));
  end

  mbt_sequencer_props #(
      .SETTING_MAX      (SETTING_MAX),
      .INTERVAL_LOG2_MAX(INTERVAL_LOG2_MAX),
      .UPDATE_LOG2_MAX  (UPDATE_LOG2_MAX)
  ) u_props (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .restart_i         (restart),
      .loop_strobe_i     (loop_strobe),
      .update_strobe_i   (update_strobe),
      .acq_event_i       (acq_event),
      .fll_converged_i   (fll_converged),
      .pll_locked_i      (pll_locked),
      .hold_low_i        (hold_low),
      .hold_loss_i       (hold_loss),
      .hold_recovered_i  (hold_recovered),
      .hold_timeout_i    (hold_timeout),
      .hold_loaded_i     (hold_loaded),
      .budget_i          (budget),
      .fll_timeout_i     (fll_timeout),
      .pll_timeout_i     (pll_timeout),
      .lock_dwell_i      (lock_dwell),
      .handover_updates_i(handover_updates),
      .hold_timeout_cfg_i(hold_timeout_cfg),
      .interval_log2_i   (interval_log2),
      .update_log2_i     (update_log2),
      .verify_timeout_i  (verify_timeout),
      .reacq_limit_i     (reacq_limit),
      .watch_i           (watch)
  );

  // Cover points of the harness and the bound checks that fired, counted
  int unsigned budget_ends_cycle_hits;
  int unsigned timeout_ends_visit_hits;
  int unsigned dwell_ends_cycle_hits;
  int unsigned watched_entries;
  int unsigned holdover_visits;
  int unsigned longest_cycle;
  int unsigned clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (rst_n) begin
      if (u_props.armed_q && !u_props.done_q && u_props.state == SEQ_REACQUIRE &&
          budget == SETTING_MAX && u_props.state_prev_q == SEQ_FLL) begin
        budget_ends_cycle_hits <= budget_ends_cycle_hits + 1;
      end
      if (u_props.state_prev_q == SEQ_HOLDOVER && u_props.state == SEQ_REACQUIRE &&
          hold_timeout_cfg == SETTING_MAX) begin
        timeout_ends_visit_hits <= timeout_ends_visit_hits + 1;
      end
      if (u_props.armed_q && !u_props.done_q && u_props.dwell_done && lock_dwell == SETTING_MAX) begin
        dwell_ends_cycle_hits <= dwell_ends_cycle_hits + 1;
      end
      if (watch && !u_props.armed_q && u_props.entry) watched_entries <= watched_entries + 1;
      if (u_props.entry) holdover_visits <= holdover_visits + 1;
      if (u_props.active && u_props.samples_now > longest_cycle) begin
        longest_cycle <= u_props.samples_now;
      end
    end
  end

  // Inputs change on the falling edge. Updates, the C/N0 timeout and the load
  // are forced where the harness's rules for the holdover and tracking units
  // require them, and are otherwise free. Acquisition events favour the one
  // that moves the search on, so most clocks are spent in tracking.
  int unsigned loop_percent;
  int unsigned update_percent;
  int unsigned event_percent;
  int unsigned lock_flip_percent;
  int unsigned loss_percent;
  int unsigned watch_percent;
  int unsigned converge_percent;
  int unsigned recover_percent;

  task automatic drive();
    @(negedge clk);
    enable = $urandom_range(9999) >= 2;
    restart = $urandom_range(9999) < 2;
    loop_strobe = $urandom_range(99) < loop_percent;
    update_strobe = $urandom_range(99) < update_percent;
    if (loop_strobe && u_props.since_update_q + 1'b1 >= u_props.update_samples) begin
      update_strobe = 1'b1;
    end
    acq_event = ACQ_EV_NONE;
    if ($urandom_range(99) < event_percent) begin
      if ($urandom_range(99) < 70) begin
        acq_event = u_props.state == SEQ_VERIFY ? ACQ_EV_VERIFIED : ACQ_EV_CANDIDATE;
      end else begin
        acq_event = acq_event_e'($urandom_range(7, 1));
      end
    end
    fll_converged = $urandom_range(99) < converge_percent;
    if ($urandom_range(99) < lock_flip_percent) pll_locked = !pll_locked;
    hold_low = $urandom_range(99) < 10;
    hold_loss = $urandom_range(999) < loss_percent;
    hold_recovered = $urandom_range(99) < recover_percent;
    hold_timeout = $urandom_range(99) < 2;
    if (u_props.hold && u_props.held_q >= 8'(hold_timeout_cfg)) hold_timeout = 1'b1;
    hold_loaded = $urandom_range(99) < 10;
    if (u_props.hold && (u_props.hold_samples_q > u_props.interval_samples ||
                         u_props.loaded_seen_q)) begin
      hold_loaded = 1'b1;
    end
    watch = $urandom_range(99) < watch_percent;
  endtask

  // The reset falls before the first clock, so the asynchronous reset acts
  initial begin
    #1 rst_n = 1'b0;
    $display("settings: budget %0d, fll %0d, pll %0d, dwell %0d, hold timeout %0d", budget,
             fll_timeout, pll_timeout, lock_dwell, hold_timeout_cfg);
    $display("          interval 2^%0d, update 2^%0d, verify %0d, reacquire %0d", interval_log2,
             update_log2, verify_timeout, reacq_limit);
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n         = 1'b0;
      loop_strobe   = 1'b0;
      update_strobe = 1'b0;
      acq_event     = ACQ_EV_NONE;
      hold_timeout  = 1'b0;
      hold_loaded   = 1'b0;
      watch         = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n             = 1'b1;
      loop_percent      = $urandom_range(100, 10);
      update_percent    = $urandom_range(60, 0);
      event_percent     = $urandom_range(40, 5);
      converge_percent  = $urandom_range(50, 5);
      recover_percent   = $urandom_range(90, 5);
      lock_flip_percent = $urandom_range(10, 1);
      loss_percent      = $urandom_range(20, 1);
      watch_percent     = $urandom_range(80, 20);
      repeat (EPISODE_CLOCKS) drive();
    end

    $display("clocks %0d, HOLDOVER entries %0d, watched %0d, longest watched cycle %0d samples",
             clocks, holdover_visits, watched_entries, longest_cycle);
    $display("covers: budget_ends_cycle %0d, timeout_ends_visit %0d, dwell_ends_cycle %0d",
             budget_ends_cycle_hits, timeout_ends_visit_hits, dwell_ends_cycle_hits);
    // With a budget of 0 every cycle ends in REACQUIRE before a lock dwell can
    // end it, so the dwell cover is required only with a budget of 1 or more
    if ((budget == SETTING_MAX && budget_ends_cycle_hits == 0) ||
        (hold_timeout_cfg == SETTING_MAX && timeout_ends_visit_hits == 0) ||
        (lock_dwell == SETTING_MAX && budget != 0 && dwell_ends_cycle_hits == 0)) begin
      $error("a cover point of the harness was not reached");
    end
    $finish;
  end

endmodule
