// Signed multiplier whose register holds the product in carry-save form.
// The rows of b select shifted copies of a and the shared full-adder tree
// reduces them to two words, so no carry runs along the product in this clock. The
// two outputs add up to a * b modulo 2^PRODUCT_W, and the consumer resolves
// them in its next stage, usually split at a rounding point. The rows are not
// sign-extended: each row's sign bit is inverted and the sign weights of all
// rows are gathered in one constant row.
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

  // One row per bit of b, plus the constant row
  localparam int unsigned ROWS = B_W + 1;

  typedef logic [PRODUCT_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;

  // Row j holds b[j] a as an A_W-bit word whose sign bit weighs +2^(A_W-1)
  // instead of -2^(A_W-1), so each row owes 2^(A_W-1+j). The negated top row of
  // a signed b owes the same less its +1.
  function automatic word_t sign_constant();
    word_t constant;
    constant = '0;
    for (int j = 0; j < B_W; j++) begin
      constant = constant - (word_t'(1) << (A_W - 1 + j));
    end
    if (B_SIGNED) begin
      constant = constant + (word_t'(1) << (B_W - 1));
    end
    return constant;
  endfunction

  localparam word_t SIGN_CONSTANT = sign_constant();

  rows_t           rows;
  logic  [A_W-1:0] gated[B_W];

  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      gated[j] = b_i[j] ? a_i : '0;
      rows[j]  = word_t'({~gated[j][A_W-1], gated[j][A_W-2:0]}) << j;
    end
    // The top bit of a signed b weighs -2^(B_W-1), so its row is complemented
    if (B_SIGNED) begin
      rows[B_W-1] = word_t'({gated[B_W-1][A_W-1], ~gated[B_W-1][A_W-2:0]}) << (B_W - 1);
    end
    rows[B_W] = SIGN_CONSTANT;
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
