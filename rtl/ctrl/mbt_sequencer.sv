// Receiver sequencer. ENABLE takes it from IDLE to SEARCH, acquisition events
// carry it through VERIFY to FLL, and FLL convergence hands over to PLL. A C/N0
// loss parks the NCO with the holdover unit until recovery, and a timeout there
// starts a narrow search in REACQUIRE. Every wait has its own limit, and a
// recovery budget on HOLDOVER entries and PLL-to-FLL returns ends any cycle
// between them in REACQUIRE.
module mbt_sequencer
  import mbt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       enable_i,
    input logic       restart_i,
    input logic       loop_strobe_i,
    input logic       update_strobe_i,
    input seq_cfg_t   cfg_i,
    input acq_event_e acq_event_i,
    input logic       fll_converged_i,
    input logic       pll_locked_i,
    input logic       handover_done_i,
    input logic       hold_low_i,
    input logic       hold_loss_i,
    input logic       hold_recovered_i,
    input logic       hold_timeout_i,
    input logic       hold_loaded_i,

    output seq_state_e                         state_o,
    output nco_owner_e                         owner_o,
    output acq_ctrl_t                          acq_ctrl_o,
    output track_ctrl_t                        track_ctrl_o,
    output logic                               agc_freeze_o,
    output logic                               agc_reset_gain_o,
    output logic        [RECOVERY_COUNT_W-1:0] recovery_count_o,
    output logic        [                 7:0] reacq_failed_o,
    output logic                               hold_o,
    output logic                               seed_o,
    output logic                               locked_o
);

  `include "mbt_assert.svh"

  localparam int unsigned WAIT_W = 16;
  localparam int unsigned BLOCK_W = 10;

  seq_state_e state_q, state_d;
  nco_owner_e owner, owner_prev_q;

  logic [WAIT_W-1:0] wait_q;
  logic [BLOCK_W-1:0] block_q;
  logic [WAIT_W-1:0] dwell_q;
  logic [RECOVERY_COUNT_W-1:0] recovery_q;
  logic [7:0] failed_q;
  logic from_reacq_q;
  logic seed_q;
  logic locked_seen_q;
  logic updated_q;
  logic cancel_q;
  logic start_pending_q;
  logic start_q;
  logic reset_gain_q;

  logic fresh_search;
  logic narrow_start;
  logic cancel;
  logic returned;
  logic hold_entry;
  logic sweep_end;
  logic failed_out;
  logic leaving;
  logic dwell_held;
  logic exhausted;
  logic verify_expired;
  logic verify_restart;
  logic fll_expired;
  logic pll_expired;
  logic dwell_running;

  // Waits and budget
  assign exhausted = recovery_q > RECOVERY_COUNT_W'(cfg_i.recovery_budget);
  assign verify_expired = wait_q >= cfg_i.verify_timeout;

  // The sideband search verifies further lines before it hands one over, and
  // each of its steps gets a full VERIFY wait of its own.
  assign verify_restart = state_q == SEQ_VERIFY &&
      (acq_event_i == ACQ_EV_SIDE_CANDIDATE || acq_event_i == ACQ_EV_LINE_HELD);
  assign fll_expired = wait_q >= cfg_i.fll_timeout;
  assign pll_expired = !locked_seen_q && wait_q >= cfg_i.pll_timeout;
  // The dwell starts once both the lock and the end of the handover are seen,
  // so no interval that qualifies can hold an update with the FLL terms in.
  assign dwell_running = state_q == SEQ_PLL && pll_locked_i && handover_done_i;
  assign dwell_held = dwell_running && dwell_q >= cfg_i.lock_dwell;

  // Failed narrow searches, counted in REACQUIRE and in a VERIFY entered from it
  assign sweep_end = acq_event_i == ACQ_EV_SWEEP_END &&
      (state_q == SEQ_REACQUIRE || (state_q == SEQ_VERIFY && from_reacq_q));
  assign failed_out = {1'b0, failed_q} + 9'd1 >= {1'b0, cfg_i.reacq_limit};

  // -------------------------------------------------------------------------
  // Transitions
  // -------------------------------------------------------------------------
  always_comb begin
    state_d      = state_q;
    fresh_search = 1'b0;
    narrow_start = 1'b0;
    cancel       = 1'b0;
    returned     = 1'b0;
    hold_entry   = 1'b0;
    if (!enable_i) begin
      state_d = SEQ_IDLE;
      cancel  = state_q != SEQ_IDLE;
    end else if (restart_i && state_q != SEQ_IDLE) begin
      state_d      = SEQ_SEARCH;
      fresh_search = 1'b1;
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          state_d      = SEQ_SEARCH;
          fresh_search = 1'b1;
        end
        SEQ_SEARCH: begin
          if (acq_event_i == ACQ_EV_CANDIDATE) begin
            state_d = SEQ_VERIFY;
          end
        end
        SEQ_VERIFY: begin
          if (acq_event_i == ACQ_EV_VERIFIED) begin
            state_d = SEQ_FLL;
            cancel  = 1'b1;
          end else if (acq_event_i == ACQ_EV_REJECTED) begin
            state_d = from_reacq_q ? SEQ_REACQUIRE : SEQ_SEARCH;
          end else if (verify_expired) begin
            state_d      = SEQ_SEARCH;
            fresh_search = 1'b1;
          end
        end
        // The holdover counts clear on the edge after seed, so a loss seen in
        // the seed clock is left from the last carrier and is ignored.
        SEQ_FLL: begin
          if (exhausted) begin
            state_d      = SEQ_REACQUIRE;
            narrow_start = 1'b1;
          end else if (hold_loss_i && !seed_q) begin
            state_d    = SEQ_HOLDOVER;
            hold_entry = 1'b1;
          end else if (updated_q && fll_converged_i) begin
            state_d = SEQ_PLL;
          end else if (fll_expired) begin
            state_d      = SEQ_SEARCH;
            fresh_search = 1'b1;
          end
        end
        SEQ_PLL: begin
          if (hold_loss_i || (locked_seen_q && !pll_locked_i && hold_low_i)) begin
            state_d    = SEQ_HOLDOVER;
            hold_entry = 1'b1;
          end else if ((locked_seen_q && !pll_locked_i) || pll_expired) begin
            state_d  = SEQ_FLL;
            returned = 1'b1;
          end
        end
        SEQ_HOLDOVER: begin
          if (hold_loaded_i && exhausted) begin
            state_d      = SEQ_REACQUIRE;
            narrow_start = 1'b1;
          end else if (hold_loaded_i && hold_recovered_i) begin
            state_d = SEQ_FLL;
          end else if (hold_loaded_i && hold_timeout_i) begin
            state_d      = SEQ_REACQUIRE;
            narrow_start = 1'b1;
          end
        end
        SEQ_REACQUIRE: begin
          if (acq_event_i == ACQ_EV_CANDIDATE) begin
            state_d = SEQ_VERIFY;
          end else if (sweep_end && failed_out) begin
            state_d      = SEQ_SEARCH;
            fresh_search = 1'b1;
          end
        end
        default: begin
          state_d      = SEQ_SEARCH;
          fresh_search = 1'b1;
        end
      endcase
    end
  end

  assign leaving = state_d != state_q || fresh_search || narrow_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // -------------------------------------------------------------------------
  // Wait counters
  // -------------------------------------------------------------------------
  // VERIFY counts blocks of 1,024 loop samples, FLL and PLL count updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      block_q       <= '0;
      dwell_q       <= '0;
      locked_seen_q <= 1'b0;
      updated_q     <= 1'b0;
    end else if (leaving) begin
      wait_q        <= '0;
      block_q       <= '0;
      dwell_q       <= '0;
      locked_seen_q <= 1'b0;
      updated_q     <= 1'b0;
    end else if (verify_restart) begin
      wait_q  <= '0;
      block_q <= '0;
    end else begin
      if (state_q == SEQ_VERIFY && loop_strobe_i) begin
        block_q <= block_q + BLOCK_W'(1);
        if (block_q == '1 && wait_q != '1) begin
          wait_q <= wait_q + WAIT_W'(1);
        end
      end
      if ((state_q == SEQ_FLL || state_q == SEQ_PLL) && update_strobe_i) begin
        updated_q <= 1'b1;
        if (wait_q != '1) begin
          wait_q <= wait_q + WAIT_W'(1);
        end
      end
      if (state_q == SEQ_PLL && pll_locked_i) begin
        locked_seen_q <= 1'b1;
      end
      if (dwell_running) begin
        if (update_strobe_i && dwell_q != '1) begin
          dwell_q <= dwell_q + WAIT_W'(1);
        end
      end else begin
        dwell_q <= '0;
      end
    end
  end

  // Recovery budget, cleared only by a held lock or a move to a search. Nothing
  // counts in IDLE, SEARCH or REACQUIRE, so clearing while we stay there is the
  // same as clearing on entry. The held lock is still high in the clock that
  // leaves PLL, and that exit must count, so it sets the count to one there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q <= '0;
    end else if (state_d == SEQ_IDLE || state_d == SEQ_SEARCH || state_d == SEQ_REACQUIRE) begin
      recovery_q <= '0;
    end else if (dwell_held) begin
      recovery_q <= RECOVERY_COUNT_W'(returned || hold_entry);
    end else if ((returned || hold_entry) && recovery_q != '1) begin
      recovery_q <= recovery_q + RECOVERY_COUNT_W'(1);
    end
  end

  // Narrow search bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q     <= '0;
      from_reacq_q <= 1'b0;
      seed_q       <= 1'b0;
    end else begin
      if (narrow_start) begin
        failed_q <= '0;
      end else if (sweep_end && failed_q != '1) begin
        failed_q <= failed_q + 8'd1;
      end
      if (state_q != SEQ_VERIFY) begin
        from_reacq_q <= state_q == SEQ_REACQUIRE;
      end
      seed_q <= state_q == SEQ_VERIFY && state_d == SEQ_FLL;
    end
  end

  // -------------------------------------------------------------------------
  // Unit control
  // -------------------------------------------------------------------------
  // A new search cancels the acquisition unit first and starts it a clock
  // later, so that it never sees start and cancel together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q        <= 1'b0;
      start_pending_q <= 1'b0;
      start_q         <= 1'b0;
      reset_gain_q    <= 1'b0;
      owner_prev_q    <= OWNER_HOST;
    end else begin
      cancel_q        <= cancel || fresh_search || narrow_start;
      start_pending_q <= fresh_search || narrow_start;
      start_q         <= start_pending_q && !leaving;
      reset_gain_q    <= fresh_search;
      owner_prev_q    <= owner;
    end
  end

  always_comb begin
    unique case (state_q)
      SEQ_IDLE: owner = OWNER_HOST;
      SEQ_FLL, SEQ_PLL: owner = OWNER_TRACK;
      SEQ_HOLDOVER: owner = OWNER_HOLDOVER;
      default: owner = OWNER_ACQ;
    endcase
  end

  always_comb begin
    unique case (state_q)
      SEQ_FLL: track_ctrl_o.mode = TRK_FLL;
      SEQ_PLL: track_ctrl_o.mode = TRK_PLL;
      SEQ_HOLDOVER: track_ctrl_o.mode = TRK_HOLD;
      default: track_ctrl_o.mode = TRK_OFF;
    endcase
  end

  // The holdover load sets the NCO itself, so only a move to tracking or
  // acquisition reloads the loop
  assign track_ctrl_o.load = owner != owner_prev_q && owner != OWNER_HOLDOVER;
  assign acq_ctrl_o.start = start_q;
  assign acq_ctrl_o.narrow = start_q && state_q == SEQ_REACQUIRE;
  assign acq_ctrl_o.cancel = cancel_q;
  assign state_o = state_q;
  assign owner_o = owner;
  assign agc_freeze_o = !(state_q == SEQ_FLL || state_q == SEQ_PLL);
  assign agc_reset_gain_o = reset_gain_q;
  assign recovery_count_o = recovery_q;
  assign reacq_failed_o = failed_q;
  assign hold_o = state_q == SEQ_HOLDOVER;
  assign seed_o = seed_q;
  assign locked_o = dwell_held;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  `MBT_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `MBT_ASSERT(disable_to_idle_a, !enable_i |=> state_q == SEQ_IDLE, clk_i, rst_ni)
  `MBT_ASSERT(start_after_cancel_a, acq_ctrl_o.start |-> !acq_ctrl_o.cancel && $past
                                    (acq_ctrl_o.cancel), clk_i, rst_ni)
  `MBT_ASSERT(state_legal_a, state_q != 3'd7, clk_i, rst_ni)
  `MBT_ASSERT(narrow_only_reacquire_a, acq_ctrl_o.narrow |-> state_q == SEQ_REACQUIRE, clk_i,
              rst_ni)
  `MBT_ASSERT(
      holdover_leaves_after_load_a,
      (state_q == SEQ_HOLDOVER && !hold_loaded_i && enable_i && !restart_i) |=> state_q == SEQ_HOLDOVER,
      clk_i, rst_ni)
  `MBT_ASSERT(agc_runs_only_tracking_a, !agc_freeze_o |-> owner_o == OWNER_TRACK, clk_i, rst_ni)
  `MBT_ASSERT(pll_exit_counts_a, returned || hold_entry |=> recovery_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(new_line_not_held_a, seed_o |=> state_q != SEQ_HOLDOVER, clk_i, rst_ni)
  `MBT_ASSERT(locked_after_handover_a, locked_o |-> handover_done_i && pll_locked_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Watch counters, independent of the wait counters above. They restart
  // when the settings change, because the bounds follow the settings. The
  // cycle watch pauses while a held lock waits for the handover to end,
  // because the tracking unit bounds that wait with its own setting.
  localparam int unsigned WATCH_W = 48;

  seq_cfg_t               cfg_prev_q;
  logic                   cfg_changed;
  logic     [WATCH_W-1:0] verify_samples_q;
  logic     [WATCH_W-1:0] fll_updates_q;
  logic     [WATCH_W-1:0] pll_unlocked_updates_q;
  logic     [WATCH_W-1:0] cycle_updates_q;
  logic     [WATCH_W-1:0] verify_bound;
  logic     [WATCH_W-1:0] cycle_bound;
  logic                   pll_locked_seen_q;

  assign cfg_changed = cfg_i != cfg_prev_q;
  assign verify_bound = WATCH_W'(cfg_i.verify_timeout) * WATCH_W'(1024) + WATCH_W'(1);
  assign cycle_bound = (WATCH_W'(cfg_i.recovery_budget) + WATCH_W'(1)) *
      (WATCH_W'(cfg_i.fll_timeout) + WATCH_W'(cfg_i.pll_timeout) + WATCH_W'(cfg_i.lock_dwell) +
       WATCH_W'(3)) + WATCH_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_prev_q             <= '0;
      verify_samples_q       <= '0;
      fll_updates_q          <= '0;
      pll_unlocked_updates_q <= '0;
      pll_locked_seen_q      <= 1'b0;
      cycle_updates_q        <= '0;
    end else begin
      cfg_prev_q <= cfg_i;

      if (state_q != SEQ_VERIFY || verify_restart || cfg_changed) begin
        verify_samples_q <= '0;
      end else begin
        verify_samples_q <= verify_samples_q + WATCH_W'(loop_strobe_i);
      end

      if (state_q != SEQ_FLL || cfg_changed) begin
        fll_updates_q <= '0;
      end else begin
        fll_updates_q <= fll_updates_q + WATCH_W'(update_strobe_i);
      end

      if (state_q != SEQ_PLL || cfg_changed) begin
        pll_unlocked_updates_q <= '0;
        pll_locked_seen_q      <= 1'b0;
      end else begin
        pll_locked_seen_q <= pll_locked_seen_q || pll_locked_i;
        if (!pll_locked_seen_q && !pll_locked_i) begin
          pll_unlocked_updates_q <= pll_unlocked_updates_q + WATCH_W'(update_strobe_i);
        end
      end

      if (!(state_q == SEQ_FLL || state_q == SEQ_PLL) || dwell_held || cfg_changed) begin
        cycle_updates_q <= '0;
      end else if (!(state_q == SEQ_PLL && pll_locked_i && !handover_done_i)) begin
        cycle_updates_q <= cycle_updates_q + WATCH_W'(update_strobe_i);
      end
    end
  end

  // Every state is bounded, and FLL and PLL cannot alternate forever
  `MBT_ASSERT(verify_bounded_a, verify_samples_q <= verify_bound, clk_i, rst_ni)
  `MBT_ASSERT(fll_bounded_a, fll_updates_q <= WATCH_W'(cfg_i.fll_timeout) + WATCH_W'(1), clk_i,
              rst_ni)
  `MBT_ASSERT(pll_bounded_a, pll_unlocked_updates_q <= WATCH_W'(cfg_i.pll_timeout) + WATCH_W'(1),
              clk_i, rst_ni)
  `MBT_ASSERT(fll_pll_cycle_bounded_a, cycle_updates_q <= cycle_bound, clk_i, rst_ni)
`endif

  `MBT_COVER(pll_return_c, returned, clk_i, rst_ni)
  `MBT_COVER(budget_exhausted_c, state_q == SEQ_FLL && exhausted, clk_i, rst_ni)
  `MBT_COVER(holdover_recovered_c, state_q == SEQ_HOLDOVER && state_d == SEQ_FLL, clk_i, rst_ni)
  `MBT_COVER(reacquire_gave_up_c, state_q == SEQ_REACQUIRE && state_d == SEQ_SEARCH, clk_i, rst_ni)

endmodule
