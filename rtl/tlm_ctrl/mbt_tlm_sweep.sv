// Sweep writer of the telemetry NCO. A frame frequency follows the predicted
// carrier at its own rate, one clock behind the ADC valid, and each sweep step
// writes the NCO in add mode so that it lands on the frame plus the step
// offset, at the frame rate. The offset k x step comes from a shift-add
// multiply, and the 64-bit sums are formed 22 bits a clock, so one step takes
// 22 clocks.
module mbt_tlm_sweep
  import mbt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Frame
    input logic        advance_i,
    input logic        load_i,
    input freq_t       load_freq_i,
    input rate_t       load_rate_i,
    input logic        recentre_i,
    input freq_t       nco_freq_i,
    input rate_t       nco_rate_i,

    // Step
    input  logic        start_i,
    input  logic [ 8:0] index_i,
    input  logic [31:0] step_i,
    output nco_cmd_t    cmd_o,
    output logic        busy_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHUNK0_W = 22;
  localparam int unsigned CHUNK1_W = 22;
  localparam int unsigned CHUNK2_W = FREQ_W - CHUNK0_W - CHUNK1_W;
  localparam int unsigned LOW1 = CHUNK0_W;
  localparam int unsigned LOW2 = CHUNK0_W + CHUNK1_W;
  localparam int unsigned MAG_W = 40;
  localparam int unsigned MAG_HALF = MAG_W / 2;
  localparam int unsigned TIMER_W = 5;
  localparam int unsigned RATE_HALF = RATE_W / 2;

  // Clocks of a step, counted from start
  localparam logic [TIMER_W-1:0] MULTIPLY_LAST = TIMER_W'(16);
  localparam logic [TIMER_W-1:0] PAUSE_FIRST = TIMER_W'(15);
  localparam logic [TIMER_W-1:0] PAUSE_LAST = TIMER_W'(16);
  localparam logic [TIMER_W-1:0] CAPTURE = TIMER_W'(17);
  localparam logic [TIMER_W-1:0] SUM0 = TIMER_W'(18);
  localparam logic [TIMER_W-1:0] SUM1 = TIMER_W'(19);
  localparam logic [TIMER_W-1:0] SUM2 = TIMER_W'(20);
  localparam logic [TIMER_W-1:0] WRITE = TIMER_W'(21);

  // -------------------------------------------------------------------------
  // Frame accumulator, carries registered between chunks
  // -------------------------------------------------------------------------
  // The ADC valid only loads the addend register, which the frame adds in
  // the next clock. The addend of the two pause clocks is dropped.
  logic [CHUNK0_W-1:0] frame0_q;
  logic [CHUNK1_W-1:0] frame1_q;
  logic [CHUNK2_W-1:0] frame2_q;
  logic                carry0_q;
  logic                carry1_q;
  rate_t               frame_rate_q;
  rate_t               addend_q;
  logic [  FREQ_W-1:0] addend;
  logic [CHUNK0_W-1:0] frame0_sum;
  logic                frame0_carry;
  logic [CHUNK1_W-1:0] frame1_sum;
  logic                frame1_carry;
  logic [CHUNK2_W-1:0] frame2_sum;
  logic                unused_frame2_carry;
  logic                busy_q;
  logic [ TIMER_W-1:0] timer_q;
  logic                pause_next;

  assign pause_next = !start_i && busy_q && timer_q >= PAUSE_FIRST - TIMER_W'(1)
      && timer_q <= PAUSE_LAST - TIMER_W'(1);
  assign addend = FREQ_W'(addend_q);

  mbt_prefix_add #(
      .WIDTH(CHUNK0_W)
  ) u_frame0_add (
      .a_i    (frame0_q),
      .b_i    (addend[LOW1-1:0]),
      .carry_i(1'b0),
      .sum_o  (frame0_sum),
      .carry_o(frame0_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK1_W)
  ) u_frame1_add (
      .a_i    (frame1_q),
      .b_i    (addend[LOW2-1:LOW1]),
      .carry_i(carry0_q),
      .sum_o  (frame1_sum),
      .carry_o(frame1_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK2_W)
  ) u_frame2_add (
      .a_i    (frame2_q),
      .b_i    (addend[FREQ_W-1:LOW2]),
      .carry_i(carry1_q),
      .sum_o  (frame2_sum),
      .carry_o(unused_frame2_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame0_q     <= '0;
      frame1_q     <= '0;
      frame2_q     <= '0;
      carry0_q     <= 1'b0;
      carry1_q     <= 1'b0;
      frame_rate_q <= '0;
      addend_q     <= '0;
    end else if (load_i || recentre_i) begin
      {frame2_q, frame1_q, frame0_q} <= load_i ? load_freq_i : nco_freq_i;
      carry0_q     <= 1'b0;
      carry1_q     <= 1'b0;
      frame_rate_q <= load_i ? load_rate_i : nco_rate_i;
      addend_q     <= '0;
    end else begin
      {carry0_q, frame0_q} <= {frame0_carry, frame0_sum};
      {carry1_q, frame1_q} <= {frame1_carry, frame1_sum};
      frame2_q <= frame2_sum;
      addend_q <= (advance_i && !pause_next) ? frame_rate_q : '0;
    end
  end

  // -------------------------------------------------------------------------
  // Offset magnitude j x step, one bit of j in two clocks
  // -------------------------------------------------------------------------
  logic [         7:0] multiplier_q;
  logic [   MAG_W-1:0] multiplicand_q;
  logic [MAG_HALF-1:0] magnitude_lo_q;
  logic [MAG_HALF-1:0] magnitude_hi_q;
  logic                magnitude_carry_q;
  logic                negative_q;
  logic [MAG_HALF-1:0] magnitude_lo_addend;
  logic [MAG_HALF-1:0] magnitude_hi_addend;
  logic [MAG_HALF-1:0] magnitude_lo_sum;
  logic                magnitude_lo_carry;
  logic [MAG_HALF-1:0] magnitude_hi_sum;
  logic                unused_magnitude_hi_carry;
  logic [         7:0] index_half;

  assign index_half = 8'((index_i + 9'd1) >> 1);
  assign magnitude_lo_addend = multiplier_q[0] ? multiplicand_q[MAG_HALF-1:0] : '0;
  assign magnitude_hi_addend = multiplier_q[0] ? multiplicand_q[MAG_W-1:MAG_HALF] : '0;

  mbt_prefix_add #(
      .WIDTH(MAG_HALF)
  ) u_magnitude_lo_add (
      .a_i    (magnitude_lo_q),
      .b_i    (magnitude_lo_addend),
      .carry_i(1'b0),
      .sum_o  (magnitude_lo_sum),
      .carry_o(magnitude_lo_carry)
  );

  mbt_prefix_add #(
      .WIDTH(MAG_HALF)
  ) u_magnitude_hi_add (
      .a_i    (magnitude_hi_q),
      .b_i    (magnitude_hi_addend),
      .carry_i(magnitude_carry_q),
      .sum_o  (magnitude_hi_sum),
      .carry_o(unused_magnitude_hi_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q            <= 1'b0;
      timer_q           <= '0;
      multiplier_q      <= '0;
      multiplicand_q    <= '0;
      magnitude_lo_q    <= '0;
      magnitude_hi_q    <= '0;
      magnitude_carry_q <= 1'b0;
      negative_q        <= 1'b0;
    end else if (start_i) begin
      busy_q            <= 1'b1;
      timer_q           <= '0;
      multiplier_q      <= index_half;
      multiplicand_q    <= MAG_W'(step_i);
      magnitude_lo_q    <= '0;
      magnitude_hi_q    <= '0;
      magnitude_carry_q <= 1'b0;
      negative_q        <= index_i != '0 && !index_i[0];
    end else if (busy_q) begin
      timer_q <= timer_q + TIMER_W'(1);
      if (timer_q == WRITE) begin
        busy_q <= 1'b0;
      end
      if (timer_q != '0 && timer_q <= MULTIPLY_LAST) begin
        if (timer_q[0]) begin
          {magnitude_carry_q, magnitude_lo_q} <= {magnitude_lo_carry, magnitude_lo_sum};
        end else begin
          magnitude_hi_q <= magnitude_hi_sum;
          magnitude_carry_q <= 1'b0;
          multiplier_q <= multiplier_q >> 1;
          multiplicand_q <= multiplicand_q << 1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Write: frame + offset - NCO frequency, frame rate - NCO rate
  // -------------------------------------------------------------------------
  // Subtractions are formed as inverted operands with the ones added at the
  // bottom of chunk 0, two of them for a negative offset. The operands shift
  // down by a chunk after each sum, so every chunk adds the low bits.
  logic [FREQ_W-1:0] frame_op_q;
  logic [FREQ_W-1:0] offset_op_q;
  logic [FREQ_W-1:0] nco_op_q;
  logic [RATE_W-1:0] rate_a_q;
  logic [RATE_W-1:0] rate_b_q;
  logic [FREQ_W-1:0] delta_q;
  logic [RATE_W-1:0] rate_delta_q;
  logic [       1:0] sum_carry_q;
  logic              rate_carry_q;
  logic [FREQ_W-1:0] offset;
  logic [      23:0] chunk_sum;
  logic [RATE_HALF:0] rate_sum;
  logic [      23:0] chunk_sum_word;
  logic [      23:0] chunk_carry_word;
  logic              unused_chunk_carry;

  // The sweep check keeps j x step below 2^31, so bits 31:0 of it hold the
  // whole offset
  assign offset = {magnitude_hi_q[RATE_W-MAG_HALF-1:0], magnitude_lo_q, 32'd0};

  mbt_carry_save_tree #(
      .ROWS (4),
      .WIDTH(24)
  ) u_chunk_tree (
      .rows_i ({24'(frame_op_q[CHUNK0_W-1:0]), 24'(offset_op_q[CHUNK0_W-1:0]),
                24'(nco_op_q[CHUNK0_W-1:0]), 24'(sum_carry_q)}),
      .sum_o  (chunk_sum_word),
      .carry_o(chunk_carry_word)
  );

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_chunk_add (
      .a_i    (chunk_sum_word),
      .b_i    (chunk_carry_word),
      .carry_i(1'b0),
      .sum_o  (chunk_sum),
      .carry_o(unused_chunk_carry)
  );

  mbt_prefix_add #(
      .WIDTH(RATE_HALF)
  ) u_rate_add (
      .a_i    (rate_a_q[RATE_HALF-1:0]),
      .b_i    (rate_b_q[RATE_HALF-1:0]),
      .carry_i(rate_carry_q),
      .sum_o  (rate_sum[RATE_HALF-1:0]),
      .carry_o(rate_sum[RATE_HALF])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_op_q   <= '0;
      offset_op_q  <= '0;
      nco_op_q     <= '0;
      rate_a_q     <= '0;
      rate_b_q     <= '0;
      delta_q      <= '0;
      rate_delta_q <= '0;
      sum_carry_q  <= '0;
      rate_carry_q <= 1'b0;
      cmd_o        <= '0;
    end else begin
      cmd_o <= '0;
      if (busy_q) begin
        unique case (timer_q)
          CAPTURE: begin
            frame_op_q   <= {frame2_q, frame1_q, frame0_q};
            offset_op_q  <= negative_q ? ~offset : offset;
            nco_op_q     <= ~nco_freq_i;
            sum_carry_q  <= negative_q ? 2'd2 : 2'd1;
            rate_a_q     <= frame_rate_q;
            rate_b_q     <= ~nco_rate_i;
            rate_carry_q <= 1'b1;
          end
          SUM0: begin
            delta_q[LOW1-1:0] <= chunk_sum[CHUNK0_W-1:0];
            sum_carry_q <= chunk_sum[CHUNK0_W+1:CHUNK0_W];
            rate_delta_q[RATE_HALF-1:0] <= rate_sum[RATE_HALF-1:0];
            rate_carry_q <= rate_sum[RATE_HALF];
            frame_op_q <= frame_op_q >> CHUNK0_W;
            offset_op_q <= offset_op_q >> CHUNK0_W;
            nco_op_q <= nco_op_q >> CHUNK0_W;
            rate_a_q <= rate_a_q >> RATE_HALF;
            rate_b_q <= rate_b_q >> RATE_HALF;
          end
          SUM1: begin
            delta_q[LOW2-1:LOW1] <= chunk_sum[CHUNK1_W-1:0];
            sum_carry_q <= chunk_sum[CHUNK1_W+1:CHUNK1_W];
            rate_delta_q[RATE_W-1:RATE_HALF] <= rate_sum[RATE_HALF-1:0];
            frame_op_q <= frame_op_q >> CHUNK1_W;
            offset_op_q <= offset_op_q >> CHUNK1_W;
            nco_op_q <= nco_op_q >> CHUNK1_W;
          end
          SUM2: begin
            delta_q[FREQ_W-1:LOW2] <= chunk_sum[CHUNK2_W-1:0];
          end
          WRITE: begin
            cmd_o.valid   <= 1'b1;
            cmd_o.mode    <= NCO_ADD;
            cmd_o.freq_en <= 1'b1;
            cmd_o.rate_en <= 1'b1;
            cmd_o.freq    <= delta_q;
            cmd_o.rate    <= rate_delta_q;
          end
          default: ;
        endcase
      end
    end
  end

  assign busy_o = busy_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  `MBT_ASSERT(carries_settled_a, busy_q && timer_q == CAPTURE |-> !carry0_q && !carry1_q, clk_i,
              rst_ni)
  `MBT_ASSERT(one_write_per_step_a, cmd_o.valid |-> cmd_o.mode == NCO_ADD && !busy_q, clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(cmd_valid_known_a, cmd_o.valid, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The chunked sums must agree with plain 64-bit arithmetic
  logic [FREQ_W-1:0] expected_delta_q;
  logic [RATE_W-1:0] expected_rate_q;
  logic [MAG_W-1:0] expected_magnitude_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      expected_magnitude_q <= MAG_W'(index_half) * MAG_W'(step_i);
    end
    if (busy_q && timer_q == CAPTURE) begin
      expected_delta_q <= {frame2_q, frame1_q, frame0_q} - nco_freq_i +
          (negative_q ? -offset : offset);
      expected_rate_q <= frame_rate_q - nco_rate_i;
    end
  end

  `MBT_ASSERT(magnitude_matches_a, busy_q && timer_q == CAPTURE |-> {magnitude_hi_q,
              magnitude_lo_q} == expected_magnitude_q, clk_i, rst_ni)
  `MBT_ASSERT(delta_matches_a, cmd_o.valid |-> cmd_o.freq == expected_delta_q &&
              cmd_o.rate == expected_rate_q, clk_i, rst_ni)
`endif

endmodule
