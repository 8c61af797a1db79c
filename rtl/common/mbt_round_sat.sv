// Convergent rounding by a fixed right shift, then saturation to OUT_W bits.
// Two register stages: the first decides overflow and the rounding bit, the
// second applies them with an adder no wider than the output.
module mbt_round_sat #(
    parameter int unsigned IN_W  = 48,
    parameter int unsigned OUT_W = 24,
    parameter int unsigned SHIFT = 24
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [ IN_W-1:0] data_i,
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] data_o,
    output logic                    sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned KEEP_W = IN_W - SHIFT;
  localparam logic signed [OUT_W-1:0] MAX_VALUE = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] MIN_VALUE = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [KEEP_W-1:0] kept;
  logic                     round_up;
  logic                     overflow;
  logic                     negative;

  assign kept = data_i[IN_W-1:SHIFT];

  // Round half to even
  if (SHIFT == 0) begin : g_no_round
    assign round_up = 1'b0;
  end else if (SHIFT == 1) begin : g_round_one
    assign round_up = data_i[0] & data_i[1];
  end else begin : g_round
    assign round_up = data_i[SHIFT-1] & ((|data_i[SHIFT-2:0]) | data_i[SHIFT]);
  end

  // Overflow when the kept bits above the output do not all match its sign
  if (KEEP_W > OUT_W) begin : g_overflow
    assign overflow = !((&kept[KEEP_W-1:OUT_W-1]) || !(|kept[KEEP_W-1:OUT_W-1]));
  end else begin : g_no_overflow
    assign overflow = 1'b0;
  end

  assign negative = data_i[IN_W-1];

  // Stage 1
  logic                    valid_q;
  logic signed [OUT_W-1:0] low_q;
  logic                    round_q;
  logic                    overflow_q;
  logic                    negative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      low_q      <= '0;
      round_q    <= 1'b0;
      overflow_q <= 1'b0;
      negative_q <= 1'b0;
    end else begin
      valid_q    <= valid_i;
      low_q      <= OUT_W'(kept);
      round_q    <= round_up;
      overflow_q <= overflow;
      negative_q <= negative;
    end
  end

  // Stage 2
  logic signed [OUT_W-1:0] result_d;
  logic                    sat_d;

  always_comb begin
    sat_d    = 1'b0;
    result_d = low_q + OUT_W'(round_q);
    if (overflow_q) begin
      sat_d    = 1'b1;
      result_d = negative_q ? MIN_VALUE : MAX_VALUE;
    end else if (round_q && low_q == MAX_VALUE) begin
      sat_d    = 1'b1;
      result_d = MAX_VALUE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
      sat_o   <= 1'b0;
    end else begin
      valid_o <= valid_q;
      data_o  <= result_d;
      sat_o   <= valid_q & sat_d;
    end
  end

  `MBT_ASSERT(sat_extreme_a, sat_o |-> (data_o == MAX_VALUE || data_o == MIN_VALUE), clk_i, rst_ni)

endmodule
