// Two-operand adder registered in two chunks, two clocks of latency
module mbt_tlm_split_add #(
    parameter int unsigned WIDTH = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic signed [WIDTH-1:0] a_i,
    input  logic signed [WIDTH-1:0] b_i,
    output logic signed [WIDTH-1:0] sum_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ LOW_W-1:0] low;
  logic              low_carry;
  logic [ LOW_W-1:0] low_q;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_a_q;
  logic [HIGH_W-1:0] high_b_q;
  logic [HIGH_W-1:0] high;
  logic              unused_high_carry;

  mbt_prefix_add #(
      .WIDTH(LOW_W)
  ) u_low_add (
      .a_i    (a_i[LOW_W-1:0]),
      .b_i    (b_i[LOW_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (low),
      .carry_o(low_carry)
  );

  mbt_prefix_add #(
      .WIDTH(HIGH_W)
  ) u_high_add (
      .a_i    (high_a_q),
      .b_i    (high_b_q),
      .carry_i(low_carry_q),
      .sum_o  (high),
      .carry_o(unused_high_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q       <= '0;
      low_carry_q <= 1'b0;
      high_a_q    <= '0;
      high_b_q    <= '0;
      sum_o       <= '0;
    end else begin
      low_q       <= low;
      low_carry_q <= low_carry;
      high_a_q    <= a_i[WIDTH-1:LOW_W];
      high_b_q    <= b_i[WIDTH-1:LOW_W];
      sum_o       <= {high, low_q};
    end
  end

  if (HIGH_W > 24) begin : g_width_check
    $error("mbt_tlm_split_add: chunks must stay within 24 bits");
  end

  `MBT_ASSERT_KNOWN(split_add_known_a, sum_o, clk_i, rst_ni)

endmodule
