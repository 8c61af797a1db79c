// Pipelined multiply-accumulate for the decimation engines. The product is
// formed as two 18 x 13 partial products in the first stage, and the 48-bit
// accumulator is two 24-bit chunks with the upper chunk one clock behind.
// With INTERLEAVE above one, that many sums are built in turn, one product
// each per valid clock, so a single multiplier serves interleaved channels.
module mbt_decim_mac #(
    parameter int unsigned INTERLEAVE = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  valid_i,
    input  logic                  first_i,
    input  logic                  last_i,
    input  mbt_pkg::coef_t        coef_i,
    input  logic signed    [24:0] data_i,
    output logic                  valid_o,
    output logic signed    [47:0] sum_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned SPLIT = 12;
  localparam int unsigned PART_W = 31;

  // Partial products
  logic                     mul_valid_q;
  logic                     mul_first_q;
  logic                     mul_last_q;
  logic signed [PART_W-1:0] part_low_q;
  logic signed [PART_W-1:0] part_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_first_q <= 1'b0;
      mul_last_q  <= 1'b0;
      part_low_q  <= '0;
      part_high_q <= '0;
    end else begin
      mul_valid_q <= valid_i && !flush_i;
      mul_first_q <= first_i;
      mul_last_q  <= last_i;
      if (valid_i) begin
        part_low_q  <= coef_i * $signed({1'b0, data_i[SPLIT-1:0]});
        part_high_q <= coef_i * $signed(data_i[24:SPLIT]);
      end
    end
  end

  // Lower chunk
  // The lower chunk sums three unsigned 24-bit values, so its carry is 0 to 2.
  logic [  CHUNK_W-1:0] low_ring_q   [INTERLEAVE];
  logic [CHUNK_W+1:0] low_sum;
  logic [  CHUNK_W-1:0] low_previous;

  assign low_previous = mul_first_q ? '0 : low_ring_q[INTERLEAVE-1];
  assign low_sum = (CHUNK_W + 2)'(low_previous) + (CHUNK_W + 2)'(part_low_q[CHUNK_W-1:0]) +
      (CHUNK_W + 2)'({part_high_q[SPLIT-1:0], {SPLIT{1'b0}}});

  logic                             low_valid_q;
  logic                             low_first_q;
  logic                             low_last_q;
  logic        [               1:0] low_carry_q;
  logic signed [PART_W-1-CHUNK_W:0] upper_low_q;
  logic signed [  PART_W-1-SPLIT:0] upper_high_q;
  logic        [       CHUNK_W-1:0] low_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < INTERLEAVE; i++) begin
        low_ring_q[i] <= '0;
      end
      low_valid_q  <= 1'b0;
      low_first_q  <= 1'b0;
      low_last_q   <= 1'b0;
      low_carry_q  <= '0;
      upper_low_q  <= '0;
      upper_high_q <= '0;
      low_result_q <= '0;
    end else begin
      low_valid_q <= mul_valid_q && !flush_i;
      low_first_q <= mul_first_q;
      low_last_q  <= mul_last_q;
      if (mul_valid_q) begin
        low_ring_q[0] <= low_sum[CHUNK_W-1:0];
        for (int i = 1; i < INTERLEAVE; i++) begin
          low_ring_q[i] <= low_ring_q[i-1];
        end
        low_carry_q  <= low_sum[CHUNK_W+1:CHUNK_W];
        upper_low_q  <= part_low_q[PART_W-1:CHUNK_W];
        upper_high_q <= part_high_q[PART_W-1:SPLIT];
      end
      low_result_q <= low_sum[CHUNK_W-1:0];
    end
  end

  // Upper chunk
  logic signed [CHUNK_W-1:0] high_ring_q[INTERLEAVE];
  logic signed [CHUNK_W-1:0] high_previous;
  logic signed [CHUNK_W+1:0] high_sum;

  assign high_previous = low_first_q ? '0 : high_ring_q[INTERLEAVE-1];
  assign high_sum = (CHUNK_W + 2)'(high_previous) + (CHUNK_W + 2)'(upper_low_q) +
      (CHUNK_W + 2)'(upper_high_q) + (CHUNK_W + 2)'($signed(
      {1'b0, low_carry_q}
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < INTERLEAVE; i++) begin
        high_ring_q[i] <= '0;
      end
      valid_o <= 1'b0;
      sum_o   <= '0;
    end else begin
      if (low_valid_q) begin
        high_ring_q[0] <= high_sum[CHUNK_W-1:0];
        for (int i = 1; i < INTERLEAVE; i++) begin
          high_ring_q[i] <= high_ring_q[i-1];
        end
      end
      valid_o <= low_valid_q && low_last_q && !flush_i;
      if (low_valid_q && low_last_q) begin
        sum_o <= {high_sum[CHUNK_W-1:0], low_result_q};
      end
    end
  end

  // The upper chunk never leaves its signed range, so the 48-bit sum is exact
  `MBT_ASSERT(mac_no_overflow_a,
              low_valid_q |-> (high_sum[CHUNK_W+1:CHUNK_W-1] == {3{high_sum[CHUNK_W-1]}}), clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(mac_valid_known_a, valid_o, clk_i, rst_ni)

endmodule
