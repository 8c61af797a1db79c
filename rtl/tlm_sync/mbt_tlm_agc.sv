// Log-domain AGC of the telemetry demodulator
//
// The gain G is a log2 amplitude in Q8.8. Its fraction picks a mantissa from
// the receiver's antilog table and its integer part a shift, and one
// multiplier scales I and then Q of each chain sample to 16 bits. The
// detector sums the matched-filter output power over a block, takes its log2
// and moves G by a fraction of the distance to the target.
module mbt_tlm_agc
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_track_tables_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tlm_agc_cfg_t             cfg_i,
    input  logic                     run_i,
    input  logic                     hold_i,
    input  logic                     clear_i,
    input  tlm_chain_sample_t        sample_i,
    input  tlm_sample_t              mf_i,
    output tlm_sample_t              sample_o,
    output logic signed [LOG2_W-1:0] gain_o,
    output logic                     limit_o,
    output logic                     sat_o
);

  `include "mbt_assert.svh"

  localparam logic signed [LOG2_W-1:0] GAIN_MIN = -16'sd2048;
  localparam logic signed [LOG2_W-1:0] GAIN_TOP = 16'sd6143;
  localparam int unsigned MANTISSA_W = 18;
  localparam int unsigned PRODUCT_W = DATA_W + MANTISSA_W;
  localparam int unsigned LOW_W = PRODUCT_W / 2;
  localparam int unsigned LEFT_W = 5;
  localparam int unsigned COARSE_W = PRODUCT_W + 24;
  localparam int unsigned SHIFTED_W = PRODUCT_W + 31;
  localparam int unsigned SPACING = 76;

  // ---------------------------------------------------------------------------
  // Gain limits
  // ---------------------------------------------------------------------------
  logic signed [LOG2_W-1:0] gain_q;
  logic signed [LOG2_W-1:0] gain_high_q;
  logic signed [LOG2_W-1:0] gain_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_high_q  <= '0;
      gain_start_q <= '0;
    end else begin
      gain_high_q <= (cfg_i.gain_max < GAIN_MIN) ? GAIN_MIN
          : (cfg_i.gain_max > GAIN_TOP) ? GAIN_TOP : cfg_i.gain_max;
      gain_start_q <= (cfg_i.gain_init < GAIN_MIN) ? GAIN_MIN
          : (cfg_i.gain_init > gain_high_q) ? gain_high_q : cfg_i.gain_init;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain application
  // ---------------------------------------------------------------------------
  logic [MANTISSA_W-1:0] mantissa_q;
  logic [    LEFT_W-1:0] left_q;
  logic [MANTISSA_W-1:0] sample_mantissa_q;
  logic [    LEFT_W-1:0] sample_left_q;
  data_t                 operand_q;
  data_t                 sample_im_q;
  logic                  lane_re_q;
  logic                  lane_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mantissa_q <= ANTILOG[0];
      left_q     <= LEFT_W'(8);
      lane_re_q  <= 1'b0;
      lane_im_q  <= 1'b0;
    end else begin
      mantissa_q <= ANTILOG[gain_q[7:0]];
      left_q     <= LEFT_W'((gain_q >>> 8) + 16'sd8);
      lane_re_q  <= sample_i.valid;
      lane_im_q  <= lane_re_q;
    end
  end

  // The multiplier reads I and then Q from one register, with no select
  // in front of its rows
  always_ff @(posedge clk_i) begin
    if (sample_i.valid) begin
      operand_q         <= sample_i.data.re;
      sample_im_q       <= sample_i.data.im;
      sample_mantissa_q <= mantissa_q;
      sample_left_q     <= left_q;
    end else if (lane_re_q) begin
      operand_q <= sample_im_q;
    end
  end

  // Product x * gm, carry-save and then two chunks
  logic [PRODUCT_W-1:0] scale_sum;
  logic [PRODUCT_W-1:0] scale_carry;

  mbt_carry_save_mult #(
      .A_W     (DATA_W),
      .B_W     (MANTISSA_W),
      .B_SIGNED(1'b0)
  ) u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(lane_re_q || lane_im_q),
      .a_i     (operand_q),
      .b_i     (sample_mantissa_q),
      .sum_o   (scale_sum),
      .carry_o (scale_carry)
  );

  logic [            4:0]  scale_valid_q;
  logic [            4:0]  scale_im_q;
  logic [  PRODUCT_W-1:0]  product_q;
  logic [      LOW_W-1:0]  scale_low;
  logic                    scale_low_carry;
  logic [      LOW_W-1:0]  scale_low_q;
  logic                    scale_low_carry_q;
  logic [PRODUCT_W-LOW_W-1:0] scale_high_sum_q;
  logic [PRODUCT_W-LOW_W-1:0] scale_high_carry_q;
  logic [PRODUCT_W-LOW_W-1:0] scale_high;
  logic signed [COARSE_W-1:0] coarse_q;
  logic signed [SHIFTED_W-1:0] shifted_q;
  logic                    unused_scale_high_carry;

  mbt_prefix_add #(
      .WIDTH(LOW_W)
  ) u_scale_low_add (
      .a_i    (scale_sum[LOW_W-1:0]),
      .b_i    (scale_carry[LOW_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (scale_low),
      .carry_o(scale_low_carry)
  );

  mbt_prefix_add #(
      .WIDTH(PRODUCT_W - LOW_W)
  ) u_scale_high_add (
      .a_i    (scale_high_sum_q),
      .b_i    (scale_high_carry_q),
      .carry_i(scale_low_carry_q),
      .sum_o  (scale_high),
      .carry_o(unused_scale_high_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
      scale_im_q    <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[3:0], lane_re_q || lane_im_q};
      scale_im_q    <= {scale_im_q[3:0], lane_im_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[0]) begin
      scale_low_q        <= scale_low;
      scale_low_carry_q  <= scale_low_carry;
      scale_high_sum_q   <= scale_sum[PRODUCT_W-1:LOW_W];
      scale_high_carry_q <= scale_carry[PRODUCT_W-1:LOW_W];
    end
    if (scale_valid_q[1]) begin
      product_q <= {scale_high, scale_low_q};
    end
    // The shift by 0 to 31 is taken in two steps, whole bytes first
    if (scale_valid_q[2]) begin
      coarse_q <= COARSE_W'($signed(product_q)) <<< {sample_left_q[4:3], 3'd0};
    end
    if (scale_valid_q[3]) begin
      shifted_q <= SHIFTED_W'(coarse_q) <<< sample_left_q[2:0];
    end
  end

  // Rounding to 16 bits, I then Q
  logic      round_valid;
  tlm_data_t round_data;
  logic      round_sat;
  tlm_data_t held_re_q;
  logic      held_sat_q;
  logic      round_im_q;

  mbt_round_sat #(
      .IN_W (SHIFTED_W),
      .OUT_W(TLM_W),
      .SHIFT(33)
  ) u_round (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scale_valid_q[4]),
      .data_i (shifted_q),
      .valid_o(round_valid),
      .data_o (round_data),
      .sat_o  (round_sat)
  );

  logic [1:0] round_im_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_im_delay_q <= '0;
      round_im_q       <= 1'b0;
      held_re_q        <= '0;
      held_sat_q       <= 1'b0;
      sample_o         <= '0;
      sat_o            <= 1'b0;
    end else begin
      round_im_delay_q <= {round_im_delay_q[0], scale_im_q[4]};
      round_im_q       <= round_im_delay_q[1];
      sample_o.valid   <= 1'b0;
      sat_o            <= 1'b0;
      if (round_valid && !round_im_delay_q[1]) begin
        held_re_q  <= round_data;
        held_sat_q <= round_sat;
      end
      if (round_valid && round_im_delay_q[1]) begin
        sample_o.valid   <= 1'b1;
        sample_o.data.re <= held_re_q;
        sample_o.data.im <= round_data;
        sat_o            <= held_sat_q || round_sat;
      end
    end
  end

  logic unused_round_im;
  assign unused_round_im = round_im_q;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  localparam int unsigned SQUARE_W = 2 * TLM_W;
  localparam int unsigned POWER_W = SQUARE_W;
  localparam int unsigned POWER_LOW_W = 17;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned ACC_W = 2 * CHUNK_W;
  localparam int unsigned BLOCK_W = 16;

  logic [SQUARE_W-1:0] square_sum[2];
  logic [SQUARE_W-1:0] square_carry[2];

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_square_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(mf_i.valid),
      .a_i     (mf_i.data.re),
      .b_i     (mf_i.data.re),
      .sum_o   (square_sum[0]),
      .carry_o (square_carry[0])
  );

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_square_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(mf_i.valid),
      .a_i     (mf_i.data.im),
      .b_i     (mf_i.data.im),
      .sum_o   (square_sum[1]),
      .carry_o (square_carry[1])
  );

  // The squares are reduced to two words, and the power is resolved in two
  // chunks. The power is at most 2^31, so it is exact modulo 2^32.
  logic [3:0][POWER_W-1:0] power_rows;
  logic [POWER_W-1:0]      power_sum;
  logic [POWER_W-1:0]      power_carry;
  logic [POWER_W-1:0]      power_sum_q;
  logic [POWER_W-1:0]      power_carry_q;
  logic [POWER_LOW_W-1:0]  power_low;
  logic                    power_low_carry;
  logic [POWER_W-1:0]      power_q;
  logic [3:0]              detect_q;

  assign power_rows = {POWER_W'(square_sum[0]), POWER_W'(square_carry[0]),
                       POWER_W'(square_sum[1]), POWER_W'(square_carry[1])};

  mbt_carry_save_tree #(
      .ROWS (4),
      .WIDTH(POWER_W)
  ) u_power_tree (
      .rows_i (power_rows),
      .sum_o  (power_sum),
      .carry_o(power_carry)
  );

  mbt_prefix_add #(
      .WIDTH(POWER_LOW_W)
  ) u_power_low_add (
      .a_i    (power_sum_q[POWER_LOW_W-1:0]),
      .b_i    (power_carry_q[POWER_LOW_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (power_low),
      .carry_o(power_low_carry)
  );

  logic [POWER_LOW_W-1:0]         power_low_q;
  logic                           power_low_carry_q;
  logic [POWER_W-POWER_LOW_W-1:0] power_high_sum_q;
  logic [POWER_W-POWER_LOW_W-1:0] power_high_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q <= '0;
    end else if (clear_i) begin
      detect_q <= '0;
    end else begin
      detect_q <= {detect_q[2:0], mf_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (detect_q[0]) begin
      power_sum_q   <= power_sum;
      power_carry_q <= power_carry;
    end
    if (detect_q[1]) begin
      power_low_q        <= power_low;
      power_low_carry_q  <= power_low_carry;
      power_high_sum_q   <= power_sum_q[POWER_W-1:POWER_LOW_W];
      power_high_carry_q <= power_carry_q[POWER_W-1:POWER_LOW_W];
    end
    if (detect_q[2]) begin
      power_q <= {power_high_sum_q + power_high_carry_q
                  + (POWER_W - POWER_LOW_W)'(power_low_carry_q), power_low_q};
    end
  end

  // Block sum in two 24-bit chunks
  logic [CHUNK_W-1:0] acc_low_q;
  logic [CHUNK_W-1:0] acc_high_q;
  logic [CHUNK_W-1:0] acc_low_next;
  logic               acc_low_carry;
  logic               acc_low_carry_q;
  logic [CHUNK_W-1:0] power_high_q;
  logic               high_valid_q;
  logic               block_first_q;
  logic               block_last_q;
  logic               block_last_low_q;
  logic [BLOCK_W-1:0] block_count_q;
  logic [BLOCK_W-1:0] block_end;
  logic               block_done_q;

  assign block_end = BLOCK_W'((BLOCK_W + 1)'(1) << cfg_i.block_log2) - BLOCK_W'(1);

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_acc_low_add (
      .a_i    (block_first_q ? '0 : acc_low_q),
      .b_i    (power_q[CHUNK_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (acc_low_next),
      .carry_o(acc_low_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q     <= 1'b0;
      block_first_q    <= 1'b1;
      block_last_q     <= 1'b0;
      block_last_low_q <= 1'b0;
      block_count_q    <= '0;
      block_done_q     <= 1'b0;
      acc_low_q        <= '0;
      acc_high_q       <= '0;
      acc_low_carry_q  <= 1'b0;
      power_high_q     <= '0;
    end else if (clear_i) begin
      high_valid_q  <= 1'b0;
      block_first_q <= 1'b1;
      block_count_q <= '0;
      block_done_q  <= 1'b0;
    end else begin
      high_valid_q <= detect_q[3];
      block_done_q <= high_valid_q && block_last_low_q;
      if (detect_q[3]) begin
        acc_low_q        <= acc_low_next;
        acc_low_carry_q  <= acc_low_carry;
        power_high_q     <= CHUNK_W'(power_q[POWER_W-1:CHUNK_W]);
        block_first_q    <= block_count_q == block_end;
        block_last_low_q <= block_count_q == block_end;
        block_count_q    <= (block_count_q == block_end) ? '0 : block_count_q + BLOCK_W'(1);
      end
      if (high_valid_q) begin
        acc_high_q   <= (block_last_q ? '0 : acc_high_q) + power_high_q
            + CHUNK_W'(acc_low_carry_q);
        block_last_q <= block_last_low_q;
      end
    end
  end

  // Block power in log2
  logic        log_valid;
  logic [ 5:0] log_int;
  logic [15:0] log_frac;
  logic        log_zero;

  mbt_log2 #(
      .IN_W(ACC_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(block_done_q),
      .value_i({acc_high_q, acc_low_q}),
      .valid_o(log_valid),
      .int_o  (log_int),
      .frac_o (log_frac),
      .zero_o (log_zero)
  );

  // ---------------------------------------------------------------------------
  // Gain loop
  // ---------------------------------------------------------------------------
  localparam int unsigned LOOP_W = 20;

  logic signed [LOOP_W-1:0] power_log2_q;
  logic signed [LOOP_W-1:0] error_q;
  logic signed [LOOP_W-1:0] step_q;
  logic signed [LOOP_W-1:0] gain_next_q;
  logic [3:0]               loop_q;
  logic [16:0]              frac_rounded;

  assign frac_rounded = (17'(log_frac) + 17'd128) >> 8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q       <= '0;
      power_log2_q <= '0;
      error_q      <= '0;
      step_q       <= '0;
      gain_next_q  <= '0;
    end else if (clear_i) begin
      loop_q <= '0;
    end else begin
      loop_q <= {loop_q[2:0], log_valid};
      if (log_valid) begin
        power_log2_q <= (log_zero ? '0 : LOOP_W'({log_int, 8'd0}) + LOOP_W'(frac_rounded))
            - LOOP_W'({cfg_i.block_log2, 8'd0});
      end
      if (loop_q[0]) begin
        error_q <= LOOP_W'(cfg_i.target) - power_log2_q;
      end
      if (loop_q[1]) begin
        step_q <= error_q >>> (5'(cfg_i.loop_shift) + 5'd1);
      end
      if (loop_q[2]) begin
        gain_next_q <= LOOP_W'(gain_q) + step_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q  <= '0;
      limit_o <= 1'b0;
    end else begin
      limit_o <= 1'b0;
      if (clear_i) begin
        gain_q <= gain_start_q;
      end else if (loop_q[3] && run_i && !hold_i) begin
        if (gain_next_q < LOOP_W'(GAIN_MIN)) begin
          gain_q  <= GAIN_MIN;
          limit_o <= 1'b1;
        end else if (gain_next_q > LOOP_W'(gain_high_q)) begin
          gain_q  <= gain_high_q;
          limit_o <= 1'b1;
        end else begin
          gain_q <= LOG2_W'(gain_next_q);
        end
      end
    end
  end

  assign gain_o = gain_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned since_input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_input_q <= SPACING;
    end else if (sample_i.valid) begin
      since_input_q <= 1;
    end else if (since_input_q < SPACING) begin
      since_input_q <= since_input_q + 1;
    end
  end

  `MBT_ASSERT(agc_spacing_a, sample_i.valid |-> since_input_q >= SPACING, clk_i, rst_ni)
`endif
  `MBT_ASSERT(agc_gain_range_a, gain_q >= GAIN_MIN && gain_q <= GAIN_TOP, clk_i, rst_ni)
  `MBT_ASSERT(agc_gain_steady_a, scale_valid_q != '0 |-> $stable(sample_mantissa_q), clk_i, rst_ni)
  `MBT_ASSERT(agc_limit_flag_a,
              loop_q[3] && run_i && !hold_i && !clear_i
              && (gain_next_q < LOOP_W'(GAIN_MIN) || gain_next_q > LOOP_W'(gain_high_q))
              |=> limit_o, clk_i, rst_ni)
  `MBT_ASSERT(agc_sat_extreme_a,
              sat_o |-> (sample_o.data.re == 16'sh7fff || sample_o.data.re == -16'sh8000
                         || sample_o.data.im == 16'sh7fff || sample_o.data.im == -16'sh8000),
              clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(agc_valid_known_a, sample_o.valid, clk_i, rst_ni)

  logic unused_flags;
  assign unused_flags = ^sample_i.flags;

endmodule
