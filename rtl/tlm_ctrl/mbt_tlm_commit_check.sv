// Legality checks on the telemetry shadow set, two register stages. The first
// stage does the range compares, the leading-one detections and the log
// bounds, the second compares with the bounds and registers one fail bit per
// check. The loop rules bound products of a coefficient with the symbol and
// band-edge clocks, which we compare as sums of upper bounds of their log2 in
// 1/64 units, so no multiplier is needed and a set above a bound is never
// accepted.
module mbt_tlm_commit_check
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_reg_pkg::*;
  import mbt_ctrl_tables_pkg::*;
  import mbt_tlm_ctrl_tables_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The checks read some fields of each set only
    /* verilator lint_off UNUSEDSIGNAL */
    input tlm_front_cfg_t front_i,
    input tlm_demod_cfg_t demod_i,
    input tlm_seq_cfg_t   seq_i,
    input tlm_out_cfg_t   out_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [TLM_COMMIT_CHECKS-1:0] fail_o
);

  `include "mbt_assert.svh"

  localparam int unsigned COEFS = 7;
  localparam int unsigned LEAD_W = 5;
  localparam int unsigned SHIFT_W = 6;

  localparam int unsigned INDEX_W = LOG_FRACTION_BITS + 1;
  localparam int unsigned LOG_W = 15;
  localparam int unsigned TIMING_KP = 0;
  localparam int unsigned TIMING_KI = 1;
  localparam int unsigned FLL_C1 = 2;
  localparam int unsigned FLL_C2 = 3;
  localparam int unsigned COSTAS_C1 = 4;
  localparam int unsigned COSTAS_C2 = 5;
  localparam int unsigned COSTAS_C3 = 6;

  typedef logic signed [LOG_W-1:0] log_t;

  // Least R for each H, so that R x 2^H >= 38
  localparam logic [CIC_RATIO_W-1:0] MF_RATIO_MIN[8] = '{
      10'd38,
      10'd19,
      10'd10,
      10'd5,
      10'd3,
      10'd2,
      10'd1,
      10'd1
  };

  function automatic logic [LEAD_W-1:0] leading_one(logic [31:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        position = LEAD_W'(i);
      end
    end
    return position;
  endfunction

  // Six bits below the leading one, plus one when any bit below them is set.
  // The leading one is kept as a one-hot mask that picks its own window and
  // sticky bit, because a shift by the encoded position misses the clock.
  // Both OR scans take log2(32) levels.
  function automatic logic [INDEX_W-1:0] log_index(logic [31:0] value);
    logic [31:0] above;
    logic [31:0] below;
    logic [31:0] leading;
    logic [LOG_FRACTION_BITS-1:0] fraction;
    logic [31+LOG_FRACTION_BITS:0] padded;
    above = value >> 1;
    below = value;
    for (int span = 1; span < 32; span = span * 2) begin
      above = above | (above >> span);
      below = below | (below << span);
    end
    leading = value & ~above;
    padded = {value, {LOG_FRACTION_BITS{1'b0}}};
    for (int k = 0; k < LOG_FRACTION_BITS; k++) begin
      fraction[k] = |(leading & 32'(padded >> k));
    end
    return INDEX_W'(fraction) + INDEX_W'(|(leading & (below << (LOG_FRACTION_BITS + 1))));
  endfunction

  // Upper bound of 64 log2(value), 0 for a zero value
  function automatic log_t log_bound(logic [LEAD_W-1:0] lead, logic [INDEX_W-1:0] index);
    return log_t'({lead, {LOG_FRACTION_BITS{1'b0}}}) + log_t'(LOG_CEILING[index]);
  endfunction

  // Coefficients in check order
  loop_coef_t coef[COEFS];

  assign coef[0] = demod_i.timing.kp;
  assign coef[1] = demod_i.timing.ki;
  assign coef[2] = demod_i.carrier.fll_c1;
  assign coef[3] = demod_i.carrier.fll_c2;
  assign coef[4] = demod_i.carrier.costas_c1;
  assign coef[5] = demod_i.carrier.costas_c2;
  assign coef[6] = demod_i.carrier.costas_c3;

  // Stage 1
  logic                                ratio_ok_q;
  logic                                hb_ok_q;
  logic                                mf_rate_ok_q;
  logic        [      CIC_RATIO_W-1:0] cic_ratio_q;
  logic        [CIC_RATIO_LIMIT_W-1:0] cic_limit_q;
  logic                                step_ok_q;
  logic                                recip_ok_q;
  logic                                clocks_ok_q;
  logic                                upper_lt_q;
  logic                                upper_eq_q;
  logic                                lower_lt_q;
  logic                                packet_ok_q;
  logic                                timing_order_ok_q;
  logic                                lock_order_ok_q;
  logic                                agc_order_ok_q;
  logic                                alarm_order_ok_q;
  logic                                sweep_zero_q;
  logic        [           LEAD_W-1:0] sweep_step_lead_q;
  logic        [                  2:0] sweep_steps_lead_q;
  logic        [            COEFS-1:0] coef_negative_q;
  logic        [            COEFS-1:0] coef_zero_q;
  logic        [           LEAD_W-1:0] coef_lead_q          [COEFS];
  log_t                                coef_log_q           [COEFS];
  logic        [          SHIFT_W-1:0] coef_shift_q         [COEFS];
  log_t                                symbol_log_q;
  log_t                                be_log_q;
  logic        [                  7:0] target_q;
  log_t                                band_edge_bits_q;
  logic        [           LEAD_W-1:0] coef_lead            [COEFS];
  logic        [           LEAD_W-1:0] symbol_lead;
  logic        [           LEAD_W-1:0] be_lead;

  always_comb begin
    for (int c = 0; c < COEFS; c++) begin
      coef_lead[c] = leading_one(32'(coef[c][LOOP_COEF_W-2:SHIFT_W]));
    end
  end

  assign symbol_lead = leading_one(32'(demod_i.carrier.symbol_clocks));
  assign be_lead = leading_one(32'(demod_i.carrier.be_clocks));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_ok_q         <= 1'b1;
      hb_ok_q            <= 1'b1;
      mf_rate_ok_q       <= 1'b1;
      cic_ratio_q        <= TLM_RESET_CIC_RATIO;
      cic_limit_q        <= CIC_RATIO_LIMIT[TLM_RESET_CIC_SHIFT];
      step_ok_q          <= 1'b1;
      recip_ok_q         <= 1'b1;
      clocks_ok_q        <= 1'b1;
      upper_lt_q         <= 1'b1;
      upper_eq_q         <= 1'b0;
      lower_lt_q         <= 1'b0;
      packet_ok_q        <= 1'b1;
      timing_order_ok_q  <= 1'b1;
      lock_order_ok_q    <= 1'b1;
      agc_order_ok_q     <= 1'b1;
      alarm_order_ok_q   <= 1'b1;
      sweep_zero_q       <= 1'b1;
      sweep_step_lead_q  <= '0;
      sweep_steps_lead_q <= '0;
      coef_negative_q    <= '0;
      coef_zero_q        <= '1;
      coef_zero_q[TIMING_KP] <= 1'b0;
      coef_zero_q[TIMING_KI] <= 1'b0;
      for (int c = 0; c < COEFS; c++) begin
        coef_lead_q[c]  <= '0;
        coef_log_q[c]   <= log_bound('0, '0);
        coef_shift_q[c] <= '0;
      end
      symbol_log_q       <= log_bound('0, '0);
      be_log_q           <= log_bound('0, '0);
      target_q           <= '0;
      band_edge_bits_q   <= '0;
    end else begin
      ratio_ok_q <= front_i.cic_ratio >= CIC_RATIO_W'(CIC_RATIO_MIN) &&
          front_i.cic_ratio <= CIC_RATIO_W'(CIC_RATIO_MAX);
      hb_ok_q <= front_i.hb_count <= HB_COUNT_W'(HB_MAX);
      mf_rate_ok_q <= front_i.cic_ratio >= MF_RATIO_MIN[front_i.hb_count];
      cic_ratio_q <= front_i.cic_ratio;
      cic_limit_q <= CIC_RATIO_LIMIT[front_i.cic_shift];

      step_ok_q <= demod_i.timing.step >= TLM_STEP_MIN && demod_i.timing.step <= TLM_STEP_MAX;
      recip_ok_q <= demod_i.timing.step_recip >= TLM_STEP_RECIP_MIN &&
          demod_i.timing.step_recip <= TLM_STEP_RECIP_MAX;
      clocks_ok_q <= demod_i.carrier.symbol_clocks >= TLM_SYMBOL_CLOCKS_MIN &&
          demod_i.carrier.symbol_clocks <= TLM_SYMBOL_CLOCKS_MAX &&
          demod_i.carrier.be_clocks != '0;

      // Limits compared as two 32-bit halves
      upper_lt_q <= $signed(front_i.limit_lo[63:32]) < $signed(front_i.limit_hi[63:32]);
      upper_eq_q <= front_i.limit_lo[63:32] == front_i.limit_hi[63:32];
      lower_lt_q <= front_i.limit_lo[31:0] < front_i.limit_hi[31:0];

      packet_ok_q <= out_i.packet_symbols >= PACKET_COUNT_W'(PACKET_SYMBOLS_MIN) &&
          out_i.packet_symbols <= PACKET_COUNT_W'(PACKET_SYMBOLS_MAX);

      // Orders
      timing_order_ok_q <= demod_i.timing.int_flag <= demod_i.timing.int_limit &&
          demod_i.timing.int_limit <= demod_i.timing.prop_limit;
      lock_order_ok_q <= $signed(demod_i.lock.unlock_thresh) <= $signed(demod_i.lock.lock_thresh);
      agc_order_ok_q <= demod_i.agc.gain_init <= demod_i.agc.gain_max;
      alarm_order_ok_q <= demod_i.carrier.conv_thresh < demod_i.carrier.alarm_thresh;

      // Sweep span by leading ones
      sweep_zero_q       <= seq_i.sweep_steps == '0 || seq_i.sweep_step == '0;
      sweep_step_lead_q  <= leading_one(seq_i.sweep_step);
      sweep_steps_lead_q <= 3'(leading_one(32'(seq_i.sweep_steps)));

      // Loop coefficients, mantissa in bits 31:6 and shift in 5:0
      for (int c = 0; c < COEFS; c++) begin
        coef_negative_q[c] <= coef[c][LOOP_COEF_W-1];
        coef_zero_q[c]     <= coef[c][LOOP_COEF_W-1:SHIFT_W] == '0;
        coef_lead_q[c]     <= coef_lead[c];
        coef_log_q[c]      <= log_bound(coef_lead[c],
                                        log_index(32'(coef[c][LOOP_COEF_W-2:SHIFT_W])));
        coef_shift_q[c]    <= coef[c][SHIFT_W-1:0];
      end
      symbol_log_q     <= log_bound(symbol_lead, log_index(32'(demod_i.carrier.symbol_clocks)));
      be_log_q         <= log_bound(be_lead, log_index(32'(demod_i.carrier.be_clocks)));
      target_q         <= demod_i.agc.target[15:8];
      band_edge_bits_q <= (demod_i.agc.target[15:8] > 8'd8) ?
          log_t'(demod_i.agc.target[15:8]) - log_t'(8) : '0;
    end
  end

  // Stage 2
  logic [COEFS-1:0] coef_ok;
  logic [TLM_COMMIT_CHECKS-1:0] fail;
  logic [TLM_COMMIT_CHECKS-1:0] fail_q;

  // Timing: 0 < m < 2^(s + 38 - T), T = target[15:8] + 1
  // Costas and FLL: m >= 0 and m x clocks <= 2^(E + s), b = max(target[15:8] - 8, 0)
  function automatic log_t scaled(log_t exponent);
    return exponent <<< LOG_FRACTION_BITS;
  endfunction

  always_comb begin
    for (int c = TIMING_KP; c <= TIMING_KI; c++) begin
      coef_ok[c] = !coef_negative_q[c] && !coef_zero_q[c] &&
          log_t'(coef_lead_q[c]) + log_t'(target_q) + log_t'(1) <
          log_t'(coef_shift_q[c]) + log_t'(38);
    end
    coef_ok[COSTAS_C1] = !coef_negative_q[COSTAS_C1] && (coef_zero_q[COSTAS_C1] ||
        coef_log_q[COSTAS_C1] + symbol_log_q <=
        scaled(log_t'(19) + log_t'(coef_shift_q[COSTAS_C1])));
    coef_ok[COSTAS_C2] = !coef_negative_q[COSTAS_C2] && (coef_zero_q[COSTAS_C2] ||
        coef_log_q[COSTAS_C2] + symbol_log_q <=
        scaled(log_t'(13) + log_t'(coef_shift_q[COSTAS_C2])));
    coef_ok[COSTAS_C3] = !coef_negative_q[COSTAS_C3] && (coef_zero_q[COSTAS_C3] ||
        coef_log_q[COSTAS_C3] + symbol_log_q + symbol_log_q <=
        scaled(log_t'(21) + log_t'(coef_shift_q[COSTAS_C3])));
    coef_ok[FLL_C1] = !coef_negative_q[FLL_C1] && (coef_zero_q[FLL_C1] ||
        coef_log_q[FLL_C1] + symbol_log_q <=
        scaled(log_t'(43) - band_edge_bits_q + log_t'(coef_shift_q[FLL_C1])));
    coef_ok[FLL_C2] = !coef_negative_q[FLL_C2] && (coef_zero_q[FLL_C2] ||
        coef_log_q[FLL_C2] + symbol_log_q + be_log_q <=
        scaled(log_t'(53) - band_edge_bits_q + log_t'(coef_shift_q[FLL_C2])));
  end

  always_comb begin
    fail = '0;
    fail[TLM_CHECK_RATIO] = !ratio_ok_q;
    fail[TLM_CHECK_HB] = !hb_ok_q;
    fail[TLM_CHECK_MF_RATE] = !mf_rate_ok_q;
    fail[TLM_CHECK_CIC_SHIFT] = CIC_RATIO_LIMIT_W'(cic_ratio_q) > cic_limit_q;
    fail[TLM_CHECK_STEP] = !step_ok_q;
    fail[TLM_CHECK_STEP_RECIP] = !recip_ok_q;
    fail[TLM_CHECK_CLOCKS] = !clocks_ok_q;
    fail[TLM_CHECK_LIMITS] = !(upper_lt_q || (upper_eq_q && lower_lt_q));
    fail[TLM_CHECK_PACKET] = !packet_ok_q;
    fail[TLM_CHECK_TIMING_LOOP] = !(coef_ok[TIMING_KP] && coef_ok[TIMING_KI]);
    fail[TLM_CHECK_FLL_LOOP] = !(coef_ok[FLL_C1] && coef_ok[FLL_C2]);
    fail[TLM_CHECK_COSTAS_LOOP] = !(coef_ok[COSTAS_C1] && coef_ok[COSTAS_C2] &&
        coef_ok[COSTAS_C3]);
    fail[TLM_CHECK_TIMING_ORDER] = !timing_order_ok_q;
    fail[TLM_CHECK_LOCK_ORDER] = !lock_order_ok_q;
    fail[TLM_CHECK_AGC_ORDER] = !agc_order_ok_q;
    fail[TLM_CHECK_ALARM_ORDER] = !alarm_order_ok_q;
    fail[TLM_CHECK_SWEEP] = !sweep_zero_q &&
        ({1'b0, sweep_step_lead_q} + {3'b000, sweep_steps_lead_q}) >
        6'(TLM_SWEEP_SPAN_LOG2_MAX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
    end else begin
      fail_q <= fail;
    end
  end

  assign fail_o = fail_q;

  `MBT_ASSERT_KNOWN(fail_known_a, fail_q, clk_i, rst_ni)
  `MBT_ASSERT(ratio_stage_agrees_a, ratio_ok_q == (cic_ratio_q >= CIC_RATIO_W'(CIC_RATIO_MIN) &&
              cic_ratio_q <= CIC_RATIO_W'(CIC_RATIO_MAX)), clk_i, rst_ni)
  `MBT_ASSERT(stage_two_follows_a, fail_q == $past(fail), clk_i, rst_ni)

endmodule
