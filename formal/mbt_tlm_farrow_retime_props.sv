// Formal miter of the Farrow interpolator against its version before the operand retiming
module mbt_tlm_farrow_retime_props
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter bit ONE_AT_A_TIME = 1'b1,
    parameter bit NO_START_IN_COMBINE = 1'b1,
    parameter bit LEMMAS = 1'b1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 load_i,
    input logic                 start_i,
    input logic          [15:0] mu_i,
    input tlm_cplx_t     [ 3:0] samples_i
);

  `include "mbt_assert.svh"

  localparam int unsigned CLOCKS = 12;
  localparam logic [15:0] SIXTH = 16'd43691;

  logic      valid;
  tlm_cplx_t data;
  logic      sat;
  logic      prev_valid;
  tlm_cplx_t prev_data;
  logic      prev_sat;

  mbt_tlm_farrow u_farrow (
      .clk_i,
      .rst_ni,
      .load_i,
      .start_i,
      .mu_i,
      .samples_i,
      .valid_o(valid),
      .data_o (data),
      .sat_o  (sat)
  );

  mbt_tlm_farrow_prev u_farrow_prev (
      .clk_i,
      .rst_ni,
      .load_i,
      .start_i,
      .mu_i,
      .samples_i,
      .valid_o(prev_valid),
      .data_o (prev_data),
      .sat_o  (prev_sat)
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // Passes and combines as the unit runs them
  logic [CLOCKS-1:0] pass_q;
  logic              combine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q    <= '0;
      combine_q <= 1'b0;
    end else begin
      pass_q    <= {pass_q[CLOCKS-2:0], start_i};
      combine_q <= load_i;
    end
  end

  // Power-up history. The sample and coefficient registers have no reset, so
  // these flags survive a reset too.
  logic sampled_q = 1'b0;
  logic coefficients_q = 1'b0;
  logic finished_q = 1'b0;
  logic rounded_q = 1'b0;
  logic output_q = 1'b0;
  logic shown_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (load_i) sampled_q <= 1'b1;
    if (combine_q) coefficients_q <= 1'b1;
    if (pass_q[CLOCKS-1]) finished_q <= 1'b1;
    rounded_q <= finished_q;
    output_q  <= rounded_q;
    if (valid) shown_q <= 1'b1;
  end

  // Input rules of two of the unit's own assertions. No start comes before
  // the first coefficients either, because their registers have no reset and
  // power up to different values in the two versions.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!start_i || coefficients_q);
      if (NO_START_IN_COMBINE) assume (!(start_i && combine_q));
      if (ONE_AT_A_TIME) assume (!start_i || pass_q == '0);
    end
  end

  // Same ports in every clock, the data from the first interpolant on
  always @(posedge clk_i) begin
    if (started_q) begin
      assert (valid == prev_valid);
      assert (sat == prev_sat);
      if (shown_q || valid) assert (data == prev_data);
    end
  end

  `MBT_ASSERT(valid_equal_a, valid == prev_valid, clk_i, started_q)
  `MBT_ASSERT(sat_equal_a, sat == prev_sat, clk_i, started_q)
  `MBT_ASSERT(data_equal_a, (shown_q || valid) |-> data == prev_data, clk_i, started_q)

  // Register pairs of the two versions. The operand and factor registers of
  // the new version lead the old select by one clock, so they match it only
  // in the clocks where the multiplier reads them.
  if (LEMMAS) begin : g_lemmas
    logic [CLOCKS-1:0] stage;

    assign stage = u_farrow.stage_q;

    always @(posedge clk_i) begin
      if (started_q) begin
        assert ((pass_q & (pass_q - 1'b1)) == '0);
        assert (stage == pass_q);
        assert (u_farrow_prev.stage_q == pass_q);
        assert (u_farrow.combine_q == combine_q);
        assert (u_farrow_prev.combine_q == combine_q);
        assert (!stage[CLOCKS-1:9] || u_farrow.factor_q == SIXTH);
        assert (!stage[8:0] || u_farrow.factor_q == u_farrow_prev.mu_q);
        assert (stage == '0 || coefficients_q);
        assert (!combine_q || sampled_q);
        assert (!valid || output_q);
        assert (!output_q || data == prev_data);
      end
      assert (!coefficients_q || sampled_q);
      assert (!finished_q || coefficients_q);
      assert (!rounded_q || finished_q);
      assert (!output_q || rounded_q);
      assert (!shown_q || output_q);
      assert (started_q || !sampled_q);
    end

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      always @(posedge clk_i) begin
        if (started_q) begin
          if (sampled_q) begin
            assert (u_farrow.g_lane[lane].c3_left_q == u_farrow_prev.g_lane[lane].c3_left_q);
            assert (u_farrow.g_lane[lane].c3_right_q == u_farrow_prev.g_lane[lane].c3_right_q);
            assert (u_farrow.g_lane[lane].c2_third_q == u_farrow_prev.g_lane[lane].c2_third_q);
            assert (u_farrow.g_lane[lane].c1_left_q == u_farrow_prev.g_lane[lane].c1_left_q);
            assert (u_farrow.g_lane[lane].c1_right_q == u_farrow_prev.g_lane[lane].c1_right_q);
            assert (u_farrow.g_lane[lane].c0_half_q == u_farrow_prev.g_lane[lane].c0_half_q);
          end
          if (coefficients_q) begin
            assert (u_farrow.g_lane[lane].c3_q == u_farrow_prev.g_lane[lane].c3_q);
            assert (u_farrow.g_lane[lane].c2_q == u_farrow_prev.g_lane[lane].c2_q);
            assert (u_farrow.g_lane[lane].c1_q == u_farrow_prev.g_lane[lane].c1_q);
            assert (u_farrow.g_lane[lane].c0_q == u_farrow_prev.g_lane[lane].c0_q);
          end
          assert (!stage[0] ||
                  u_farrow.g_lane[lane].operand_q == u_farrow_prev.g_lane[lane].c3_q);
          assert (!stage[CLOCKS-1:3] ||
                  u_farrow.g_lane[lane].operand_q == u_farrow_prev.g_lane[lane].term_q);
          assert (u_farrow.g_lane[lane].u_mult.sum_o ==
                  u_farrow_prev.g_lane[lane].u_mult.sum_o);
          assert (u_farrow.g_lane[lane].u_mult.carry_o ==
                  u_farrow_prev.g_lane[lane].u_mult.carry_o);
          if (stage[CLOCKS-1:2] != '0) begin
            assert (u_farrow.g_lane[lane].low_q == u_farrow_prev.g_lane[lane].low_q);
            assert (u_farrow.g_lane[lane].low_carry_q ==
                    u_farrow_prev.g_lane[lane].low_carry_q);
            assert (u_farrow.g_lane[lane].high_sum_q == u_farrow_prev.g_lane[lane].high_sum_q);
            assert (u_farrow.g_lane[lane].high_carry_q ==
                    u_farrow_prev.g_lane[lane].high_carry_q);
            assert (u_farrow.g_lane[lane].addend_q == u_farrow_prev.g_lane[lane].addend_q);
          end
          if (finished_q) begin
            assert (u_farrow.g_lane[lane].scaled_q == u_farrow_prev.g_lane[lane].scaled_q);
          end
          assert (u_farrow.g_lane[lane].scaled_valid_q ==
                  u_farrow_prev.g_lane[lane].scaled_valid_q);
          assert (!u_farrow.g_lane[lane].scaled_valid_q || finished_q);
          assert (u_farrow.g_lane[lane].u_round.valid_q ==
                  u_farrow_prev.g_lane[lane].u_round.valid_q);
          assert (!u_farrow.g_lane[lane].u_round.valid_q || rounded_q);
          if (rounded_q) begin
            assert (u_farrow.g_lane[lane].u_round.low_q ==
                    u_farrow_prev.g_lane[lane].u_round.low_q);
            assert (u_farrow.g_lane[lane].u_round.round_q ==
                    u_farrow_prev.g_lane[lane].u_round.round_q);
            assert (u_farrow.g_lane[lane].u_round.overflow_q ==
                    u_farrow_prev.g_lane[lane].u_round.overflow_q);
            assert (u_farrow.g_lane[lane].u_round.negative_q ==
                    u_farrow_prev.g_lane[lane].u_round.negative_q);
          end
        end
      end
    end
  end

  // Corner cases
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      cover (valid && sat);
      cover (valid && !sat && data.re != '0 && data.im != '0);
      cover (valid && shown_q);
    end
  end

endmodule
