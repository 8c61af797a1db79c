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

  localparam int unsigned SPLIT = 9;
  localparam int unsigned PART_W = ADC_W + SPLIT + 1;
  localparam int unsigned PRODUCT_W = ADC_W + SINE_W;
  localparam int unsigned DROP = PRODUCT_W - MIX_W - 1;

  // Two partial products per output, split at bit 9 of the sine
  logic signed [PART_W-1:0] i_hi_q;
  logic signed [PART_W-1:0] i_lo_q;
  logic signed [PART_W-1:0] q_hi_q;
  logic signed [PART_W-1:0] q_lo_q;
  logic                     valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      i_hi_q  <= '0;
      i_lo_q  <= '0;
      q_hi_q  <= '0;
      q_lo_q  <= '0;
    end else begin
      valid_q <= valid_i;
      i_hi_q  <= sample_i_i * $signed(cos_i[SINE_W-1:SPLIT]);
      i_lo_q  <= sample_i_i * $signed({1'b0, cos_i[SPLIT-1:0]});
      q_hi_q  <= sample_q_i * $signed(nsin_i[SINE_W-1:SPLIT]);
      q_lo_q  <= sample_q_i * $signed({1'b0, nsin_i[SPLIT-1:0]});
    end
  end

  // Low SPLIT bits pass straight through, so the adder is only PART_W wide
  localparam int unsigned UPPER_W = PRODUCT_W - SPLIT;

  logic signed [  UPPER_W-1:0] i_upper;
  logic signed [  UPPER_W-1:0] q_upper;
  logic signed [PRODUCT_W-1:0] i_product_q;
  logic signed [PRODUCT_W-1:0] q_product_q;
  logic                        product_valid_q;

  assign i_upper = UPPER_W'(i_hi_q + (i_lo_q >>> SPLIT));
  assign q_upper = UPPER_W'(q_hi_q + (q_lo_q >>> SPLIT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      i_product_q     <= '0;
      q_product_q     <= '0;
    end else begin
      product_valid_q <= valid_q;
      i_product_q     <= {i_upper, i_lo_q[SPLIT-1:0]};
      q_product_q     <= {q_upper, q_lo_q[SPLIT-1:0]};
    end
  end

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
      .data_i (i_product_q),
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
      .data_i (q_product_q),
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
  assign overflow = i_product_q > TOP || i_product_q < BOTTOM
      || q_product_q > TOP || q_product_q < BOTTOM;

  `MBT_ASSERT(sat_flagged_a, product_valid_q && overflow |-> ##2 sat_o, clk_i, rst_ni)
`endif

endmodule
