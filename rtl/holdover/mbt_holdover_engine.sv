// Sequential arithmetic of the holdover tracker: one add, subtract (x - y) or
// scaled multiply at a time. The add takes five clocks, the first of which
// registers the operands, and no carry crosses more than 24 bits in a clock.
module mbt_holdover_engine #(
    parameter int unsigned WIDE_W = 72,
    parameter int unsigned OP_W   = 33
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     go_i,
    input  logic                     multiply_i,
    input  logic                     subtract_i,
    input  logic signed [WIDE_W-1:0] x_i,
    input  logic signed [WIDE_W-1:0] y_i,
    input  logic        [       7:0] extra_i,
    input  logic signed [  OP_W-1:0] a_i,
    input  logic signed [  OP_W-1:0] b_i,
    input  logic signed [       6:0] shift_i,
    output logic                     done_o,
    output logic signed [WIDE_W-1:0] result_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned CHUNKS = WIDE_W / CHUNK_W;
  localparam int unsigned STEPS = 5;

  typedef logic signed [WIDE_W-1:0] wide_t;

  if (CHUNKS < 2 || CHUNKS * CHUNK_W != WIDE_W) begin : g_width_check
    $error("mbt_holdover_engine: WIDE_W must be a multiple of 24, at least 48");
  end

  // Operand capture. The sum register takes x at the start and one addend
  // register holds the extra term, then y, then zero. The adders then read
  // registers only, and the step selects sit in front of those registers.
  logic                            add_go;
  logic  [ STEPS-1:0]              step_q;
  logic                            add_result_q;
  wide_t                           y_q;
  logic                            carry_in_q;
  wide_t                           addend_q;
  logic                            carry_low_q;
  logic  [CHUNKS-1:0][CHUNK_W-1:0] chunk_q;
  logic  [CHUNKS-1:0]              carry_q;
  logic  [CHUNKS-1:0][CHUNK_W-1:0] chunk_sum;
  logic  [CHUNKS-1:0]              chunk_carry;
  wide_t                           base;
  logic  [CHUNKS-1:0]              carry_into;

  assign add_go = go_i && !multiply_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      add_result_q <= 1'b0;
    end else begin
      step_q <= {step_q[STEPS-2:0], add_go};
      if (go_i) begin
        add_result_q <= !multiply_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      y_q        <= subtract_i ? ~y_i : y_i;
      carry_in_q <= subtract_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q    <= '0;
      carry_low_q <= 1'b0;
    end else begin
      if (add_go) begin
        addend_q <= WIDE_W'(extra_i);
      end else if (step_q[0]) begin
        addend_q <= y_q;
      end else begin
        addend_q <= '0;
      end
      carry_low_q <= step_q[0] && carry_in_q;
    end
  end

  // Chunked add, x and the extra term first, then y and the carry-in
  assign base       = wide_t'(chunk_q);
  assign carry_into = {carry_q[CHUNKS-2:0], carry_low_q};

  for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
    mbt_prefix_add #(
        .WIDTH(CHUNK_W)
    ) u_add (
        .a_i    (base[i*CHUNK_W+:CHUNK_W]),
        .b_i    (addend_q[i*CHUNK_W+:CHUNK_W]),
        .carry_i(carry_into[i]),
        .sum_o  (chunk_sum[i]),
        .carry_o(chunk_carry[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      carry_q <= '0;
    end else if (add_go) begin
      chunk_q <= x_i;
      carry_q <= '0;
    end else begin
      chunk_q <= chunk_sum;
      carry_q <= {1'b0, chunk_carry[CHUNKS-2:0]};
    end
  end

  logic  add_done;
  logic  mul_done;
  wide_t mul_result;
  wide_t unused_product;
  logic  unused_top_carry;

  assign add_done         = step_q[STEPS-1];
  assign unused_top_carry = chunk_carry[CHUNKS-1];

  mbt_scale_mult #(
      .OP_W (OP_W),
      .OUT_W(WIDE_W)
  ) u_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (go_i && multiply_i),
      .a_i      (a_i),
      .b_i      (b_i),
      .shift_i  (shift_i),
      .done_o   (mul_done),
      .product_o(unused_product),
      .result_o (mul_result)
  );

  assign done_o   = add_done || mul_done;
  assign result_o = add_result_q ? wide_t'(chunk_q) : mul_result;

  logic unused;
  assign unused = ^{unused_product, unused_top_carry};

  `MBT_ASSERT(one_at_a_time_a, go_i |-> step_q[STEPS-2:0] == '0, clk_i, rst_ni)
  `MBT_ASSERT(sum_settled_a, add_done |-> carry_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(steps_one_hot_a, $onehot0(step_q), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)

endmodule
