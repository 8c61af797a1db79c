// Band-edge FLL: loop increments, convergence test and band-edge alarm
//
// The receiver's FLL filter forms the frequency and rate increments of an
// update and runs the convergence average while the FLL steers alone. A
// second average of the same error watches the spectrum while the Costas
// loop steers, and a sustained error there raises the alarm.
module mbt_tlm_fll
  import mbt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  loop_coef_t         fll_c1_i,
    input  loop_coef_t         fll_c2_i,
    input  logic        [ 3:0] avg_shift_i,
    input  logic        [15:0] conv_thresh_i,
    input  logic        [15:0] conv_dwell_i,
    input  logic        [15:0] alarm_thresh_i,
    input  logic        [15:0] alarm_dwell_i,
    input  logic               start_i,
    input  logic               apply_i,
    input  logic               keep_rate_i,
    input  logic signed [23:0] error_i,
    input  logic               error_valid_i,
    input  logic               converge_run_i,
    input  logic               converge_clear_i,
    input  logic               alarm_run_i,
    input  logic               alarm_clear_i,
    output logic signed [71:0] freq_step_o,
    output logic signed [71:0] rate_step_o,
    output logic               converged_o,
    output logic               alarm_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SAMPLE_SHIFT = 1;

  // Increments and convergence
  logic               unused_done;
  logic signed [71:0] rate_step;
  logic               keep_rate_q;

  mbt_fll_filter u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .apply_i      (apply_i),
      .freq_i       (error_i),
      .fll_c1_i     (fll_c1_i),
      .fll_c2_i     (fll_c2_i),
      .clear_i      (converge_clear_i),
      .average_i    (error_valid_i && converge_run_i),
      .avg_shift_i  (avg_shift_i),
      .conv_thresh_i(conv_thresh_i),
      .conv_dwell_i (conv_dwell_i),
      .done_o       (unused_done),
      .freq_step_o  (freq_step_o),
      .rate_step_o  (rate_step),
      .converged_o  (converged_o)
  );

  // The second-order loop keeps no rate, so its handover takes only the
  // frequency term of the FLL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_rate_q <= 1'b0;
    end else if (start_i) begin
      keep_rate_q <= keep_rate_i;
    end
  end

  assign rate_step_o = keep_rate_q ? rate_step : '0;

  // Alarm average
  // Same four steps as the convergence average: the difference, the shifted
  // step, the add, and the test |B| > 8 x alarm_thresh on the new average.
  logic signed [23:0] sample;
  logic signed [23:0] sample_q;
  logic signed [23:0] average_q;
  logic               loaded_q;
  logic        [23:0] difference_q;
  logic signed [23:0] step_q;
  logic               shift_q;
  logic               add_q;
  logic               test_q;
  logic        [15:0] count_q;
  logic        [23:0] bound;
  logic        [23:0] difference;
  logic        [23:0] average_sum;
  logic        [23:0] above_high;
  logic        [23:0] below_low;
  logic               outside_bound;
  logic               unused_carry_0;
  logic               unused_carry_1;
  logic               unused_carry_2;
  logic               unused_carry_3;

  assign sample = error_i >>> SAMPLE_SHIFT;
  assign bound  = 24'({alarm_thresh_i, 3'd0});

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

  // |B| > bound as bound - B < 0 or B + bound < 0. The average stays within
  // 2^22 and the bound below 2^19, so neither sum overflows.
  mbt_prefix_add #(
      .WIDTH(24)
  ) u_above_high (
      .a_i    (bound),
      .b_i    (~average_q),
      .carry_i(1'b1),
      .sum_o  (above_high),
      .carry_o(unused_carry_2)
  );

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_below_low (
      .a_i    (average_q),
      .b_i    (bound),
      .carry_i(1'b0),
      .sum_o  (below_low),
      .carry_o(unused_carry_3)
  );

  assign outside_bound = above_high[23] || below_low[23];

  logic unused_low_bits;
  assign unused_low_bits = ^{above_high[22:0], below_low[22:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q     <= '0;
      average_q    <= '0;
      loaded_q     <= 1'b0;
      difference_q <= '0;
      step_q       <= '0;
      shift_q      <= 1'b0;
      add_q        <= 1'b0;
      test_q       <= 1'b0;
      count_q      <= '0;
    end else if (alarm_clear_i) begin
      average_q <= '0;
      loaded_q  <= 1'b0;
      shift_q   <= 1'b0;
      add_q     <= 1'b0;
      test_q    <= 1'b0;
      count_q   <= '0;
    end else begin
      shift_q <= error_valid_i && alarm_run_i;
      add_q   <= shift_q;
      test_q  <= add_q;
      if (error_valid_i && alarm_run_i) begin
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
        if (outside_bound) begin
          count_q <= (count_q == 16'hffff) ? count_q : count_q + 16'd1;
        end else begin
          count_q <= '0;
        end
      end
    end
  end

  assign alarm_o = count_q != '0 && count_q >= alarm_dwell_i;

  `MBT_ASSERT(alarm_spacing_a, (error_valid_i && alarm_run_i) |-> !shift_q && !add_q && !test_q,
              clk_i, rst_ni)
  `MBT_ASSERT(average_range_a, average_q < 24'sd4194304 && average_q >= -24'sd4194304, clk_i,
              rst_ni)
  `MBT_ASSERT(not_both_averages_a, !(converge_run_i && alarm_run_i), clk_i, rst_ni)
  `MBT_COVER(alarm_c, alarm_o, clk_i, rst_ni)

endmodule
