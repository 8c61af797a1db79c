// Exact product of two 33-bit operands with a signed power-of-two scale
//
// One 17 x 17 multiplier takes the four limb products in turn and a chunked
// accumulator sums them, so the product is exact before the final shift.
// The result is floor(a * b * 2^shift), and the latency is fixed.
module mbt_scale_mult #(
    parameter int unsigned OP_W  = 33,
    parameter int unsigned OUT_W = 72
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic signed [ OP_W-1:0] a_i,
    input  logic signed [ OP_W-1:0] b_i,
    input  logic signed [      6:0] shift_i,
    output logic                    done_o,
    output logic signed [OUT_W-1:0] product_o,
    output logic signed [OUT_W-1:0] result_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned MUL_W = LIMB_W + 1;
  localparam int unsigned LAST_STEP = 12;

  // Operand capture
  logic signed [OP_W-1:0] a_q;
  logic signed [OP_W-1:0] b_q;
  logic signed [     6:0] shift_q;
  logic        [     3:0] step_q;
  logic                   busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + 4'd1;
      if (step_q == 4'(LAST_STEP)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q     <= a_i;
      b_q     <= b_i;
      shift_q <= shift_i;
    end
  end

  // Limb feed, steps 0 to 3
  logic feed;
  logic [1:0] pair;
  logic signed [MUL_W-1:0] mul_a_q;
  logic signed [MUL_W-1:0] mul_b_q;
  logic [1:0] weight_q;
  // The 17 x 17 product is formed as two 17 x 9 partial products and added
  // on the next clock
  localparam int unsigned PART_W = 9;

  logic signed [MUL_W+PART_W-1:0] part_low_q;
  logic signed [MUL_W+PART_W-1:0] part_high_q;
  logic signed [2*MUL_W-1:0] product_qq;
  logic [2:0] token_q;
  logic [2:0] first_q;
  logic [1:0] weight_p_q;
  logic [1:0] weight_pp_q;

  assign feed = busy_q && step_q < 4'd4;
  assign pair = step_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      first_q <= '0;
    end else begin
      token_q <= {token_q[1:0], feed};
      first_q <= {first_q[1:0], feed && pair == 2'd0};
    end
  end

  always_ff @(posedge clk_i) begin
    mul_a_q <= pair[1] ? MUL_W'(a_q[OP_W-1:LIMB_W]) : $signed({1'b0, a_q[LIMB_W-1:0]});
    mul_b_q <= pair[0] ? MUL_W'(b_q[OP_W-1:LIMB_W]) : $signed({1'b0, b_q[LIMB_W-1:0]});
    weight_q <= 2'(pair[1]) + 2'(pair[0]);
    part_low_q <= mul_a_q * $signed({1'b0, mul_b_q[PART_W-2:0]});
    part_high_q <= mul_a_q * $signed(mul_b_q[MUL_W-1:PART_W-1]);
    weight_p_q <= weight_q;
    product_qq <= ((2 * MUL_W)'(part_high_q) <<< (PART_W - 1)) + (2 * MUL_W)'(part_low_q);
    weight_pp_q <= weight_p_q;
  end

  // Accumulate the aligned limb products
  logic signed [OUT_W-1:0] addend;
  logic signed [OUT_W-1:0] exact;

  assign addend = OUT_W'(product_qq) <<< (LIMB_W * weight_pp_q);

  logic unused_settled_1;

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (OUT_W / 24)
  ) u_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (first_q[2]),
      .add_i    (token_q[2]),
      .addend_i (addend),
      .sum_o    (exact),
      .settled_o(unused_settled_1)
  );

  // Scale in two steps, the fine left shift first so that no bit is lost
  // before the coarse shift floors the result
  logic signed [OUT_W-1:0] fine_q;
  logic signed [      6:0] coarse_q;
  logic signed [OUT_W-1:0] product_hold_q;

  always_ff @(posedge clk_i) begin
    if (step_q == 4'(LAST_STEP - 2)) begin
      fine_q <= exact <<< shift_q[2:0];
      coarse_q <= shift_q >>> 3;
      product_hold_q <= exact;
    end
    if (step_q == 4'(LAST_STEP - 1)) begin
      result_o <= coarse_q[6] ? fine_q >>> ($unsigned(
          -coarse_q
      ) * 8) : fine_q <<< ($unsigned(
          coarse_q
      ) * 8);
      product_o <= product_hold_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= busy_q && step_q == 4'(LAST_STEP - 1);
    end
  end

  `MBT_ASSERT(no_start_while_busy_a, !(start_i && busy_q), clk_i, rst_ni)

endmodule
