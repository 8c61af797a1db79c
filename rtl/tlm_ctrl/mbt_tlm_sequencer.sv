// Telemetry sequencer. ENABLE takes it from IDLE to PULL_IN, where the timing
// loop and the band-edge FLL pull in. A converged FLL with a settled timing
// loop starts the Costas loop in LOCK, and a lock confirmed after the handover
// takes it to TRACK. An FLL timeout moves the NCO to the next sweep step, a
// lost lock parks the loops in HOLD, and a band-edge alarm sends it back to
// PULL_IN.
// Every wait is counted in clocks, so every state but IDLE and TRACK has a
// bound that does not depend on the data path.
module mbt_tlm_sequencer
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         enable_i,
    input logic         restart_i,
    input tlm_seq_cfg_t cfg_i,
    input logic  [19:0] symbol_clocks_i,
    input logic  [19:0] be_clocks_i,

    input logic fll_converged_i,
    input logic carrier_locked_i,
    input logic lock_confirmed_i,
    input logic handover_done_i,
    input logic be_alarm_i,

    output tlm_state_e           state_o,
    output tlm_owner_e           owner_o,
    output tlm_loop_ctrl_t       ctrl_o,
    output tlm_event_t           event_o,
    output tlm_cause_e           cause_o,
    output logic                 settled_o,
    output logic           [8:0] sweep_index_o,
    output logic                 sweep_start_o,
    output logic                 frame_recentre_o,
    output logic                 lock_lost_o
);

  `include "mbt_assert.svh"

  localparam int unsigned WAIT_W = 16;
  localparam int unsigned PRESCALE_W = 20;
  localparam int unsigned CLOCK_W = 6;
  localparam int unsigned INDEX_W = 9;

  tlm_state_e state_q, state_d;
  tlm_cause_e cause_d, cause_q;
  tlm_owner_e owner;
  logic       transition;
  logic       lock_confirmed;

  logic [CLOCK_W-1:0] clocks_q;
  logic [PRESCALE_W-1:0] symbol_phase_q;
  logic [PRESCALE_W-1:0] be_phase_q;
  logic [WAIT_W-1:0] ticks_q;
  logic updated_q;
  logic symbol_tick;
  logic be_tick;

  logic [PRESCALE_W-1:0] settle_phase_q;
  logic [WAIT_W-1:0] settle_q;
  logic settle_tick;
  logic settled;

  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_last;

  logic clear_q;
  logic load_q;
  logic handover_q;
  logic sweep_start_q;
  logic recentre_q;
  logic lock_lost_q;
  tlm_event_t event_q;

  // -------------------------------------------------------------------------
  // Time base
  // -------------------------------------------------------------------------
  assign symbol_tick = symbol_phase_q + PRESCALE_W'(1) >= symbol_clocks_i;
  assign be_tick = be_phase_q + PRESCALE_W'(1) >= be_clocks_i;
  assign settle_tick = settle_phase_q + PRESCALE_W'(1) >= symbol_clocks_i;
  assign settled = settle_q >= cfg_i.timing_settle;
  assign index_last = {cfg_i.sweep_steps, 1'b0};

  // The detector clears its confirmation one clock after the handover pulse,
  // so the clock of the pulse is skipped
  assign lock_confirmed = carrier_locked_i && lock_confirmed_i && !handover_q;

  // -------------------------------------------------------------------------
  // Transitions
  // -------------------------------------------------------------------------
  always_comb begin
    state_d    = state_q;
    cause_d    = TLM_CAUSE_NONE;
    transition = 1'b0;
    if (!enable_i) begin
      if (state_q != TLM_IDLE) begin
        state_d    = TLM_IDLE;
        cause_d    = TLM_CAUSE_DISABLE;
        transition = 1'b1;
      end
    end else if (restart_i && state_q != TLM_IDLE) begin
      state_d    = TLM_PULL_IN;
      cause_d    = TLM_CAUSE_RESTART;
      transition = 1'b1;
    end else begin
      unique case (state_q)
        TLM_IDLE: begin
          if (clocks_q >= CLOCK_W'(TLM_NCO_SETTLE)) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_ENABLE;
            transition = 1'b1;
          end
        end
        TLM_PULL_IN: begin
          if (updated_q && fll_converged_i && settled) begin
            state_d    = TLM_LOCK;
            cause_d    = TLM_CAUSE_CONVERGED;
            transition = 1'b1;
          end else if (ticks_q >= cfg_i.fll_timeout) begin
            state_d    = TLM_SWEEP;
            cause_d    = TLM_CAUSE_FLL_TIMEOUT;
            transition = 1'b1;
          end
        end
        TLM_SWEEP: begin
          if (clocks_q >= CLOCK_W'(TLM_SWEEP_CLOCKS - 1)) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_STEP_DONE;
            transition = 1'b1;
          end
        end
        TLM_LOCK: begin
          if (be_alarm_i) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_BAND_EDGE;
            transition = 1'b1;
          end else if (lock_confirmed && handover_done_i) begin
            state_d    = TLM_TRACK;
            cause_d    = TLM_CAUSE_LOCKED;
            transition = 1'b1;
          end else if (ticks_q >= cfg_i.lock_timeout) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_LOCK_TIMEOUT;
            transition = 1'b1;
          end
        end
        TLM_TRACK: begin
          if (be_alarm_i) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_BAND_EDGE;
            transition = 1'b1;
          end else if (!carrier_locked_i) begin
            state_d    = TLM_HOLD;
            cause_d    = TLM_CAUSE_LOCK_LOST;
            transition = 1'b1;
          end
        end
        TLM_HOLD: begin
          if (carrier_locked_i) begin
            state_d    = TLM_LOCK;
            cause_d    = TLM_CAUSE_LOCKED;
            transition = 1'b1;
          end else if (ticks_q >= cfg_i.hold_timeout) begin
            state_d    = TLM_PULL_IN;
            cause_d    = TLM_CAUSE_HOLD_TIMEOUT;
            transition = 1'b1;
          end
        end
        default: begin
          state_d    = TLM_IDLE;
          cause_d    = TLM_CAUSE_DISABLE;
          transition = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TLM_IDLE;
      cause_q <= TLM_CAUSE_NONE;
    end else begin
      state_q <= state_d;
      if (transition) begin
        cause_q <= cause_d;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Wait counters, restarted at every state entry
  // -------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clocks_q       <= '0;
      symbol_phase_q <= '0;
      be_phase_q     <= '0;
      ticks_q        <= '0;
      updated_q      <= 1'b0;
    end else if (transition || (state_q == TLM_IDLE && !enable_i)) begin
      clocks_q       <= '0;
      symbol_phase_q <= '0;
      be_phase_q     <= '0;
      ticks_q        <= '0;
      updated_q      <= 1'b0;
    end else begin
      if (clocks_q != '1) begin
        clocks_q <= clocks_q + CLOCK_W'(1);
      end
      symbol_phase_q <= symbol_tick ? '0 : symbol_phase_q + PRESCALE_W'(1);
      be_phase_q     <= be_tick ? '0 : be_phase_q + PRESCALE_W'(1);
      if (state_q == TLM_PULL_IN && be_tick) begin
        updated_q <= 1'b1;
      end
      if (((state_q == TLM_PULL_IN && be_tick) || ((state_q == TLM_LOCK || state_q == TLM_HOLD)
          && symbol_tick)) && ticks_q != '1) begin
        ticks_q <= ticks_q + WAIT_W'(1);
      end
    end
  end

  // Symbols since the loops were cleared, for the settled timing loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_phase_q <= '0;
      settle_q       <= '0;
    end else if (state_q == TLM_IDLE || clear_q) begin
      settle_phase_q <= '0;
      settle_q       <= '0;
    end else begin
      settle_phase_q <= settle_tick ? '0 : settle_phase_q + PRESCALE_W'(1);
      if (settle_tick && settle_q != '1) begin
        settle_q <= settle_q + WAIT_W'(1);
      end
    end
  end

  // Sweep step in centre-out order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (transition && (cause_d == TLM_CAUSE_ENABLE || cause_d == TLM_CAUSE_RESTART ||
                                cause_d == TLM_CAUSE_HOLD_TIMEOUT)) begin
      index_q <= '0;
    end else if (transition && cause_d == TLM_CAUSE_FLL_TIMEOUT) begin
      index_q <= (index_q >= index_last) ? '0 : index_q + INDEX_W'(1);
    end
  end

  // -------------------------------------------------------------------------
  // Unit control
  // -------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q       <= 1'b0;
      load_q        <= 1'b0;
      handover_q    <= 1'b0;
      sweep_start_q <= 1'b0;
      recentre_q    <= 1'b0;
      lock_lost_q   <= 1'b0;
      event_q       <= '0;
    end else begin
      clear_q <= transition && state_d == TLM_PULL_IN &&
          (cause_d == TLM_CAUSE_ENABLE || cause_d == TLM_CAUSE_RESTART);
      load_q <= transition && state_d == TLM_PULL_IN;
      handover_q <= transition && state_q == TLM_PULL_IN && state_d == TLM_LOCK;
      sweep_start_q <= transition && state_d == TLM_SWEEP;
      recentre_q <= transition && cause_d == TLM_CAUSE_HOLD_TIMEOUT;
      lock_lost_q <= transition && cause_d == TLM_CAUSE_LOCK_LOST;
      event_q.valid <= transition;
      event_q.from <= state_q;
      event_q.to <= state_d;
      event_q.cause <= cause_d;
    end
  end

  always_comb begin
    unique case (state_q)
      TLM_IDLE: owner = TLM_OWNER_HOST;
      TLM_SWEEP: owner = TLM_OWNER_SWEEP;
      TLM_HOLD: owner = TLM_OWNER_NONE;
      default: owner = TLM_OWNER_LOOP;
    endcase
  end

  always_comb begin
    ctrl_o          = '0;
    ctrl_o.run      = state_q != TLM_IDLE;
    ctrl_o.fll      = state_q == TLM_PULL_IN || state_q == TLM_LOCK;
    ctrl_o.costas   = state_q == TLM_LOCK || state_q == TLM_TRACK;
    ctrl_o.hold     = state_q == TLM_HOLD;
    ctrl_o.handover = handover_q;
    ctrl_o.load     = load_q;
    ctrl_o.clear    = clear_q;
  end

  // The NCO values and the step go to the steering
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.nominal, cfg_i.nominal_rate, cfg_i.sweep_step};

  assign state_o          = state_q;
  assign owner_o          = owner;
  assign event_o          = event_q;
  assign cause_o          = cause_q;
  assign settled_o        = settled;
  assign sweep_index_o    = index_q;
  assign sweep_start_o    = sweep_start_q;
  assign frame_recentre_o = recentre_q;
  assign lock_lost_o      = lock_lost_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  `MBT_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)
  `MBT_ASSERT(state_legal_a, state_q <= TLM_HOLD, clk_i, rst_ni)
  `MBT_ASSERT(enable_to_idle_a, !enable_i |=> state_q == TLM_IDLE, clk_i, rst_ni)
  `MBT_ASSERT(restart_to_pull_in_a, enable_i && restart_i && state_q != TLM_IDLE |=>
              state_q == TLM_PULL_IN && ctrl_o.clear && ctrl_o.load, clk_i, rst_ni)
  `MBT_ASSERT(owner_per_state_a,
              (state_q == TLM_IDLE) == (owner == TLM_OWNER_HOST) &&
              (state_q == TLM_SWEEP) == (owner == TLM_OWNER_SWEEP) &&
              (state_q == TLM_HOLD) == (owner == TLM_OWNER_NONE) &&
              (state_q == TLM_PULL_IN || state_q == TLM_LOCK || state_q == TLM_TRACK) ==
              (owner == TLM_OWNER_LOOP), clk_i, rst_ni)
  `MBT_ASSERT(one_owner_a, $onehot({owner == TLM_OWNER_HOST, owner == TLM_OWNER_SWEEP,
                                     owner == TLM_OWNER_LOOP, owner == TLM_OWNER_NONE}), clk_i,
              rst_ni)
  `MBT_ASSERT(hold_frozen_a, ctrl_o.hold |-> !ctrl_o.fll && !ctrl_o.costas, clk_i, rst_ni)
  `MBT_ASSERT(load_enters_pull_in_a, ctrl_o.load |-> state_q == TLM_PULL_IN && $past(
              transition), clk_i, rst_ni)
  `MBT_ASSERT(no_track_on_handover_a, ctrl_o.handover |=> state_q != TLM_TRACK, clk_i, rst_ni)
  `MBT_ASSERT(track_needs_confirmed_a, $past(state_q) == TLM_LOCK && state_q == TLM_TRACK |->
              $past(carrier_locked_i && lock_confirmed_i), clk_i, rst_ni)
  `MBT_ASSERT(event_per_transition_a, transition |=> event_o.valid && event_o.to == state_q,
              clk_i, rst_ni)
  `MBT_ASSERT(sweep_start_on_entry_a, sweep_start_o |-> state_q == TLM_SWEEP && clocks_q == '0,
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Watch counters, apart from the wait counters above. They restart when the
  // settings change, because the bounds follow the settings.
  localparam int unsigned WATCH_W = 48;

  localparam int unsigned TIMING_W = 4 * WAIT_W + 2 * PRESCALE_W;

  logic [ WATCH_W-1:0] visit_q;
  logic [ WATCH_W-1:0] idle_settle_q;
  logic [TIMING_W-1:0] timing;
  logic [TIMING_W-1:0] timing_prev_q;
  logic [ WATCH_W-1:0] pull_in_bound;
  logic [ WATCH_W-1:0] lock_bound;
  logic [ WATCH_W-1:0] hold_bound;

  assign timing = {
    cfg_i.fll_timeout,
    cfg_i.lock_timeout,
    cfg_i.hold_timeout,
    cfg_i.timing_settle,
    symbol_clocks_i,
    be_clocks_i
  };
  assign pull_in_bound = (WATCH_W'(cfg_i.fll_timeout) + WATCH_W'(1)) * WATCH_W'(be_clocks_i) +
      WATCH_W'(1);
  assign lock_bound = (WATCH_W'(cfg_i.lock_timeout) + WATCH_W'(1)) * WATCH_W'(symbol_clocks_i) +
      WATCH_W'(1);
  assign hold_bound = (WATCH_W'(cfg_i.hold_timeout) + WATCH_W'(1)) * WATCH_W'(symbol_clocks_i) +
      WATCH_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q       <= '0;
      idle_settle_q <= '0;
      timing_prev_q <= '0;
    end else begin
      timing_prev_q <= timing;
      if (transition || timing != timing_prev_q) begin
        visit_q <= WATCH_W'(1);
      end else begin
        visit_q <= visit_q + WATCH_W'(1);
      end
      if (state_q == TLM_IDLE && enable_i) begin
        idle_settle_q <= idle_settle_q + WATCH_W'(1);
      end else begin
        idle_settle_q <= '0;
      end
    end
  end

  `MBT_ASSERT(idle_settle_bounded_a, idle_settle_q <= WATCH_W'(TLM_NCO_SETTLE + 1), clk_i, rst_ni)
  `MBT_ASSERT(pull_in_bounded_a, state_q == TLM_PULL_IN |-> visit_q <= pull_in_bound, clk_i,
              rst_ni)
  `MBT_ASSERT(sweep_bounded_a, state_q == TLM_SWEEP |-> visit_q <= WATCH_W'(TLM_SWEEP_CLOCKS),
              clk_i, rst_ni)
  `MBT_ASSERT(lock_bounded_a, state_q == TLM_LOCK |-> visit_q <= lock_bound, clk_i, rst_ni)
  `MBT_ASSERT(hold_bounded_a, state_q == TLM_HOLD |-> visit_q <= hold_bound, clk_i, rst_ni)
`endif

  `MBT_COVER(sweep_wrapped_c, transition && cause_d == TLM_CAUSE_FLL_TIMEOUT &&
             index_q >= index_last, clk_i, rst_ni)
  `MBT_COVER(false_lock_caught_c, state_q == TLM_TRACK && be_alarm_i, clk_i, rst_ni)
  `MBT_COVER(hold_relocked_c, state_q == TLM_HOLD && state_d == TLM_LOCK, clk_i, rst_ni)

endmodule
