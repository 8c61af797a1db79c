// Pipelined multiply-accumulate for the decimation engines. The first stage
// reduces the 18 x 25 product to two words in carry-save form, and the 48-bit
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
  localparam int unsigned DATA_W = 25;
  localparam int unsigned COEF_W = $bits(mbt_pkg::coef_t);
  localparam int unsigned PRODUCT_W = DATA_W + COEF_W;
  localparam int unsigned UPPER_W = PRODUCT_W - CHUNK_W;
  localparam int unsigned ROWS = COEF_W + 1;
  localparam int unsigned LEVELS = 8;

  typedef logic [PRODUCT_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;
  typedef word_t [1:0] pair_t;

  // Product rows, one per coefficient bit. The sign bit weighs
  // -2^(COEF_W-1), so its row is inverted and a one is added in a spare row.
  rows_t rows;

  always_comb begin
    for (int j = 0; j < COEF_W; j++) begin
      rows[j] = coef_i[j] ? word_t'(PRODUCT_W'(data_i) << j) : '0;
    end
    rows[COEF_W-1] = coef_i[COEF_W-1] ? ~word_t'(PRODUCT_W'(data_i) << (COEF_W - 1)) : '0;
    rows[COEF_W]   = word_t'(coef_i[COEF_W-1]);
  end

  // Wallace reduction, three words into two per full-adder level
  function automatic pair_t reduce(rows_t in_rows);
    rows_t work;
    rows_t next;
    int    count;
    int    taken;
    int    index;
    work  = in_rows;
    count = ROWS;
    for (int level = 0; level < LEVELS; level++) begin
      if (count > 2) begin
        taken = 0;
        index = 0;
        next  = '0;
        for (int group = 0; group < ROWS / 3; group++) begin
          if (index + 2 < count) begin
            next[taken] = work[index] ^ work[index+1] ^ work[index+2];
            next[taken+1] = (work[index] & work[index+1] | work[index] & work[index+2]
                | work[index+1] & work[index+2]) << 1;
            taken += 2;
            index += 3;
          end
        end
        for (int rest = 0; rest < 2; rest++) begin
          if (index < count) begin
            next[taken] = work[index];
            taken += 1;
            index += 1;
          end
        end
        work  = next;
        count = taken;
      end
    end
    return {work[1], work[0]};
  endfunction

  // Product in carry-save form
  pair_t reduced;
  logic  mul_valid_q;
  logic  mul_first_q;
  logic  mul_last_q;
  word_t product_sum_q;
  word_t product_carry_q;

  assign reduced = reduce(rows);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q     <= 1'b0;
      mul_first_q     <= 1'b0;
      mul_last_q      <= 1'b0;
      product_sum_q   <= '0;
      product_carry_q <= '0;
    end else begin
      mul_valid_q <= valid_i && !flush_i;
      mul_first_q <= first_i;
      mul_last_q  <= last_i;
      if (valid_i) begin
        product_sum_q   <= reduced[0];
        product_carry_q <= reduced[1];
      end
    end
  end

  // Lower chunk
  // The lower chunk sums three unsigned 24-bit values, so its carry is 0 to
  // 2. The upper halves of the two product words are added here too, and
  // the upper chunk adds that single term and the carry.
  logic [CHUNK_W-1:0] low_ring_q[INTERLEAVE];
  logic [CHUNK_W+1:0] low_sum;
  logic [CHUNK_W-1:0] low_previous;

  assign low_previous = mul_first_q ? '0 : low_ring_q[INTERLEAVE-1];
  assign low_sum = (CHUNK_W + 2)'(low_previous) + (CHUNK_W + 2)'(product_sum_q[CHUNK_W-1:0])
      + (CHUNK_W + 2)'(product_carry_q[CHUNK_W-1:0]);

  logic               low_valid_q;
  logic               low_first_q;
  logic               low_last_q;
  logic [        1:0] low_carry_q;
  logic [UPPER_W-1:0] upper_q;
  logic [CHUNK_W-1:0] low_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < INTERLEAVE; i++) begin
        low_ring_q[i] <= '0;
      end
      low_valid_q  <= 1'b0;
      low_first_q  <= 1'b0;
      low_last_q   <= 1'b0;
      low_carry_q  <= '0;
      upper_q      <= '0;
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
        low_carry_q <= low_sum[CHUNK_W+1:CHUNK_W];
        upper_q <= product_sum_q[PRODUCT_W-1:CHUNK_W] + product_carry_q[PRODUCT_W-1:CHUNK_W];
      end
      low_result_q <= low_sum[CHUNK_W-1:0];
    end
  end

  // Upper chunk
  logic signed [CHUNK_W-1:0] high_ring_q[INTERLEAVE];
  logic signed [CHUNK_W-1:0] high_previous;
  logic signed [CHUNK_W+1:0] high_sum;

  assign high_previous = low_first_q ? '0 : high_ring_q[INTERLEAVE-1];
  assign high_sum = (CHUNK_W + 2)'(high_previous) + (CHUNK_W + 2)'($signed(
      upper_q
  )) + (CHUNK_W + 2)'($signed(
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
