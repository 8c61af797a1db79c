// PLL filter and the loop's frequency and rate integrators
//
// One update forms the proportional, frequency and rate terms of the phase
// error, adds the FLL increments and the NCO ramp since the last write, and
// limits the integrators. The written frequency is the frequency state plus
// the proportional term. All steps have fixed timing, so a write follows its
// start by WRITE_DELAY clocks.
module mbt_pll_filter
  import mbt_pkg::*;
#(
    parameter int unsigned LOAD_LEAD = 34,
    parameter int unsigned DECIM_W   = 20
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         pll_i,
    input  logic                         third_order_i,
    input  logic signed [          23:0] phase_i,
    input  loop_coef_t                   pll_c1_i,
    input  loop_coef_t                   pll_c2_i,
    input  loop_coef_t                   pll_c3_i,
    input  logic signed [          71:0] fll_freq_step_i,
    input  logic signed [          71:0] fll_rate_step_i,
    input  logic                         reload_i,
    input  nco_status_t                  nco_status_i,
    input  logic        [SUM_LOG2_W-1:0] sum_log2_i,
    input  logic        [   DECIM_W-1:0] loop_decim_i,
    input  freq_t                        limit_lo_i,
    input  freq_t                        limit_hi_i,
    output nco_cmd_t                     nco_cmd_o,
    output logic                         sat_o,
    output freq_t                        freq_state_o,
    output logic signed [          47:0] rate_state_o
);

  `include "mbt_assert.svh"

  localparam int unsigned MANT_W = 26;
  localparam int unsigned WIDE_W = 72;
  localparam int unsigned RATE_STATE_W = 48;
  localparam int unsigned STEP_W = 5;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Step schedule, counted from the clock after start_i
  localparam int unsigned MULT_STEP = 12;
  localparam int unsigned INTEGRATE_STEP = MULT_STEP + 4 + 2;
  localparam int unsigned COMMIT_STEP = INTEGRATE_STEP + 1;
  localparam int unsigned OUTPUT_STEP = COMMIT_STEP + 5;
  localparam int unsigned WRITE_STEP = OUTPUT_STEP + 1;
  localparam int unsigned LAST_STEP = WRITE_STEP;

  // States
  freq_t                          nu_q;
  logic signed [RATE_STATE_W-1:0] rho_q;
  rate_t                          rho_w_q;

  // Operands captured at the start
  freq_t                          nu_base_q;
  logic signed [RATE_STATE_W-1:0] rho_base_q;
  logic                           busy_q;
  logic        [      STEP_W-1:0] step_q;
  logic                           no_rate_q;

  logic signed [            32:0] pll_error;
  logic signed [            32:0] rate_error;

  assign pll_error  = pll_i ? 33'(phase_i) : '0;
  assign rate_error = (pll_i && third_order_i) ? 33'(phase_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      step_q     <= '0;
      no_rate_q  <= 1'b0;
      nu_base_q  <= '0;
      rho_base_q <= '0;
    end else if (start_i) begin
      busy_q     <= 1'b1;
      step_q     <= '0;
      no_rate_q  <= pll_i && !third_order_i;
      nu_base_q  <= reload_i ? nco_status_i.freq : nu_q;
      rho_base_q <= reload_i ? {nco_status_i.rate, 16'd0} : rho_q;
    end else if (busy_q) begin
      step_q <= step_q + STEP_W'(1);
      if (step_q == STEP_W'(LAST_STEP)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Products
  wide_t prop;
  wide_t freq_step;
  wide_t rate_step;
  wide_t ramp;
  logic unused_done_0;
  logic unused_done_1;
  logic unused_done_2;
  logic unused_done_3;

  logic signed [71:0] unused_product_1;
  logic signed [71:0] unused_product_2;
  logic signed [71:0] unused_product_3;
  logic signed [71:0] unused_product_4;
  logic unused_settled_5;
  logic unused_settled_6;

  mbt_scale_mult u_prop_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (33'(pll_c1_i[31:32-MANT_W])),
      .b_i      (pll_error),
      .shift_i  (7'sd16 - $signed({1'b0, pll_c1_i[5:0]})),
      .done_o   (unused_done_0),
      .product_o(unused_product_1),
      .result_o (prop)
  );

  mbt_scale_mult u_freq_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (33'(pll_c2_i[31:32-MANT_W])),
      .b_i      (pll_error),
      .shift_i  (7'sd16 - $signed({1'b0, pll_c2_i[5:0]})),
      .done_o   (unused_done_1),
      .product_o(unused_product_2),
      .result_o (freq_step)
  );

  mbt_scale_mult u_rate_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (33'(pll_c3_i[31:32-MANT_W])),
      .b_i      (rate_error),
      .shift_i  (7'sd16 - $signed({1'b0, pll_c3_i[5:0]})),
      .done_o   (unused_done_2),
      .product_o(unused_product_3),
      .result_o (rate_step)
  );

  // Ramp since the last write. After a reload it is the NCO's own rate over
  // the lead between its status and the sample that takes the write.
  mbt_scale_mult u_ramp_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .a_i      (reload_i ? 33'(nco_status_i.rate) : 33'(rho_w_q)),
      .b_i      (reload_i ? 33'(LOAD_LEAD) : 33'(loop_decim_i)),
      .shift_i  (reload_i ? 7'sd0 : 7'(sum_log2_i)),
      .done_o   (unused_done_3),
      .product_o(unused_product_4),
      .result_o (ramp)
  );

  // Frequency and written-frequency accumulator
  freq_t nu_next;
  logic  freq_clear;
  wide_t freq_addend;
  wide_t freq_sum;
  logic  rate_clear;
  wide_t rate_addend;
  wide_t rate_sum;

  // The accumulator inputs are chosen a clock ahead and registered, so that
  // the chunk adds start from flops. Every source is settled a clock before
  // its step. At COMMIT_STEP the state is taken from nu_next, which nu_q
  // loads in the same clock. An addend is zero in every clock without an add,
  // so the accumulators add in every clock and need no add gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_clear  <= 1'b0;
      freq_addend <= '0;
      rate_clear  <= 1'b0;
      rate_addend <= '0;
    end else begin
      freq_clear  <= 1'b0;
      freq_addend <= '0;
      rate_clear  <= 1'b0;
      rate_addend <= '0;
      if (busy_q) begin
        unique case (step_q)
          STEP_W'(MULT_STEP - 1): begin
            freq_clear  <= 1'b1;
            freq_addend <= WIDE_W'(nu_base_q);
            rate_clear  <= 1'b1;
            rate_addend <= WIDE_W'(rho_base_q);
          end
          STEP_W'(MULT_STEP): begin
            freq_addend <= ramp;
            rate_addend <= rate_step;
          end
          STEP_W'(MULT_STEP + 1): begin
            freq_addend <= freq_step;
            rate_addend <= fll_rate_step_i;
          end
          STEP_W'(MULT_STEP + 2): begin
            freq_addend <= fll_freq_step_i;
          end
          STEP_W'(COMMIT_STEP): begin
            freq_clear  <= 1'b1;
            freq_addend <= WIDE_W'(nu_next);
          end
          STEP_W'(COMMIT_STEP + 1): begin
            freq_addend <= prop;
          end
          default: ;
        endcase
      end
    end
  end

  mbt_wide_acc u_freq_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (freq_clear),
      .add_i    (1'b1),
      .addend_i (freq_addend),
      .sum_o    (freq_sum),
      .settled_o(unused_settled_5)
  );

  mbt_wide_acc u_rate_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (rate_clear),
      .add_i    (1'b1),
      .addend_i (rate_addend),
      .sum_o    (rate_sum),
      .settled_o(unused_settled_6)
  );

  // Limits
  logic below_lo;
  logic above_hi;
  logic rate_in_range_q;
  logic rate_negative_q;
  wide_t freq_sum_q;
  logic signed [RATE_STATE_W-1:0] rate_sum_q;

  mbt_wide_cmp u_lo_cmp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (freq_sum),
      .b_i   (WIDE_W'(limit_lo_i)),
      .less_o(below_lo)
  );

  mbt_wide_cmp u_hi_cmp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (WIDE_W'(limit_hi_i)),
      .b_i   (freq_sum),
      .less_o(above_hi)
  );

  always_ff @(posedge clk_i) begin
    freq_sum_q <= freq_sum;
    rate_sum_q <= rate_sum[RATE_STATE_W-1:0];
    rate_negative_q <= rate_sum[WIDE_W-1];
    rate_in_range_q <= (&rate_sum[WIDE_W-1:RATE_STATE_W-1]) || !(|rate_sum[WIDE_W-1:RATE_STATE_W-1]);
  end

  // Commit the integrators
  logic signed [RATE_STATE_W-1:0] rho_next;
  logic                           nu_limited;
  logic                           rho_limited;

  // The second-order loop keeps no rate. Its update still advances nu at the
  // rate written before, so the frequency carries on where the ramp left it.
  always_comb begin
    nu_limited  = below_lo || above_hi;
    rho_limited = !rate_in_range_q && !no_rate_q;
    nu_next     = below_lo ? limit_lo_i : above_hi ? limit_hi_i : FREQ_W'(freq_sum_q);
    if (nu_limited || no_rate_q) begin
      rho_next = '0;
    end else if (rho_limited) begin
      rho_next = rate_negative_q ? {1'b1, {(RATE_STATE_W - 1) {1'b0}}}
                                 : {1'b0, {(RATE_STATE_W - 1) {1'b1}}};
    end else begin
      rho_next = rate_sum_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nu_q      <= '0;
      rho_q     <= '0;
      rho_w_q   <= '0;
      sat_o     <= 1'b0;
      nco_cmd_o <= '0;
    end else begin
      sat_o           <= 1'b0;
      nco_cmd_o.valid <= 1'b0;
      if (busy_q && step_q == STEP_W'(COMMIT_STEP)) begin
        nu_q    <= nu_next;
        rho_q   <= rho_next;
        rho_w_q <= RATE_W'(rho_next >>> 16);
        sat_o   <= nu_limited || rho_limited;
      end
      if (busy_q && step_q == STEP_W'(WRITE_STEP)) begin
        nco_cmd_o.valid   <= 1'b1;
        nco_cmd_o.mode    <= NCO_LOAD;
        nco_cmd_o.freq_en <= 1'b1;
        nco_cmd_o.rate_en <= 1'b1;
        nco_cmd_o.freq    <= below_lo ? limit_lo_i : above_hi ? limit_hi_i : FREQ_W'(freq_sum_q);
        nco_cmd_o.rate    <= rho_w_q;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{freq_sum_q[WIDE_W-1:FREQ_W], nco_status_i.clamp_hit, nco_status_i.valid_gap};

  assign freq_state_o = nu_q;
  assign rate_state_o = rho_q;

  `MBT_ASSERT(start_when_idle_a, !(start_i && busy_q), clk_i, rst_ni)
  `MBT_ASSERT(
      nu_within_limits_a,
      (busy_q && step_q == STEP_W'(COMMIT_STEP)) |=> (nu_q >= limit_lo_i && nu_q <= limit_hi_i),
      clk_i, rst_ni)
  `MBT_ASSERT(second_order_no_rate_a,
              (busy_q && step_q == STEP_W'(COMMIT_STEP) && no_rate_q) |=> rho_q == '0, clk_i,
              rst_ni)
  `MBT_ASSERT(limit_raises_flag_a,
              (busy_q && step_q == STEP_W'(COMMIT_STEP) && (nu_limited || rho_limited)) |=> sat_o,
              clk_i, rst_ni)

endmodule
