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

  // Two 12-bit halves times the constant, so that each multiply is short
  logic signed [23:0] log2_q;
  logic signed [30:0] high_q;
  logic signed [30:0] low_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      log2_q <= log2_i;
    end
    high_q <= $signed(log2_q[23:12]) * DB_PER_LOG2;
    low_q  <= $signed({1'b0, log2_q[11:0]}) * DB_PER_LOG2;
  end

  // Product bits 23 to 12, then the upper part from bit 24
  logic [12:0] middle;
  logic        round_q;
  logic        carry_q;
  logic [18:0] high_top_q;
  logic [ 6:0] low_top_q;

  assign middle = {1'b0, high_q[11:0]} + {1'b0, low_q[23:12]};

  always_ff @(posedge clk_i) begin
    round_q    <= middle[11];
    carry_q    <= middle[12];
    high_top_q <= high_q[30:12];
    low_top_q  <= low_q[30:24];
  end

  logic unused_low;
  assign unused_low = ^{low_q[11:0], middle[10:0]};

  // floor((p + 2^23) / 2^24) is the upper part plus bit 23
  logic signed [18:0] rounded_q;

  always_ff @(posedge clk_i) begin
    rounded_q <= high_top_q + {12'd0, low_top_q} + 19'(carry_q) + 19'(round_q);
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
