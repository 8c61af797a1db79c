// Legality checks on the shadow configuration, two register stages. The
// output-rate product and the lock dwell check need three, so they start a
// clock early from the next shadow values. The product stays in carry-save
// form up to the compares, and the dwell check takes the leading one of its
// R x D for lg(N).
module mbt_commit_check
  import mbt_pkg::*;
  import mbt_reg_pkg::*;
  import mbt_ctrl_tables_pkg::*;
#(
    // Reset shadow set, so the deeper stages agree with it from the release
    parameter int unsigned RESET_RATIO_DECIM = 75,
    parameter int unsigned RESET_HB_COUNT = 2,
    parameter int unsigned RESET_DUMP_LENGTH = 1000,
    parameter int unsigned RESET_INTERVAL = 15
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic  [CIC_RATIO_W-1:0] cic_ratio_i,
    input logic  [ HB_COUNT_W-1:0] hb_count_i,
    input logic  [FIR_DECIM_W-1:0] fir_decim_i,
    input logic  [      BIN_W-1:0] step_bins_i,
    input logic  [      BIN_W-1:0] inband_lo_i,
    input logic  [      BIN_W-1:0] inband_hi_i,
    input logic  [            1:0] window_half_i,
    input logic  [ACQ_GUARD_W-1:0] guard_gap_i,
    input logic  [ACQ_GUARD_W-1:0] guard_bins_i,
    input logic  [CIC_SHIFT_W-1:0] cic_shift_i,
    input freq_t                   limit_lo_i,
    input freq_t                   limit_hi_i,

    // Ratio or decimation write and next shadow values for the output-rate product
    input logic                   operand_write_i,
    input logic [CIC_RATIO_W-1:0] ratio_written_i,
    input logic [FIR_DECIM_W-1:0] decim_written_i,
    input logic [ HB_COUNT_W-1:0] hb_count_next_i,
    input logic [     DUMP_W-1:0] dump_length_next_i,

    // C/N0 and holdover
    input logic    [     CN0_SUB_LOG2_W-1:0] sub_log2_i,
    input logic    [CN0_INTERVAL_LOG2_W-1:0] interval_log2_i,
    input cn0_db_t                           loss_thresh_i,
    input cn0_db_t                           recovery_thresh_i,
    input logic    [                    7:0] loss_count_i,
    input logic    [                    7:0] recovery_count_i,
    input logic    [                    3:0] alpha_shift_i,
    input logic    [                    3:0] beta_shift_i,

    // Next shadow values for the lock dwell check
    input loop_coef_t pll_c2_next_i,
    input loop_coef_t pll_c3_next_i,
    input logic pll_third_order_next_i,
    input logic [SUM_LOG2_W-1:0] pll_sum_log2_next_i,
    input logic [15:0] lock_dwell_next_i,

    // FLL convergence
    input logic [15:0] fll_conv_thresh_i,
    input logic [15:0] fll_conv_dwell_i,
    input logic [ 3:0] fll_avg_shift_i,

    output logic [COMMIT_CHECKS-1:0] fail_o
);

  `include "mbt_assert.svh"

  localparam int unsigned RATIO_DECIM_W = CIC_RATIO_W + FIR_DECIM_W;
  localparam int unsigned SPAN_W = RATIO_DECIM_W + HB_MAX + 2;
  localparam int unsigned BAND_W = BIN_W + 2;
  localparam logic [SPAN_W-1:0] SPAN_MIN = SPAN_W'(600);
  localparam logic [SPAN_W-1:0] SPAN_MAX = SPAN_W'(120_000);
  localparam logic [BIN_W:0] LAST_BIN = (BIN_W + 1)'(FFT_POINTS - 1);

  // Stage 1
  logic                            ratio_ok_q;
  logic                            decim_ok_q;
  logic                            hb_ok_q;
  logic        [RATIO_DECIM_W-1:0] ratio_decim_q;
  logic        [   HB_COUNT_W-1:0] hb_count_q;
  logic signed [       BAND_W-1:0] band_margin_q;
  logic        [        BIN_W-1:0] step_bins_q;
  logic                            band_edges_ok_q;
  logic                            upper_lt_q;
  logic                            upper_eq_q;
  logic                            lower_lt_q;

  logic signed [       BAND_W-1:0] band_margin;
  logic        [       BAND_W-1:0] window_bins;
  logic        [              3:0] edge_bins;

  assign window_bins = BAND_W'({window_half_i, 1'b0});
  assign band_margin = $signed(
      {2'b00, inband_hi_i}
  ) - $signed(
      {2'b00, inband_lo_i}
  ) - $signed(
      window_bins
  );

  // A window at the band edge needs room for its guard bins too
  assign edge_bins = (guard_bins_i == '0) ? 4'(window_half_i) :
      4'(window_half_i) + 4'(guard_gap_i) + 4'(guard_bins_i);

  // The reset set passes every check, so the first stage resets to passing
  // values. Without them a COMMIT as the first access after reset would read
  // results of zeroed operands before the stage has loaded the shadow set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_ok_q      <= 1'b1;
      decim_ok_q      <= 1'b1;
      hb_ok_q         <= 1'b1;
      ratio_decim_q   <= RATIO_DECIM_W'(RESET_RATIO_DECIM);
      hb_count_q      <= HB_COUNT_W'(RESET_HB_COUNT);
      band_margin_q   <= BAND_W'(1);
      step_bins_q     <= '0;
      band_edges_ok_q <= 1'b1;
      upper_lt_q      <= 1'b1;
      upper_eq_q      <= 1'b0;
      lower_lt_q      <= 1'b0;
    end else begin
      ratio_ok_q <= cic_ratio_i >= CIC_RATIO_W'(CIC_RATIO_MIN) &&
          cic_ratio_i <= CIC_RATIO_W'(CIC_RATIO_MAX);
      decim_ok_q <= fir_decim_i >= FIR_DECIM_W'(1) && fir_decim_i <= FIR_DECIM_W'(FIR_DECIM_MAX);
      hb_ok_q <= hb_count_i <= HB_COUNT_W'(HB_MAX);
      ratio_decim_q <= RATIO_DECIM_W'(cic_ratio_i) * RATIO_DECIM_W'(fir_decim_i);
      hb_count_q <= hb_count_i;
      band_margin_q <= band_margin;
      step_bins_q <= step_bins_i;
      band_edges_ok_q <= {1'b0, inband_lo_i} >= (BIN_W + 1)'(edge_bins)
          && {1'b0, inband_hi_i} + (BIN_W + 1)'(edge_bins) <= LAST_BIN;

      // Limits compared as two 32-bit halves
      upper_lt_q <= $signed(limit_lo_i[63:32]) < $signed(limit_hi_i[63:32]);
      upper_eq_q <= limit_lo_i[63:32] == limit_hi_i[63:32];
      lower_lt_q <= limit_lo_i[31:0] < limit_hi_i[31:0];
    end
  end

  // CIC pre-shift, R <= largest R for the shift, looked up here and compared
  // in stage 2
  logic [CIC_RATIO_W-1:0] cic_ratio_q;
  logic [CIC_RATIO_LIMIT_W-1:0] cic_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cic_ratio_q <= '0;
      cic_limit_q <= '1;
    end else begin
      cic_ratio_q <= cic_ratio_i;
      cic_limit_q <= CIC_RATIO_LIMIT[cic_shift_i];
    end
  end

  // Lock dwell against the PLL's slowest mode. Stage 0 takes the leading ones
  // of the next shadow values, stage 1 sums every term but lg(N), which needs
  // R x D and arrives with stage 2.
  localparam int unsigned DWELL_SUM_W = 9;
  localparam int unsigned MANTISSA_W = 26;
  localparam int signed SECOND_ORDER_BOUND = 29;
  localparam int signed THIRD_ORDER_BOUND = 48;

  function automatic logic [4:0] leading_one(logic [MANTISSA_W-2:0] value);
    logic [4:0] position;
    position = '0;
    for (int i = 0; i < MANTISSA_W - 1; i++) begin
      if (value[i]) begin
        position = 5'(i);
      end
    end
    return position;
  endfunction

  typedef logic signed [DWELL_SUM_W-1:0] dwell_sum_t;

  loop_coef_t                   coef_next;
  logic signed [MANTISSA_W-1:0] mantissa_next;
  logic        [           4:0] mantissa_lead_q;
  logic        [           4:0] dwell_lead_q;
  logic        [           5:0] coef_shift_q;
  logic        [SUM_LOG2_W-1:0] sum_log2_q;
  logic                         third_order_q;
  logic                         fields_ok_q;
  dwell_sum_t                   dwell_partial;
  dwell_sum_t                   dwell_partial_q;
  logic                         dwell_third_q;
  logic                         dwell_fields_ok_q;
  logic                         dwell_off_q;
  logic                         fll_dwell_ok_q;

  assign coef_next = pll_third_order_next_i ? pll_c3_next_i : pll_c2_next_i;
  assign mantissa_next = coef_next[31:6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mantissa_lead_q <= '0;
      dwell_lead_q    <= '0;
      coef_shift_q    <= '0;
      sum_log2_q      <= '0;
      third_order_q   <= 1'b0;
      fields_ok_q     <= 1'b0;
    end else begin
      mantissa_lead_q <= leading_one(coef_next[30:6]);
      dwell_lead_q    <= leading_one({9'd0, lock_dwell_next_i});
      coef_shift_q    <= coef_next[5:0];
      sum_log2_q      <= pll_sum_log2_next_i;
      third_order_q   <= pll_third_order_next_i;
      fields_ok_q     <= mantissa_next > 0 && lock_dwell_next_i != '0;
    end
  end

  always_comb begin
    if (third_order_q) begin
      dwell_partial = dwell_sum_t'(3 * dwell_lead_q) + dwell_sum_t'(mantissa_lead_q) +
          dwell_sum_t'(2 * sum_log2_q) - dwell_sum_t'(coef_shift_q) -
          dwell_sum_t'(THIRD_ORDER_BOUND);
    end else begin
      dwell_partial = dwell_sum_t'(2 * dwell_lead_q) + dwell_sum_t'(mantissa_lead_q) +
          dwell_sum_t'(sum_log2_q) - dwell_sum_t'(coef_shift_q) -
          dwell_sum_t'(SECOND_ORDER_BOUND);
    end
  end

  // A zero threshold alone does not keep the FLL from converging, because a
  // zero convergence dwell is met from the first update. Only a zero threshold
  // with a nonzero dwell keeps the sequencer out of PLL, as in the reset set.
  logic convergence_off;

  assign convergence_off = fll_conv_thresh_i == '0 && fll_conv_dwell_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_partial_q   <= '0;
      dwell_third_q     <= 1'b0;
      dwell_fields_ok_q <= 1'b0;
      dwell_off_q       <= 1'b1;
      fll_dwell_ok_q    <= 1'b1;
    end else begin
      dwell_partial_q <= dwell_partial;
      dwell_third_q <= third_order_q;
      dwell_fields_ok_q <= fields_ok_q;
      dwell_off_q <= convergence_off;
      fll_dwell_ok_q <= convergence_off ||
          (17'(fll_conv_dwell_i) >> (5'(fll_avg_shift_i) + 5'd1)) != '0;
    end
  end

  // Output rate, 600,000 <= max(dump, 1) x R x D x 2^(H+1) <= 600,000,000. The
  // bounds are divided by 2^(H+1) instead, so the product stays R x D x dump.
  // Stage 0 works on the next shadow values, stage 1 reduces the partial
  // products to two words and stage 2 compares their sum with both bounds.
  localparam int unsigned RD_W = CIC_RATIO_W + FIR_DECIM_W;
  localparam int unsigned PRODUCT_W = RD_W + DUMP_W;
  localparam int unsigned SIGNED_W = PRODUCT_W + 2;
  localparam int unsigned HALF_W = SIGNED_W / 2;
  localparam int unsigned TREE_LEVELS = 8;
  localparam int unsigned OUT_MIN = 600_000;
  localparam int unsigned OUT_MAX = 600_000_000;
  localparam int unsigned TS_BITS = 32;
  localparam int unsigned RESET_SHIFT = RESET_HB_COUNT + 1;
  localparam logic [DUMP_W-1:0] RESET_DUMP = DUMP_W'(RESET_DUMP_LENGTH);

  logic [      RD_W-1:0] rd_q;
  logic [    DUMP_W-1:0] dump_q;
  logic [HB_COUNT_W-1:0] out_hb_q;
  logic [    DUMP_W-1:0] dump_next;
  logic [      RD_W-1:0] rd_next;

  // rd_q always holds R x D of the present shadow values, so it is kept
  // unless a write changes R or D. The product of the written values starts
  // from registers, and the late bus write only enables the register.
  assign rd_next = operand_write_i ? RD_W'(ratio_written_i) * RD_W'(decim_written_i) : rd_q;

  assign dump_next = (dump_length_next_i == '0) ? DUMP_W'(1) : dump_length_next_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q     <= RD_W'(RESET_RATIO_DECIM);
      dump_q   <= RESET_DUMP;
      out_hb_q <= HB_COUNT_W'(RESET_HB_COUNT);
    end else begin
      rd_q     <= rd_next;
      dump_q   <= dump_next;
      out_hb_q <= hb_count_next_i;
    end
  end

  typedef logic [PRODUCT_W-1:0] word_t;
  typedef word_t [DUMP_W-1:0] rows_t;
  typedef word_t [1:0] pair_t;

  // Wallace reduction of the partial products, three words into two a level
  function automatic pair_t reduce(rows_t rows);
    rows_t work;
    rows_t next;
    int    count;
    int    kept;
    work  = rows;
    count = DUMP_W;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      if (count > 2) begin
        next = '0;
        kept = 0;
        for (int group = 0; group < DUMP_W / 3; group++) begin
          if (3 * group + 2 < count) begin
            next[kept] = work[3*group] ^ work[3*group+1] ^ work[3*group+2];
            next[kept+1] = ((work[3*group] & work[3*group+1]) | (work[3*group] & work[3*group+2]) |
                            (work[3*group+1] & work[3*group+2])) << 1;
            kept = kept + 2;
          end
        end
        for (int rest = 0; rest < DUMP_W; rest++) begin
          if (rest >= 3 * (count / 3) && rest < count) begin
            next[kept] = work[rest];
            kept = kept + 1;
          end
        end
        work  = next;
        count = kept;
      end
    end
    return {work[1], work[0]};
  endfunction

  // Sign of a + b + carry_in without a carry along the whole word: the upper
  // half is added for both carries from the lower half and one is selected.
  function automatic logic negative(logic [SIGNED_W-1:0] a, logic [SIGNED_W-1:0] b, logic carry_in);
    logic [HALF_W:0] low;
    logic [SIGNED_W-HALF_W-1:0] high_carry;
    logic [SIGNED_W-HALF_W-1:0] high_plain;
    low = (HALF_W + 1)'(a[HALF_W-1:0]) + (HALF_W + 1)'(b[HALF_W-1:0]) + (HALF_W + 1)'(carry_in);
    high_plain = a[SIGNED_W-1:HALF_W] + b[SIGNED_W-1:HALF_W];
    high_carry = a[SIGNED_W-1:HALF_W] + b[SIGNED_W-1:HALF_W] + 1'b1;
    return low[HALF_W] ? high_carry[SIGNED_W-HALF_W-1] : high_plain[SIGNED_W-HALF_W-1];
  endfunction

  rows_t        partial;
  pair_t        reduced;
  word_t        product_sum_q;
  word_t        product_carry_q;
  logic  [31:0] out_min_q;
  logic  [31:0] out_max_q;
  logic  [ 5:0] rd_bits_q;
  logic  [ 5:0] ts_shift_q;
  logic         holdover_fields_ok_q;

  logic  [ 4:0] sub_used;
  logic  [ 5:0] interval_used;
  logic  [ 5:0] rd_bits;

  // Interval as the C/N0 estimator limits it
  assign sub_used = (sub_log2_i > CN0_SUB_LOG2_W'(10)) ? 5'd10 : 5'(sub_log2_i);
  always_comb begin
    if (6'(interval_log2_i) < 6'(sub_used) + 6'd1) begin
      interval_used = 6'(sub_used) + 6'd1;
    end else if (interval_log2_i > 5'd24) begin
      interval_used = 6'd24;
    end else begin
      interval_used = 6'(interval_log2_i);
    end
  end

  always_comb begin
    rd_bits = '0;
    for (int i = 0; i < RD_W; i++) begin
      if (rd_q[i]) begin
        rd_bits = 6'(i + 1);
      end
    end
  end

  always_comb begin
    for (int row = 0; row < DUMP_W; row++) begin
      partial[row] = dump_q[row] ? word_t'(PRODUCT_W'(rd_q) << row) : '0;
    end
    reduced = reduce(partial);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_sum_q        <= word_t'(RESET_RATIO_DECIM) * word_t'(RESET_DUMP);
      product_carry_q      <= '0;
      out_min_q            <= 32'((OUT_MIN + (1 << RESET_SHIFT) - 1) >> RESET_SHIFT);
      out_max_q            <= 32'(OUT_MAX >> RESET_SHIFT);
      rd_bits_q            <= 6'($clog2(RESET_RATIO_DECIM + 1));
      ts_shift_q           <= 6'(RESET_SHIFT + RESET_INTERVAL);
      holdover_fields_ok_q <= 1'b1;
    end else begin
      product_sum_q <= reduced[0];
      product_carry_q <= reduced[1];
      out_min_q <= (32'(OUT_MIN) + (32'd1 << ({1'b0, out_hb_q} + 4'd1)) - 32'd1) >>
          ({1'b0, out_hb_q} + 4'd1);
      out_max_q <= 32'(OUT_MAX) >> ({1'b0, out_hb_q} + 4'd1);
      rd_bits_q <= rd_bits;
      ts_shift_q <= 6'(hb_count_i) + 6'd1 + interval_used;
      holdover_fields_ok_q <= $signed(
          loss_thresh_i
      ) < $signed(
          recovery_thresh_i
      ) && loss_count_i != '0 && recovery_count_i != '0 && alpha_shift_i != '0 &&
          beta_shift_i != '0;
    end
  end

  // Stage 2. P - min is sum + carry + ~min + 1 and max - P is
  // max + ~sum + ~carry + 2, each folded by one row of full adders.
  logic [  SPAN_W-1:0] span;
  logic [SIGNED_W-1:0] sum_wide;
  logic [SIGNED_W-1:0] carry_wide;
  logic [SIGNED_W-1:0] min_wide;
  logic [SIGNED_W-1:0] max_wide;
  logic [SIGNED_W-1:0] below_sum;
  logic [SIGNED_W-1:0] below_carry;
  logic [SIGNED_W-1:0] above_sum;
  logic [SIGNED_W-1:0] above_carry;
  logic                output_rate_ok;
  logic                holdover_ok;

  assign sum_wide = SIGNED_W'(product_sum_q);
  assign carry_wide = SIGNED_W'(product_carry_q);
  assign min_wide = ~SIGNED_W'(out_min_q);
  assign max_wide = SIGNED_W'(out_max_q);
  assign below_sum = sum_wide ^ carry_wide ^ min_wide;
  assign below_carry = (((sum_wide & carry_wide) | (sum_wide & min_wide) | (carry_wide & min_wide))
      << 1) | SIGNED_W'(1);
  assign above_sum = max_wide ^ ~sum_wide ^ ~carry_wide;
  assign above_carry = (((max_wide & ~sum_wide) | (max_wide & ~carry_wide) | (~sum_wide &
      ~carry_wide)) << 1) | SIGNED_W'(1);
  assign output_rate_ok = !negative(
      below_sum, below_carry, 1'b0
  ) && !negative(
      above_sum, above_carry, 1'b1
  );
  assign holdover_ok = holdover_fields_ok_q && (7'(rd_bits_q) + 7'(ts_shift_q) <= 7'(TS_BITS));

  logic             rate_ok;
  logic             band_ok;
  logic             limits_ok;
  logic             cic_shift_ok;
  logic             lock_dwell_ok;
  logic       [4:0] loop_decim_lead;
  dwell_sum_t       dwell_total;

  assign span = SPAN_W'(ratio_decim_q) << ({1'b0, hb_count_q} + (HB_COUNT_W + 1)'(1));
  assign rate_ok = span >= SPAN_MIN && span <= SPAN_MAX;
  assign band_ok = band_margin_q >= BAND_W'(1) && band_edges_ok_q && $signed(
      {2'b00, step_bins_q}
  ) <= band_margin_q;
  assign limits_ok = upper_lt_q || (upper_eq_q && lower_lt_q);
  assign cic_shift_ok = CIC_RATIO_LIMIT_W'(cic_ratio_q) <= cic_limit_q;

  // lg(N) = lg(R x D) + H + 1, and rd_bits_q is already lg(R x D) + 1
  assign loop_decim_lead = 5'(rd_bits_q) + 5'(hb_count_q);
  assign dwell_total = dwell_partial_q + (dwell_third_q ? dwell_sum_t'({loop_decim_lead, 1'b0}) :
      dwell_sum_t'(loop_decim_lead));
  assign lock_dwell_ok = dwell_off_q || (dwell_fields_ok_q && dwell_total >= 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_o <= '0;
    end else begin
      fail_o <= ~{
        fll_dwell_ok_q,
        lock_dwell_ok,
        cic_shift_ok,
        holdover_ok,
        output_rate_ok,
        limits_ok,
        band_ok,
        rate_ok,
        hb_ok_q,
        decim_ok_q,
        ratio_ok_q
      };
    end
  end

  `MBT_ASSERT_KNOWN(fail_known_a, fail_o, clk_i, rst_ni)
  `MBT_ASSERT(rd_product_a, rd_q == RD_W'(cic_ratio_i) * RD_W'(fir_decim_i), clk_i, rst_ni)

endmodule
