// FLL filter: one zero and a double integrator
//
// The two integrators are the loop frequency and rate held by mbt_pll_filter,
// so this module only forms the FLL's increments to them. It also keeps the
// running average of the frequency error that decides FLL convergence.
module mbt_fll_filter
  import mbt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               apply_i,
    input  logic signed [23:0] freq_i,
    input  loop_coef_t         fll_c1_i,
    input  loop_coef_t         fll_c2_i,
    input  logic               clear_i,
    input  logic               average_i,
    input  logic        [ 3:0] avg_shift_i,
    input  logic        [15:0] conv_thresh_i,
    input  logic        [15:0] conv_dwell_i,
    output logic               done_o,
    output logic signed [71:0] freq_step_o,
    output logic signed [71:0] rate_step_o,
    output logic               converged_o
);

  `include "mbt_assert.svh"

  localparam int unsigned MANT_W = 26;

  logic signed [32:0] error;
  logic               rate_done;

  assign error = apply_i ? 33'(freq_i) : '0;

  logic signed [71:0] unused_product_1;
  logic signed [71:0] unused_product_2;

  // Increments to the frequency and rate integrators
  mbt_scale_mult u_freq_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (33'(fll_c1_i[31:32-MANT_W])),
      .b_i      (error),
      .shift_i  (7'sd16 - $signed({1'b0, fll_c1_i[5:0]})),
      .done_o   (done_o),
      .product_o(unused_product_1),
      .result_o (freq_step_o)
  );

  mbt_scale_mult u_rate_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (33'(fll_c2_i[31:32-MANT_W])),
      .b_i      (error),
      .shift_i  (7'sd16 - $signed({1'b0, fll_c2_i[5:0]})),
      .done_o   (rate_done),
      .product_o(unused_product_2),
      .result_o (rate_step_o)
  );

  // Convergence average and dwell
  // One update takes four clocks: the difference, the shifted step, the add,
  // and the test |A| < 8 x conv_thresh as two sign tests on the new average.
  logic signed [23:0] average_q;
  logic               loaded_q;
  logic signed [23:0] sample_q;
  logic        [23:0] difference_q;
  logic               shift_q;
  logic signed [23:0] step_q;
  logic               add_q;
  logic               test_q;
  logic        [15:0] dwell_q;
  logic signed [23:0] sample;
  logic signed [24:0] bound;
  logic        [23:0] difference;
  logic        [23:0] average_sum;
  logic        [24:0] above_low;
  logic        [24:0] below_high;
  logic               within_bound;
  logic               unused_carry_0;
  logic               unused_carry_1;
  logic               unused_carry_2;
  logic               unused_carry_3;

  assign sample = 24'(freq_i >>> 1);
  assign bound  = 25'({conv_thresh_i, 3'd0});

  // Prefix adds, because a 24-bit ripple add followed by the sign test misses
  // the clock. The shifter has a clock of its own after the difference.
  mbt_prefix_add #(
      .WIDTH(24)
  ) u_difference (
      .a_i    (sample),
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

  // |A| < bound as A + bound > 0 and A - bound < 0
  mbt_prefix_add #(
      .WIDTH(25)
  ) u_above_low (
      .a_i    (25'(average_q)),
      .b_i    (bound),
      .carry_i(1'b0),
      .sum_o  (above_low),
      .carry_o(unused_carry_2)
  );

  mbt_prefix_add #(
      .WIDTH(25)
  ) u_below_high (
      .a_i    (25'(average_q)),
      .b_i    (~bound),
      .carry_i(1'b1),
      .sum_o  (below_high),
      .carry_o(unused_carry_3)
  );

  assign within_bound = !above_low[24] && (|above_low) && below_high[24];

  logic unused_low_bits;
  assign unused_low_bits = ^below_high[23:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q    <= '0;
      loaded_q     <= 1'b0;
      sample_q     <= '0;
      difference_q <= '0;
      shift_q      <= 1'b0;
      step_q       <= '0;
      add_q        <= 1'b0;
      test_q       <= 1'b0;
      dwell_q      <= '0;
    end else if (clear_i) begin
      average_q <= '0;
      loaded_q  <= 1'b0;
      shift_q   <= 1'b0;
      add_q     <= 1'b0;
      test_q    <= 1'b0;
      dwell_q   <= '0;
    end else begin
      shift_q <= average_i;
      add_q   <= shift_q;
      test_q  <= add_q;
      if (average_i) begin
        sample_q     <= sample;
        difference_q <= difference;
      end
      if (shift_q) begin
        step_q <= $signed(difference_q) >>> avg_shift_i;
      end
      if (add_q) begin
        average_q <= loaded_q ? $signed(average_sum) : sample_q;
        loaded_q  <= 1'b1;
      end
      if (test_q) begin
        if (within_bound) begin
          dwell_q <= (dwell_q == 16'hffff) ? dwell_q : dwell_q + 16'd1;
        end else begin
          dwell_q <= '0;
        end
      end
    end
  end

  assign converged_o = dwell_q >= conv_dwell_i;

  `MBT_ASSERT(multipliers_aligned_a, done_o == rate_done, clk_i, rst_ni)
  `MBT_ASSERT(average_spacing_a, average_i |-> !shift_q && !add_q && !test_q, clk_i, rst_ni)

endmodule
