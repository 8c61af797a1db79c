// Soft decisions of 8 bits per component. A variable right shift with
// convergent rounding is done as a left shift by 15 - shift into a 31-bit word
// and a fixed rounding by 15 bits. A tag of any width travels beside the data,
// so that the controls of a clock reach the packer with its symbol.
module mbt_tlm_soft
  import mbt_tlm_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  tlm_cplx_t              data_i,
    input  logic      [       3:0] shift_i,
    input  logic      [ TAG_W-1:0] tag_i,
    output logic                   valid_o,
    output logic      [SOFT_W-1:0] soft_re_o,
    output logic      [SOFT_W-1:0] soft_im_o,
    output logic                   sat_re_o,
    output logic                   sat_im_o,
    output logic      [ TAG_W-1:0] tag_o
);

  `include "mbt_assert.svh"

  localparam int unsigned ShiftMax = 15;
  localparam int unsigned WideW = TLM_W + ShiftMax;
  localparam int unsigned Latency = 3;

  // Left shift stage
  logic                    valid_q;
  logic signed [WideW-1:0] wide_re_q;
  logic signed [WideW-1:0] wide_im_q;
  logic        [      3:0] up;

  assign up = 4'(ShiftMax) - shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      wide_re_q <= '0;
      wide_im_q <= '0;
    end else begin
      valid_q   <= valid_i;
      wide_re_q <= WideW'(data_i.re) <<< up;
      wide_im_q <= WideW'(data_i.im) <<< up;
    end
  end

  // Rounding and saturation
  logic valid_im;

  mbt_round_sat #(
      .IN_W (WideW),
      .OUT_W(SOFT_W),
      .SHIFT(ShiftMax)
  ) u_round_re (
      .clk_i,
      .rst_ni,
      .valid_i(valid_q),
      .data_i (wide_re_q),
      .valid_o,
      .data_o (soft_re_o),
      .sat_o  (sat_re_o)
  );

  mbt_round_sat #(
      .IN_W (WideW),
      .OUT_W(SOFT_W),
      .SHIFT(ShiftMax)
  ) u_round_im (
      .clk_i,
      .rst_ni,
      .valid_i(valid_q),
      .data_i (wide_im_q),
      .valid_o(valid_im),
      .data_o (soft_im_o),
      .sat_o  (sat_im_o)
  );

  // Tag delay
  logic [TAG_W-1:0] tag_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int stage = 1; stage < Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign tag_o = tag_q[Latency-1];

  `MBT_ASSERT(lanes_together_a, valid_o == valid_im, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(soft_known_a, valid_o ? {soft_re_o, soft_im_o} : '0, clk_i, rst_ni)

endmodule
