// Proportional-integral filter of the timing loop
//
// Each Gardner error goes through two exact scaled products, one per
// coefficient. The proportional term is limited at prop_limit and the
// integrator at int_limit, and the loop output is their sum. While the loop is
// not running, or held, the output is the integrator alone. Every limit test
// is registered a clock ahead of the value that it selects.
module mbt_tlm_timing_loop
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    localparam int unsigned VALUE_W = 28
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  tlm_timing_cfg_t           cfg_i,
    input  logic                      run_i,
    input  logic                      hold_i,
    input  logic                      clear_i,
    input  logic                      error_valid_i,
    input  logic signed [       23:0] error_i,
    output logic signed [VALUE_W-1:0] output_o,
    output logic signed [VALUE_W-1:0] integrator_o,
    output logic                      flag_o,
    output logic                      sat_o,
    output logic                      update_o
);

  `include "mbt_assert.svh"

  localparam int unsigned OP_W = 33;
  localparam int unsigned RESULT_W = 72;
  localparam int unsigned TERM_W = 26;

  // Scaled products m e 2^-s
  logic                       kp_done;
  logic                       ki_done;
  logic signed [RESULT_W-1:0] kp_result;
  logic signed [RESULT_W-1:0] ki_result;
  logic signed [RESULT_W-1:0] unused_kp_product;
  logic signed [RESULT_W-1:0] unused_ki_product;
  logic                       pending_q;

  mbt_scale_mult u_kp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (error_valid_i),
      .a_i      (OP_W'(error_i)),
      .b_i      (OP_W'($signed(cfg_i.kp[31:6]))),
      .shift_i  (-$signed({1'b0, cfg_i.kp[5:0]})),
      .done_o   (kp_done),
      .product_o(unused_kp_product),
      .result_o (kp_result)
  );

  mbt_scale_mult u_ki (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (error_valid_i),
      .a_i      (OP_W'(error_i)),
      .b_i      (OP_W'($signed(cfg_i.ki[31:6]))),
      .shift_i  (-$signed({1'b0, cfg_i.ki[5:0]})),
      .done_o   (ki_done),
      .product_o(unused_ki_product),
      .result_o (ki_result)
  );

  // Terms limited to TERM_W bits, which is beyond every limit
  function automatic logic signed [TERM_W-1:0] narrow(logic signed [RESULT_W-1:0] value);
    if ((&value[RESULT_W-1:TERM_W-1]) || !(|value[RESULT_W-1:TERM_W-1])) begin
      return value[TERM_W-1:0];
    end
    return value[RESULT_W-1] ? {1'b1, {(TERM_W - 1) {1'b0}}} : {1'b0, {(TERM_W - 1) {1'b1}}};
  endfunction

  logic signed [VALUE_W-1:0] prop_term_q;
  logic signed [VALUE_W-1:0] int_term_q;
  logic [3:0]                step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      step_q    <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      step_q    <= '0;
    end else begin
      if (error_valid_i) begin
        pending_q <= 1'b1;
      end else if (kp_done) begin
        pending_q <= 1'b0;
      end
      step_q <= {step_q[2:0], kp_done && pending_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (kp_done) begin
      prop_term_q <= VALUE_W'(narrow(kp_result));
      int_term_q  <= VALUE_W'(narrow(ki_result));
    end
  end

  // Limits
  // A limit L is unsigned and below 2^24, so v > L and v < -L (that is,
  // ~v >= L) are decided by a 24-bit compare and the sign and top bits of v.
  // -L is registered from the settings, which only change with a clear.
  localparam int unsigned LIMIT_W = 24;

  function automatic logic above(logic signed [VALUE_W-1:0] value, logic [LIMIT_W-1:0] limit);
    return !value[VALUE_W-1] && (value[VALUE_W-2:LIMIT_W] != '0 || value[LIMIT_W-1:0] > limit);
  endfunction

  function automatic logic below(logic signed [VALUE_W-1:0] value, logic [LIMIT_W-1:0] limit);
    return value[VALUE_W-1] && (value[VALUE_W-2:LIMIT_W] != '1 || ~value[LIMIT_W-1:0] >= limit);
  endfunction

  function automatic logic signed [VALUE_W-1:0] negated(logic [LIMIT_W-1:0] limit);
    return {{(VALUE_W - LIMIT_W){limit != '0}}, ~limit + LIMIT_W'(1)};
  endfunction

  logic signed [VALUE_W-1:0] prop_limit;
  logic signed [VALUE_W-1:0] int_limit;
  logic signed [VALUE_W-1:0] prop_floor_q;
  logic signed [VALUE_W-1:0] int_floor_q;

  assign prop_limit = VALUE_W'(cfg_i.prop_limit);
  assign int_limit  = VALUE_W'(cfg_i.int_limit);

  always_ff @(posedge clk_i) begin
    prop_floor_q <= negated(cfg_i.prop_limit);
    int_floor_q  <= negated(cfg_i.int_limit);
  end

  // Proportional limit
  logic signed [VALUE_W-1:0] prop_q;
  logic                      prop_above_q;
  logic                      prop_below_q;
  logic                      prop_limited_q;

  always_ff @(posedge clk_i) begin
    if (step_q[0]) begin
      prop_above_q <= above(prop_term_q, cfg_i.prop_limit);
      prop_below_q <= below(prop_term_q, cfg_i.prop_limit);
    end
    if (step_q[1]) begin
      prop_limited_q <= prop_above_q || prop_below_q;
      prop_q <= prop_above_q ? prop_limit : prop_below_q ? prop_floor_q : prop_term_q;
    end
  end

  // Integrator
  logic signed [VALUE_W-1:0] integrator_q;
  logic signed [VALUE_W-1:0] integrator_next;
  logic                      int_above_q;
  logic                      int_below_q;

  mbt_tlm_split_add #(
      .WIDTH(VALUE_W)
  ) u_integrator_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (integrator_q),
      .b_i   (int_term_q),
      .sum_o (integrator_next)
  );

  always_ff @(posedge clk_i) begin
    if (step_q[2]) begin
      int_above_q <= above(integrator_next, cfg_i.int_limit);
      int_below_q <= below(integrator_next, cfg_i.int_limit);
    end
  end

  logic signed [VALUE_W-1:0] applied_prop_q;
  logic                      active;

  assign active = run_i && !hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrator_q   <= '0;
      applied_prop_q <= '0;
      sat_o          <= 1'b0;
      update_o       <= 1'b0;
    end else begin
      sat_o    <= 1'b0;
      update_o <= 1'b0;
      if (clear_i || !active) begin
        applied_prop_q <= '0;
      end
      if (clear_i) begin
        integrator_q <= '0;
      end else if (step_q[3] && active) begin
        update_o       <= 1'b1;
        applied_prop_q <= prop_q;
        sat_o          <= prop_limited_q || int_above_q || int_below_q;
        integrator_q   <= int_above_q ? int_limit : int_below_q ? int_floor_q : integrator_next;
      end
    end
  end

  // Loop output
  mbt_tlm_split_add #(
      .WIDTH(VALUE_W)
  ) u_output_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (integrator_q),
      .b_i   (applied_prop_q),
      .sum_o (output_o)
  );

  // Flag, two clocks after the integrator
  logic flag_above_q;
  logic flag_below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_above_q <= 1'b0;
      flag_below_q <= 1'b0;
      flag_o       <= 1'b0;
    end else begin
      flag_above_q <= above(integrator_q, cfg_i.int_flag);
      flag_below_q <= below(integrator_q, cfg_i.int_flag);
      flag_o       <= flag_above_q || flag_below_q;
    end
  end

  assign integrator_o = integrator_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.step, cfg_i.step_recip};

  `MBT_ASSERT(loop_products_together_a, kp_done == ki_done, clk_i, rst_ni)
  `MBT_ASSERT(loop_one_error_at_a_time_a, error_valid_i |-> !pending_q, clk_i, rst_ni)
  `MBT_ASSERT(loop_integrator_range_a,
              integrator_q <= int_limit && integrator_q >= -int_limit || $changed(cfg_i.int_limit),
              clk_i, rst_ni)
  `MBT_ASSERT(loop_prop_range_a, applied_prop_q <= prop_limit && applied_prop_q >= -prop_limit
              || $changed(cfg_i.prop_limit), clk_i, rst_ni)
  `MBT_ASSERT(loop_floors_current_a, step_q[1] || step_q[3]
              |-> prop_floor_q == -prop_limit && int_floor_q == -int_limit, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(loop_output_known_a, output_o, clk_i, rst_ni)

endmodule
