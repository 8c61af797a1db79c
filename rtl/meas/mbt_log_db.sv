// log2 power (16 fraction bits) to dB in Q8.8, rounded half up and limited
module mbt_log_db
  import mbt_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [     23:0] log2_i,
    input  logic        [TAG_W-1:0] tag_i,
    output logic                    valid_o,
    output db_t                     db_o,
    output logic                    limited_o,
    output logic        [TAG_W-1:0] tag_o
);

  `include "mbt_assert.svh"

  // round(10 log10(2) * 2^16)
  localparam logic signed [18:0] DB_PER_LOG2 = 19'sd197283;
  localparam int unsigned LATENCY = 5;
  localparam db_t DB_MAX = {1'b0, {(DB_W - 1) {1'b1}}};
  localparam db_t DB_MIN = {1'b1, {(DB_W - 1) {1'b0}}};

  logic [LATENCY-1:0] valid_q;
  logic [  TAG_W-1:0] tag_q   [LATENCY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int s = 1; s < LATENCY - 1; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Three 8-bit pieces of the input times the two parts of the constant,
  // 3 * 2^16 + 675, so that every product has a short carry chain
  localparam int unsigned CONST_SHIFT = 16;
  localparam logic [1:0] CONST_HIGH = 2'(DB_PER_LOG2 >>> CONST_SHIFT);
  localparam logic [9:0] CONST_LOW = 10'(DB_PER_LOG2);

  if (DB_PER_LOG2 != (19'(CONST_HIGH) << CONST_SHIFT) + 19'(CONST_LOW)) begin : g_const_check
    $error("mbt_log_db: constant split does not add up");
  end

  logic signed [23:0] log2_q;
  logic        [ 9:0] high_0_q;
  logic        [ 9:0] high_1_q;
  logic signed [10:0] high_2_q;
  logic        [17:0] low_0_q;
  logic        [17:0] low_1_q;
  logic signed [18:0] low_2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      log2_q <= log2_i;
    end
    high_0_q <= log2_q[7:0] * CONST_HIGH;
    high_1_q <= log2_q[15:8] * CONST_HIGH;
    high_2_q <= $signed(log2_q[23:16]) * $signed({1'b0, CONST_HIGH});
    low_0_q  <= log2_q[7:0] * CONST_LOW;
    low_1_q  <= log2_q[15:8] * CONST_LOW;
    low_2_q  <= $signed(log2_q[23:16]) * $signed({1'b0, CONST_LOW});
  end

  // The product is p = sum of (high_k 2^16 + low_k) 2^(8k). Bits 8 and up of
  // the terms below 2^24 give the rounding bit (p bit 23) and the carry into
  // bit 24, and the rest is added from bit 24 on.
  logic        [19:0] lower;
  logic        [ 3:0] carry_q;
  logic               round_q;
  logic signed [18:0] upper_q;

  assign lower = 20'(low_0_q[17:8]) + 20'(low_1_q) + 20'({high_0_q, 8'd0})
      + 20'({low_2_q[7:0], 8'd0});

  always_ff @(posedge clk_i) begin
    carry_q <= lower[19:16];
    round_q <= lower[15];
    upper_q <= 19'(low_2_q >>> 8) + 19'(high_1_q) + (19'(high_2_q) <<< 8);
  end

  logic unused_low;
  assign unused_low = ^{low_0_q[7:0], lower[14:0]};

  // floor((p + 2^23) / 2^24)
  logic signed [18:0] rounded_q;

  always_ff @(posedge clk_i) begin
    rounded_q <= upper_q + 19'(carry_q) + 19'(round_q);
  end

  logic over;
  logic under;

  assign over  = rounded_q > 19'(DB_MAX);
  assign under = rounded_q < 19'(DB_MIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_o      <= '0;
      limited_o <= 1'b0;
      tag_o     <= '0;
    end else if (valid_q[LATENCY-2]) begin
      db_o      <= over ? DB_MAX : under ? DB_MIN : rounded_q[DB_W-1:0];
      limited_o <= over || under;
      tag_o     <= tag_q[LATENCY-2];
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  `MBT_ASSERT(limit_flag_a, valid_q[LATENCY-2] && (over || under) |=> limited_o, clk_i, rst_ni)

endmodule
