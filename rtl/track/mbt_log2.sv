// Base-2 logarithm: leading-one detector and table interpolation
//
// The integer part is the position of the leading one. The 16 bits below it
// address a 65-entry table of log2(1 + j/64) and the low 10 bits interpolate
// between neighbouring entries. Latency is LATENCY clocks.
module mbt_log2
  import mbt_track_tables_pkg::*;
#(
    parameter int unsigned IN_W = 32
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic [IN_W-1:0] value_i,
    output logic            valid_o,
    output logic [     5:0] int_o,
    output logic [    15:0] frac_o,
    output logic            zero_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LATENCY = 6;
  localparam int unsigned PAD_W = IN_W + 16;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  // Leading one
  logic [5:0] lead;
  logic       nonzero;

  always_comb begin
    lead    = '0;
    nonzero = 1'b0;
    for (int i = 0; i < IN_W; i++) begin
      if (value_i[i]) begin
        lead    = 6'(i);
        nonzero = 1'b1;
      end
    end
  end

  logic [IN_W-1:0] value_q;
  logic [     5:0] lead_q;
  logic            zero_q;

  always_ff @(posedge clk_i) begin
    value_q <= value_i;
    lead_q  <= lead;
    zero_q  <= !nonzero;
  end

  // Bits below the leading one, left-aligned
  logic [PAD_W-1:0] aligned;
  logic [     15:0] mantissa_q;
  logic [      5:0] lead_qq;
  logic             zero_qq;

  assign aligned = {value_q, 16'd0} << (6'(IN_W - 1) - lead_q);

  logic unused_aligned;
  assign unused_aligned = ^{aligned[PAD_W-1], aligned[PAD_W-18:0]};

  always_ff @(posedge clk_i) begin
    mantissa_q <= aligned[PAD_W-2-:16];
    lead_qq    <= lead_q;
    zero_qq    <= zero_q;
  end

  // Table and interpolation
  // The product takes two clocks: the rows of delta * fraction are reduced to
  // carry-save form in the first and one prefix add resolves them in the
  // second.
  localparam int unsigned DELTA_W = 17;
  localparam int unsigned FRACTION_W = 10;
  localparam int unsigned PRODUCT_W = DELTA_W + FRACTION_W;

  logic [   DELTA_W-1:0]                base_q;
  logic [   DELTA_W-1:0]                delta_q;
  logic [FRACTION_W-1:0]                fraction_q;
  logic [ PRODUCT_W-1:0]                product_sum_q;
  logic [ PRODUCT_W-1:0]                product_carry_q;
  logic [ PRODUCT_W-1:0]                product_qq;
  logic [   DELTA_W-1:0]                base_p_q;
  logic [   DELTA_W-1:0]                base_pp_q;
  logic [           5:0]                lead_p_q             [3];
  logic                                 zero_p_q             [3];

  logic [FRACTION_W-1:0][PRODUCT_W-1:0] product_rows;
  logic [ PRODUCT_W-1:0]                product_sum;
  logic [ PRODUCT_W-1:0]                product_carry;
  logic [ PRODUCT_W-1:0]                product;
  logic                                 unused_product_carry;

  for (genvar row = 0; row < FRACTION_W; row++) begin : g_row
    assign product_rows[row] = fraction_q[row] ? PRODUCT_W'(delta_q) << row : '0;
  end

  mbt_carry_save_tree #(
      .ROWS (FRACTION_W),
      .WIDTH(PRODUCT_W)
  ) u_product_tree (
      .rows_i (product_rows),
      .sum_o  (product_sum),
      .carry_o(product_carry)
  );

  mbt_prefix_add #(
      .WIDTH(PRODUCT_W)
  ) u_product_add (
      .a_i    (product_sum_q),
      .b_i    (product_carry_q),
      .carry_i(1'b0),
      .sum_o  (product),
      .carry_o(unused_product_carry)
  );

  always_ff @(posedge clk_i) begin
    base_q          <= LOG2_FRAC[7'(mantissa_q[15:10])];
    delta_q         <= LOG2_FRAC[7'(mantissa_q[15:10])+7'd1] - LOG2_FRAC[7'(mantissa_q[15:10])];
    fraction_q      <= mantissa_q[9:0];
    product_sum_q   <= product_sum;
    product_carry_q <= product_carry;
    product_qq      <= product;
    base_p_q        <= base_q;
    base_pp_q       <= base_p_q;
    lead_p_q[0]     <= lead_qq;
    zero_p_q[0]     <= zero_qq;
    for (int i = 1; i < 3; i++) begin
      lead_p_q[i] <= lead_p_q[i-1];
      zero_p_q[i] <= zero_p_q[i-1];
    end
  end

  logic [16:0] frac_sum;
  assign frac_sum = base_pp_q + 17'(product_qq >> 10);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_o  <= '0;
      frac_o <= '0;
      zero_o <= 1'b0;
    end else if (valid_q[LATENCY-2]) begin
      int_o  <= zero_p_q[2] ? '0 : lead_p_q[2];
      frac_o <= zero_p_q[2] ? '0 : frac_sum[15:0];
      zero_o <= zero_p_q[2];
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  `MBT_ASSERT(frac_fits_a, valid_q[LATENCY-2] |-> !frac_sum[16], clk_i, rst_ni)

endmodule
