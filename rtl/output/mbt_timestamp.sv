// Time of day from the PPS input. A seconds counter and a 30-bit clock count
// follow accepted PPS edges; an edge is accepted when it falls inside a window
// around the expected count, and when the window closes without one the second
// ends by flywheel at the last measured period. Both counters are split into
// chunks that carry through precomputed flags, and the window bounds are worked
// out in a short pipeline after every accepted edge, long before they are used.
module mbt_timestamp
  import mbt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pps_i,
    input  logic       [  TICKS_W-1:0] period_i,
    input  logic       [  TICKS_W-1:0] window_i,
    input  logic                       rearm_i,
    input  logic                       seconds_load_i,
    input  logic       [SECONDS_W-1:0] seconds_i,
    output timestamp_t                 time_o,
    output logic                       pps_accept_o,
    output logic                       pps_reject_o,
    output logic                       pps_missing_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TickChunk = TICKS_W / 2;
  localparam int unsigned SecondsChunk = SECONDS_W / 2;

  // Expected period is kept as E - 1, the ticks of an edge exactly on time.
  // Limits 64 and 671,088,640 keep ticks below 2^30 with the widest window.
  localparam logic [TICKS_W-1:0] LastMin = TICKS_W'(63);
  localparam logic [TICKS_W-1:0] LastMax = TICKS_W'(671_088_639);
  localparam logic [TICKS_W-1:0] LastReset = TICKS_W'(599_999_999);
  localparam logic [TICKS_W-1:0] LastResetM1 = LastReset - 1'b1;

  typedef logic [TICKS_W-1:0] ticks_t;

  // Edge and window decision
  logic pps_q;
  logic armed_q;
  logic from_pps_q;
  logic window_open_q;
  logic window_last_q;
  logic free_running_q;
  logic edge_seen;
  logic accept;
  logic flywheel;
  logic second_start;
  logic hit_open;
  logic hit_last;

  // Counters
  logic [TickChunk-1:0] tick_lo_q;
  logic [TickChunk-1:0] tick_hi_q;
  logic tick_lo_full_q;
  logic [SecondsChunk-1:0] sec_lo_q;
  logic [SecondsChunk-1:0] sec_hi_q;
  logic sec_lo_full_q;
  ticks_t ticks;
  logic pending_q;
  logic [SECONDS_W-1:0] pending_seconds_q;
  logic pending_lo_full_q;

  // Period, window and bounds
  ticks_t last_q;
  ticks_t window_q;
  ticks_t nominal_clamped;
  logic [TickChunk-1:0] nominal_lo_q;
  logic [TickChunk-1:0] nominal_hi_q;
  logic nominal_borrow_q;
  ticks_t nominal_last_q;
  ticks_t measured_last;
  logic [TickChunk-1:0] last_m1_lo_q;
  logic last_m1_borrow_q;
  ticks_t last_m1_q;
  ticks_t half;
  logic window_gt_lo_q;
  logic window_gt_hi_q;
  logic window_eq_hi_q;
  ticks_t weff_q;
  logic weff_lo_full_q;
  logic [TickChunk-1:0] open_lo_q;
  logic open_borrow_q;
  logic [TickChunk-1:0] close_lo_q;
  logic close_carry_q;
  ticks_t open_m1_q;
  ticks_t close_m1_q;

  assign ticks = {tick_hi_q, tick_lo_q};

  // Decision. The previous sample resets high, so an input that is already
  // high at the reset release makes no edge until it has been low.
  assign edge_seen = pps_i && !pps_q;
  assign accept = edge_seen && (armed_q || window_open_q);
  assign flywheel = window_last_q && !accept;
  assign second_start = accept || flywheel;
  assign hit_open = (ticks == open_m1_q);
  assign hit_last = (ticks == close_m1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_q          <= 1'b1;
      armed_q        <= 1'b1;
      from_pps_q     <= 1'b0;
      window_open_q  <= 1'b0;
      window_last_q  <= 1'b0;
      free_running_q <= 1'b1;
      pps_accept_o   <= 1'b0;
      pps_reject_o   <= 1'b0;
      pps_missing_o  <= 1'b0;
    end else begin
      pps_q         <= pps_i;
      armed_q       <= rearm_i || (armed_q && !accept);
      window_open_q <= !second_start && (window_open_q || hit_open);
      window_last_q <= !second_start && hit_last;
      if (accept) begin
        from_pps_q     <= 1'b1;
        free_running_q <= 1'b0;
      end else if (flywheel) begin
        from_pps_q     <= 1'b0;
        free_running_q <= 1'b1;
      end
      pps_accept_o  <= accept;
      pps_reject_o  <= edge_seen && !accept;
      pps_missing_o <= flywheel;
    end
  end

  // Ticks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_lo_q      <= '0;
      tick_hi_q      <= '0;
      tick_lo_full_q <= 1'b0;
    end else if (accept) begin
      tick_lo_q      <= '0;
      tick_hi_q      <= '0;
      tick_lo_full_q <= 1'b0;
    end else if (flywheel) begin
      tick_lo_q      <= weff_q[TickChunk-1:0];
      tick_hi_q      <= weff_q[TICKS_W-1:TickChunk];
      tick_lo_full_q <= weff_lo_full_q;
    end else begin
      tick_lo_q      <= tick_lo_q + 1'b1;
      tick_hi_q      <= tick_hi_q + TickChunk'(tick_lo_full_q);
      tick_lo_full_q <= (tick_lo_q == {{(TickChunk - 1) {1'b1}}, 1'b0});
    end
  end

  // Seconds and host load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_lo_q      <= '0;
      sec_hi_q      <= '0;
      sec_lo_full_q <= 1'b0;
    end else if (accept && pending_q) begin
      sec_lo_q      <= pending_seconds_q[SecondsChunk-1:0];
      sec_hi_q      <= pending_seconds_q[SECONDS_W-1:SecondsChunk];
      sec_lo_full_q <= pending_lo_full_q;
    end else if (second_start) begin
      sec_lo_q      <= sec_lo_q + 1'b1;
      sec_hi_q      <= sec_hi_q + SecondsChunk'(sec_lo_full_q);
      sec_lo_full_q <= (sec_lo_q == {{(SecondsChunk - 1) {1'b1}}, 1'b0});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= 1'b0;
      pending_seconds_q <= '0;
      pending_lo_full_q <= 1'b0;
    end else if (seconds_load_i) begin
      pending_q         <= 1'b1;
      pending_seconds_q <= seconds_i;
      pending_lo_full_q <= &seconds_i[SecondsChunk-1:0];
    end else if (accept) begin
      pending_q <= 1'b0;
    end
  end

  // Nominal period, limited, minus one
  always_comb begin
    nominal_clamped = period_i;
    if (period_i[TICKS_W-1:6] == '0) begin
      nominal_clamped = LastMin + 1'b1;
    end else if (period_i[29] && (period_i[28] || (period_i[27] && |period_i[26:0]))) begin
      nominal_clamped = LastMax + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_lo_q     <= LastReset[TickChunk-1:0];
      nominal_borrow_q <= 1'b0;
      nominal_hi_q     <= LastReset[TICKS_W-1:TickChunk];
      nominal_last_q   <= LastReset;
    end else begin
      {nominal_borrow_q, nominal_lo_q} <= {1'b0, nominal_clamped[TickChunk-1:0]} - 1'b1;
      nominal_hi_q <= nominal_clamped[TICKS_W-1:TickChunk];
      nominal_last_q <= {nominal_hi_q - TickChunk'(nominal_borrow_q), nominal_lo_q};
    end
  end

  // Measured period, limited
  always_comb begin
    measured_last = ticks;
    if (ticks[TICKS_W-1:6] == '0 && ticks[5:0] != 6'h3f) begin
      measured_last = LastMin;
    end else if (ticks[29] && (ticks[28] || ticks[27])) begin
      measured_last = LastMax;
    end
  end

  // Period and window in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= LastReset;
      window_q <= '0;
    end else if (accept) begin
      window_q <= window_i;
      if (armed_q) begin
        last_q <= nominal_last_q;
      end else if (from_pps_q) begin
        last_q <= measured_last;
      end
    end
  end

  // Window bounds. The pipeline settles seven clocks after an accepted edge,
  // and the earliest bound it feeds is 31 ticks into the second.
  assign half = last_m1_q >> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_m1_lo_q     <= LastResetM1[TickChunk-1:0];
      last_m1_borrow_q <= 1'b0;
      last_m1_q        <= LastResetM1;
      window_gt_lo_q   <= 1'b0;
      window_gt_hi_q   <= 1'b0;
      window_eq_hi_q   <= 1'b0;
      weff_q           <= '0;
      weff_lo_full_q   <= 1'b0;
      open_lo_q        <= LastResetM1[TickChunk-1:0];
      open_borrow_q    <= 1'b0;
      close_lo_q       <= LastResetM1[TickChunk-1:0];
      close_carry_q    <= 1'b0;
      open_m1_q        <= LastResetM1;
      close_m1_q       <= LastResetM1;
    end else begin
      {last_m1_borrow_q, last_m1_lo_q} <= {1'b0, last_q[TickChunk-1:0]} - 1'b1;
      last_m1_q <= {last_q[TICKS_W-1:TickChunk] - TickChunk'(last_m1_borrow_q), last_m1_lo_q};

      window_gt_lo_q <= window_q[TickChunk-1:0] > half[TickChunk-1:0];
      window_gt_hi_q <= window_q[TICKS_W-1:TickChunk] > half[TICKS_W-1:TickChunk];
      window_eq_hi_q <= window_q[TICKS_W-1:TickChunk] == half[TICKS_W-1:TickChunk];
      weff_q <= (window_gt_hi_q || (window_eq_hi_q && window_gt_lo_q)) ? half : window_q;
      weff_lo_full_q <= &weff_q[TickChunk-1:0];

      {open_borrow_q, open_lo_q} <= {1'b0, last_m1_q[TickChunk-1:0]}
          - {1'b0, weff_q[TickChunk-1:0]};
      {close_carry_q, close_lo_q} <= {1'b0, last_m1_q[TickChunk-1:0]}
          + {1'b0, weff_q[TickChunk-1:0]};
      open_m1_q <= {
        last_m1_q[TICKS_W-1:TickChunk] - weff_q[TICKS_W-1:TickChunk] - TickChunk'(open_borrow_q),
        open_lo_q
      };
      close_m1_q <= {
        last_m1_q[TICKS_W-1:TickChunk] + weff_q[TICKS_W-1:TickChunk] + TickChunk'(close_carry_q),
        close_lo_q
      };
    end
  end

  assign time_o = '{seconds: {sec_hi_q, sec_lo_q}, ticks: ticks, free_running: free_running_q};

  // Checks
  `MBT_ASSERT(ticks_range_a, ticks != '1, clk_i, rst_ni)
  `MBT_ASSERT(last_in_window_a, window_last_q |-> window_open_q, clk_i, rst_ni)
  `MBT_ASSERT(half_bound_a, flywheel |-> weff_q <= half, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(time_known_a, time_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic pps_low_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_low_seen_q <= 1'b0;
    end else if (!pps_i) begin
      pps_low_seen_q <= 1'b1;
    end
  end

  `MBT_ASSERT(edge_after_low_a, edge_seen |-> pps_low_seen_q, clk_i, rst_ni)

  logic [TICKS_W:0] rule_lo;
  logic [TICKS_W:0] rule_hi;
  assign rule_lo = {1'b0, last_q} - {1'b0, weff_q};
  assign rule_hi = {1'b0, last_q} + {1'b0, weff_q};

  `MBT_ASSERT(window_rule_a,
              accept && !armed_q |-> {1'b0, ticks} >= rule_lo && {1'b0, ticks} <= rule_hi, clk_i,
              rst_ni)
  `MBT_ASSERT(flywheel_point_a, flywheel |-> {1'b0, ticks} == rule_hi, clk_i, rst_ni)
  `MBT_ASSERT(time_monotonic_a, !$past(rst_ni) || $past(second_start) || (ticks == $past(ticks)
              + 1'b1 && time_o.seconds == $past(time_o.seconds)), clk_i, rst_ni)
  `MBT_ASSERT(second_step_a, $past(rst_ni && second_start && !(accept && pending_q))
                             |-> time_o.seconds == $past(time_o.seconds) + 1'b1, clk_i, rst_ni)
  `MBT_ASSERT(late_edge_rejected_a, $past(flywheel) && edge_seen && !armed_q |-> !accept, clk_i,
              rst_ni)
`endif

endmodule
