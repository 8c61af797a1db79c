// Lock detector on the running average of the normalized in-phase component
module mbt_lock_detect (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               update_i,
    input  logic signed [15:0] cos_i,
    input  logic        [ 3:0] avg_shift_i,
    input  logic signed [15:0] lock_thresh_i,
    input  logic signed [15:0] unlock_thresh_i,
    output logic signed [15:0] metric_o,
    output logic               locked_o
);

  `include "mbt_assert.svh"

  // Average in Q2.22, so the difference below cannot overflow 24 bits
  logic signed [23:0] average_q;
  logic        [23:0] difference_q;
  logic               shift_q;
  logic signed [23:0] step_q;
  logic               add_q;
  logic               compare_q;

  assign metric_o = 16'(average_q >>> 7);

  // Prefix adds, because a 24-bit ripple add with the clear behind it misses
  // the clock. The shifter has a clock of its own after the difference.
  logic [23:0] difference;
  logic [23:0] average_sum;
  logic        unused_carry_0;
  logic        unused_carry_1;

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_difference (
      .a_i    ({cos_i[15], cos_i, 7'd0}),
      .b_i    (~average_q),
      .carry_i(1'b1),
      .sum_o  (difference),
      .carry_o(unused_carry_0)
  );

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_average (
      .a_i    (average_q),
      .b_i    (step_q),
      .carry_i(1'b0),
      .sum_o  (average_sum),
      .carry_o(unused_carry_1)
  );

  // One update takes four clocks: the difference, the shifted step, the add,
  // and the threshold compare on the new metric. Updates are far apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q    <= '0;
      difference_q <= '0;
      shift_q      <= 1'b0;
      step_q       <= '0;
      add_q        <= 1'b0;
      compare_q    <= 1'b0;
      locked_o     <= 1'b0;
    end else if (clear_i) begin
      average_q <= '0;
      shift_q   <= 1'b0;
      add_q     <= 1'b0;
      compare_q <= 1'b0;
      locked_o  <= 1'b0;
    end else begin
      shift_q   <= update_i;
      add_q     <= shift_q;
      compare_q <= add_q;
      if (update_i) begin
        difference_q <= difference;
      end
      if (shift_q) begin
        step_q <= $signed(difference_q) >>> avg_shift_i;
      end
      if (add_q) begin
        average_q <= $signed(average_sum);
      end
      if (compare_q) begin
        if (!locked_o && metric_o >= lock_thresh_i) begin
          locked_o <= 1'b1;
        end else if (locked_o && metric_o < unlock_thresh_i) begin
          locked_o <= 1'b0;
        end
      end
    end
  end

  `MBT_ASSERT(update_spacing_a, update_i |-> !shift_q && !add_q && !compare_q, clk_i, rst_ni)
  `MBT_ASSERT(average_bounded_a, average_q < 24'sd4194304 && average_q >= -24'sd4194304, clk_i,
              rst_ni)

endmodule
