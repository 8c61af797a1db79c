// Signed multiplier whose register holds the product in carry-save form.
// The rows of b select shifted copies of a and the shared full-adder tree
// reduces them to two words, so no carry runs along the product in this clock. The
// two outputs add up to a * b modulo 2^PRODUCT_W, and the consumer resolves
// them in its next stage, usually split at a rounding point.
module mbt_carry_save_mult #(
    parameter  int unsigned A_W       = 18,
    parameter  int unsigned B_W       = 14,
    parameter  bit          B_SIGNED  = 1'b1,
    localparam int unsigned PRODUCT_W = A_W + B_W
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  logic signed [      A_W-1:0] a_i,
    input  logic        [      B_W-1:0] b_i,
    output logic        [PRODUCT_W-1:0] sum_o,
    output logic        [PRODUCT_W-1:0] carry_o
);

  `include "mbt_assert.svh"

  // One row per bit of b, plus a row for the +1 of the negated top row
  localparam int unsigned ROWS = B_W + 1;

  typedef logic [PRODUCT_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;

  rows_t rows;

  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      rows[j] = b_i[j] ? word_t'(PRODUCT_W'(a_i) << j) : '0;
    end
    rows[B_W] = '0;
    // The top bit of a signed b weighs -2^(B_W-1), so its row is negated
    if (B_SIGNED) begin
      rows[B_W-1] = b_i[B_W-1] ? ~word_t'(PRODUCT_W'(a_i) << (B_W - 1)) : '0;
      rows[B_W]   = word_t'(b_i[B_W-1]);
    end
  end

  word_t reduced_sum;
  word_t reduced_carry;

  mbt_carry_save_tree #(
      .ROWS (ROWS),
      .WIDTH(PRODUCT_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (reduced_sum),
      .carry_o(reduced_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_o   <= '0;
      carry_o <= '0;
    end else if (enable_i) begin
      sum_o   <= reduced_sum;
      carry_o <= reduced_carry;
    end
  end

`ifndef SYNTHESIS
  logic signed [PRODUCT_W-1:0] expected;
  logic signed [PRODUCT_W-1:0] expected_q;
  logic                        enable_q;

  assign expected = B_SIGNED ? PRODUCT_W'(a_i * $signed(
      b_i
  )) : PRODUCT_W'(a_i * $signed(
      {1'b0, b_i}
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      enable_q   <= 1'b0;
    end else begin
      enable_q <= enable_i;
      if (enable_i) expected_q <= expected;
    end
  end

  `MBT_ASSERT(product_exact_a, enable_q |-> word_t'(sum_o + carry_o) == word_t'(expected_q), clk_i,
              rst_ni)
`endif

endmodule
