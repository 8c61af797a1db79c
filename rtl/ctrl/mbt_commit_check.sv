// Legality checks on the shadow configuration, two register stages
module mbt_commit_check
  import mbt_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic  [CIC_RATIO_W-1:0] cic_ratio_i,
    input  logic  [ HB_COUNT_W-1:0] hb_count_i,
    input  logic  [FIR_DECIM_W-1:0] fir_decim_i,
    input  logic  [      BIN_W-1:0] step_bins_i,
    input  logic  [      BIN_W-1:0] inband_lo_i,
    input  logic  [      BIN_W-1:0] inband_hi_i,
    input  logic  [            1:0] window_half_i,
    input  freq_t                   limit_lo_i,
    input  freq_t                   limit_hi_i,
    output logic  [            5:0] fail_o
);

  `include "mbt_assert.svh"

  localparam int unsigned PRODUCT_W = CIC_RATIO_W + FIR_DECIM_W;
  localparam int unsigned SPAN_W = PRODUCT_W + HB_MAX + 2;
  localparam int unsigned BAND_W = BIN_W + 2;
  localparam logic [SPAN_W-1:0] SPAN_MIN = SPAN_W'(600);
  localparam logic [SPAN_W-1:0] SPAN_MAX = SPAN_W'(120_000);
  localparam logic [BIN_W:0] LAST_BIN = (BIN_W + 1)'(FFT_POINTS - 1);

  // Stage 1
  logic                         ratio_ok_q;
  logic                         decim_ok_q;
  logic                         hb_ok_q;
  logic        [ PRODUCT_W-1:0] ratio_decim_q;
  logic        [HB_COUNT_W-1:0] hb_count_q;
  logic signed [    BAND_W-1:0] band_margin_q;
  logic        [     BIN_W-1:0] step_bins_q;
  logic                         band_edges_ok_q;
  logic                         upper_lt_q;
  logic                         upper_eq_q;
  logic                         lower_lt_q;

  logic signed [    BAND_W-1:0] band_margin;
  logic        [    BAND_W-1:0] window_bins;

  assign window_bins = BAND_W'({window_half_i, 1'b0});
  assign band_margin = $signed(
      {2'b00, inband_hi_i}
  ) - $signed(
      {2'b00, inband_lo_i}
  ) - $signed(
      window_bins
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_ok_q      <= 1'b1;
      decim_ok_q      <= 1'b1;
      hb_ok_q         <= 1'b1;
      ratio_decim_q   <= '0;
      hb_count_q      <= '0;
      band_margin_q   <= '0;
      step_bins_q     <= '0;
      band_edges_ok_q <= 1'b1;
      upper_lt_q      <= 1'b0;
      upper_eq_q      <= 1'b0;
      lower_lt_q      <= 1'b0;
    end else begin
      ratio_ok_q <= cic_ratio_i >= CIC_RATIO_W'(CIC_RATIO_MIN) &&
          cic_ratio_i <= CIC_RATIO_W'(CIC_RATIO_MAX);
      decim_ok_q <= fir_decim_i >= FIR_DECIM_W'(1) && fir_decim_i <= FIR_DECIM_W'(FIR_DECIM_MAX);
      hb_ok_q <= hb_count_i <= HB_COUNT_W'(HB_MAX);
      ratio_decim_q <= PRODUCT_W'(cic_ratio_i) * PRODUCT_W'(fir_decim_i);
      hb_count_q <= hb_count_i;
      band_margin_q <= band_margin;
      step_bins_q <= step_bins_i;
      band_edges_ok_q <= {1'b0, inband_lo_i} >= (BIN_W + 1)'(window_half_i)
          && {1'b0, inband_hi_i} + (BIN_W + 1)'(window_half_i) <= LAST_BIN;

      // Limits compared as two 32-bit halves
      upper_lt_q <= $signed(limit_lo_i[63:32]) < $signed(limit_hi_i[63:32]);
      upper_eq_q <= limit_lo_i[63:32] == limit_hi_i[63:32];
      lower_lt_q <= limit_lo_i[31:0] < limit_hi_i[31:0];
    end
  end

  // Stage 2
  logic [SPAN_W-1:0] span;
  logic              rate_ok;
  logic              band_ok;
  logic              limits_ok;

  assign span = SPAN_W'(ratio_decim_q) << ({1'b0, hb_count_q} + (HB_COUNT_W + 1)'(1));
  assign rate_ok = span >= SPAN_MIN && span <= SPAN_MAX;
  assign band_ok = band_margin_q >= BAND_W'(1) && band_edges_ok_q && $signed(
      {2'b00, step_bins_q}
  ) <= band_margin_q;
  assign limits_ok = upper_lt_q || (upper_eq_q && lower_lt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_o <= '0;
    end else begin
      fail_o <= ~{limits_ok, band_ok, rate_ok, hb_ok_q, decim_ok_q, ratio_ok_q};
    end
  end

  `MBT_ASSERT_KNOWN(fail_known_a, fail_o, clk_i, rst_ni)

endmodule
