// Cubic Lagrange Farrow interpolator on four samples
//
// The coefficients, scaled by 6, come from integer adds of the four samples
// in the two clocks after each load, ahead of any start. Horner's rule in mu
// then takes three passes through one multiplier per component, and a fourth
// pass multiplies by round(2^18 / 6) before the result is rounded to 16 bits.
// Each pass takes three clocks: the carry-save product, the low 16 bits, and
// the high bits added to the next coefficient.
module mbt_tlm_farrow
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic                 start_i,
    input  logic          [15:0] mu_i,
    input  tlm_cplx_t     [ 3:0] samples_i,  // x[n-3] at index 3 to x[n] at index 0
    output logic                 valid_o,
    output tlm_cplx_t            data_o,
    output logic                 sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TERM_W = 22;
  localparam int unsigned PART_W = 19;
  localparam int unsigned MU_W = 16;
  localparam int unsigned PRODUCT_W = TERM_W + MU_W;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = PRODUCT_W - LOW_W;
  localparam logic [MU_W-1:0] SIXTH = 16'd43691;
  localparam int unsigned PASSES = 4;
  localparam int unsigned CLOCKS = 3 * PASSES;

  // Pass control
  logic [CLOCKS-1:0] stage_q;
  logic [  MU_W-1:0] factor_q;
  logic              combine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q   <= '0;
      combine_q <= 1'b0;
    end else begin
      stage_q   <= {stage_q[CLOCKS-2:0], start_i};
      combine_q <= load_i;
    end
  end

  // Multiplier factor, mu for the Horner passes and then the sixth. Both are
  // loaded a clock ahead, so the multiplier reads a register and no select.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      factor_q <= mu_i;
    end else if (stage_q[CLOCKS-4]) begin
      factor_q <= SIXTH;
    end
  end

  logic multiply;
  logic low_step;
  logic high_step;

  always_comb begin
    multiply  = 1'b0;
    low_step  = 1'b0;
    high_step = 1'b0;
    for (int p = 0; p < PASSES; p++) begin
      multiply  |= stage_q[3*p];
      low_step  |= stage_q[3*p+1];
      high_step |= stage_q[3*p+2];
    end
  end

  // Both components
  logic [1:0]            round_valid;
  tlm_data_t [1:0]       round_data;
  logic [1:0]            round_sat;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic signed [PART_W-1:0] x3;
    logic signed [PART_W-1:0] x2;
    logic signed [PART_W-1:0] x1;
    logic signed [PART_W-1:0] x0;

    if (lane == 0) begin : g_re
      assign x3 = PART_W'(samples_i[3].re);
      assign x2 = PART_W'(samples_i[2].re);
      assign x1 = PART_W'(samples_i[1].re);
      assign x0 = PART_W'(samples_i[0].re);
    end else begin : g_im
      assign x3 = PART_W'(samples_i[3].im);
      assign x2 = PART_W'(samples_i[2].im);
      assign x1 = PART_W'(samples_i[1].im);
      assign x0 = PART_W'(samples_i[0].im);
    end

    // Partial sums of three terms, then one add per coefficient
    logic signed [PART_W-1:0] c3_left_q;
    logic signed [PART_W-1:0] c3_right_q;
    logic signed [PART_W-1:0] c2_third_q;
    logic signed [PART_W-1:0] c1_left_q;
    logic signed [PART_W-1:0] c1_right_q;
    logic signed [PART_W-1:0] c0_half_q;

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        c3_left_q  <= x0 - x3 + x2;
        c3_right_q <= 2 * x2 - 3 * x1;
        c2_third_q <= x3 + x1 - 2 * x2;
        c1_left_q  <= 3 * x1 - x3;
        c1_right_q <= 3 * x2 + x0;
        c0_half_q  <= 3 * x2;
      end
    end

    // Coefficients times 6
    logic signed [TERM_W-1:0] c3_q;
    logic signed [TERM_W-1:0] c2_q;
    logic signed [TERM_W-1:0] c1_q;
    logic signed [TERM_W-1:0] c0_q;

    always_ff @(posedge clk_i) begin
      if (combine_q) begin
        c3_q <= TERM_W'(c3_left_q) + TERM_W'(c3_right_q);
        c2_q <= TERM_W'(c2_third_q) + 2 * TERM_W'(c2_third_q);
        c1_q <= 2 * TERM_W'(c1_left_q) - TERM_W'(c1_right_q);
        c0_q <= 2 * TERM_W'(c0_half_q);
      end
    end

    // Multiplier operands
    // The operand register takes c3 at the start, which is safe because no
    // combine runs in that clock, and each Horner term as it is formed.
    logic signed [   TERM_W-1:0] operand_q;
    logic        [PRODUCT_W-1:0] product_sum;
    logic        [PRODUCT_W-1:0] product_carry;

    mbt_carry_save_mult #(
        .A_W     (TERM_W),
        .B_W     (MU_W),
        .B_SIGNED(1'b0)
    ) u_mult (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(multiply),
        .a_i     (operand_q),
        .b_i     (factor_q),
        .sum_o   (product_sum),
        .carry_o (product_carry)
    );

    // Low bits, then the high bits plus the next coefficient
    logic [ LOW_W-1:0] low;
    logic              low_carry;
    logic [ LOW_W-1:0] low_q;
    logic              low_carry_q;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:0] high_carry_q;
    logic [HIGH_W-1:0] addend_q;

    mbt_prefix_add #(
        .WIDTH(LOW_W)
    ) u_low_add (
        .a_i    (product_sum[LOW_W-1:0]),
        .b_i    (product_carry[LOW_W-1:0]),
        .carry_i(1'b0),
        .sum_o  (low),
        .carry_o(low_carry)
    );

    always_ff @(posedge clk_i) begin
      if (low_step) begin
        low_q        <= low;
        low_carry_q  <= low_carry;
        high_sum_q   <= product_sum[PRODUCT_W-1:LOW_W];
        high_carry_q <= product_carry[PRODUCT_W-1:LOW_W];
        addend_q     <= stage_q[1] ? c2_q : stage_q[4] ? c1_q : stage_q[7] ? c0_q : '0;
      end
    end

    logic [HIGH_W-1:0] high_two_sum;
    logic [HIGH_W-1:0] high_two_carry;
    logic [HIGH_W-1:0] high;
    logic              unused_high_carry;

    mbt_carry_save_tree #(
        .ROWS (3),
        .WIDTH(HIGH_W)
    ) u_high_tree (
        .rows_i ({high_sum_q, high_carry_q, addend_q}),
        .sum_o  (high_two_sum),
        .carry_o(high_two_carry)
    );

    mbt_prefix_add #(
        .WIDTH(HIGH_W)
    ) u_high_add (
        .a_i    (high_two_sum),
        .b_i    (high_two_carry),
        .carry_i(low_carry_q),
        .sum_o  (high),
        .carry_o(unused_high_carry)
    );

    logic signed [PRODUCT_W-1:0] scaled_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        operand_q <= c3_q;
      end else if (high_step) begin
        operand_q <= TERM_W'($signed(high));
      end
      if (stage_q[CLOCKS-1]) begin
        scaled_q <= {high, low_q};
      end
    end

    logic scaled_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scaled_valid_q <= 1'b0;
      end else begin
        scaled_valid_q <= stage_q[CLOCKS-1];
      end
    end

    mbt_round_sat #(
        .IN_W (PRODUCT_W),
        .OUT_W(TLM_W),
        .SHIFT(18)
    ) u_round (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(scaled_valid_q),
        .data_i (scaled_q),
        .valid_o(round_valid[lane]),
        .data_o (round_data[lane]),
        .sat_o  (round_sat[lane])
    );
  end

  assign valid_o    = round_valid[0];
  assign data_o.re  = round_data[0];
  assign data_o.im  = round_data[1];
  assign sat_o      = round_valid[0] && (round_sat[0] || round_sat[1]);

  `MBT_ASSERT(farrow_one_at_a_time_a, start_i |-> stage_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(farrow_load_while_idle_a, load_i |-> stage_q == '0 && !start_i, clk_i, rst_ni)
  `MBT_ASSERT(farrow_coefficients_ready_a, start_i |-> !combine_q, clk_i, rst_ni)
  `MBT_ASSERT(farrow_lanes_together_a, round_valid[0] == round_valid[1], clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(farrow_valid_known_a, valid_o, clk_i, rst_ni)

endmodule
