// Log-domain AGC on the channel-0 carrier
//
// The detector takes log2 of each channel-0 coherent sum's power per sample
// and a first-order loop moves the log2 gain towards the target. The gain is
// latched when a set arrives and one multiplier applies it to the eight lanes
// in turn, so every lane of a set sees the same gain and the ratio between
// channels never changes.
module mbt_agc
  import mbt_pkg::*;
  import mbt_track_tables_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  agc_cfg_t                 cfg_i,
    input  logic                     freeze_i,
    input  logic                     reset_gain_i,
    input  loop_set_t                set_i,
    input  coh_sum_t                 sum_i,
    output loop_set_t                set_o,
    output logic signed [LOG2_W-1:0] set_gain_o,
    output agc_status_t              status_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SQUARE_W = 16;
  localparam logic signed [15:0] GAIN_MIN = -16'sd6144;
  localparam logic signed [15:0] GAIN_TOP = 16'sd6143;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  logic [SUM_W-2:0] marks;
  logic [      5:0] top;

  assign marks = (sum_i.re[SUM_W-2:0] ^ sum_i.re[SUM_W-1:1])
               | (sum_i.im[SUM_W-2:0] ^ sum_i.im[SUM_W-1:1]);

  always_comb begin
    top = '0;
    for (int i = 0; i < SUM_W - 1; i++) begin
      if (marks[i]) begin
        top = 6'(i);
      end
    end
  end

  // Shift the larger part below 2^15
  logic        [           7:0] detect_q;
  logic signed [     SUM_W-1:0] re_q;
  logic signed [     SUM_W-1:0] im_q;
  logic        [           5:0] drop_q;
  logic        [SUM_LOG2_W-1:0] sum_log2_q;
  logic signed [  SQUARE_W-1:0] re_small_q;
  logic signed [  SQUARE_W-1:0] im_small_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q <= '0;
    end else begin
      detect_q <= {detect_q[6:0], sum_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_i.valid) begin
      re_q       <= sum_i.re;
      im_q       <= sum_i.im;
      drop_q     <= (top > 6'd14) ? top - 6'd14 : '0;
      sum_log2_q <= sum_i.sum_log2;
    end
    if (detect_q[0]) begin
      re_small_q <= SQUARE_W'(re_q >>> drop_q);
      im_small_q <= SQUARE_W'(im_q >>> drop_q);
    end
  end

  // Squares through one multiplier, real part first
  // The square is three 8 x 8 pieces, added on the next clock.
  localparam int unsigned HALF_W = SQUARE_W / 2;
  localparam int unsigned CROSS_W = SQUARE_W + 1;

  logic signed [  SQUARE_W-1:0] mul_next;
  logic signed [  SQUARE_W-1:0] mul_in_q;
  logic        [  SQUARE_W-1:0] square_low_q;
  logic        [  SQUARE_W-1:0] square_high_q;
  logic signed [    SQUARE_W:0] square_cross_q;
  logic signed [2*SQUARE_W-1:0] square_qq;
  logic        [2*SQUARE_W-1:0] square_re_q;
  logic        [  SQUARE_W-1:0] square_im_q;
  logic        [          16:0] power_low_q;
  logic        [2*SQUARE_W-1:0] power_q;

  assign mul_next = detect_q[1] ? re_small_q : im_small_q;

  // The cross product takes two clocks beside the operand register: its rows
  // are reduced to two words as the operand is picked, and a prefix add
  // resolves them on the next clock. The rows are sign-extended, so the sum
  // modulo 2^CROSS_W is the signed product.
  logic [ HALF_W-1:0][CROSS_W-1:0] cross_rows;
  logic [CROSS_W-1:0]              cross_sum;
  logic [CROSS_W-1:0]              cross_carry;
  logic [CROSS_W-1:0]              cross_sum_q;
  logic [CROSS_W-1:0]              cross_carry_q;
  logic [CROSS_W-1:0]              cross_total;
  logic                            unused_cross_carry;

  for (genvar row = 0; row < HALF_W; row++) begin : g_cross_row
    assign cross_rows[row] = mul_next[row] ? CROSS_W'($signed(
        mul_next[SQUARE_W-1:HALF_W]
    )) << row : '0;
  end

  mbt_carry_save_tree #(
      .ROWS (HALF_W),
      .WIDTH(CROSS_W)
  ) u_cross_tree (
      .rows_i (cross_rows),
      .sum_o  (cross_sum),
      .carry_o(cross_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CROSS_W)
  ) u_cross_add (
      .a_i    (cross_sum_q),
      .b_i    (cross_carry_q),
      .carry_i(1'b0),
      .sum_o  (cross_total),
      .carry_o(unused_cross_carry)
  );

  // The cross product joins above bit HALF_W, so the low bits pass and the
  // rest is one prefix add, because the plain 32-bit add missed the clock.
  localparam int unsigned UPPER_W = 2 * SQUARE_W - HALF_W - 1;

  logic [UPPER_W-1:0] square_upper;
  logic               unused_square_carry;

  mbt_prefix_add #(
      .WIDTH(UPPER_W)
  ) u_square_add (
      .a_i    ({square_high_q, square_low_q[SQUARE_W-1:HALF_W+1]}),
      .b_i    (UPPER_W'(square_cross_q)),
      .carry_i(1'b0),
      .sum_o  (square_upper),
      .carry_o(unused_square_carry)
  );

  always_ff @(posedge clk_i) begin
    mul_in_q <= mul_next;
    cross_sum_q <= cross_sum;
    cross_carry_q <= cross_carry;
    square_low_q <= mul_in_q[HALF_W-1:0] * mul_in_q[HALF_W-1:0];
    square_high_q <= $signed(mul_in_q[SQUARE_W-1:HALF_W]) * $signed(mul_in_q[SQUARE_W-1:HALF_W]);
    square_cross_q <= $signed(cross_total);
    square_qq <= {square_upper, square_low_q[HALF_W:0]};
    if (detect_q[4]) begin
      square_re_q <= square_qq;
    end
    if (detect_q[5]) begin
      square_im_q <= square_qq[31:16];
      power_low_q <= {1'b0, square_re_q[15:0]} + {1'b0, square_qq[15:0]};
    end
    if (detect_q[6]) begin
      power_q <= {square_re_q[31:16] + square_im_q + 16'(power_low_q[16]), power_low_q[15:0]};
    end
  end

  logic        log_valid;
  logic [ 5:0] log_int;
  logic [15:0] log_frac;
  logic        log_zero;

  mbt_log2 #(
      .IN_W(2 * SQUARE_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(detect_q[7]),
      .value_i(power_q),
      .valid_o(log_valid),
      .int_o  (log_int),
      .frac_o (log_frac),
      .zero_o (log_zero)
  );

  // Power per sample in Q8.8, then the loop error
  logic signed [17:0] power_log2_q;
  logic               power_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      power_log2_q  <= '0;
    end else begin
      power_valid_q <= log_valid;
      if (log_valid) begin
        power_log2_q <= log_zero ? '0
            : 18'({log_int, 8'd0}) + 18'((17'(log_frac) + 17'd128) >> 8)
              + 18'({drop_q, 9'd0}) - 18'({sum_log2_q, 9'd0});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain loop
  // ---------------------------------------------------------------------------
  // An update takes three clocks: the error, the shifted step, then the add
  // and the limit select. The limit tests compare the step with the room left
  // below each limit, so they run beside the add. Neither side overflows
  // LOOP_W bits, so the tests match those on the new gain. The room is
  // registered every clock from the gain, or from the initial gain in a reset
  // clock. It is one clock late only after a loop update, and the next update
  // is a sum later.
  //
  // The gain stays within [GAIN_MIN, gain_high], where gain_high is gain_max
  // held to GAIN_MIN and GAIN_TOP. Larger gains would shift the product out
  // of the rounding word, and the measurement unit takes gs up to 23 only.
  // A restart commit brings a new gain_init and gain_max in the same clock as
  // reset_gain_i, so the load and the room are limited from cfg_i directly.
  // The update selects the registered copy, which its room was formed from.
  localparam int unsigned LOOP_W = 20;

  logic signed [      15:0] gain_q;
  logic signed [      15:0] gain_high;
  logic signed [      15:0] gain_high_q;
  logic signed [      15:0] gain_start;
  logic        [LOOP_W-1:0] gain_error;
  logic        [LOOP_W-1:0] error_q;
  logic                     error_valid_q;
  logic signed [LOOP_W-1:0] step_q;
  logic                     step_valid_q;
  logic        [LOOP_W-1:0] gain_next;
  logic        [LOOP_W-1:0] room_low;
  logic        [LOOP_W-1:0] room_high;
  logic        [LOOP_W-1:0] room_low_q;
  logic        [LOOP_W-1:0] room_high_q;
  logic        [LOOP_W-1:0] below_low;
  logic        [LOOP_W-1:0] above_high;
  logic        [      10:0] unused_loop_carry;
  logic                     limit_low;
  logic                     limit_high;

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_error_add (
      .a_i    (LOOP_W'($signed({1'b0, cfg_i.target}))),
      .b_i    (~LOOP_W'(power_log2_q)),
      .carry_i(1'b1),
      .sum_o  (gain_error),
      .carry_o(unused_loop_carry[0])
  );

  // Error and step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      step_valid_q  <= 1'b0;
      error_q       <= '0;
      step_q        <= '0;
    end else begin
      error_valid_q <= power_valid_q;
      step_valid_q  <= error_valid_q;
      if (power_valid_q) begin
        error_q <= gain_error;
      end
      if (error_valid_q) begin
        step_q <= $signed(error_q) >>> (cfg_i.loop_shift + 4'd1);
      end
    end
  end

  // A sum is in the unit until its gain update
  logic detect_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_busy_q <= 1'b0;
    end else if (sum_i.valid) begin
      detect_busy_q <= 1'b1;
    end else if (step_valid_q) begin
      detect_busy_q <= 1'b0;
    end
  end

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_next_add (
      .a_i    (LOOP_W'(gain_q)),
      .b_i    (step_q),
      .carry_i(1'b0),
      .sum_o  (gain_next),
      .carry_o(unused_loop_carry[1])
  );

  // Limits of the gain
  always_comb begin
    gain_high = cfg_i.gain_max;
    if (cfg_i.gain_max < GAIN_MIN) begin
      gain_high = GAIN_MIN;
    end else if (cfg_i.gain_max > GAIN_TOP) begin
      gain_high = GAIN_TOP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_high_q <= '0;
    end else begin
      gain_high_q <= gain_high;
    end
  end

  // Room to each limit
  // A load sets the gain to GAIN_MIN, gain_high or gain_init, and each has
  // its own room adders from cfg_i. The choice follows the adds, because
  // cfg_i arrives late in the clock and a compare ahead of the adders missed
  // it. It tests gain_init against the raw gain_max, which skips the clamp and
  // gives the same answer whenever gain_init is at least GAIN_MIN.
  logic [LOOP_W-1:0] gain_room_low;
  logic [LOOP_W-1:0] gain_room_high;
  logic [LOOP_W-1:0] init_room_low;
  logic [LOOP_W-1:0] init_room_high;
  logic [LOOP_W-1:0] top_room_low;
  logic [LOOP_W-1:0] floor_room_high;
  logic [LOOP_W-1:0] load_room_low;
  logic [LOOP_W-1:0] load_room_high;
  logic [LOOP_W-1:0] init_order;
  logic              init_below;
  logic              init_above;

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_room_low_add (
      .a_i    (LOOP_W'(GAIN_MIN)),
      .b_i    (~LOOP_W'(gain_q)),
      .carry_i(1'b1),
      .sum_o  (gain_room_low),
      .carry_o(unused_loop_carry[2])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_room_high_add (
      .a_i    (LOOP_W'(gain_high)),
      .b_i    (~LOOP_W'(gain_q)),
      .carry_i(1'b1),
      .sum_o  (gain_room_high),
      .carry_o(unused_loop_carry[3])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_init_low_add (
      .a_i    (LOOP_W'(GAIN_MIN)),
      .b_i    (~LOOP_W'(cfg_i.gain_init)),
      .carry_i(1'b1),
      .sum_o  (init_room_low),
      .carry_o(unused_loop_carry[6])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_init_high_add (
      .a_i    (LOOP_W'(gain_high)),
      .b_i    (~LOOP_W'(cfg_i.gain_init)),
      .carry_i(1'b1),
      .sum_o  (init_room_high),
      .carry_o(unused_loop_carry[7])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_top_low_add (
      .a_i    (LOOP_W'(GAIN_MIN)),
      .b_i    (~LOOP_W'(gain_high)),
      .carry_i(1'b1),
      .sum_o  (top_room_low),
      .carry_o(unused_loop_carry[8])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_floor_high_add (
      .a_i    (LOOP_W'(gain_high)),
      .b_i    (~LOOP_W'(GAIN_MIN)),
      .carry_i(1'b1),
      .sum_o  (floor_room_high),
      .carry_o(unused_loop_carry[9])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_init_order_add (
      .a_i    (LOOP_W'(cfg_i.gain_max)),
      .b_i    (~LOOP_W'(cfg_i.gain_init)),
      .carry_i(1'b1),
      .sum_o  (init_order),
      .carry_o(unused_loop_carry[10])
  );

  assign init_below = cfg_i.gain_init < GAIN_MIN;
  assign init_above = cfg_i.gain_init > GAIN_TOP || init_order[LOOP_W-1];

  always_comb begin
    gain_start     = cfg_i.gain_init;
    load_room_low  = init_room_low;
    load_room_high = init_room_high;
    if (init_below) begin
      gain_start     = GAIN_MIN;
      load_room_low  = '0;
      load_room_high = floor_room_high;
    end else if (init_above) begin
      gain_start     = gain_high;
      load_room_low  = top_room_low;
      load_room_high = '0;
    end
  end

  assign room_low  = reset_gain_i ? load_room_low : gain_room_low;
  assign room_high = reset_gain_i ? load_room_high : gain_room_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_low_q  <= '0;
      room_high_q <= '0;
    end else begin
      room_low_q  <= room_low;
      room_high_q <= room_high;
    end
  end

  // Limit tests, by the sign of a difference
  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_low_test (
      .a_i    (step_q),
      .b_i    (~room_low_q),
      .carry_i(1'b1),
      .sum_o  (below_low),
      .carry_o(unused_loop_carry[4])
  );

  mbt_prefix_add #(
      .WIDTH(LOOP_W)
  ) u_high_test (
      .a_i    (room_high_q),
      .b_i    (~step_q),
      .carry_i(1'b1),
      .sum_o  (above_high),
      .carry_o(unused_loop_carry[5])
  );

  assign limit_low  = below_low[LOOP_W-1];
  assign limit_high = above_high[LOOP_W-1];

  logic unused_loop;
  assign unused_loop = ^{unused_loop_carry, below_low[LOOP_W-2:0], above_high[LOOP_W-2:0],
                         init_order[LOOP_W-2:0], gain_next[LOOP_W-1:16]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q              <= '0;
      status_o.gain_limit <= 1'b0;
    end else begin
      status_o.gain_limit <= 1'b0;
      if (reset_gain_i) begin
        gain_q <= gain_start;
      end else if (step_valid_q && !freeze_i) begin
        status_o.gain_limit <= limit_low || limit_high;
        gain_q <= limit_low ? GAIN_MIN : limit_high ? gain_high_q : 16'(gain_next);
      end
    end
  end

  assign status_o.gain_log2 = gain_q;
  assign status_o.frozen    = freeze_i;

  // ---------------------------------------------------------------------------
  // Gain application
  // ---------------------------------------------------------------------------
  loop_set_t                set_q;
  logic                     busy_q;
  logic        [LANE_W-1:0] lane_q;
  logic                     lane_start_q;
  logic        [      17:0] mantissa_q;
  logic signed [       6:0] right_q;
  logic signed [      15:0] applied_q;

  logic                     lane_done;
  logic signed [      71:0] product;
  data_t                    lane_value;

  assign lane_value = lane_q[0] ? set_q.ch[lane_q[LANE_W-1:1]].im : set_q.ch[lane_q[LANE_W-1:1]].re;

  logic signed [71:0] unused_result_1;

  mbt_scale_mult u_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (lane_start_q),
      .a_i      (33'(lane_value)),
      .b_i      (33'(mantissa_q)),
      .shift_i  ('0),
      .done_o   (lane_done),
      .product_o(product),
      .result_o (unused_result_1)
  );

  // Round half to even by a variable shift, then limit to 24 bits. The shift
  // is split into a byte step and a bit step on two clocks, and the masks for
  // the rounding bit and the bits below it come from registers, since the
  // shift is fixed for the whole set.
  localparam int unsigned PRODUCT_W = 72;

  logic [PRODUCT_W-1:0] sticky_mask_q;
  logic [PRODUCT_W-1:0] half_mask_q;
  logic                 shift_right_q;
  logic [          2:0] right_fine_q;
  logic [          6:0] left_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PRODUCT_W; i++) begin
      sticky_mask_q[i] <= $signed(8'(i)) < $signed(8'(right_q)) - 8'sd1;
      half_mask_q[i]   <= $signed(8'(i)) == $signed(8'(right_q)) - 8'sd1;
    end
    shift_right_q <= right_q > 7'sd0;
    right_fine_q  <= right_q[2:0];
    left_q        <= 7'(-right_q);
  end

  logic                        coarse_valid_q;
  logic        [   LANE_W-1:0] coarse_lane_q;
  logic signed [PRODUCT_W-1:0] coarse_q;
  logic                        coarse_half_q;
  logic                        coarse_sticky_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_valid_q <= 1'b0;
    end else begin
      coarse_valid_q <= lane_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_done) begin
      coarse_lane_q   <= lane_q;
      coarse_half_q   <= |(PRODUCT_W'(product) & half_mask_q);
      coarse_sticky_q <= |(PRODUCT_W'(product) & sticky_mask_q);
      if (right_q > 7'sd0) begin
        coarse_q <= product >>> {right_q[5:3], 3'd0};
      end else begin
        coarse_q <= product;
      end
    end
  end

  logic                        round_valid_q;
  logic        [   LANE_W-1:0] round_lane_q;
  logic signed [PRODUCT_W-1:0] shifted_q;
  logic                        half_q;
  logic                        sticky_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= coarse_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coarse_valid_q) begin
      round_lane_q <= coarse_lane_q;
      half_q       <= coarse_half_q;
      sticky_q     <= coarse_sticky_q;
      if (shift_right_q) begin
        shifted_q <= coarse_q >>> right_fine_q;
      end else begin
        shifted_q <= coarse_q <<< left_q;
      end
    end
  end

  localparam data_t DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam data_t DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  logic  in_range;
  logic  round_up;
  data_t rounded;
  logic  lane_sat;

  assign in_range = (&shifted_q[71:DATA_W-1]) || !(|shifted_q[71:DATA_W-1]);
  assign round_up = half_q && (sticky_q || shifted_q[0]);

  always_comb begin
    lane_sat = 1'b0;
    rounded  = shifted_q[DATA_W-1:0] + data_t'(round_up);
    if (!in_range) begin
      lane_sat = 1'b1;
      rounded  = shifted_q[71] ? DATA_MIN : DATA_MAX;
    end else if (round_up && shifted_q[DATA_W-1:0] == DATA_MAX) begin
      lane_sat = 1'b1;
      rounded  = DATA_MAX;
    end
  end

  // Set capture and lane sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      lane_q       <= '0;
      lane_start_q <= 1'b0;
      set_q        <= '0;
      set_o        <= '0;
      set_gain_o   <= '0;
      mantissa_q   <= '0;
      right_q      <= '0;
      applied_q    <= '0;
    end else begin
      lane_start_q <= 1'b0;
      set_o.valid  <= 1'b0;
      if (set_i.valid && !busy_q) begin
        busy_q       <= 1'b1;
        lane_q       <= '0;
        lane_start_q <= 1'b1;
        set_q        <= set_i;
        applied_q    <= gain_q;
        mantissa_q   <= ANTILOG[gain_q[7:0]];
        right_q      <= 7'sd17 - 7'(gain_q >>> 8);
      end
      if (lane_done && lane_q != LANE_W'(LANES - 1)) begin
        lane_q <= lane_q + LANE_W'(1);
      end
      if (round_valid_q) begin
        if (round_lane_q[0]) begin
          set_q.ch[round_lane_q[LANE_W-1:1]].im <= rounded;
        end else begin
          set_q.ch[round_lane_q[LANE_W-1:1]].re <= rounded;
        end
        if (lane_sat) begin
          set_q.flags.agc <= 1'b1;
        end
        if (round_lane_q == LANE_W'(LANES - 1)) begin
          busy_q <= 1'b0;
          set_o <= set_q;
          set_o.valid <= 1'b1;
          set_gain_o <= applied_q;
          if (round_lane_q[0]) begin
            set_o.ch[round_lane_q[LANE_W-1:1]].im <= rounded;
          end
          if (lane_sat) begin
            set_o.flags.agc <= 1'b1;
          end
        end
      end
      if (lane_done && lane_q != LANE_W'(LANES - 1)) begin
        lane_start_q <= 1'b1;
      end
    end
  end

  `MBT_ASSERT(gain_constant_in_set_a, busy_q && $past(busy_q) |-> applied_q == $past(applied_q),
              clk_i, rst_ni)
  `MBT_ASSERT(mantissa_matches_gain_a, busy_q |-> mantissa_q == ANTILOG[applied_q[7:0]], clk_i,
              rst_ni)
  `MBT_ASSERT(set_spacing_a, set_i.valid |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(sum_spacing_a, sum_i.valid |-> !detect_busy_q, clk_i, rst_ni)
  `MBT_ASSERT(
      gain_limit_flag_a,
      (step_valid_q && !freeze_i && !reset_gain_i && (limit_low || limit_high)) |=> status_o.gain_limit,
      clk_i, rst_ni)
  `MBT_ASSERT(gain_in_range_a, gain_q >= GAIN_MIN && gain_q <= GAIN_TOP, clk_i, rst_ni)
  `MBT_ASSERT(gain_high_range_a, gain_high_q >= GAIN_MIN && gain_high_q <= GAIN_TOP, clk_i, rst_ni)
  `MBT_ASSERT(gain_load_a, reset_gain_i |=> gain_q == $past(gain_start) && !status_o.gain_limit,
              clk_i, rst_ni)
  `MBT_ASSERT(gain_start_range_a, gain_start >= GAIN_MIN && gain_start <= gain_high, clk_i, rst_ni)
`ifndef SYNTHESIS
  logic gain_update;

  assign gain_update = step_valid_q && !freeze_i && !reset_gain_i;

  `MBT_ASSERT(gain_update_range_a, gain_update |=> gain_q <= $past(gain_high_q), clk_i, rst_ni)
`endif
  `MBT_ASSERT(
      room_current_a,
      step_valid_q |-> room_low_q == LOOP_W'(GAIN_MIN - gain_q) && room_high_q == LOOP_W'(gain_high_q - gain_q),
      clk_i, rst_ni)

endmodule
