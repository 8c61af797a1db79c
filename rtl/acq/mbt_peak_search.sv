// On-the-fly peak search over the bins of the last accumulation pass. A
// shift register keeps the latest bins, carry-save trees and chunked adds form
// the 2M+1 window sum and the guard sum beside it, and the line test compares
// the window against a multiple of the guard sum. The best eligible window is
// kept with its bin values, and the in-band power is summed in the same pass,
// so nothing reads the power RAM afterwards.
module mbt_peak_search #(
    localparam int unsigned BIN_W = 10,
    localparam int unsigned POWER_W = 36,
    localparam int unsigned WINDOW_W = 40,
    localparam int unsigned INBAND_W = 48,
    localparam int unsigned EXCL_W = 22,
    localparam int unsigned RATIO_W = 16,
    localparam int unsigned GUARD_W = 2,
    parameter int unsigned EXCL_ENTRIES = 5,
    localparam int unsigned TAPS = 7
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           abort_i,
    input  logic                           start_i,
    input  logic        [             1:0] window_half_i,
    input  logic        [       BIN_W-1:0] inband_lo_i,
    input  logic        [       BIN_W-1:0] inband_hi_i,
    input  logic        [     RATIO_W-1:0] line_ratio_i,
    input  logic        [     GUARD_W-1:0] guard_gap_i,
    input  logic        [     GUARD_W-1:0] guard_bins_i,
    input  logic        [EXCL_ENTRIES-1:0] excl_valid_i,
    input  logic signed [      EXCL_W-1:0] excl_lo_i     [EXCL_ENTRIES],
    input  logic signed [      EXCL_W-1:0] excl_hi_i     [EXCL_ENTRIES],
    input  logic                           bin_valid_i,
    input  logic        [       BIN_W-1:0] bin_i,
    input  logic        [     POWER_W-1:0] power_i,
    output logic                           done_o,
    output logic                           found_o,
    output logic        [       BIN_W-1:0] peak_bin_o,
    output logic        [    WINDOW_W-1:0] window_power_o,
    output logic        [    INBAND_W-1:0] inband_power_o,
    output logic        [     POWER_W-1:0] neighbours_o  [        TAPS]
);

  `include "mbt_assert.svh"

  // Window, gap and guard on both sides at their widest
  localparam int unsigned REACH_MAX = 9;
  localparam int unsigned DEPTH = 2 * REACH_MAX + 1;
  localparam int unsigned GUARD_MAX = 3;
  localparam int unsigned GUARD_TERMS = 2 * GUARD_MAX;
  localparam int unsigned LAG_W = 3;
  localparam int unsigned TAP_W = 5;
  // Bins shifted in between arrival and the best-window stage, see capture
  localparam int unsigned SETTLE_SHIFTS = 4;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = WINDOW_W - LOW_W;
  localparam int unsigned DIFF_W = 57;
  localparam int unsigned CHUNK_W = 19;
  localparam int unsigned UPPER_W = DIFF_W - CHUNK_W;
  localparam int unsigned TOP_W = DIFF_W - 2 * CHUNK_W;
  localparam int unsigned ROWS = RATIO_W + 2;
  localparam int unsigned IN_CHUNK_W = 16;
  localparam int unsigned IN_REST_W = POWER_W - IN_CHUNK_W;
  localparam logic [BIN_W-1:0] LAST_BIN = '1;

  function automatic logic [2*WINDOW_W-1:0] csa(
      input logic [WINDOW_W-1:0] a, input logic [WINDOW_W-1:0] b, input logic [WINDOW_W-1:0] c);
    csa = {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  function automatic logic [2*DIFF_W-1:0] csa_diff(
      input logic [DIFF_W-1:0] a, input logic [DIFF_W-1:0] b, input logic [DIFF_W-1:0] c);
    csa_diff = {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  // ---------------------------------------------------------------------------
  // Tap positions from the settings, static during a pass
  // ---------------------------------------------------------------------------
  logic [  LAG_W-1:0] lag_q;
  logic [  TAP_W-1:0] early_q;
  logic               line_test_q;
  logic [GUARD_W-1:0] guard_count_q;
  logic [RATIO_W-1:0] ratio_q;
  logic [        3:0] span;
  logic [  LAG_W-1:0] lag;
  logic [  TAP_W-1:0] early;

  assign span  = {1'b0, window_half_i, 1'b0};

  // With the test off the guard taps are not used and the window keeps the
  // timing it has without guard bins
  assign lag   = (guard_bins_i == '0) ? '0 : LAG_W'(guard_gap_i) + LAG_W'(guard_bins_i);
  assign early = TAP_W'(span) + TAP_W'(lag) + TAP_W'(guard_gap_i) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q         <= '0;
      early_q       <= '0;
      line_test_q   <= 1'b0;
      guard_count_q <= '0;
      ratio_q       <= '0;
    end else begin
      lag_q         <= lag;
      early_q       <= early;
      line_test_q   <= guard_bins_i != '0;
      guard_count_q <= guard_bins_i;
      ratio_q       <= line_ratio_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin shift register
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] window_q [DEPTH];
  logic               arrive_q;
  logic [  BIN_W-1:0] bin_q;
  logic               last_q;
  logic [        3:0] flush_q;

  // Zero bins keep shifting in at the bin cadence after the last bin, so the
  // capture offset below holds for the last windows too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '{default: '0};
      arrive_q <= 1'b0;
      bin_q    <= '0;
      last_q   <= 1'b0;
      flush_q  <= '0;
    end else begin
      arrive_q <= bin_valid_i && !abort_i;
      last_q   <= bin_valid_i && (bin_i == LAST_BIN) && !abort_i;
      if (abort_i || start_i) begin
        flush_q <= '0;
      end else if (bin_valid_i && (bin_i == LAST_BIN)) begin
        flush_q <= 4'd1;
      end else if (flush_q != '0) begin
        flush_q <= (flush_q == 4'(2 * SETTLE_SHIFTS)) ? '0 : flush_q + 1'b1;
      end
      if (bin_valid_i) begin
        bin_q <= bin_i;
      end
      if (start_i) begin
        window_q <= '{default: '0};
      end else if (bin_valid_i || (flush_q != '0 && !flush_q[0])) begin
        window_q[0] <= bin_valid_i ? power_i : '0;
        for (int unsigned k = 1; k < DEPTH; k++) begin
          window_q[k] <= window_q[k-1];
        end
      end
    end
  end

  // Tap read with the position bounded to the register
  function automatic logic [POWER_W-1:0] tap(input logic [POWER_W-1:0] taps[DEPTH],
                                             input logic [TAP_W-1:0] position);
    tap = '0;
    for (int unsigned t = 0; t < DEPTH; t++) begin
      if (position == TAP_W'(t)) tap = taps[t];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tap selection (stage S)
  // ---------------------------------------------------------------------------
  logic        [POWER_W-1:0] window_term_s_q[       TAPS];
  logic        [POWER_W-1:0] guard_term_s_q [GUARD_TERMS];
  logic                      valid_s_q;
  logic                      last_s_q;
  logic signed [  BIN_W+1:0] centre_s_q;
  logic                      in_range_s_q;
  logic signed [  BIN_W+1:0] centre;
  logic        [  BIN_W+1:0] range_lo;
  logic        [  BIN_W+1:0] range_hi;

  assign centre   = $signed({2'b00, bin_q}) - $signed(12'(window_half_i)) - $signed(12'(lag_q));
  assign range_lo = {2'b00, inband_lo_i} + 12'(span) + 12'(lag_q);
  assign range_hi = {2'b00, inband_hi_i} + 12'(lag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_term_s_q <= '{default: '0};
      guard_term_s_q  <= '{default: '0};
      valid_s_q       <= 1'b0;
      last_s_q        <= 1'b0;
      centre_s_q      <= '0;
      in_range_s_q    <= 1'b0;
    end else begin
      valid_s_q <= arrive_q && !abort_i;
      last_s_q  <= last_q && !abort_i;
      if (arrive_q) begin
        for (int unsigned k = 0; k < TAPS; k++) begin
          window_term_s_q[k] <= (4'(k) <= span) ? tap(window_q, TAP_W'(lag_q) + TAP_W'(k)) : '0;
        end
        for (int unsigned j = 0; j < GUARD_MAX; j++) begin
          guard_term_s_q[j] <= (j < 32'(guard_count_q)) ? window_q[j] : '0;
          guard_term_s_q[GUARD_MAX+j] <= (j < 32'(guard_count_q)) ? tap(
              window_q, early_q + TAP_W'(j)
          ) : '0;
        end
        centre_s_q   <= centre;
        in_range_s_q <= ({2'b00, bin_q} >= range_lo) && ({2'b00, bin_q} <= range_hi);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window and guard sums, eligibility (stages A to C)
  // ---------------------------------------------------------------------------
  logic [  WINDOW_W-1:0] window_term  [       TAPS];
  logic [  WINDOW_W-1:0] guard_term   [GUARD_TERMS];
  logic [2*WINDOW_W-1:0] window_one_a;
  logic [2*WINDOW_W-1:0] window_one_b;
  logic [2*WINDOW_W-1:0] window_two;
  logic [2*WINDOW_W-1:0] window_three;
  logic [2*WINDOW_W-1:0] window_four;
  logic [2*WINDOW_W-1:0] guard_one_a;
  logic [2*WINDOW_W-1:0] guard_one_b;
  logic [2*WINDOW_W-1:0] guard_two;
  logic [2*WINDOW_W-1:0] guard_three;
  logic                  excluded;

  always_comb begin
    for (int unsigned k = 0; k < TAPS; k++) begin
      window_term[k] = WINDOW_W'(window_term_s_q[k]);
    end
    for (int unsigned k = 0; k < GUARD_TERMS; k++) begin
      guard_term[k] = WINDOW_W'(guard_term_s_q[k]);
    end
    window_one_a = csa(window_term[0], window_term[1], window_term[2]);
    window_one_b = csa(window_term[3], window_term[4], window_term[5]);
    window_two = csa(
      window_one_a[2*WINDOW_W-1:WINDOW_W],
      window_one_a[WINDOW_W-1:0],
      window_one_b[2*WINDOW_W-1:WINDOW_W]
    );
    window_three = csa(window_two[2*WINDOW_W-1:WINDOW_W], window_two[WINDOW_W-1:0],
                       window_one_b[WINDOW_W-1:0]);
    window_four =
        csa(window_three[2*WINDOW_W-1:WINDOW_W], window_three[WINDOW_W-1:0], window_term[6]);

    guard_one_a = csa(guard_term[0], guard_term[1], guard_term[2]);
    guard_one_b = csa(guard_term[3], guard_term[4], guard_term[5]);
    guard_two = csa(
      guard_one_a[2*WINDOW_W-1:WINDOW_W],
      guard_one_a[WINDOW_W-1:0],
      guard_one_b[2*WINDOW_W-1:WINDOW_W]
    );
    guard_three =
        csa(guard_two[2*WINDOW_W-1:WINDOW_W], guard_two[WINDOW_W-1:0], guard_one_b[WINDOW_W-1:0]);

    excluded = 1'b0;
    for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
      if (excl_valid_i[e] && EXCL_W'(centre_s_q) >= excl_lo_i[e] &&
          EXCL_W'(centre_s_q) <= excl_hi_i[e]) begin
        excluded = 1'b1;
      end
    end
  end

  logic [WINDOW_W-1:0] window_sum_a_q;
  logic [WINDOW_W-1:0] window_carry_a_q;
  logic [WINDOW_W-1:0] guard_sum_a_q;
  logic [WINDOW_W-1:0] guard_carry_a_q;
  logic                valid_a_q;
  logic                last_a_q;
  logic                eligible_a_q;
  logic [   BIN_W-1:0] centre_a_q;
  logic [   LOW_W-1:0] window_low_b_q;
  logic                window_low_carry_b_q;
  logic [  HIGH_W-1:0] window_high_sum_b_q;
  logic [  HIGH_W-1:0] window_high_carry_b_q;
  logic [   LOW_W-1:0] guard_low_b_q;
  logic                guard_low_carry_b_q;
  logic [  HIGH_W-1:0] guard_high_sum_b_q;
  logic [  HIGH_W-1:0] guard_high_carry_b_q;
  logic                valid_b_q;
  logic                last_b_q;
  logic                eligible_b_q;
  logic [   BIN_W-1:0] centre_b_q;
  logic [WINDOW_W-1:0] window_c_q;
  logic [WINDOW_W-1:0] guard_c_q;
  logic                valid_c_q;
  logic                last_c_q;
  logic                eligible_c_q;
  logic [   BIN_W-1:0] centre_c_q;

  logic [     LOW_W:0] window_low_sum;
  logic [     LOW_W:0] guard_low_sum;
  assign window_low_sum = {1'b0, window_sum_a_q[LOW_W-1:0]} + {1'b0, window_carry_a_q[LOW_W-1:0]};
  assign guard_low_sum  = {1'b0, guard_sum_a_q[LOW_W-1:0]} + {1'b0, guard_carry_a_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_a_q        <= '0;
      window_carry_a_q      <= '0;
      guard_sum_a_q         <= '0;
      guard_carry_a_q       <= '0;
      valid_a_q             <= 1'b0;
      last_a_q              <= 1'b0;
      eligible_a_q          <= 1'b0;
      centre_a_q            <= '0;
      window_low_b_q        <= '0;
      window_low_carry_b_q  <= 1'b0;
      window_high_sum_b_q   <= '0;
      window_high_carry_b_q <= '0;
      guard_low_b_q         <= '0;
      guard_low_carry_b_q   <= 1'b0;
      guard_high_sum_b_q    <= '0;
      guard_high_carry_b_q  <= '0;
      valid_b_q             <= 1'b0;
      last_b_q              <= 1'b0;
      eligible_b_q          <= 1'b0;
      centre_b_q            <= '0;
      window_c_q            <= '0;
      guard_c_q             <= '0;
      valid_c_q             <= 1'b0;
      last_c_q              <= 1'b0;
      eligible_c_q          <= 1'b0;
      centre_c_q            <= '0;
    end else begin
      valid_a_q <= valid_s_q && !abort_i;
      last_a_q  <= last_s_q && !abort_i;
      if (valid_s_q) begin
        window_sum_a_q   <= window_four[2*WINDOW_W-1:WINDOW_W];
        window_carry_a_q <= window_four[WINDOW_W-1:0];
        guard_sum_a_q    <= guard_three[2*WINDOW_W-1:WINDOW_W];
        guard_carry_a_q  <= guard_three[WINDOW_W-1:0];
        eligible_a_q     <= in_range_s_q && !excluded;
        centre_a_q       <= BIN_W'(centre_s_q);
      end

      valid_b_q <= valid_a_q && !abort_i;
      last_b_q  <= last_a_q && !abort_i;
      if (valid_a_q) begin
        window_low_b_q        <= window_low_sum[LOW_W-1:0];
        window_low_carry_b_q  <= window_low_sum[LOW_W];
        window_high_sum_b_q   <= window_sum_a_q[WINDOW_W-1:LOW_W];
        window_high_carry_b_q <= window_carry_a_q[WINDOW_W-1:LOW_W];
        guard_low_b_q         <= guard_low_sum[LOW_W-1:0];
        guard_low_carry_b_q   <= guard_low_sum[LOW_W];
        guard_high_sum_b_q    <= guard_sum_a_q[WINDOW_W-1:LOW_W];
        guard_high_carry_b_q  <= guard_carry_a_q[WINDOW_W-1:LOW_W];
        eligible_b_q          <= eligible_a_q;
        centre_b_q            <= centre_a_q;
      end

      valid_c_q <= valid_b_q && !abort_i;
      last_c_q  <= last_b_q && !abort_i;
      if (valid_b_q) begin
        window_c_q <= {
          window_high_sum_b_q + window_high_carry_b_q + HIGH_W'(window_low_carry_b_q),
          window_low_b_q
        };
        guard_c_q <= {
          guard_high_sum_b_q + guard_high_carry_b_q + HIGH_W'(guard_low_carry_b_q), guard_low_b_q
        };
        eligible_c_q <= eligible_b_q;
        centre_c_q <= centre_b_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line test (stages T to G)
  // ---------------------------------------------------------------------------
  // The sign of 256 W - ratio H - 1 decides 256 W > ratio H. The negated
  // product is the sum over the ratio's set bits of the shifted complement of
  // H, plus the ratio itself, so the minus one folds into a constant row.
  logic [  DIFF_W-1:0] row           [ROWS];
  logic [  DIFF_W-1:0] level_one     [  12];
  logic [  DIFF_W-1:0] level_two     [   8];
  logic [  DIFF_W-1:0] level_three   [   6];
  logic [  DIFF_W-1:0] level_four    [   4];
  logic [  DIFF_W-1:0] level_five    [   3];
  logic [  DIFF_W-1:0] level_six     [   2];
  logic [  DIFF_W-1:0] guard_inverse;
  logic [  DIFF_W-1:0] rows_t_q      [   6];
  logic [WINDOW_W-1:0] window_t_q;
  logic                valid_t_q;
  logic                last_t_q;
  logic                eligible_t_q;
  logic [   BIN_W-1:0] centre_t_q;

  assign guard_inverse = ~DIFF_W'(guard_c_q);

  always_comb begin
    logic [2*DIFF_W-1:0] pair;
    for (int unsigned i = 0; i < RATIO_W; i++) begin
      row[i] = ratio_q[i] ? (guard_inverse << i) : '0;
    end
    row[RATIO_W]   = DIFF_W'(window_c_q) << 8;
    row[RATIO_W+1] = DIFF_W'(ratio_q) - 1'b1;

    for (int unsigned g = 0; g < 6; g++) begin
      pair = csa_diff(row[3*g], row[3*g+1], row[3*g+2]);
      level_one[2*g] = pair[2*DIFF_W-1:DIFF_W];
      level_one[2*g+1] = pair[DIFF_W-1:0];
    end
    for (int unsigned g = 0; g < 4; g++) begin
      pair = csa_diff(level_one[3*g], level_one[3*g+1], level_one[3*g+2]);
      level_two[2*g] = pair[2*DIFF_W-1:DIFF_W];
      level_two[2*g+1] = pair[DIFF_W-1:0];
    end
    for (int unsigned g = 0; g < 2; g++) begin
      pair = csa_diff(level_two[3*g], level_two[3*g+1], level_two[3*g+2]);
      level_three[2*g] = pair[2*DIFF_W-1:DIFF_W];
      level_three[2*g+1] = pair[DIFF_W-1:0];
    end
    level_three[4] = level_two[6];
    level_three[5] = level_two[7];
    for (int unsigned g = 0; g < 2; g++) begin
      pair = csa_diff(rows_t_q[3*g], rows_t_q[3*g+1], rows_t_q[3*g+2]);
      level_four[2*g] = pair[2*DIFF_W-1:DIFF_W];
      level_four[2*g+1] = pair[DIFF_W-1:0];
    end
    pair = csa_diff(level_four[0], level_four[1], level_four[2]);
    level_five[0] = pair[2*DIFF_W-1:DIFF_W];
    level_five[1] = pair[DIFF_W-1:0];
    level_five[2] = level_four[3];
    pair = csa_diff(level_five[0], level_five[1], level_five[2]);
    level_six[0] = pair[2*DIFF_W-1:DIFF_W];
    level_six[1] = pair[DIFF_W-1:0];
  end

  logic [  DIFF_W-1:0] diff_sum_d_q;
  logic [  DIFF_W-1:0] diff_carry_d_q;
  logic [WINDOW_W-1:0] window_d_q;
  logic                valid_d_q;
  logic                last_d_q;
  logic                eligible_d_q;
  logic [   BIN_W-1:0] centre_d_q;
  logic                low_carry_e_q;
  logic [ UPPER_W-1:0] diff_sum_e_q;
  logic [ UPPER_W-1:0] diff_carry_e_q;
  logic [WINDOW_W-1:0] window_e_q;
  logic                valid_e_q;
  logic                last_e_q;
  logic                eligible_e_q;
  logic [   BIN_W-1:0] centre_e_q;
  logic                mid_carry_f_q;
  logic [   TOP_W-1:0] diff_sum_f_q;
  logic [   TOP_W-1:0] diff_carry_f_q;
  logic [WINDOW_W-1:0] window_f_q;
  logic                valid_f_q;
  logic                last_f_q;
  logic                eligible_f_q;
  logic [   BIN_W-1:0] centre_f_q;
  logic [WINDOW_W-1:0] window_g_q;
  logic                valid_g_q;
  logic                last_g_q;
  logic                eligible_g_q;
  logic [   BIN_W-1:0] centre_g_q;

  logic [   CHUNK_W:0] low_sum;
  logic [   CHUNK_W:0] mid_sum;
  logic [   CHUNK_W:0] high_sum;
  logic                line_pass;

  assign low_sum = {1'b0, diff_sum_d_q[CHUNK_W-1:0]} + {1'b0, diff_carry_d_q[CHUNK_W-1:0]};
  assign mid_sum = {1'b0, diff_sum_e_q[CHUNK_W-1:0]} + {1'b0, diff_carry_e_q[CHUNK_W-1:0]} +
                   (CHUNK_W + 1)'(low_carry_e_q);
  assign high_sum = {1'b0, diff_sum_f_q} + {1'b0, diff_carry_f_q} + (CHUNK_W + 1)'(mid_carry_f_q);
  assign line_pass = !line_test_q || !high_sum[CHUNK_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_t_q       <= '{default: '0};
      window_t_q     <= '0;
      valid_t_q      <= 1'b0;
      last_t_q       <= 1'b0;
      eligible_t_q   <= 1'b0;
      centre_t_q     <= '0;
      diff_sum_d_q   <= '0;
      diff_carry_d_q <= '0;
      window_d_q     <= '0;
      valid_d_q      <= 1'b0;
      last_d_q       <= 1'b0;
      eligible_d_q   <= 1'b0;
      centre_d_q     <= '0;
      low_carry_e_q  <= 1'b0;
      diff_sum_e_q   <= '0;
      diff_carry_e_q <= '0;
      window_e_q     <= '0;
      valid_e_q      <= 1'b0;
      last_e_q       <= 1'b0;
      eligible_e_q   <= 1'b0;
      centre_e_q     <= '0;
      mid_carry_f_q  <= 1'b0;
      diff_sum_f_q   <= '0;
      diff_carry_f_q <= '0;
      window_f_q     <= '0;
      valid_f_q      <= 1'b0;
      last_f_q       <= 1'b0;
      eligible_f_q   <= 1'b0;
      centre_f_q     <= '0;
      window_g_q     <= '0;
      valid_g_q      <= 1'b0;
      last_g_q       <= 1'b0;
      eligible_g_q   <= 1'b0;
      centre_g_q     <= '0;
    end else begin
      // The carry-save tree is registered after its third level
      valid_t_q <= valid_c_q && !abort_i;
      last_t_q  <= last_c_q && !abort_i;
      if (valid_c_q) begin
        rows_t_q     <= level_three;
        window_t_q   <= window_c_q;
        eligible_t_q <= eligible_c_q;
        centre_t_q   <= centre_c_q;
      end

      valid_d_q <= valid_t_q && !abort_i;
      last_d_q  <= last_t_q && !abort_i;
      if (valid_t_q) begin
        diff_sum_d_q   <= level_six[0];
        diff_carry_d_q <= level_six[1];
        window_d_q     <= window_t_q;
        eligible_d_q   <= eligible_t_q;
        centre_d_q     <= centre_t_q;
      end

      valid_e_q <= valid_d_q && !abort_i;
      last_e_q  <= last_d_q && !abort_i;
      if (valid_d_q) begin
        low_carry_e_q  <= low_sum[CHUNK_W];
        diff_sum_e_q   <= diff_sum_d_q[DIFF_W-1:CHUNK_W];
        diff_carry_e_q <= diff_carry_d_q[DIFF_W-1:CHUNK_W];
        window_e_q     <= window_d_q;
        eligible_e_q   <= eligible_d_q;
        centre_e_q     <= centre_d_q;
      end

      valid_f_q <= valid_e_q && !abort_i;
      last_f_q  <= last_e_q && !abort_i;
      if (valid_e_q) begin
        mid_carry_f_q  <= mid_sum[CHUNK_W];
        diff_sum_f_q   <= diff_sum_e_q[UPPER_W-1:CHUNK_W];
        diff_carry_f_q <= diff_carry_e_q[UPPER_W-1:CHUNK_W];
        window_f_q     <= window_e_q;
        eligible_f_q   <= eligible_e_q;
        centre_f_q     <= centre_e_q;
      end

      valid_g_q <= valid_f_q && !abort_i;
      last_g_q  <= last_f_q && !abort_i;
      if (valid_f_q) begin
        window_g_q   <= window_f_q;
        eligible_g_q <= eligible_f_q && line_pass;
        centre_g_q   <= centre_f_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best window, compared in two chunks
  // ---------------------------------------------------------------------------
  logic                found_q;
  logic [   BIN_W-1:0] peak_bin_q;
  logic [WINDOW_W-1:0] best_q;
  logic [ POWER_W-1:0] best_taps_q[TAPS];
  logic                done_q;

  logic                greater;
  assign greater = (window_g_q[WINDOW_W-1:LOW_W] > best_q[WINDOW_W-1:LOW_W]) ||
                   ((window_g_q[WINDOW_W-1:LOW_W] == best_q[WINDOW_W-1:LOW_W]) &&
                    (window_g_q[LOW_W-1:0] > best_q[LOW_W-1:0]));

  // Bins arrive every other clock and the flush keeps that cadence, so the
  // window of centre c has moved on by SETTLE_SHIFTS bins when this stage
  // runs, ten clocks after bin c + M + lag is offered. S(c+i) then sits at tap
  // SETTLE_SHIFTS + lag + M - i.
  logic [POWER_W-1:0] capture[TAPS];
  always_comb begin
    capture = '{default: '0};
    for (int m = 0; m <= 3; m++) begin
      if (int'(window_half_i) == m) begin
        for (int i = -m; i <= m; i++) begin
          capture[i+3] = tap(window_q, TAP_W'(SETTLE_SHIFTS + m - i) + TAP_W'(lag_q));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q     <= 1'b0;
      peak_bin_q  <= '0;
      best_q      <= '0;
      best_taps_q <= '{default: '0};
      done_q      <= 1'b0;
    end else begin
      done_q <= last_g_q && !abort_i;
      if (start_i) begin
        found_q <= 1'b0;
        best_q  <= '0;
      end else if (valid_g_q && eligible_g_q && (greater || !found_q)) begin
        found_q     <= 1'b1;
        peak_bin_q  <= centre_g_q;
        best_q      <= window_g_q;
        best_taps_q <= capture;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // In-band power, one 16-bit chunk per clock
  // ---------------------------------------------------------------------------
  // The upper bits of the bin are kept, because the next bin can shift in
  // before the top chunk is added.
  localparam int unsigned IN_TOP_W = INBAND_W - 2 * IN_CHUNK_W;

  logic [IN_CHUNK_W-1:0] inband_low_q;
  logic [IN_CHUNK_W-1:0] inband_mid_q;
  logic [  IN_TOP_W-1:0] inband_top_q;
  logic                  inband_low_carry_q;
  logic                  inband_mid_carry_q;
  logic                  inband_mid_go_q;
  logic                  inband_top_go_q;
  logic [ IN_REST_W-1:0] inband_rest_q;
  logic [  IN_CHUNK_W:0] inband_low_sum;
  logic [  IN_CHUNK_W:0] inband_mid_sum;
  logic                  inband_bin;

  assign inband_bin = (bin_q >= inband_lo_i) && (bin_q <= inband_hi_i);
  assign inband_low_sum = {1'b0, inband_low_q} + {1'b0, window_q[0][IN_CHUNK_W-1:0]};
  assign inband_mid_sum = {1'b0, inband_mid_q} + {1'b0, inband_rest_q[IN_CHUNK_W-1:0]} +
                          (IN_CHUNK_W + 1)'(inband_low_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inband_low_q       <= '0;
      inband_mid_q       <= '0;
      inband_top_q       <= '0;
      inband_low_carry_q <= 1'b0;
      inband_mid_carry_q <= 1'b0;
      inband_mid_go_q    <= 1'b0;
      inband_top_go_q    <= 1'b0;
      inband_rest_q      <= '0;
    end else begin
      inband_mid_go_q <= 1'b0;
      inband_top_go_q <= inband_mid_go_q;
      if (start_i) begin
        inband_low_q       <= '0;
        inband_mid_q       <= '0;
        inband_top_q       <= '0;
        inband_low_carry_q <= 1'b0;
        inband_mid_carry_q <= 1'b0;
      end else begin
        if (arrive_q && inband_bin) begin
          inband_low_q       <= inband_low_sum[IN_CHUNK_W-1:0];
          inband_low_carry_q <= inband_low_sum[IN_CHUNK_W];
          inband_rest_q      <= window_q[0][POWER_W-1:IN_CHUNK_W];
          inband_mid_go_q    <= 1'b1;
        end
        if (inband_mid_go_q) begin
          inband_mid_q       <= inband_mid_sum[IN_CHUNK_W-1:0];
          inband_mid_carry_q <= inband_mid_sum[IN_CHUNK_W];
        end
        if (inband_top_go_q) begin
          inband_top_q <= inband_top_q + IN_TOP_W'(inband_rest_q[IN_REST_W-1:IN_CHUNK_W]) +
                          IN_TOP_W'(inband_mid_carry_q);
        end
      end
    end
  end

  assign done_o         = done_q;
  assign found_o        = found_q;
  assign peak_bin_o     = peak_bin_q;
  assign window_power_o = best_q;
  assign inband_power_o = {inband_top_q, inband_mid_q, inband_low_q};
  assign neighbours_o   = best_taps_q;

  `MBT_ASSERT(bin_cadence_a, bin_valid_i |=> !bin_valid_i, clk_i, rst_ni)
  `MBT_ASSERT(bin_every_other_a,
              (bin_valid_i && bin_i != LAST_BIN) ##1 !abort_i |=> bin_valid_i || abort_i, clk_i,
              rst_ni)
  `MBT_ASSERT(flush_between_bins_a, flush_q != '0 |-> !bin_valid_i, clk_i, rst_ni)
  `MBT_ASSERT(bins_in_order_a, bin_valid_i && bin_i != '0 |-> bin_i == bin_q + 1'b1, clk_i, rst_ni)
  `MBT_ASSERT(guard_taps_inside_a, 32'(early_q) + GUARD_MAX <= DEPTH, clk_i, rst_ni)

endmodule
