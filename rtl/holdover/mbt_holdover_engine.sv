// Sequential arithmetic of the holdover tracker: one add, subtract (x - y) or
// scaled multiply at a time. The add runs through a chunked accumulator in
// five clocks, so no carry crosses more than 24 bits in a clock.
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

  localparam logic [2:0] LAST_STEP = 3'd4;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic        add_go;
  logic        subtract_q;
  logic  [2:0] step_q;
  logic        adding_q;
  wide_t       y_q;
  logic  [7:0] extra_q;
  wide_t       add_sum;
  wide_t       addend;
  logic        add_settled;
  logic        add_done;
  logic        mul_done;
  wide_t       mul_result;
  wide_t       unused_product;

  assign add_go = go_i && !multiply_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adding_q   <= 1'b0;
      step_q     <= '0;
      subtract_q <= 1'b0;
    end else if (add_go) begin
      adding_q   <= 1'b1;
      step_q     <= '0;
      subtract_q <= subtract_i;
    end else if (adding_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == LAST_STEP) begin
        adding_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      y_q     <= y_i;
      extra_q <= extra_i;
    end
  end

  // x first, then y or its complement, then the extra term and the +1
  always_comb begin
    addend = '0;
    if (add_go) begin
      addend = x_i;
    end else if (adding_q && step_q == 3'd0) begin
      addend = subtract_q ? ~y_q : y_q;
    end else if (adding_q && step_q == 3'd1) begin
      addend = WIDE_W'(extra_q) + WIDE_W'(subtract_q);
    end
  end

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (3)
  ) u_adder (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (add_go),
      .add_i    (add_go || (adding_q && step_q <= 3'd1)),
      .addend_i (addend),
      .sum_o    (add_sum),
      .settled_o(add_settled)
  );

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

  assign add_done = adding_q && step_q == LAST_STEP;
  assign done_o   = add_done || mul_done;
  assign result_o = add_done ? add_sum : mul_result;

  logic unused;
  assign unused = ^{add_settled, unused_product};

  `MBT_ASSERT(one_at_a_time_a, go_i |-> !adding_q, clk_i, rst_ni)
  `MBT_ASSERT(sum_settled_a, add_done |-> add_settled, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)

endmodule
