// Proportional-integral filter of the timing loop
//
// Each Gardner error goes through two exact scaled products, one per
// coefficient. The proportional term is limited at prop_limit and the
// integrator at int_limit, and the loop output is their sum. While the loop is
// not running, or held, the output is the integrator alone.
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
  logic signed [VALUE_W-1:0] prop_limit;
  logic signed [VALUE_W-1:0] int_limit;
  logic signed [VALUE_W-1:0] int_flag;
  logic [3:0]                step_q;

  assign prop_limit = VALUE_W'(cfg_i.prop_limit);
  assign int_limit  = VALUE_W'(cfg_i.int_limit);
  assign int_flag   = VALUE_W'(cfg_i.int_flag);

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

  // Proportional limit
  logic signed [VALUE_W-1:0] prop_q;
  logic                      prop_limited_q;

  always_ff @(posedge clk_i) begin
    if (step_q[0]) begin
      prop_limited_q <= prop_term_q > prop_limit || prop_term_q < -prop_limit;
      prop_q <= (prop_term_q > prop_limit) ? prop_limit
          : (prop_term_q < -prop_limit) ? -prop_limit : prop_term_q;
    end
  end

  // Integrator
  logic signed [VALUE_W-1:0] integrator_q;
  logic signed [VALUE_W-1:0] integrator_next;

  mbt_tlm_split_add #(
      .WIDTH(VALUE_W)
  ) u_integrator_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (integrator_q),
      .b_i   (int_term_q),
      .sum_o (integrator_next)
  );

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
      end else if (step_q[2] && active) begin
        update_o       <= 1'b1;
        applied_prop_q <= prop_q;
        sat_o <= prop_limited_q || integrator_next > int_limit || integrator_next < -int_limit;
        integrator_q <= (integrator_next > int_limit) ? int_limit
            : (integrator_next < -int_limit) ? -int_limit : integrator_next;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_o <= 1'b0;
    end else begin
      flag_o <= integrator_q > int_flag || integrator_q < -int_flag;
    end
  end

  assign integrator_o = integrator_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.step, cfg_i.step_recip, step_q[3]};

  `MBT_ASSERT(loop_products_together_a, kp_done == ki_done, clk_i, rst_ni)
  `MBT_ASSERT(loop_one_error_at_a_time_a, error_valid_i |-> !pending_q, clk_i, rst_ni)
  `MBT_ASSERT(loop_integrator_range_a,
              integrator_q <= int_limit && integrator_q >= -int_limit || $changed(cfg_i.int_limit),
              clk_i, rst_ni)
  `MBT_ASSERT(loop_prop_range_a, applied_prop_q <= prop_limit && applied_prop_q >= -prop_limit
              || $changed(cfg_i.prop_limit), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(loop_output_known_a, output_o, clk_i, rst_ni)

endmodule
