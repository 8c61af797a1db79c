// Channel-0 C/N0 estimate, one result per interval of 2^I loop samples
//
// The interval is cut into pairs of 2^b-sample sub-blocks A and B. For each
// pair we add |A + B|^2 into S and |A - B|^2 into D, after a shift by b + 5
// that leaves 20-bit components. At the end of the interval the result is
// 10 log10((S - D) / D) plus the host's noise-bandwidth constant, through one
// log2 unit and one constant multiply.
module mbt_cn0_est
  import mbt_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cn0_cfg_t    cfg_i,
    input  loop_set_t   set_i,
    output cn0_status_t cn0_o
);

  `include "mbt_assert.svh"

  localparam int unsigned POS_W = 24;
  localparam int unsigned SUB_MAX = 10;
  localparam int unsigned INTERVAL_MAX = 24;
  localparam int unsigned PRE_SHIFT = 5;
  localparam int unsigned BLOCK_W = 48;
  localparam int unsigned SQ_W = 20;
  localparam int unsigned POWER_W = 72;
  localparam int unsigned LOG_IN_W = 64;
  localparam int unsigned LAMBDA_W = 24;
  localparam int unsigned TEN_LOG2_W = 18;
  localparam logic [TEN_LOG2_W-1:0] TEN_LOG10_TWO = 18'd197283;
  localparam int unsigned MIN_SPACING = 8;
  localparam int unsigned STEPS = 20;
  localparam int unsigned CN0_LATENCY = 34;

  typedef logic [CN0_SUB_LOG2_W-1:0] sub_log2_t;
  typedef logic [CN0_INTERVAL_LOG2_W-1:0] interval_log2_t;

  // Settings, latched on the first sample of an interval
  logic [POS_W-1:0] pos_q;
  sub_log2_t sub_q;
  interval_log2_t interval_q;
  cn0_db_t bw_q;
  sub_log2_t sub_cfg;
  interval_log2_t interval_cfg;
  sub_log2_t sub_now;
  interval_log2_t interval_now;
  cn0_db_t bw_now;

  always_comb begin
    sub_cfg = (cfg_i.sub_log2 > sub_log2_t'(SUB_MAX)) ? sub_log2_t'(SUB_MAX) : cfg_i.sub_log2;
    interval_cfg = cfg_i.interval_log2;
    if (interval_cfg > interval_log2_t'(INTERVAL_MAX)) begin
      interval_cfg = interval_log2_t'(INTERVAL_MAX);
    end
    if (interval_cfg < interval_log2_t'(sub_cfg) + 1'b1) begin
      interval_cfg = interval_log2_t'(sub_cfg) + 1'b1;
    end
  end

  assign sub_now      = (pos_q == '0) ? sub_cfg : sub_q;
  assign interval_now = (pos_q == '0) ? interval_cfg : interval_q;
  assign bw_now       = (pos_q == '0) ? cfg_i.bw_db : bw_q;

  // Position decode
  logic [POS_W-1:0] sub_mask;
  logic [POS_W-1:0] interval_mask;
  logic             sub_start;
  logic             sub_end;
  logic             second_half;
  logic             interval_end;
  logic             first_pair;

  // The start test reads the mask of the latched sub-block length. At the
  // first sample of an interval pos_q is zero, so the test holds for any mask.
  logic [POS_W-1:0] sub_mask_q;

  assign sub_mask      = (POS_W'(1) << sub_now) - 1'b1;
  assign interval_mask = (POS_W'(1) << interval_now) - 1'b1;
  assign sub_start     = (pos_q & sub_mask_q) == '0;
  assign sub_end       = (pos_q & sub_mask) == sub_mask;
  assign second_half   = pos_q[5'(sub_now)];
  assign interval_end  = (pos_q & interval_mask) == interval_mask;
  assign first_pair    = (pos_q >> sub_now) <= POS_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q      <= '0;
      sub_q      <= '0;
      sub_mask_q <= '0;
      interval_q <= interval_log2_t'(1);
      bw_q       <= '0;
    end else if (set_i.valid) begin
      sub_q      <= sub_now;
      sub_mask_q <= sub_mask;
      interval_q <= interval_now;
      bw_q       <= bw_now;
      pos_q      <= interval_end ? '0 : pos_q + 1'b1;
    end
  end

  // Tick
  logic           tick_q;
  logic           last_q;
  interval_log2_t tick_interval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q          <= 1'b0;
      last_q          <= 1'b0;
      tick_interval_q <= '0;
    end else begin
      tick_q <= set_i.valid;
      last_q <= set_i.valid && interval_end;
      if (set_i.valid) begin
        tick_interval_q <= interval_now;
      end
    end
  end

  // Sub-block sums
  logic signed [BLOCK_W-1:0] block_re;
  logic signed [BLOCK_W-1:0] block_im;
  logic block_re_settled;
  logic block_im_settled;

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (2)
  ) u_block_re (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (set_i.valid && sub_start),
      .add_i    (set_i.valid),
      .addend_i (BLOCK_W'(set_i.ch[0].re)),
      .sum_o    (block_re),
      .settled_o(block_re_settled)
  );

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (2)
  ) u_block_im (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (set_i.valid && sub_start),
      .add_i    (set_i.valid),
      .addend_i (BLOCK_W'(set_i.ch[0].im)),
      .sum_o    (block_im),
      .settled_o(block_im_settled)
  );

  // Pair timing, one flag per clock after the sample
  logic      [1:0] end_first_q;
  logic      [1:0] end_pair_q;
  logic      [1:0] pair_first_q;
  logic      [1:0] pair_last_q;
  sub_log2_t       pair_sub_q   [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_first_q  <= '0;
      end_pair_q   <= '0;
      pair_first_q <= '0;
      pair_last_q  <= '0;
      pair_sub_q   <= '{default: '0};
    end else begin
      end_first_q  <= {end_first_q[0], set_i.valid && sub_end && !second_half};
      end_pair_q   <= {end_pair_q[0], set_i.valid && sub_end && second_half};
      pair_first_q <= {pair_first_q[0], first_pair};
      pair_last_q  <= {pair_last_q[0], interval_end};
      pair_sub_q   <= '{sub_now, pair_sub_q[0]};
    end
  end

  // Sum and difference, two 24-bit chunks
  logic signed [BLOCK_W-1:0] first_re_q;
  logic signed [BLOCK_W-1:0] first_im_q;

  always_ff @(posedge clk_i) begin
    if (end_first_q[1]) begin
      first_re_q <= block_re;
      first_im_q <= block_im;
    end
  end

  typedef struct packed {
    logic [24:0] low;
    logic [23:0] high_a;
    logic [23:0] high_b;
  } split_t;

  // The low 24 bits are added in two 12-bit halves. The lower half starts a
  // clock early, when the low chunk of the block sum is already final and
  // only the carry into its high chunk is still on the way.
  typedef struct packed {
    logic [12:0] low;
    logic [11:0] middle_a;
    logic [11:0] middle_b;
  } lead_t;

  function automatic lead_t lead_add(logic [23:0] a, logic [23:0] b, logic subtract);
    lead_t result;
    logic [23:0] b_low;
    b_low = subtract ? ~b : b;
    result.low = {1'b0, a[11:0]} + {1'b0, b_low[11:0]} + 13'(subtract);
    result.middle_a = a[23:12];
    result.middle_b = b_low[23:12];
    return result;
  endfunction

  function automatic split_t split_add(lead_t lead, logic [23:0] a_high, logic [23:0] b_high,
                                       logic subtract);
    split_t result;
    logic [12:0] middle;
    middle = {1'b0, lead.middle_a} + {1'b0, lead.middle_b} + 13'(lead.low[12]);
    result.low = {middle, lead.low[11:0]};
    result.high_a = a_high;
    result.high_b = subtract ? ~b_high : b_high;
    return result;
  endfunction

  function automatic logic [BLOCK_W-1:0] split_finish(split_t part);
    logic [23:0] high;
    high = part.high_a + part.high_b + 24'(part.low[24]);
    return {high, part.low[23:0]};
  endfunction

  lead_t                     lead_q        [4];
  split_t                    part_q        [4];
  logic signed [BLOCK_W-1:0] whole_q       [4];
  logic signed [   SQ_W-1:0] scaled_q      [4];
  logic        [        2:0] stage_q;
  logic        [        2:0] first_stage_q;
  logic        [        2:0] last_stage_q;
  sub_log2_t                 stage_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q       <= '0;
      first_stage_q <= '0;
      last_stage_q  <= '0;
      stage_sub_q   <= '0;
    end else begin
      stage_q       <= {stage_q[1:0], end_pair_q[1]};
      first_stage_q <= {first_stage_q[1:0], end_pair_q[1] && pair_first_q[1]};
      last_stage_q  <= {last_stage_q[1:0], end_pair_q[1] && pair_last_q[1]};
      if (end_pair_q[1]) begin
        stage_sub_q <= pair_sub_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_pair_q[0]) begin
      lead_q[0] <= lead_add(first_re_q[23:0], block_re[23:0], 1'b0);
      lead_q[1] <= lead_add(first_im_q[23:0], block_im[23:0], 1'b0);
      lead_q[2] <= lead_add(first_re_q[23:0], block_re[23:0], 1'b1);
      lead_q[3] <= lead_add(first_im_q[23:0], block_im[23:0], 1'b1);
    end
    if (end_pair_q[1]) begin
      part_q[0] <= split_add(lead_q[0], first_re_q[47:24], block_re[47:24], 1'b0);
      part_q[1] <= split_add(lead_q[1], first_im_q[47:24], block_im[47:24], 1'b0);
      part_q[2] <= split_add(lead_q[2], first_re_q[47:24], block_re[47:24], 1'b1);
      part_q[3] <= split_add(lead_q[3], first_im_q[47:24], block_im[47:24], 1'b1);
    end
    if (stage_q[0]) begin
      for (int i = 0; i < 4; i++) begin
        whole_q[i] <= split_finish(part_q[i]);
      end
    end
    if (stage_q[1]) begin
      for (int i = 0; i < 4; i++) begin
        scaled_q[i] <= SQ_W'(whole_q[i] >>> (5'(stage_sub_q) + 5'(PRE_SHIFT)));
      end
    end
  end

  // One shared square, four operands in turn: u_re and u_im into S, then
  // w_re and w_im into D
  logic [1:0] feed_q;
  logic feeding_q;
  logic first_feed_q;
  logic last_feed_q;
  (* keep *) logic signed [SQ_W-1:0] operand_q;
  (* keep *) logic signed [SQ_W-1:0] cross_operand_q;
  logic signed [2*SQ_W-1:0] square_qq;
  logic [2:0] square_valid_q;
  logic [1:0] square_index_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q         <= '0;
      feeding_q      <= 1'b0;
      first_feed_q   <= 1'b0;
      last_feed_q    <= 1'b0;
      square_valid_q <= '0;
      square_index_q <= '{default: '0};
    end else begin
      if (stage_q[2]) begin
        feeding_q    <= 1'b1;
        feed_q       <= '0;
        first_feed_q <= first_stage_q[2];
        last_feed_q  <= last_stage_q[2];
      end else if (feeding_q) begin
        feed_q <= feed_q + 1'b1;
        if (feed_q == 2'd3) begin
          feeding_q <= 1'b0;
        end
      end
      square_valid_q <= {square_valid_q[1:0], feeding_q};
      square_index_q <= '{feed_q, square_index_q[0], square_index_q[1], square_index_q[2]};
    end
  end

  // Square in three clocks from half-width products, because one 20 x 20
  // multiply misses the clock. With x = high * 2^10 + low and low unsigned,
  // x^2 = {high^2, low^2} + high * low * 2^11. The cross product has its own
  // copy of the operand to keep the fan-out down.
  //
  // The 29-bit add of the cross product is split over the second and third
  // clocks, with the carry registered between the halves. Synthesis of the
  // whole design rebuilds the prefix adder as a ripple chain, and all 29 bits
  // of it in one clock leave no margin.
  localparam int unsigned HALF_SQ_W = SQ_W / 2;
  localparam int unsigned CROSS_SHIFT = HALF_SQ_W + 1;
  localparam int unsigned CROSS_ADD_W = 2 * SQ_W - CROSS_SHIFT;
  localparam int unsigned LOW_ADD_W = 15;
  localparam int unsigned HIGH_ADD_W = CROSS_ADD_W - LOW_ADD_W;
  localparam int unsigned LOW_SQ_W = CROSS_SHIFT + LOW_ADD_W;

  logic signed [     HALF_SQ_W-1:0] operand_high;
  logic        [     HALF_SQ_W-1:0] operand_low;
  logic signed [     HALF_SQ_W-1:0] cross_high;
  logic        [     HALF_SQ_W-1:0] cross_low;
  logic        [          SQ_W-1:0] high_square_q;
  logic        [          SQ_W-1:0] low_square_q;
  logic signed [          SQ_W-1:0] cross_q;
  logic        [        2*SQ_W-1:0] square_parts;
  logic        [     LOW_ADD_W-1:0] square_low_sum;
  logic                             square_low_carry;
  logic        [      LOW_SQ_W-1:0] square_low_q;
  logic                             square_carry_q;
  logic        [    HIGH_ADD_W-1:0] parts_high_q;
  logic signed [SQ_W-LOW_ADD_W-1:0] cross_high_q;
  logic        [    HIGH_ADD_W-1:0] square_high_sum;
  logic                             unused_square_carry;

  assign operand_high = operand_q[SQ_W-1:HALF_SQ_W];
  assign operand_low  = operand_q[HALF_SQ_W-1:0];
  assign cross_high   = cross_operand_q[SQ_W-1:HALF_SQ_W];
  assign cross_low    = cross_operand_q[HALF_SQ_W-1:0];
  assign square_parts = {high_square_q, low_square_q};

  // Lower half of the add
  mbt_prefix_add #(
      .WIDTH(LOW_ADD_W)
  ) u_square_low_add (
      .a_i    (square_parts[LOW_SQ_W-1:CROSS_SHIFT]),
      .b_i    (cross_q[LOW_ADD_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (square_low_sum),
      .carry_o(square_low_carry)
  );

  // Upper half, with the cross product's sign extended
  mbt_prefix_add #(
      .WIDTH(HIGH_ADD_W)
  ) u_square_high_add (
      .a_i    (parts_high_q),
      .b_i    (HIGH_ADD_W'(cross_high_q)),
      .carry_i(square_carry_q),
      .sum_o  (square_high_sum),
      .carry_o(unused_square_carry)
  );

  // Cross product as shifted rows of the signed high half, reduced and
  // resolved by a prefix add, because the multiply operator gives a ripple
  // final add that misses the clock. The rows are sign-extended, so the sum
  // modulo 2^SQ_W is the signed product, which fits SQ_W bits.
  logic [HALF_SQ_W-1:0][SQ_W-1:0] cross_rows;
  logic [     SQ_W-1:0]           cross_sum;
  logic [     SQ_W-1:0]           cross_carry;
  logic [     SQ_W-1:0]           cross_total;
  logic                           unused_cross_carry;

  for (genvar row = 0; row < HALF_SQ_W; row++) begin : g_cross_row
    assign cross_rows[row] = cross_low[row] ? SQ_W'(cross_high) << row : '0;
  end

  mbt_carry_save_tree #(
      .ROWS (HALF_SQ_W),
      .WIDTH(SQ_W)
  ) u_cross_tree (
      .rows_i (cross_rows),
      .sum_o  (cross_sum),
      .carry_o(cross_carry)
  );

  mbt_prefix_add #(
      .WIDTH(SQ_W)
  ) u_cross_add (
      .a_i    (cross_sum),
      .b_i    (cross_carry),
      .carry_i(1'b0),
      .sum_o  (cross_total),
      .carry_o(unused_cross_carry)
  );

  always_ff @(posedge clk_i) begin
    operand_q       <= scaled_q[feed_q];
    cross_operand_q <= scaled_q[feed_q];
    high_square_q   <= SQ_W'(operand_high * operand_high);
    low_square_q    <= SQ_W'(operand_low * operand_low);
    cross_q         <= $signed(cross_total);
    square_low_q    <= {square_low_sum, square_parts[CROSS_SHIFT-1:0]};
    square_carry_q  <= square_low_carry;
    parts_high_q    <= square_parts[2*SQ_W-1:LOW_SQ_W];
    cross_high_q    <= cross_q[SQ_W-1:LOW_ADD_W];
    square_qq       <= {square_high_sum, square_low_q};
  end

  // The accumulator controls are decoded a clock early and registered, as
  // each drives 72 bits. The feed flags cannot change in between, because
  // pairs end at least 16 clocks apart.
  logic add_s;
  logic add_d;
  logic clear_s;
  logic clear_d;
  logic last_add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_s   <= 1'b0;
      add_d   <= 1'b0;
      clear_s <= 1'b0;
      clear_d <= 1'b0;
    end else begin
      add_s   <= square_valid_q[2] && !square_index_q[2][1];
      add_d   <= square_valid_q[2] && square_index_q[2][1];
      clear_s <= square_valid_q[2] && first_feed_q && square_index_q[2] == 2'd0;
      clear_d <= square_valid_q[2] && first_feed_q && square_index_q[2] == 2'd2;
    end
  end

  assign last_add = add_d && last_feed_q && square_index_q[3] == 2'd3;

  // The accumulators take 18-bit chunks, so each chunk add is short beside
  // its 72-bit clear. A square never reaches 2^39, so the addend is
  // zero-extended and the top chunks only take carries. Four chunks settle
  // in three clocks, which the interval end sequence allows.
  localparam int unsigned POWER_CHUNK_W = 18;

  logic signed [POWER_W-1:0] power_s;
  logic signed [POWER_W-1:0] power_d;
  logic [POWER_W-1:0] power_addend;
  logic power_s_settled;
  logic power_d_settled;

  assign power_addend = POWER_W'(unsigned'(square_qq));

  mbt_wide_acc #(
      .CHUNK_W(POWER_CHUNK_W),
      .CHUNKS (POWER_W / POWER_CHUNK_W)
  ) u_power_s (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_s),
      .add_i    (add_s),
      .addend_i (power_addend),
      .sum_o    (power_s),
      .settled_o(power_s_settled)
  );

  mbt_wide_acc #(
      .CHUNK_W(POWER_CHUNK_W),
      .CHUNKS (POWER_W / POWER_CHUNK_W)
  ) u_power_d (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_d),
      .add_i    (add_d),
      .addend_i (power_addend),
      .sum_o    (power_d),
      .settled_o(power_d_settled)
  );

  // Interval end sequence, one step per clock
  logic [STEPS-1:0] step_q;
  logic last_add_q;
  logic [2:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_add_q <= 1'b0;
      settle_q   <= '0;
      step_q     <= '0;
    end else begin
      last_add_q <= last_add;
      settle_q   <= {settle_q[1:0], last_add_q};
      step_q     <= {step_q[STEPS-2:0], settle_q[2]};
    end
  end

  // S - D through a third accumulator: S, then ~D, then 1
  logic signed [POWER_W-1:0] power_diff;
  logic [POWER_W-1:0] d_hold_q;
  logic d_zero_q;
  logic diff_settled;

  always_ff @(posedge clk_i) begin
    if (step_q[0]) begin
      d_hold_q <= power_d;
      d_zero_q <= power_d == '0;
    end
  end

  // The addend is chosen a clock ahead and registered. S and D are settled by
  // then, and D is the value that d_hold_q takes. The addend is zero outside
  // the three steps, so the accumulator adds on every clock and only the
  // clear has to reach all 72 bits.
  logic [POWER_W-1:0] diff_addend_q;
  logic               diff_clear_q;

  always_ff @(posedge clk_i) begin
    if (settle_q[2]) begin
      diff_addend_q <= power_s;
    end else if (step_q[0]) begin
      diff_addend_q <= ~power_d;
    end else if (step_q[1]) begin
      diff_addend_q <= POWER_W'(1);
    end else begin
      diff_addend_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_clear_q <= 1'b0;
    end else begin
      diff_clear_q <= settle_q[2];
    end
  end

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (3)
  ) u_power_diff (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (diff_clear_q),
      .add_i    (1'b1),
      .addend_i (diff_addend_q),
      .sum_o    (power_diff),
      .settled_o(diff_settled)
  );

  // Logs of S - D and D, one after the other
  logic                no_signal_q;
  logic                log_valid;
  logic [LOG_IN_W-1:0] log_value;
  logic                log_done;
  logic [         5:0] log_int;
  logic [        15:0] log_frac;
  logic                log_zero;

  always_ff @(posedge clk_i) begin
    if (step_q[5]) begin
      no_signal_q <= power_diff[POWER_W-1] || power_diff == '0;
    end
  end

  // Each quarter of the log input has its own copy of the pick, so that the
  // select does not reach all 64 bits from one flop ahead of the leading-one
  // search
  localparam int unsigned PICKS = 4;
  localparam int unsigned PICK_W = LOG_IN_W / PICKS;

  (* keep *) logic [PICKS-1:0] pick_diff_q;
  logic [LOG_IN_W-1:0] diff_value;
  logic [LOG_IN_W-1:0] hold_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_diff_q <= '0;
    end else begin
      pick_diff_q <= {PICKS{step_q[4]}};
    end
  end

  assign log_valid  = step_q[5] || step_q[6];
  assign diff_value = LOG_IN_W'(power_diff);
  assign hold_value = LOG_IN_W'(d_hold_q);

  for (genvar i = 0; i < PICKS; i++) begin : g_log_pick
    assign log_value[i*PICK_W+:PICK_W] = pick_diff_q[i] ? diff_value[i*PICK_W+:PICK_W]
                                                        : hold_value[i*PICK_W+:PICK_W];
  end

  mbt_log2 #(
      .IN_W(LOG_IN_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(log_valid),
      .value_i(log_value),
      .valid_o(log_done),
      .int_o  (log_int),
      .frac_o (log_frac),
      .zero_o (log_zero)
  );

  logic signed [LAMBDA_W-1:0] log_signal_q;
  logic signed [LAMBDA_W-1:0] lambda_q;
  logic signed [LAMBDA_W+TEN_LOG2_W:0] scaled_lambda_qq;
  logic signed [LAMBDA_W-1:0] log_now;

  assign log_now = LAMBDA_W'({log_int, log_frac});

  // lambda * 10 log10(2) over the two clocks before its use: the shifted
  // copies of lambda for the set bits of the constant go through a carry-save
  // tree in the first, and one prefix add finishes in the second. The
  // multiply operator gives a ripple final add that misses the clock.
  localparam int unsigned SCALED_W = LAMBDA_W + TEN_LOG2_W + 1;
  localparam int unsigned TERMS = 7;
  localparam int unsigned TERM_SHIFT[TERMS] = '{17, 16, 9, 7, 5, 1, 0};

  logic [TERMS-1:0][SCALED_W-1:0] scaled_terms;
  logic [SCALED_W-1:0] scaled_sum;
  logic [SCALED_W-1:0] scaled_carry;
  logic [SCALED_W-1:0] scaled_sum_q;
  logic [SCALED_W-1:0] scaled_carry_q;
  logic [SCALED_W-1:0] scaled_total;
  logic unused_scaled_carry;

  function automatic logic [TEN_LOG2_W-1:0] term_total();
    logic [TEN_LOG2_W-1:0] total;
    total = '0;
    for (int term = 0; term < TERMS; term++) begin
      total = total | (TEN_LOG2_W'(1) << TERM_SHIFT[term]);
    end
    return total;
  endfunction

  if (term_total() != TEN_LOG10_TWO) begin : g_term_check
    $error("mbt_cn0_est: term shifts do not add up to the constant");
  end

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    assign scaled_terms[term] = SCALED_W'(lambda_q) << TERM_SHIFT[term];
  end

  mbt_carry_save_tree #(
      .ROWS (TERMS),
      .WIDTH(SCALED_W)
  ) u_scaled_tree (
      .rows_i (scaled_terms),
      .sum_o  (scaled_sum),
      .carry_o(scaled_carry)
  );

  mbt_prefix_add #(
      .WIDTH(SCALED_W)
  ) u_scaled_add (
      .a_i    (scaled_sum_q),
      .b_i    (scaled_carry_q),
      .carry_i(1'b0),
      .sum_o  (scaled_total),
      .carry_o(unused_scaled_carry)
  );

  always_ff @(posedge clk_i) begin
    if (step_q[11]) begin
      log_signal_q <= log_now;
    end
    if (step_q[12]) begin
      lambda_q <= log_signal_q - log_now;
    end
    scaled_sum_q     <= scaled_sum;
    scaled_carry_q   <= scaled_carry;
    scaled_lambda_qq <= $signed(scaled_total);
  end

  // Add the bandwidth constant and limit to Q8.8
  // The next interval can end before this result is formed, so the constant
  // is copied at the interval end and again when the end sequence starts. No
  // later interval end comes before that copy, and its own copy waits for
  // the next sequence, which starts only after this one is done.
  cn0_db_t            end_bw_q;
  cn0_db_t            result_bw_q;
  logic signed [18:0] total;
  logic signed [18:0] total_q;
  logic               limit_high;
  logic               limit_low;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_bw_q    <= '0;
      result_bw_q <= '0;
    end else begin
      if (set_i.valid && interval_end) begin
        end_bw_q <= bw_now;
      end
      if (settle_q[2]) begin
        result_bw_q <= end_bw_q;
      end
    end
  end

  assign total = 19'(scaled_lambda_qq >>> 24) + 19'(result_bw_q);

  always_ff @(posedge clk_i) begin
    if (step_q[15]) begin
      total_q <= total;
    end
  end

  assign limit_high = total_q > 19'sd32767;
  assign limit_low  = total_q < -19'sd32768;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_o.valid     <= 1'b0;
      cn0_o.cn0       <= '0;
      cn0_o.no_signal <= 1'b0;
      cn0_o.sat       <= 1'b0;
    end else begin
      cn0_o.valid <= step_q[16];
      if (step_q[16]) begin
        if (d_zero_q) begin
          cn0_o.cn0       <= 16'sh7fff;
          cn0_o.no_signal <= 1'b0;
          cn0_o.sat       <= 1'b1;
        end else if (no_signal_q) begin
          cn0_o.cn0       <= 16'sh8000;
          cn0_o.no_signal <= 1'b1;
          cn0_o.sat       <= 1'b0;
        end else begin
          cn0_o.cn0       <= limit_high ? 16'sh7fff : (limit_low ? 16'sh8000 : 16'(total_q));
          cn0_o.no_signal <= 1'b0;
          cn0_o.sat       <= limit_high || limit_low;
        end
      end
    end
  end

  assign cn0_o.tick          = tick_q;
  assign cn0_o.last          = last_q;
  assign cn0_o.interval_log2 = tick_interval_q;

  logic unused;
  assign unused = ^{set_i.index, set_i.flags, set_i.ch[3:1], block_re_settled, block_im_settled,
                    power_s_settled, power_d_settled, diff_settled, log_zero,
                    d_hold_q[POWER_W-1:LOG_IN_W], scaled_lambda_qq[23:0]};

  // Spacing and settling
  logic [3:0] since_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_set_q <= 4'hf;
    end else if (set_i.valid) begin
      since_set_q <= '0;
    end else if (since_set_q != 4'hf) begin
      since_set_q <= since_set_q + 1'b1;
    end
  end

  `MBT_ASSERT(set_spacing_a, set_i.valid |-> since_set_q >= 4'(MIN_SPACING - 1), clk_i, rst_ni)
  `MBT_ASSERT(pair_settled_a, end_pair_q[1] |-> block_re_settled && block_im_settled, clk_i, rst_ni)
  `MBT_ASSERT(power_settled_a, settle_q[2] |-> power_s_settled && power_d_settled, clk_i, rst_ni)
  `MBT_ASSERT(diff_settled_a, step_q[5] |-> diff_settled, clk_i, rst_ni)
  `MBT_ASSERT(log_pick_a, pick_diff_q == {PICKS{step_q[5]}}, clk_i, rst_ni)
  `MBT_ASSERT(one_result_a, settle_q[2] |-> step_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(bw_held_a, step_q[STEPS-1:1] != '0 |-> $stable(result_bw_q), clk_i, rst_ni)
  `MBT_ASSERT(log_in_order_a, log_done |-> step_q[11] || step_q[12], clk_i, rst_ni)
  `MBT_ASSERT(feed_idle_a, stage_q[2] |-> !feeding_q, clk_i, rst_ni)
  `MBT_ASSERT(square_positive_a, add_s || add_d |-> !square_qq[2*SQ_W-1], clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [CN0_LATENCY-1:0] last_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_delay_q <= '0;
    end else begin
      last_delay_q <= {last_delay_q[CN0_LATENCY-2:0], last_q};
    end
  end

  `MBT_ASSERT(result_latency_a, cn0_o.valid |-> last_delay_q[CN0_LATENCY-1], clk_i, rst_ni)
`endif
  `MBT_ASSERT_KNOWN(valid_known_a, cn0_o.valid, clk_i, rst_ni)

endmodule
