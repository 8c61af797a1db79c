// Complex mixer for one channel: I = x cos, Q = x (-sin), rounded to 18 bits
module mbt_mixer
  import mbt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  adc_sample_t              sample_i_i,
    input  adc_sample_t              sample_q_i,
    input  logic signed [SINE_W-1:0] cos_i,
    input  logic signed [SINE_W-1:0] nsin_i,
    output logic                     valid_o,
    output logic signed [ MIX_W-1:0] i_o,
    output logic signed [ MIX_W-1:0] q_o,
    output logic                     sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned PRODUCT_W = ADC_W + SINE_W;
  localparam int unsigned DROP = PRODUCT_W - MIX_W - 1;
  localparam int unsigned KEEP_W = PRODUCT_W - DROP;

  // Products in carry-save form
  logic [PRODUCT_W-1:0] i_sum_q;
  logic [PRODUCT_W-1:0] i_carry_q;
  logic [PRODUCT_W-1:0] q_sum_q;
  logic [PRODUCT_W-1:0] q_carry_q;
  logic                 valid_q;

  mbt_carry_save_mult #(
      .A_W(SINE_W),
      .B_W(ADC_W)
  ) u_mult_i (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     (cos_i),
      .b_i     (sample_i_i),
      .sum_o   (i_sum_q),
      .carry_o (i_carry_q)
  );

  mbt_carry_save_mult #(
      .A_W(SINE_W),
      .B_W(ADC_W)
  ) u_mult_q (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     (nsin_i),
      .b_i     (sample_q_i),
      .sum_o   (q_sum_q),
      .carry_o (q_carry_q)
  );

  // Resolved products
  // The bits below the rounding point and the kept bits above it are added
  // separately, and the carry between them is added in front of the rounding.
  logic        [       DROP:0] i_low_q;
  logic        [       DROP:0] q_low_q;
  logic        [   KEEP_W-1:0] i_upper_q;
  logic        [   KEEP_W-1:0] q_upper_q;
  logic                        product_valid_q;
  logic signed [PRODUCT_W-1:0] i_product;
  logic signed [PRODUCT_W-1:0] q_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      product_valid_q <= 1'b0;
      i_low_q         <= '0;
      q_low_q         <= '0;
      i_upper_q       <= '0;
      q_upper_q       <= '0;
    end else begin
      valid_q         <= valid_i;
      product_valid_q <= valid_q;
      i_low_q         <= (DROP + 1)'(i_sum_q[DROP-1:0]) + (DROP + 1)'(i_carry_q[DROP-1:0]);
      q_low_q         <= (DROP + 1)'(q_sum_q[DROP-1:0]) + (DROP + 1)'(q_carry_q[DROP-1:0]);
      i_upper_q       <= i_sum_q[PRODUCT_W-1:DROP] + i_carry_q[PRODUCT_W-1:DROP];
      q_upper_q       <= q_sum_q[PRODUCT_W-1:DROP] + q_carry_q[PRODUCT_W-1:DROP];
    end
  end

  assign i_product = {i_upper_q + KEEP_W'(i_low_q[DROP]), i_low_q[DROP-1:0]};
  assign q_product = {q_upper_q + KEEP_W'(q_low_q[DROP]), q_low_q[DROP-1:0]};

  // Rounding
  logic i_valid;
  logic q_valid;
  logic i_sat;
  logic q_sat;

  mbt_round_sat #(
      .IN_W (PRODUCT_W),
      .OUT_W(MIX_W),
      .SHIFT(DROP)
  ) u_round_i (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(product_valid_q),
      .data_i (i_product),
      .valid_o(i_valid),
      .data_o (i_o),
      .sat_o  (i_sat)
  );

  mbt_round_sat #(
      .IN_W (PRODUCT_W),
      .OUT_W(MIX_W),
      .SHIFT(DROP)
  ) u_round_q (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(product_valid_q),
      .data_i (q_product),
      .valid_o(q_valid),
      .data_o (q_o),
      .sat_o  (q_sat)
  );

  assign valid_o = i_valid;
  assign sat_o   = i_sat | q_sat;

  `MBT_ASSERT(lanes_aligned_a, i_valid == q_valid, clk_i, rst_ni)
  `MBT_ASSERT(sample_copies_equal_a, valid_i |-> sample_i_i == sample_q_i, clk_i, rst_ni)
`ifndef SYNTHESIS
  // Out of range after rounding, computed without the rounder
  localparam logic signed [PRODUCT_W-1:0] TOP = PRODUCT_W'((2 ** (MIX_W - 1) - 1) * 2 ** DROP
                                                           + 2 ** (DROP - 1) - 1);
  localparam logic signed [PRODUCT_W-1:0] BOTTOM = -PRODUCT_W'(2 ** (MIX_W - 1) * 2 ** DROP);
  logic overflow;
  assign overflow = i_product > TOP || i_product < BOTTOM || q_product > TOP || q_product < BOTTOM;

  `MBT_ASSERT(sat_flagged_a, product_valid_q && overflow |-> ##2 sat_o, clk_i, rst_ni)
`endif

endmodule
