// Carrier NCO with steering writes and the tracking-limit clamp.
// Frequency, rate and phase are carry-skewed chains of chunks one clock apart
// (position k holds chunk k of the sample that position 0 held k clocks ago),
// and every write rides the same skew so all chunks switch on one sample.
// A late comparator watches the deskewed frequency on a 2^36 grid and, when a
// limit is near, injects a load through the same write path.
module mbt_nco
  import mbt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  nco_cmd_t                  cmd_i,
    input  phase_word_t               phase_word_i,
    input  freq_t                     limit_lo_i,
    input  freq_t                     limit_hi_i,
    output logic                      theta_valid_o,
    output logic        [PHASE_W-1:0] theta_o,
    output nco_status_t               status_o
);

  `include "mbt_assert.svh"

  localparam int unsigned F0_W = 16;
  localparam int unsigned F1_W = 24;
  localparam int unsigned F2_W = FREQ_W - F0_W - F1_W;
  localparam int unsigned R0_W = 16;
  localparam int unsigned R1_W = RATE_W - R0_W;
  localparam int unsigned GRID = 36;
  localparam int unsigned COARSE_W = FREQ_W - GRID;
  localparam int unsigned COARSE_HALF = COARSE_W / 2;
  localparam int unsigned HISTORY = 4;

  typedef logic signed [COARSE_W-1:0] coarse_t;

  // ---------------------------------------------------------------------------
  // Limit thresholds
  // ---------------------------------------------------------------------------
  // Index 0 and 1 are the high trip and load points, 2 and 3 the low ones.
  // The offsets are multiples of 2^36, so only the top 28 bits are added, in
  // a two-clock split add whose halves update on the same edge. A limit change
  // therefore never shows half done.
  localparam coarse_t [3:0] LIMIT_OFFSET = {
    COARSE_W'(2), COARSE_W'(1), -COARSE_W'(2), -COARSE_W'(1)
  };

  freq_t [3:0] limit_base;
  assign limit_base = {limit_lo_i, limit_lo_i, limit_hi_i, limit_hi_i};

  logic [3:0][COARSE_HALF:0] limit_low_q;
  logic [3:0][COARSE_HALF-1:0] limit_base_high_q;
  logic [3:0][GRID-1:0] limit_fine_q;
  freq_t [3:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_low_q       <= '0;
      limit_base_high_q <= '0;
      limit_fine_q      <= '0;
      limit_q           <= '0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        limit_low_q[i] <= {1'b0, limit_base[i][GRID+:COARSE_HALF]}
            + {1'b0, LIMIT_OFFSET[i][COARSE_HALF-1:0]};
        limit_base_high_q[i] <= limit_base[i][FREQ_W-1-:COARSE_HALF];
        limit_fine_q[i] <= limit_base[i][GRID-1:0];
        limit_q[i] <= {
          limit_base_high_q[i] + LIMIT_OFFSET[i][COARSE_W-1:COARSE_HALF]
              + COARSE_HALF'(limit_low_q[i][COARSE_HALF]),
          limit_low_q[i][COARSE_HALF-1:0],
          limit_fine_q[i]
        };
      end
    end
  end

  // The comparator sees real limits four clocks after reset, and no trip is
  // taken before that.
  logic [3:0] limit_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_ready_q <= '0;
    end else begin
      limit_ready_q <= {limit_ready_q[2:0], 1'b1};
    end
  end

  freq_t trip_hi_at;
  freq_t load_hi;
  freq_t trip_lo_at;
  freq_t load_lo;
  assign trip_hi_at = limit_q[0];
  assign load_hi    = limit_q[1];
  assign trip_lo_at = limit_q[2];
  assign load_lo    = limit_q[3];

  // ---------------------------------------------------------------------------
  // Write merge at position 0
  // ---------------------------------------------------------------------------
  logic                trip_hi_q;
  logic                trip_lo_q;
  logic  [HISTORY-1:0] write_history_q;
  logic                port_freq;
  logic                port_rate;
  logic                clamp_apply;
  logic                freq_write;
  logic                freq_load;
  logic                rate_write;
  logic                rate_load;
  freq_t               freq_value;
  rate_t               rate_value;

  assign port_freq = cmd_i.valid & cmd_i.freq_en;
  assign port_rate = cmd_i.valid & cmd_i.rate_en;

  // A trip is dropped when a frequency write landed after the sample it
  // compared, otherwise an in-range write made after a clamp would be undone.
  assign clamp_apply = (trip_hi_q | trip_lo_q) & limit_ready_q[3] & ~(|write_history_q) & ~port_freq;

  always_comb begin
    freq_write = port_freq;
    freq_load  = cmd_i.mode == NCO_LOAD;
    rate_write = port_rate;
    rate_load  = cmd_i.mode == NCO_LOAD;
    freq_value = cmd_i.freq;
    rate_value = cmd_i.rate;
    if (clamp_apply) begin
      freq_write = 1'b1;
      freq_load  = 1'b1;
      rate_write = 1'b1;
      rate_load  = 1'b1;
      freq_value = trip_hi_q ? load_hi : load_lo;
      rate_value = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Skewed write and valid
  // ---------------------------------------------------------------------------
  logic [     2:1] valid_pos_q;
  logic            freq_add_pos_q;
  logic [     2:1] freq_load_pos_q;
  logic [F1_W-1:0] freq_offset_1_q;
  logic            rate_write_pos_q;
  logic            rate_load_pos_q;
  logic [F1_W-1:0] freq_value_1_q;
  logic [F2_W-1:0] freq_value_1_high_q;
  logic [F2_W-1:0] freq_value_2_q;
  logic [R1_W-1:0] rate_value_1_q;

  // The middle chunk's add value is gated here, a clock early, so the write
  // decode stays off the chunk's carry-save add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pos_q         <= '0;
      freq_add_pos_q      <= 1'b0;
      freq_load_pos_q     <= '0;
      freq_offset_1_q     <= '0;
      rate_write_pos_q    <= 1'b0;
      rate_load_pos_q     <= 1'b0;
      freq_value_1_q      <= '0;
      freq_value_1_high_q <= '0;
      freq_value_2_q      <= '0;
      rate_value_1_q      <= '0;
    end else begin
      valid_pos_q         <= {valid_pos_q[1], valid_i};
      freq_add_pos_q      <= freq_write & ~freq_load;
      freq_load_pos_q     <= {freq_load_pos_q[1], freq_write & freq_load};
      freq_offset_1_q     <= freq_write & ~freq_load ? freq_value[F0_W+:F1_W] : '0;
      rate_write_pos_q    <= rate_write;
      rate_load_pos_q     <= rate_load;
      freq_value_1_q      <= freq_value[F0_W+:F1_W];
      freq_value_1_high_q <= freq_value[FREQ_W-1-:F2_W];
      freq_value_2_q      <= freq_value_1_high_q;
      rate_value_1_q      <= rate_value[RATE_W-1-:R1_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Rate chunks
  // ---------------------------------------------------------------------------
  logic [R0_W-1:0] rate_0_q;
  logic [R1_W-1:0] rate_1_q;
  logic            rate_carry_q;
  logic [  R0_W:0] rate_0_sum;
  logic [R0_W-1:0] rate_0_d;
  logic [R1_W-1:0] rate_1_d;

  // The clamp only loads, so the adders of position 0 take the port values
  // and the clamp reaches no further than the load select.
  assign rate_0_sum = {1'b0, rate_0_q} + {1'b0, cmd_i.rate[R0_W-1:0]};

  always_comb begin
    rate_0_d = rate_0_q;
    if (rate_write) rate_0_d = rate_load ? rate_value[R0_W-1:0] : rate_0_sum[R0_W-1:0];
    rate_1_d = rate_1_q;
    if (rate_write_pos_q) begin
      rate_1_d = rate_load_pos_q ? rate_value_1_q : rate_1_q + rate_value_1_q + R1_W'(rate_carry_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_0_q     <= '0;
      rate_1_q     <= '0;
      rate_carry_q <= 1'b0;
    end else begin
      rate_0_q     <= rate_0_d;
      rate_1_q     <= rate_1_d;
      rate_carry_q <= rate_write & ~rate_load & rate_0_sum[R0_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency chunks
  // ---------------------------------------------------------------------------
  logic [F0_W-1:0] freq_0_q;
  logic [F1_W-1:0] freq_1_q;
  logic [F2_W-1:0] freq_2_q;
  logic [     1:0] freq_carry_1_q;
  logic [     1:0] freq_carry_2_q;
  logic            freq_carry_2_add_q;
  logic [F0_W+1:0] freq_0_sum;
  logic [F1_W-1:0] freq_1_sum;
  logic [F2_W-1:0] freq_2_sum;
  logic [F2_W-1:0] addend_2_q;
  logic [F0_W-1:0] step_0;
  logic [F1_W-1:0] step_1;
  logic [F0_W-1:0] offset_0;
  logic [F1_W-1:0] offset_1;
  logic [F2_W-1:0] offset_2;

  assign step_0   = valid_i ? rate_0_q : '0;
  assign step_1   = valid_pos_q[1] ? {{(F1_W - R1_W) {rate_1_q[R1_W-1]}}, rate_1_q} : '0;

  assign offset_0 = port_freq & cmd_i.mode == NCO_ADD ? cmd_i.freq[F0_W-1:0] : '0;
  assign offset_1 = freq_offset_1_q;
  assign offset_2 = freq_add_pos_q ? freq_value_1_high_q : '0;

  // Low chunk: one carry-save level, then a prefix add
  logic [F0_W-1:0] freq_0_level_sum;
  logic [  F0_W:0] freq_0_level_carry;

  assign freq_0_level_sum   = freq_0_q ^ step_0 ^ offset_0;
  assign freq_0_level_carry = {freq_0_q & step_0 | freq_0_q & offset_0 | step_0 & offset_0, 1'b0};

  mbt_prefix_add #(
      .WIDTH(F0_W + 1)
  ) u_freq_0_add (
      .a_i    ({1'b0, freq_0_level_sum}),
      .b_i    (freq_0_level_carry),
      .carry_i(1'b0),
      .sum_o  (freq_0_sum[F0_W:0]),
      .carry_o(freq_0_sum[F0_W+1])
  );

  // Middle chunk: two carry-save levels take the four terms to two words.
  // The upper bit of the incoming carry (0 .. 2) enters the second level and
  // the lower bit is the carry-in of the final 24-bit add. The carry to the
  // top chunk is passed on in two parts, the bits that the two levels push
  // above the chunk and the carry out of the add, so nothing follows the add.
  logic [F1_W-1:0] freq_1_level_sum;
  logic [  F1_W:0] freq_1_level_carry;
  logic [F1_W-1:0] freq_1_carry_in;
  logic [F1_W-1:0] freq_1_majority;
  logic [F1_W-1:0] freq_1_word_sum;
  logic [F1_W-1:0] freq_1_word_carry;
  logic            freq_1_add_carry;

  assign freq_1_level_sum = freq_1_q ^ step_1 ^ offset_1;
  assign freq_1_level_carry = {freq_1_q & step_1 | freq_1_q & offset_1 | step_1 & offset_1, 1'b0};
  assign freq_1_carry_in = F1_W'({freq_carry_1_q[1], 1'b0});
  assign freq_1_word_sum = freq_1_level_sum ^ freq_1_level_carry[F1_W-1:0] ^ freq_1_carry_in;
  assign freq_1_majority = freq_1_level_sum & freq_1_level_carry[F1_W-1:0]
      | freq_1_level_sum & freq_1_carry_in | freq_1_level_carry[F1_W-1:0] & freq_1_carry_in;
  assign freq_1_word_carry = {freq_1_majority[F1_W-2:0], 1'b0};

  mbt_prefix_add u_freq_1_add (
      .a_i    (freq_1_word_sum),
      .b_i    (freq_1_word_carry),
      .carry_i(freq_carry_1_q[0]),
      .sum_o  (freq_1_sum),
      .carry_o(freq_1_add_carry)
  );

  logic [1:0] freq_1_level_out;

  assign freq_1_level_out = 2'(freq_1_level_carry[F1_W]) + 2'(freq_1_majority[F1_W-1]);

  // The top chunk's add write and its rate step (0 or -1, the sign of the
  // rate) are known a clock ahead, so they are merged into one addend then.
  // Only the carry from the middle chunk is left for the chunk's own clock.
  logic [F2_W-1:0] addend_2;
  logic            unused_addend_2_carry;

  // Adding all ones takes one off, for a negative rate on a valid sample
  mbt_prefix_add u_addend_2_add (
      .a_i    (offset_2),
      .b_i    ({F2_W{valid_pos_q[1] & rate_1_q[R1_W-1]}}),
      .carry_i(1'b0),
      .sum_o  (addend_2),
      .carry_o(unused_addend_2_carry)
  );

  logic [F2_W-1:0] freq_2_word_sum;
  logic [F2_W-1:0] freq_2_word_carry;
  logic [F2_W-1:0] freq_2_carry_in;
  logic            unused_freq_2_carry;

  assign freq_2_carry_in = F2_W'(freq_carry_2_q);
  assign freq_2_word_sum = freq_2_q ^ addend_2_q ^ freq_2_carry_in;
  assign freq_2_word_carry = {
    freq_2_q[F2_W-2:0] & addend_2_q[F2_W-2:0]
        | freq_2_q[F2_W-2:0] & freq_2_carry_in[F2_W-2:0]
        | addend_2_q[F2_W-2:0] & freq_2_carry_in[F2_W-2:0],
    1'b0
  };

  mbt_prefix_add u_freq_2_add (
      .a_i    (freq_2_word_sum),
      .b_i    (freq_2_word_carry),
      .carry_i(freq_carry_2_add_q),
      .sum_o  (freq_2_sum),
      .carry_o(unused_freq_2_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_0_q           <= '0;
      freq_1_q           <= '0;
      freq_2_q           <= '0;
      freq_carry_1_q     <= '0;
      freq_carry_2_q     <= '0;
      freq_carry_2_add_q <= 1'b0;
      addend_2_q         <= '0;
    end else begin
      addend_2_q <= addend_2;

      if (freq_write & freq_load) begin
        freq_0_q       <= freq_value[F0_W-1:0];
        freq_carry_1_q <= '0;
      end else begin
        freq_0_q       <= freq_0_sum[F0_W-1:0];
        freq_carry_1_q <= freq_0_sum[F0_W+:2];
      end

      if (freq_load_pos_q[1]) begin
        freq_1_q           <= freq_value_1_q;
        freq_carry_2_q     <= '0;
        freq_carry_2_add_q <= 1'b0;
      end else begin
        freq_1_q           <= freq_1_sum[F1_W-1:0];
        freq_carry_2_q     <= freq_1_level_out;
        freq_carry_2_add_q <= freq_1_add_carry;
      end

      if (freq_load_pos_q[2]) begin
        freq_2_q <= freq_value_2_q;
      end else begin
        freq_2_q <= freq_2_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase accumulator
  // ---------------------------------------------------------------------------
  // Three chunks of 16 bits, one clock apart like the frequency. Chunk 0 adds
  // frequency bits 16 to 31 at position 1, chunk 1 bits 32 to 47 at position 2
  // and chunk 2 bits 48 to 63 at position 3.
  localparam int unsigned CHUNK_W = PHASE_W / 3;
  localparam int unsigned SPLIT_W = F1_W - CHUNK_W;
  localparam int unsigned WORD_LOW_W = 2 * CHUNK_W - PHASE_W / 2;
  localparam int unsigned WORD_HIGH_W = PHASE_WORD_W - WORD_LOW_W;

  logic        [CHUNK_W-1:0] acc_0_q;
  logic        [CHUNK_W-1:0] acc_1_q;
  logic        [CHUNK_W-1:0] acc_2_q;
  logic                      acc_carry_0_q;
  logic                      acc_carry_1_q;
  logic        [SPLIT_W-1:0] addend_1_low_q;
  logic        [CHUNK_W-1:0] addend_2_acc_q;
  phase_word_t               phase_word_q;

  // The accumulator adds gate the frequency with their own copies of the
  // valid flags, kept apart from the rest of the valid fan-out.
  (* keep *)logic                      acc_0_valid_q;
  (* keep *)logic                      acc_1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_0_valid_q <= 1'b0;
      acc_1_valid_q <= 1'b0;
    end else begin
      acc_0_valid_q <= valid_i;
      acc_1_valid_q <= valid_pos_q[1];
    end
  end

  logic [CHUNK_W-1:0] acc_0_sum;
  logic [CHUNK_W-1:0] acc_1_sum;
  logic [CHUNK_W-1:0] acc_2_sum;
  logic               acc_0_carry;
  logic               acc_1_carry;
  logic               unused_acc_2_carry;

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_acc_0_add (
      .a_i    (acc_0_q),
      .b_i    (freq_1_q[CHUNK_W-1:0] & {CHUNK_W{acc_0_valid_q}}),
      .carry_i(1'b0),
      .sum_o  (acc_0_sum),
      .carry_o(acc_0_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_acc_1_add (
      .a_i    (acc_1_q),
      .b_i    ({freq_2_q[CHUNK_W-SPLIT_W-1:0] & {(CHUNK_W - SPLIT_W) {acc_1_valid_q}}, addend_1_low_q}),
      .carry_i(acc_carry_0_q),
      .sum_o  (acc_1_sum),
      .carry_o(acc_1_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_acc_2_add (
      .a_i    (acc_2_q),
      .b_i    (addend_2_acc_q),
      .carry_i(acc_carry_1_q),
      .sum_o  (acc_2_sum),
      .carry_o(unused_acc_2_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_0_q        <= '0;
      acc_1_q        <= '0;
      acc_2_q        <= '0;
      acc_carry_0_q  <= 1'b0;
      acc_carry_1_q  <= 1'b0;
      addend_1_low_q <= '0;
      addend_2_acc_q <= '0;
      phase_word_q   <= '0;
    end else begin
      acc_0_q        <= acc_0_sum;
      acc_carry_0_q  <= acc_0_carry;
      acc_1_q        <= acc_1_sum;
      acc_carry_1_q  <= acc_1_carry;
      acc_2_q        <= acc_2_sum;
      addend_1_low_q <= valid_pos_q[1] ? freq_1_q[F1_W-1-:SPLIT_W] : '0;
      addend_2_acc_q <= valid_pos_q[2] ? freq_2_q[F2_W-1-:CHUNK_W] : '0;
      phase_word_q   <= phase_word_i;
    end
  end

  // Output phase
  // The top chunk of a sample is added only one clock after its theta is due,
  // so theta takes that add's result directly, with the phase word folded in
  // by a carry-save level. The carry of the phase word's low part out of
  // chunk 1 picks one of two adds, so it stays off the add itself.
  logic [WORD_LOW_W:0] theta_1_high;
  logic [CHUNK_W-1:0] theta_2_level_sum;
  logic [CHUNK_W-1:0] theta_2_level_carry;
  logic [CHUNK_W-1:0] theta_2_sum;
  logic [CHUNK_W-1:0] theta_2_sum_carried;
  logic [CHUNK_W-1:0] theta_2;
  logic unused_theta_2_carry;
  logic unused_theta_2_carried_carry;

  assign theta_1_high = (WORD_LOW_W + 1)'(acc_1_q[CHUNK_W-1-:WORD_LOW_W])
      + (WORD_LOW_W + 1)'(phase_word_q[WORD_LOW_W-1:0]);

  assign theta_2_level_sum = acc_2_q ^ addend_2_acc_q ^ phase_word_q[PHASE_WORD_W-1-:WORD_HIGH_W];
  assign theta_2_level_carry = {
    acc_2_q[CHUNK_W-2:0] & addend_2_acc_q[CHUNK_W-2:0]
        | acc_2_q[CHUNK_W-2:0] & phase_word_q[WORD_LOW_W+:CHUNK_W-1]
        | addend_2_acc_q[CHUNK_W-2:0] & phase_word_q[WORD_LOW_W+:CHUNK_W-1],
    1'b0
  };

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_theta_2_add (
      .a_i    (theta_2_level_sum),
      .b_i    (theta_2_level_carry),
      .carry_i(acc_carry_1_q),
      .sum_o  (theta_2_sum),
      .carry_o(unused_theta_2_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_theta_2_carried_add (
      .a_i    (theta_2_level_sum),
      .b_i    ({theta_2_level_carry[CHUNK_W-1:1], 1'b1}),
      .carry_i(acc_carry_1_q),
      .sum_o  (theta_2_sum_carried),
      .carry_o(unused_theta_2_carried_carry)
  );

  assign theta_2 = theta_1_high[WORD_LOW_W] ? theta_2_sum_carried : theta_2_sum;

  // ---------------------------------------------------------------------------
  // Deskew
  // ---------------------------------------------------------------------------
  logic  [CHUNK_W-1:0] acc_0_late_q;
  logic  [ F1_W-1:0] freq_1_late_q;
  logic  [ F0_W-1:0] freq_0_late_q;
  logic  [ F0_W-1:0] freq_0_later_q;
  logic  [ R0_W-1:0] rate_0_late_q;
  logic  [ R0_W-1:0] rate_0_later_q;
  logic  [ R1_W-1:0] rate_1_late_q;
  freq_t             freq_aligned;
  rate_t             rate_aligned;

  assign freq_aligned = {freq_2_q, freq_1_late_q, freq_0_later_q};
  assign rate_aligned = {rate_1_late_q, rate_0_later_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_0_late_q   <= '0;
      freq_1_late_q  <= '0;
      freq_0_late_q  <= '0;
      freq_0_later_q <= '0;
      rate_0_late_q  <= '0;
      rate_0_later_q <= '0;
      rate_1_late_q  <= '0;
      theta_valid_o  <= 1'b0;
      theta_o        <= '0;
    end else begin
      acc_0_late_q   <= acc_0_q;
      freq_1_late_q  <= freq_1_q;
      freq_0_late_q  <= freq_0_q;
      freq_0_later_q <= freq_0_late_q;
      rate_0_late_q  <= rate_0_q;
      rate_0_later_q <= rate_0_late_q;
      rate_1_late_q  <= rate_1_q;
      theta_valid_o  <= valid_pos_q[2];
      theta_o        <= {theta_2, theta_1_high[WORD_LOW_W-1:0], acc_1_q[CHUNK_W-WORD_LOW_W-1:0], acc_0_late_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Late comparator
  // ---------------------------------------------------------------------------
  // Chunk compares first, combined one clock later
  logic [2:0] hi_above_q;
  logic [2:0] hi_equal_q;
  logic [2:0] lo_below_q;
  logic [2:0] lo_equal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_above_q <= '0;
      hi_equal_q <= '0;
      lo_below_q <= '0;
      lo_equal_q <= '0;
      trip_hi_q  <= 1'b0;
      trip_lo_q  <= 1'b0;
    end else begin
      hi_above_q[2] <= $signed(freq_aligned[FREQ_W-1-:F2_W]) > $signed(trip_hi_at[FREQ_W-1-:F2_W]);
      hi_above_q[1] <= freq_aligned[F0_W+:F1_W] > trip_hi_at[F0_W+:F1_W];
      hi_above_q[0] <= freq_aligned[F0_W-1:0] > trip_hi_at[F0_W-1:0];
      hi_equal_q[2] <= freq_aligned[FREQ_W-1-:F2_W] == trip_hi_at[FREQ_W-1-:F2_W];
      hi_equal_q[1] <= freq_aligned[F0_W+:F1_W] == trip_hi_at[F0_W+:F1_W];
      hi_equal_q[0] <= freq_aligned[F0_W-1:0] == trip_hi_at[F0_W-1:0];
      lo_below_q[2] <= $signed(freq_aligned[FREQ_W-1-:F2_W]) < $signed(trip_lo_at[FREQ_W-1-:F2_W]);
      lo_below_q[1] <= freq_aligned[F0_W+:F1_W] < trip_lo_at[F0_W+:F1_W];
      lo_below_q[0] <= freq_aligned[F0_W-1:0] < trip_lo_at[F0_W-1:0];
      lo_equal_q[2] <= freq_aligned[FREQ_W-1-:F2_W] == trip_lo_at[FREQ_W-1-:F2_W];
      lo_equal_q[1] <= freq_aligned[F0_W+:F1_W] == trip_lo_at[F0_W+:F1_W];
      lo_equal_q[0] <= freq_aligned[F0_W-1:0] == trip_lo_at[F0_W-1:0];
      trip_hi_q <= hi_above_q[2] | hi_equal_q[2] & (hi_above_q[1]
          | hi_equal_q[1] & (hi_above_q[0] | hi_equal_q[0]));
      trip_lo_q <= lo_below_q[2] | lo_equal_q[2] & (lo_below_q[1]
          | lo_equal_q[1] & (lo_below_q[0] | lo_equal_q[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_history_q <= '0;
    end else begin
      write_history_q <= {write_history_q[HISTORY-2:0], freq_write};
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic [2:0] clamp_late_q;
  logic       out_of_reset_q;

  // In the first clock after reset valid_i still holds the reset value of
  // the input register, which is not a gap, so no pulse is taken from it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_late_q   <= '0;
      out_of_reset_q <= 1'b0;
      status_o       <= '0;
    end else begin
      clamp_late_q       <= {clamp_late_q[1:0], clamp_apply};
      out_of_reset_q     <= 1'b1;
      status_o.freq      <= freq_aligned;
      status_o.rate      <= rate_aligned;
      status_o.clamp_hit <= clamp_late_q[2];
      status_o.valid_gap <= ~valid_i && out_of_reset_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Phase continuity: the step between two valid samples is the integer
  // frequency of the earlier one, unless the phase word moved in between.
  logic        [PHASE_W-1:0] step_q;
  logic        [PHASE_W-1:0] last_theta_q;
  logic        [PHASE_W-1:0] last_step_q;
  phase_word_t               word_q;
  phase_word_t               last_word_q;
  logic                      have_last_q;
  logic        [        7:0] epoch_q;
  freq_t                     load_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      last_theta_q <= '0;
      last_step_q  <= '0;
      word_q       <= '0;
      last_word_q  <= '0;
      have_last_q  <= 1'b0;
      epoch_q      <= '0;
      load_value_q <= '0;
    end else begin
      step_q <= freq_aligned[FREQ_W-1:F0_W];
      word_q <= phase_word_q;
      if (theta_valid_o) begin
        have_last_q  <= 1'b1;
        last_theta_q <= theta_o;
        last_step_q  <= step_q;
        last_word_q  <= word_q;
      end
      epoch_q <= epoch_q + 8'(freq_write);
      if (clamp_apply) load_value_q <= freq_value;
    end
  end

  `MBT_ASSERT(
      phase_continuous_a,
      theta_valid_o && have_last_q && word_q == last_word_q |-> theta_o - last_theta_q == last_step_q,
      clk_i, rst_ni)

  // The compared frequency is four clocks old when a clamp is applied, so no
  // frequency write may have landed in those four clocks.
  `MBT_ASSERT(clamp_fresh_a, clamp_apply |-> $past(epoch_q, HISTORY) == epoch_q, clk_i, rst_ni)

  `MBT_ASSERT(
      clamp_load_a,
      clamp_apply |-> ##4 status_o.clamp_hit && status_o.rate == '0 && status_o.freq == load_value_q,
      clk_i, rst_ni)

  // Release: with ordered limits the loaded value is never compared as past
  // a threshold, so a clamped NCO at zero rate stays where it was put.
  `MBT_ASSERT(clamp_release_a, clamp_apply && $signed(load_hi) > $signed(trip_lo_at) && $signed
                               (load_lo) < $signed(trip_hi_at) |-> ##5 !trip_hi_q && !trip_lo_q,
              clk_i, rst_ni)

  `MBT_ASSERT(clamp_hit_pulse_a, status_o.clamp_hit |-> $past(clamp_apply, 4), clk_i, rst_ni)

  `MBT_ASSERT_KNOWN(theta_known_a, theta_o, clk_i, rst_ni)
  `MBT_ASSERT(acc_valid_copy_a, acc_0_valid_q == valid_pos_q[1] && acc_1_valid_q == valid_pos_q[2],
              clk_i, rst_ni)

  `MBT_COVER(clamp_hi_c, clamp_apply && trip_hi_q, clk_i, rst_ni)
  `MBT_COVER(clamp_lo_c, clamp_apply && !trip_hi_q, clk_i, rst_ni)
  `MBT_COVER(clamp_dropped_c, (trip_hi_q || trip_lo_q) && !clamp_apply, clk_i, rst_ni)
`endif

endmodule
