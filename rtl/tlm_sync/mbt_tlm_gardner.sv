// Gardner timing error detector on the interpolant stream
module mbt_tlm_gardner
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  tlm_interp_t        interp_i,
    output logic               valid_o,
    output logic signed [23:0] error_o
);

  `include "mbt_assert.svh"

  localparam int unsigned DIFF_W = TLM_W + 1;
  localparam int unsigned TOTAL_W = DIFF_W + TLM_W + 1;
  localparam int unsigned PRODUCT_W = TOTAL_W;
  localparam int unsigned DROP_W = 10;
  localparam int unsigned ERROR_W = TOTAL_W - DROP_W;

  // Interpolant history
  tlm_cplx_t                previous_q;
  tlm_cplx_t                middle_q;
  logic                     have_previous_q;
  logic                     have_middle_q;
  logic signed [DIFF_W-1:0] diff_re_q;
  logic signed [DIFF_W-1:0] diff_im_q;
  tlm_cplx_t                factor_q;
  logic                     diff_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_previous_q <= 1'b0;
      have_middle_q   <= 1'b0;
      diff_valid_q    <= 1'b0;
    end else if (clear_i) begin
      have_previous_q <= 1'b0;
      have_middle_q   <= 1'b0;
      diff_valid_q    <= 1'b0;
    end else begin
      diff_valid_q <= interp_i.valid && interp_i.on_time && have_previous_q && have_middle_q;
      if (interp_i.valid && interp_i.on_time) begin
        have_previous_q <= 1'b1;
        have_middle_q   <= 1'b0;
      end else if (interp_i.valid) begin
        have_middle_q <= have_previous_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (interp_i.valid && interp_i.on_time) begin
      previous_q <= interp_i.data;
      diff_re_q  <= DIFF_W'(interp_i.data.re) - DIFF_W'(previous_q.re);
      diff_im_q  <= DIFF_W'(interp_i.data.im) - DIFF_W'(previous_q.im);
      factor_q   <= middle_q;
    end else if (interp_i.valid) begin
      middle_q <= interp_i.data;
    end
  end

  // Products and their sum
  logic [PRODUCT_W-1:0] product_sum[2];
  logic [PRODUCT_W-1:0] product_carry[2];

  mbt_carry_save_mult #(
      .A_W(DIFF_W + 1),
      .B_W(TLM_W)
  ) u_mult_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(diff_valid_q),
      .a_i     ((DIFF_W + 1)'(diff_re_q)),
      .b_i     (factor_q.re),
      .sum_o   (product_sum[0]),
      .carry_o (product_carry[0])
  );

  mbt_carry_save_mult #(
      .A_W(DIFF_W + 1),
      .B_W(TLM_W)
  ) u_mult_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(diff_valid_q),
      .a_i     ((DIFF_W + 1)'(diff_im_q)),
      .b_i     (factor_q.im),
      .sum_o   (product_sum[1]),
      .carry_o (product_carry[1])
  );

  logic [3:0][TOTAL_W-1:0] rows;
  logic [TOTAL_W-1:0]      two_sum;
  logic [TOTAL_W-1:0]      two_carry;
  logic [TOTAL_W-1:0]      two_sum_q;
  logic [TOTAL_W-1:0]      two_carry_q;

  // The products are one bit wider than they need, so their words add up
  // modulo 2^TOTAL_W, which holds the sum of both.
  assign rows = {product_sum[0], product_carry[0], product_sum[1], product_carry[1]};

  mbt_carry_save_tree #(
      .ROWS (4),
      .WIDTH(TOTAL_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (two_sum),
      .carry_o(two_carry)
  );

  // The sum is taken modulo 2^TOTAL_W, which holds it exactly. The low bits
  // only give the carry into the kept ones.
  logic [DROP_W-1:0]  unused_low;
  logic               low_carry;
  logic               low_carry_q;
  logic [ERROR_W-1:0] high_sum_q;
  logic [ERROR_W-1:0] high_carry_q;
  logic [ERROR_W-1:0] high;
  logic               unused_high_carry;
  logic [2:0]         valid_q;

  mbt_prefix_add #(
      .WIDTH(DROP_W)
  ) u_low_add (
      .a_i    (two_sum_q[DROP_W-1:0]),
      .b_i    (two_carry_q[DROP_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (unused_low),
      .carry_o(low_carry)
  );

  mbt_prefix_add #(
      .WIDTH(ERROR_W)
  ) u_high_add (
      .a_i    (high_sum_q),
      .b_i    (high_carry_q),
      .carry_i(low_carry_q),
      .sum_o  (high),
      .carry_o(unused_high_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
      error_o <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], diff_valid_q};
      valid_o <= valid_q[2];
      if (valid_q[2]) begin
        error_o <= 24'($signed(high));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      two_sum_q   <= two_sum;
      two_carry_q <= two_carry;
    end
    if (valid_q[1]) begin
      low_carry_q  <= low_carry;
      high_sum_q   <= two_sum_q[TOTAL_W-1:DROP_W];
      high_carry_q <= two_carry_q[TOTAL_W-1:DROP_W];
    end
  end

  `MBT_ASSERT(gardner_alternation_a,
              interp_i.valid && interp_i.on_time && have_previous_q && !clear_i |-> have_middle_q,
              clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(gardner_valid_known_a, valid_o, clk_i, rst_ni)

endmodule
