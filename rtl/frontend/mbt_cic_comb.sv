// Shared CIC comb engine, gain correction and output rounding for all lanes.
// A start from the integrators issues the lanes in order on consecutive
// clocks (eight in the receiver, two in the demodulator). Each job walks five pruned combs, each split at bit 48 into a low
// and a high chunk one clock apart, with the comb delays held per lane in
// registers. The result is rounded to 24 bits, multiplied by the host gain
// and rounded again.
module mbt_cic_comb
  import mbt_pkg::*;
#(
    parameter int unsigned FLUSH_SPAN = 24,
    parameter int unsigned LANE_COUNT = LANES
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                start_i,
    input  logic         [LANE_COUNT-1:0][33:0] value_i,
    input  logic         [    GAIN_W-1:0]       gain_i,
    output lane_sample_t                        lane_o,
    output logic                                sat_comb_o,
    output logic                                sat_gain_o
);

  `include "mbt_assert.svh"

  localparam int unsigned HIGH_W = 20;
  localparam int unsigned COMB_W = 27;
  localparam int unsigned COMB_DROP = COMB_W - DATA_W;
  localparam int unsigned PRODUCT_W = DATA_W + GAIN_W;
  localparam int unsigned GAIN_FRAC = GAIN_W - 1;
  localparam int unsigned DEPTH = 13;
  localparam int unsigned SPAN_W = $clog2(FLUSH_SPAN + 1);
  localparam int unsigned COUNT_W = (LANE_COUNT > 2) ? $clog2(LANE_COUNT) : 1;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [HIGH_W-1:0] high_t;

  typedef struct packed {
    logic  valid;
    lane_t lane;
  } job_t;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // Starts that arrive within FLUSH_SPAN clocks of a flush belong to samples
  // taken before it and are dropped.
  logic  [SPAN_W-1:0] flush_count_q;
  logic               busy_q;
  lane_t              next_lane_q;
  logic               accept;
  job_t               issue;

  assign accept      = start_i & ~busy_q & (flush_count_q == '0) & ~flush_i;
  assign issue.valid = (accept | busy_q) & ~flush_i;
  assign issue.lane  = busy_q ? next_lane_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_count_q <= '0;
      busy_q        <= 1'b0;
      next_lane_q   <= '0;
    end else if (flush_i) begin
      flush_count_q <= SPAN_W'(FLUSH_SPAN);
      busy_q        <= 1'b0;
      next_lane_q   <= '0;
    end else begin
      if (flush_count_q != '0) flush_count_q <= flush_count_q - 1'b1;
      if (accept) begin
        busy_q      <= 1'b1;
        next_lane_q <= lane_t'(1);
      end else if (busy_q) begin
        busy_q      <= next_lane_q != lane_t'(LANE_COUNT - 1);
        next_lane_q <= next_lane_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job pipeline
  // ---------------------------------------------------------------------------
  job_t job_q[1:DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i <= DEPTH; i++) job_q[i] <= '0;
    end else begin
      job_q[1] <= issue;
      for (int i = 2; i <= DEPTH; i++) job_q[i] <= job_q[i-1];
      if (flush_i) begin
        for (int i = 1; i <= DEPTH; i++) job_q[i].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Combs
  // ---------------------------------------------------------------------------
  // Comb n (0..4) runs its low chunk with job n and its high chunk with job
  // n+1. Low chunk widths shrink as the LSB moves from bit 38 to bit 41, and
  // the low registers keep only the bits the next comb uses.
  logic  [9:0] low_6_in;
  logic  [8:0] low_7_in;
  logic  [7:0] low_8_in;
  logic  [6:0] low_9_in;
  logic  [6:0] low_10_in;
  high_t       high_6_q;

  logic  [9:0] delay_lo_6_q  [LANE_COUNT];
  logic  [8:0] delay_lo_7_q  [LANE_COUNT];
  logic  [7:0] delay_lo_8_q  [LANE_COUNT];
  logic  [6:0] delay_lo_9_q  [LANE_COUNT];
  logic  [6:0] delay_lo_10_q [LANE_COUNT];
  high_t       delay_hi_q    [         5] [LANE_COUNT];

  logic  [9:0] diff_6;
  logic  [8:0] diff_7;
  logic  [7:0] diff_8;
  logic  [7:0] diff_9;
  logic  [7:0] diff_10;

  logic  [8:0] low_6_q;
  logic  [7:0] low_7_q;
  logic  [6:0] low_8_q;
  logic  [6:0] low_9_q;
  logic  [6:0] low_10_q;
  logic  [6:0] low_10_late_q;
  logic  [4:0] borrow_q;
  high_t       high_q        [         5];
  high_t       high_in       [         5];
  high_t       high_diff     [         5];

  assign low_6_in  = value_i[COUNT_W'(issue.lane)][13:4];
  assign low_7_in  = low_6_q;
  assign low_8_in  = low_7_q;
  assign low_9_in  = low_8_q;
  assign low_10_in = low_9_q;

  // The next comb drops the LSB of combs 6 to 8, so only its borrow is formed
  logic [2:0] drop_borrow;
  assign drop_borrow[0] = ~low_6_in[0] & delay_lo_6_q[COUNT_W'(issue.lane)][0];
  assign drop_borrow[1] = ~low_7_in[0] & delay_lo_7_q[COUNT_W'(job_q[1].lane)][0];
  assign drop_borrow[2] = ~low_8_in[0] & delay_lo_8_q[COUNT_W'(job_q[2].lane)][0];

  assign diff_6 = {1'b0, low_6_in[9:1]} - {1'b0, delay_lo_6_q[COUNT_W'(issue.lane)][9:1]}
      - 10'(drop_borrow[0]);
  assign diff_7 = {1'b0, low_7_in[8:1]} - {1'b0, delay_lo_7_q[COUNT_W'(job_q[1].lane)][8:1]}
      - 9'(drop_borrow[1]);
  assign diff_8 = {1'b0, low_8_in[7:1]} - {1'b0, delay_lo_8_q[COUNT_W'(job_q[2].lane)][7:1]}
      - 8'(drop_borrow[2]);
  assign diff_9 = {1'b0, low_9_in} - {1'b0, delay_lo_9_q[COUNT_W'(job_q[3].lane)]};
  assign diff_10 = {1'b0, low_10_in} - {1'b0, delay_lo_10_q[COUNT_W'(job_q[4].lane)]};

  always_comb begin
    high_in[0] = high_6_q;
    for (int n = 1; n < 5; n++) high_in[n] = high_q[n-1];
  end

  // The high delays are read a clock ahead, with the lane of the job before.
  // The same lane never runs two jobs in a row, so no write falls between
  // the read and its use, and a flush drops every job that could see a
  // stale read.
  high_t delay_hi_read_q[5];

  // The input's high word is read with the issue too. The integrators load
  // it in the clock of the start, and it holds until their next take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_6_q <= '0;
      for (int n = 0; n < 5; n++) delay_hi_read_q[n] <= '0;
    end else begin
      high_6_q           <= value_i[COUNT_W'(issue.lane)][33:14];
      delay_hi_read_q[0] <= delay_hi_q[0][COUNT_W'(issue.lane)];
      for (int n = 1; n < 5; n++) delay_hi_read_q[n] <= delay_hi_q[n][COUNT_W'(job_q[n].lane)];
    end
  end

  for (genvar n = 0; n < 5; n++) begin : g_high
    logic unused_high_carry;

    mbt_prefix_add #(
        .WIDTH(HIGH_W)
    ) u_high_sub (
        .a_i    (high_in[n]),
        .b_i    (~delay_hi_read_q[n]),
        .carry_i(~borrow_q[n]),
        .sum_o  (high_diff[n]),
        .carry_o(unused_high_carry)
    );

    if (n == 0) begin : g_input_check
      `MBT_ASSERT(input_read_current_a,
                  job_q[1].valid |-> high_6_q == value_i[COUNT_W'(job_q[1].lane)][33:14], clk_i,
                  rst_ni)
    end

    `MBT_ASSERT(delay_read_current_a,
                job_q[n+1].valid |-> delay_hi_read_q[n] == delay_hi_q[n][COUNT_W'(job_q[n+1].lane)],
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_6_q       <= '0;
      low_7_q       <= '0;
      low_8_q       <= '0;
      low_9_q       <= '0;
      low_10_q      <= '0;
      low_10_late_q <= '0;
      borrow_q      <= '0;
      for (int n = 0; n < 5; n++) high_q[n] <= '0;
    end else begin
      low_6_q       <= diff_6[8:0];
      low_7_q       <= diff_7[7:0];
      low_8_q       <= diff_8[6:0];
      low_9_q       <= diff_9[6:0];
      low_10_q      <= diff_10[6:0];
      low_10_late_q <= low_10_q;
      borrow_q      <= {diff_10[7], diff_9[7], diff_8[7], diff_7[8], diff_6[9]};
      for (int n = 0; n < 5; n++) high_q[n] <= high_diff[n];
    end
  end

  // Comb delays, cleared by a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        delay_lo_6_q[l]  <= '0;
        delay_lo_7_q[l]  <= '0;
        delay_lo_8_q[l]  <= '0;
        delay_lo_9_q[l]  <= '0;
        delay_lo_10_q[l] <= '0;
        for (int n = 0; n < 5; n++) delay_hi_q[n][l] <= '0;
      end
    end else if (flush_i) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        delay_lo_6_q[l]  <= '0;
        delay_lo_7_q[l]  <= '0;
        delay_lo_8_q[l]  <= '0;
        delay_lo_9_q[l]  <= '0;
        delay_lo_10_q[l] <= '0;
        for (int n = 0; n < 5; n++) delay_hi_q[n][l] <= '0;
      end
    end else begin
      if (issue.valid) delay_lo_6_q[COUNT_W'(issue.lane)] <= low_6_in;
      if (job_q[1].valid) delay_lo_7_q[COUNT_W'(job_q[1].lane)] <= low_7_in;
      if (job_q[2].valid) delay_lo_8_q[COUNT_W'(job_q[2].lane)] <= low_8_in;
      if (job_q[3].valid) delay_lo_9_q[COUNT_W'(job_q[3].lane)] <= low_9_in;
      if (job_q[4].valid) delay_lo_10_q[COUNT_W'(job_q[4].lane)] <= low_10_in;
      for (int n = 0; n < 5; n++) begin
        if (job_q[n+1].valid) delay_hi_q[n][COUNT_W'(job_q[n+1].lane)] <= high_in[n];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Comb output rounding
  // ---------------------------------------------------------------------------
  logic signed [COMB_W-1:0] comb_value;
  logic                     comb_valid;
  data_t                    comb_data;
  logic                     comb_sat;

  assign comb_value = {high_q[4], low_10_late_q};

  mbt_round_sat #(
      .IN_W (COMB_W),
      .OUT_W(DATA_W),
      .SHIFT(COMB_DROP)
  ) u_round_comb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(job_q[6].valid),
      .data_i (comb_value),
      .valid_o(comb_valid),
      .data_o (comb_data),
      .sat_o  (comb_sat)
  );

  assign sat_comb_o = comb_sat & job_q[8].valid;

  // ---------------------------------------------------------------------------
  // Gain correction
  // ---------------------------------------------------------------------------
  // The gain is split into two halves of 9 bits, each with its own multiplier,
  // so each tree has half the rows. Both products are kept modulo 2^PRODUCT_W
  // in carry-save form and are resolved in two parts, the lower 24 bits first
  // and the upper part a clock later.
  localparam int unsigned GAIN_HALF_W = GAIN_W / 2;
  localparam int unsigned PART_A_W = PRODUCT_W - GAIN_HALF_W;
  localparam int unsigned LOW_SUM_W = 24;
  localparam int unsigned HIGH_SUM_W = PRODUCT_W - LOW_SUM_W;

  typedef logic [PRODUCT_W-1:0] product_word_t;

  product_word_t gain_low_sum_q;
  product_word_t gain_low_carry_q;
  product_word_t gain_high_sum_q;
  product_word_t gain_high_carry_q;

  mbt_carry_save_mult #(
      .A_W     (PART_A_W),
      .B_W     (GAIN_HALF_W),
      .B_SIGNED(1'b0)
  ) u_gain_low_mult (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     (PART_A_W'(comb_data)),
      .b_i     (gain_i[GAIN_HALF_W-1:0]),
      .sum_o   (gain_low_sum_q),
      .carry_o (gain_low_carry_q)
  );

  mbt_carry_save_mult #(
      .A_W     (PART_A_W),
      .B_W     (GAIN_W - GAIN_HALF_W),
      .B_SIGNED(1'b0)
  ) u_gain_high_mult (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     (PART_A_W'(comb_data)),
      .b_i     (gain_i[GAIN_W-1:GAIN_HALF_W]),
      .sum_o   (gain_high_sum_q),
      .carry_o (gain_high_carry_q)
  );

  product_word_t gain_high_sum_shifted;
  product_word_t gain_high_carry_shifted;

  assign gain_high_sum_shifted   = gain_high_sum_q << GAIN_HALF_W;
  assign gain_high_carry_shifted = gain_high_carry_q << GAIN_HALF_W;

  logic [ LOW_SUM_W-1:0] low_sum_q;
  logic [ LOW_SUM_W-1:0] low_sum_late_q;
  logic [           1:0] low_carry_q;
  logic [HIGH_SUM_W-1:0] high_part_q    [4];
  logic [HIGH_SUM_W-1:0] high_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_sum_q      <= '0;
      low_sum_late_q <= '0;
      low_carry_q    <= '0;
      for (int i = 0; i < 4; i++) high_part_q[i] <= '0;
      high_sum_q <= '0;
    end else begin
      {low_carry_q, low_sum_q} <= (LOW_SUM_W + 2)'(gain_low_sum_q[LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(gain_low_carry_q[LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(gain_high_sum_shifted[LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(gain_high_carry_shifted[LOW_SUM_W-1:0]);
      high_part_q[0] <= gain_low_sum_q[PRODUCT_W-1:LOW_SUM_W];
      high_part_q[1] <= gain_low_carry_q[PRODUCT_W-1:LOW_SUM_W];
      high_part_q[2] <= gain_high_sum_shifted[PRODUCT_W-1:LOW_SUM_W];
      high_part_q[3] <= gain_high_carry_shifted[PRODUCT_W-1:LOW_SUM_W];
      low_sum_late_q <= low_sum_q;
      high_sum_q <= high_part_q[0] + high_part_q[1] + high_part_q[2] + high_part_q[3]
          + HIGH_SUM_W'(low_carry_q);
    end
  end

  logic signed [PRODUCT_W-1:0] product;
  logic                        gain_valid;
  data_t                       gain_data;
  logic                        gain_sat;

  assign product = {high_sum_q, low_sum_late_q};

  mbt_round_sat #(
      .IN_W (PRODUCT_W),
      .OUT_W(DATA_W),
      .SHIFT(GAIN_FRAC)
  ) u_round_gain (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(job_q[11].valid),
      .data_i (product),
      .valid_o(gain_valid),
      .data_o (gain_data),
      .sat_o  (gain_sat)
  );

  assign sat_gain_o   = gain_sat & job_q[DEPTH].valid;
  assign lane_o.valid = gain_valid & job_q[DEPTH].valid;
  assign lane_o.lane  = job_q[DEPTH].lane;
  assign lane_o.data  = gain_data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `MBT_ASSERT(no_overlap_a, start_i && flush_count_q == '0 && !flush_i |-> !busy_q, clk_i, rst_ni)

  `MBT_ASSERT(lane_order_a, lane_o.valid && lane_o.lane != '0 |-> $past(lane_o.valid) && $past
                            (lane_o.lane) == lane_o.lane - 1'b1, clk_i, rst_ni)

  `MBT_ASSERT(lane_valid_a, job_q[DEPTH].valid |-> gain_valid && comb_valid == job_q[8].valid,
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Out of range after rounding, computed without the rounders
  localparam logic signed [COMB_W-1:0] COMB_TOP =
      COMB_W'((2 ** (DATA_W - 1) - 1) * 2 ** COMB_DROP + 2 ** (COMB_DROP - 1) - 1);
  localparam logic signed [COMB_W-1:0] COMB_BOTTOM = -COMB_W'(2 ** (DATA_W - 1) * 2 ** COMB_DROP);
  localparam logic signed [PRODUCT_W-1:0] GAIN_TOP = PRODUCT_W'(
      (64'sd1 <<< (DATA_W - 1 + GAIN_FRAC)) - (64'sd1 <<< GAIN_FRAC)
      + (64'sd1 <<< (GAIN_FRAC - 1)) - 64'sd1);
  localparam logic signed [PRODUCT_W-1:0] GAIN_BOTTOM = PRODUCT_W'(
      -(64'sd1 <<< (DATA_W - 1 + GAIN_FRAC)));

  logic comb_overflow;
  logic gain_overflow;
  assign comb_overflow = comb_value > COMB_TOP || comb_value < COMB_BOTTOM;
  assign gain_overflow = product > GAIN_TOP || product < GAIN_BOTTOM;

  `MBT_ASSERT(comb_sat_flagged_a,
              job_q[6].valid && comb_overflow && !flush_i ##1 !flush_i |=> sat_comb_o, clk_i,
              rst_ni)
  `MBT_ASSERT(gain_sat_flagged_a,
              job_q[11].valid && gain_overflow && !flush_i ##1 !flush_i |=> sat_gain_o, clk_i,
              rst_ni)
`endif

endmodule
