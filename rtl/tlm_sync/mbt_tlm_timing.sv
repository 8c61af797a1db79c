// Symbol timing recovery
//
// A modulo-1 NCO steps down by the nominal step plus the loop output on every
// matched-filter sample, and each underflow places an interpolant between the
// second and third newest of the last four samples, at mu = eta / W. The
// interpolants alternate between on-time and mid-symbol, and the Gardner
// error of each symbol drives the PI filter whose output joins the step from
// the next sample on.
module mbt_tlm_timing
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  tlm_timing_cfg_t    cfg_i,
    input  logic               run_i,
    input  logic               hold_i,
    input  logic               clear_i,
    input  tlm_sample_t        sample_i,
    output tlm_interp_t        interp_o,
    output logic               flag_o,
    output logic               sat_o,
    output logic signed [31:0] rate_offset_o,
    output logic               slip_o
);

  `include "mbt_assert.svh"

  localparam int unsigned VALUE_W = 28;
  localparam int unsigned STEP_W = 34;
  localparam int unsigned RECIP_W = 25;
  localparam int unsigned ETA_TOP_W = 24;
  localparam int unsigned MU_PRODUCT_W = RECIP_W + ETA_TOP_W;
  localparam int unsigned MU_CHUNK_W = 24;
  localparam int unsigned SLIP_W = 44;
  localparam int unsigned WINDOW_W = 10;
  localparam int unsigned SPACING = 76;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  tlm_cplx_t [3:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
      if (sample_i.valid) begin
        history_q[0] <= sample_i.data;
      end
    end else if (sample_i.valid) begin
      history_q <= {history_q[2:0], sample_i.data};
    end
  end

  // ---------------------------------------------------------------------------
  // Timing NCO
  // ---------------------------------------------------------------------------
  // The step s = step + v is kept ready in a register, and eta - s is formed
  // in two 17-bit halves on the two clocks after a sample.
  logic signed [VALUE_W-1:0] loop_output;
  logic signed [ STEP_W-1:0] step_total;
  logic        [       31:0] eta_q;
  logic        [       31:0] eta_old_q;
  logic        [       16:0] eta_low_q;
  logic                      nco_low_q;
  logic                      nco_high_q;
  logic                      underflow_q;
  logic        [       16:0] eta_low;
  logic        [       17:0] eta_high;

  mbt_tlm_split_add #(
      .WIDTH(STEP_W)
  ) u_step_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (STEP_W'({2'b00, cfg_i.step})),
      .b_i   (STEP_W'(loop_output)),
      .sum_o (step_total)
  );

  assign eta_low  = {1'b0, eta_q[15:0]} - {1'b0, step_total[15:0]};
  assign eta_high = {2'b00, eta_q[31:16]} - 18'(step_total[STEP_W-1:16]) - 18'(eta_low_q[16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eta_q       <= '0;
      eta_old_q   <= '0;
      eta_low_q   <= '0;
      nco_low_q   <= 1'b0;
      nco_high_q  <= 1'b0;
      underflow_q <= 1'b0;
    end else if (clear_i) begin
      eta_q       <= '0;
      nco_low_q   <= 1'b0;
      nco_high_q  <= 1'b0;
      underflow_q <= 1'b0;
    end else begin
      nco_low_q   <= sample_i.valid;
      nco_high_q  <= nco_low_q;
      underflow_q <= 1'b0;
      if (sample_i.valid) begin
        eta_old_q <= eta_q;
        eta_low_q <= eta_low;
      end
      if (nco_low_q) begin
        eta_q       <= {eta_high[15:0], eta_low_q[15:0]};
        underflow_q <= eta_high[17];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fractional interval mu = eta * (1 / W)
  // ---------------------------------------------------------------------------
  logic [MU_PRODUCT_W-1:0] mu_sum;
  logic [MU_PRODUCT_W-1:0] mu_carry;
  logic [  MU_CHUNK_W-1:0] unused_mu_low;
  logic                    mu_low_carry;
  logic                    mu_low_carry_q;
  logic [  MU_CHUNK_W-1:0] mu_high_sum_q;
  logic [  MU_CHUNK_W-1:0] mu_high_carry_q;
  logic [  MU_CHUNK_W-1:0] mu_high;
  logic                    unused_mu_high_carry;
  logic [            15:0] mu_q;
  logic [             2:0] mu_stage_q;

  mbt_carry_save_mult #(
      .A_W     (RECIP_W),
      .B_W     (ETA_TOP_W),
      .B_SIGNED(1'b0)
  ) u_mu_mult (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(nco_low_q),
      .a_i     ({1'b0, cfg_i.step_recip}),
      .b_i     (eta_old_q[31:8]),
      .sum_o   (mu_sum),
      .carry_o (mu_carry)
  );

  mbt_prefix_add #(
      .WIDTH(MU_CHUNK_W)
  ) u_mu_low_add (
      .a_i    (mu_sum[MU_CHUNK_W-1:0]),
      .b_i    (mu_carry[MU_CHUNK_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (unused_mu_low),
      .carry_o(mu_low_carry)
  );

  // The product is below 2^47, so its top chunk is taken modulo 2^24.
  mbt_prefix_add #(
      .WIDTH(MU_CHUNK_W)
  ) u_mu_high_add (
      .a_i    (mu_high_sum_q),
      .b_i    (mu_high_carry_q),
      .carry_i(mu_low_carry_q),
      .sum_o  (mu_high),
      .carry_o(unused_mu_high_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_stage_q <= '0;
    end else if (clear_i) begin
      mu_stage_q <= '0;
    end else begin
      mu_stage_q <= {mu_stage_q[1:0], nco_high_q && underflow_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (nco_high_q) begin
      mu_low_carry_q  <= mu_low_carry;
      mu_high_sum_q   <= mu_sum[MU_PRODUCT_W-2:MU_CHUNK_W];
      mu_high_carry_q <= mu_carry[MU_PRODUCT_W-2:MU_CHUNK_W];
    end
    if (mu_stage_q[0]) begin
      mu_q <= (|mu_high[23:21]) ? 16'hffff : mu_high[20:5];
    end
  end

  logic unused_mu;
  assign unused_mu = ^{mu_sum[MU_PRODUCT_W-1], mu_carry[MU_PRODUCT_W-1], mu_high[4:0],
                       mu_stage_q[2], eta_old_q[7:0], eta_high[16]};

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------
  logic      farrow_valid;
  tlm_cplx_t farrow_data;
  logic      farrow_sat;
  logic      on_time_q;
  logic      farrow_clear_q;

  mbt_tlm_farrow u_farrow (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (nco_low_q),
      .start_i  (mu_stage_q[1]),
      .mu_i     (mu_q),
      .samples_i(history_q),
      .valid_o  (farrow_valid),
      .data_o   (farrow_data),
      .sat_o    (farrow_sat)
  );

  // An interpolant already in the Farrow when a clear arrives is dropped.
  logic [15:0] farrow_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      farrow_busy_q <= '0;
      farrow_clear_q <= 1'b0;
    end else begin
      farrow_busy_q <= {farrow_busy_q[14:0], mu_stage_q[1]};
      if (clear_i) begin
        farrow_clear_q <= 1'b1;
      end else if (farrow_busy_q == '0) begin
        farrow_clear_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_time_q <= 1'b1;
      interp_o  <= '0;
    end else begin
      interp_o.valid <= 1'b0;
      if (clear_i) begin
        on_time_q <= 1'b1;
      end else if (farrow_valid && !farrow_clear_q) begin
        on_time_q        <= !on_time_q;
        interp_o.valid   <= 1'b1;
        interp_o.on_time <= on_time_q;
        interp_o.data    <= farrow_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gardner detector and loop filter
  // ---------------------------------------------------------------------------
  logic                      error_valid;
  logic signed [       23:0] error;
  logic signed [VALUE_W-1:0] integrator;
  logic                      loop_sat;
  logic                      loop_update;

  mbt_tlm_gardner u_gardner (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .interp_i(interp_o),
      .valid_o (error_valid),
      .error_o (error)
  );

  mbt_tlm_timing_loop u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .run_i        (run_i),
      .hold_i       (hold_i),
      .clear_i      (clear_i),
      .error_valid_i(error_valid),
      .error_i      (error),
      .output_o     (loop_output),
      .integrator_o (integrator),
      .flag_o       (flag_o),
      .sat_o        (loop_sat),
      .update_o     (loop_update)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= loop_sat || (farrow_valid && farrow_sat && !farrow_clear_q);
    end
  end

  assign rate_offset_o = 32'(integrator);

  // ---------------------------------------------------------------------------
  // Slip detection
  // ---------------------------------------------------------------------------
  logic signed [SLIP_W-1:0]   drift;
  logic signed [SLIP_W-1:0]   slip_q;
  logic signed [SLIP_W-1:0]   slip_next;
  logic signed [VALUE_W-1:0]  reference_q;
  logic        [WINDOW_W-1:0] window_q;
  logic                       window_end_q;
  logic                       far_out;

  mbt_tlm_split_add #(
      .WIDTH(SLIP_W)
  ) u_drift_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (SLIP_W'(loop_output)),
      .b_i   (-SLIP_W'(reference_q)),
      .sum_o (drift)
  );

  mbt_tlm_split_add #(
      .WIDTH(SLIP_W)
  ) u_slip_add (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (slip_q),
      .b_i   (drift),
      .sum_o (slip_next)
  );

  // |D| >= 2^32
  assign far_out = !((slip_q[SLIP_W-1:32] == '0)
                     || ((&slip_q[SLIP_W-1:32]) && (slip_q[31:0] != '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_q       <= '0;
      reference_q  <= '0;
      window_q     <= '0;
      window_end_q <= 1'b0;
      slip_o       <= 1'b0;
    end else begin
      slip_o       <= 1'b0;
      window_end_q <= 1'b0;
      if (clear_i) begin
        slip_q      <= '0;
        reference_q <= '0;
        window_q    <= '0;
      end else begin
        if (nco_high_q) begin
          slip_q <= slip_next;
        end
        if (interp_o.valid && interp_o.on_time) begin
          window_q     <= window_q + WINDOW_W'(1);
          window_end_q <= window_q == '1;
        end
        if (window_end_q) begin
          slip_o      <= far_out;
          slip_q      <= '0;
          reference_q <= integrator;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned since_input_q;
  logic        update_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_input_q <= SPACING;
    end else if (sample_i.valid) begin
      since_input_q <= 1;
    end else if (since_input_q < SPACING) begin
      since_input_q <= since_input_q + 1;
    end
  end

  // An on-time interpolant opens an update that must land before the next
  // sample, so that the new step is in force from that sample on. The loop
  // output and the step sum take two clocks each after the update.
  logic [2:0] landing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landing_q     <= '0;
      update_open_q <= 1'b0;
    end else begin
      landing_q <= {landing_q[1:0], loop_update};
      if (clear_i || landing_q[2]) begin
        update_open_q <= 1'b0;
      end else if (error_valid && run_i && !hold_i) begin
        update_open_q <= 1'b1;
      end
    end
  end

  `MBT_ASSERT(timing_spacing_a, sample_i.valid |-> since_input_q >= SPACING, clk_i, rst_ni)
  `MBT_ASSERT(timing_update_in_time_a, sample_i.valid && run_i && !hold_i |-> !update_open_q,
              clk_i, rst_ni)
`endif
  `MBT_ASSERT(timing_step_positive_a, !step_total[STEP_W-1], clk_i, rst_ni)
  `MBT_ASSERT(timing_nco_idle_at_input_a, sample_i.valid |-> !nco_low_q && !nco_high_q, clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(timing_valid_known_a, interp_o.valid, clk_i, rst_ni)

endmodule
