// Five pruned CIC integrators for one lane, running at the sample rate.
// Words are cut at bits 24 and 48 of the 68-bit frame into chunks one clock
// apart, so chunk k of stage j works at pipeline position j-1+k and the valid,
// flush and take tokens are indexed by that position. Stage widths follow
// Hogenauer's pruning for R = 1000, and the fifth stage is captured for the
// combs when a take token passes.
module mbt_cic_integrator
  import mbt_pkg::*;
#(
    parameter bit SPLIT_TOKENS = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic signed [      MIX_W-1:0] data_i,
    input  logic        [CIC_SHIFT_W-1:0] shift_i,
    input  logic        [            6:0] valid_i,
    input  logic        [            6:0] flush_i,
    input  logic        [            7:6] take_i,
    output logic        [           33:0] value_o
);

  `include "mbt_assert.svh"

  // ---------------------------------------------------------------------------
  // Pre-shift
  // ---------------------------------------------------------------------------
  logic [CIC_ACC_W-1:0] shifted;
  logic [         23:0] input_0_q;
  logic [         23:0] input_1_q;
  logic [         19:0] input_2_q;
  logic [         19:0] input_2_late_q;
  logic [         19:0] input_2_later_q;
  logic [         23:0] input_1_late_q;

  assign shifted = CIC_ACC_W'(data_i) << shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_0_q       <= '0;
      input_1_q       <= '0;
      input_2_q       <= '0;
      input_1_late_q  <= '0;
      input_2_late_q  <= '0;
      input_2_later_q <= '0;
    end else begin
      input_0_q       <= shifted[23:0];
      input_1_q       <= shifted[47:24];
      input_2_q       <= shifted[67:48];
      input_1_late_q  <= input_1_q;
      input_2_late_q  <= input_2_q;
      input_2_later_q <= input_2_late_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk registers, named by stage and chunk
  // ---------------------------------------------------------------------------
  // Stage LSBs are 0, 7, 17, 25 and 34, so chunk 0 shrinks and then
  // disappears, and chunk 1 starts above bit 24 in the last two stages.
  logic [23:0] s1_0_q;
  logic [23:0] s1_1_q;
  logic [19:0] s1_2_q;
  logic [16:0] s2_0_q;
  logic [23:0] s2_1_q;
  logic [19:0] s2_2_q;
  logic [ 6:0] s3_0_q;
  logic [23:0] s3_1_q;
  logic [19:0] s3_2_q;
  logic [22:0] s4_1_q;
  logic [19:0] s4_2_q;
  logic [13:0] s5_1_q;
  logic [19:0] s5_2_q;

  logic        s1_1_carry_q;
  logic        s1_2_carry_q;
  logic        s2_1_carry_q;
  logic        s2_2_carry_q;
  logic        s3_1_carry_q;
  logic        s3_2_carry_q;
  logic        s4_2_carry_q;
  logic        s5_2_carry_q;

  logic [24:0] s1_0_sum;
  logic [24:0] s1_1_sum;
  logic [19:0] s1_2_sum;
  logic [17:0] s2_0_sum;
  logic [24:0] s2_1_sum;
  logic [19:0] s2_2_sum;
  logic [ 7:0] s3_0_sum;
  logic [24:0] s3_1_sum;
  logic [19:0] s3_2_sum;
  logic [23:0] s4_1_sum;
  logic [19:0] s4_2_sum;
  logic [14:0] s5_1_sum;
  logic [19:0] s5_2_sum;

  // Each chunk restarts from zero when the flush token passes it, and adds
  // its input only on a valid sample. A held sample gives no carry. The wide
  // chunks add without the tokens and the tokens pick the result, which keeps
  // the token fan-out off the carry network.
  logic [24:0] s1_0_full;
  logic [24:0] s1_1_full;
  logic [24:0] s2_1_full;
  logic [24:0] s3_1_full;
  logic [23:0] s4_1_full;
  logic [19:0] s1_2_full;
  logic [19:0] s2_2_full;
  logic [19:0] s3_2_full;
  logic [19:0] s4_2_full;
  logic [19:0] s5_2_full;
  logic [ 4:0] unused_top_carry;

  mbt_prefix_add u_s1_0_add (
      .a_i    (s1_0_q),
      .b_i    (input_0_q),
      .carry_i(1'b0),
      .sum_o  (s1_0_full[23:0]),
      .carry_o(s1_0_full[24])
  );

  mbt_prefix_add u_s1_1_add (
      .a_i    (s1_1_q),
      .b_i    (input_1_late_q),
      .carry_i(s1_1_carry_q),
      .sum_o  (s1_1_full[23:0]),
      .carry_o(s1_1_full[24])
  );

  mbt_prefix_add u_s2_1_add (
      .a_i    (s2_1_q),
      .b_i    (s1_1_q),
      .carry_i(s2_1_carry_q),
      .sum_o  (s2_1_full[23:0]),
      .carry_o(s2_1_full[24])
  );

  mbt_prefix_add u_s3_1_add (
      .a_i    (s3_1_q),
      .b_i    (s2_1_q),
      .carry_i(s3_1_carry_q),
      .sum_o  (s3_1_full[23:0]),
      .carry_o(s3_1_full[24])
  );

  mbt_prefix_add #(
      .WIDTH(23)
  ) u_s4_1_add (
      .a_i    (s4_1_q),
      .b_i    (s3_1_q[23:1]),
      .carry_i(1'b0),
      .sum_o  (s4_1_full[22:0]),
      .carry_o(s4_1_full[23])
  );

  mbt_prefix_add #(
      .WIDTH(20)
  ) u_s1_2_add (
      .a_i    (s1_2_q),
      .b_i    (input_2_later_q),
      .carry_i(s1_2_carry_q),
      .sum_o  (s1_2_full[19:0]),
      .carry_o(unused_top_carry[0])
  );

  mbt_prefix_add #(
      .WIDTH(20)
  ) u_s2_2_add (
      .a_i    (s2_2_q),
      .b_i    (s1_2_q),
      .carry_i(s2_2_carry_q),
      .sum_o  (s2_2_full[19:0]),
      .carry_o(unused_top_carry[1])
  );

  mbt_prefix_add #(
      .WIDTH(20)
  ) u_s3_2_add (
      .a_i    (s3_2_q),
      .b_i    (s2_2_q),
      .carry_i(s3_2_carry_q),
      .sum_o  (s3_2_full[19:0]),
      .carry_o(unused_top_carry[2])
  );

  mbt_prefix_add #(
      .WIDTH(20)
  ) u_s4_2_add (
      .a_i    (s4_2_q),
      .b_i    (s3_2_q),
      .carry_i(s4_2_carry_q),
      .sum_o  (s4_2_full[19:0]),
      .carry_o(unused_top_carry[3])
  );

  mbt_prefix_add #(
      .WIDTH(20)
  ) u_s5_2_add (
      .a_i    (s5_2_q),
      .b_i    (s4_2_q),
      .carry_i(s5_2_carry_q),
      .sum_o  (s5_2_full[19:0]),
      .carry_o(unused_top_carry[4])
  );

  always_comb begin
    s1_0_sum = valid_i[0] ? s1_0_full : 25'(s1_0_q);
    if (flush_i[0]) s1_0_sum = valid_i[0] ? 25'(input_0_q) : '0;
    s1_1_sum = valid_i[1] ? s1_1_full : 25'(s1_1_q);
    if (flush_i[1]) s1_1_sum = valid_i[1] ? 25'(input_1_late_q) : '0;
    s2_1_sum = valid_i[2] ? s2_1_full : 25'(s2_1_q);
    if (flush_i[2]) s2_1_sum = valid_i[2] ? 25'(s1_1_q) : '0;
    s3_1_sum = valid_i[3] ? s3_1_full : 25'(s3_1_q);
    if (flush_i[3]) s3_1_sum = valid_i[3] ? 25'(s2_1_q) : '0;
    s4_1_sum = valid_i[4] ? s4_1_full : 24'(s4_1_q);
    if (flush_i[4]) s4_1_sum = valid_i[4] ? 24'(s3_1_q[23:1]) : '0;
    s1_2_sum = valid_i[2] ? s1_2_full : 20'(s1_2_q);
    if (flush_i[2]) s1_2_sum = valid_i[2] ? 20'(input_2_later_q) : '0;
    s2_2_sum = valid_i[3] ? s2_2_full : 20'(s2_2_q);
    if (flush_i[3]) s2_2_sum = valid_i[3] ? 20'(s1_2_q) : '0;
    s3_2_sum = valid_i[4] ? s3_2_full : 20'(s3_2_q);
    if (flush_i[4]) s3_2_sum = valid_i[4] ? 20'(s2_2_q) : '0;
    s4_2_sum = valid_i[5] ? s4_2_full : 20'(s4_2_q);
    if (flush_i[5]) s4_2_sum = valid_i[5] ? 20'(s3_2_q) : '0;
    s5_2_sum = valid_i[6] ? s5_2_full : 20'(s5_2_q);
    if (flush_i[6]) s5_2_sum = valid_i[6] ? 20'(s4_2_q) : '0;
  end

  // Stage 2 chunk 0 tokens
  logic s2_0_valid;
  logic s2_0_flush;

  if (SPLIT_TOKENS) begin : g_split_tokens
    // Position 1 also selects the wide chunks of stage 1. This add takes its
    // own copy of the tokens, registered from position 0, so that load stays
    // off its carry chain. The caller must feed a plain shift register.
    (* keep *)logic s2_0_valid_q;
    (* keep *)logic s2_0_flush_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s2_0_valid_q <= 1'b0;
        s2_0_flush_q <= 1'b0;
      end else begin
        s2_0_valid_q <= valid_i[0];
        s2_0_flush_q <= flush_i[0];
      end
    end

    assign s2_0_valid = s2_0_valid_q;
    assign s2_0_flush = s2_0_flush_q;

    `MBT_ASSERT(split_tokens_match_a, s2_0_valid_q == valid_i[1] && s2_0_flush_q == flush_i[1],
                clk_i, rst_ni)
  end else begin : g_shared_tokens
    assign s2_0_valid = valid_i[1];
    assign s2_0_flush = flush_i[1];
  end

  always_comb begin
    s2_0_sum = {1'b0, s2_0_flush ? 17'd0 : s2_0_q} + {1'b0, s2_0_valid ? s1_0_q[23:7] : 17'd0};

    s3_0_sum = {1'b0, flush_i[2] ? 7'd0 : s3_0_q} + {1'b0, valid_i[2] ? s2_0_q[16:10] : 7'd0};
    s5_1_sum = {1'b0, flush_i[5] ? 14'd0 : s5_1_q} + {1'b0, valid_i[5] ? s4_1_q[22:9] : 14'd0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_0_q       <= '0;
      s1_1_q       <= '0;
      s1_2_q       <= '0;
      s2_0_q       <= '0;
      s2_1_q       <= '0;
      s2_2_q       <= '0;
      s3_0_q       <= '0;
      s3_1_q       <= '0;
      s3_2_q       <= '0;
      s4_1_q       <= '0;
      s4_2_q       <= '0;
      s5_1_q       <= '0;
      s5_2_q       <= '0;
      s1_1_carry_q <= 1'b0;
      s1_2_carry_q <= 1'b0;
      s2_1_carry_q <= 1'b0;
      s2_2_carry_q <= 1'b0;
      s3_1_carry_q <= 1'b0;
      s3_2_carry_q <= 1'b0;
      s4_2_carry_q <= 1'b0;
      s5_2_carry_q <= 1'b0;
    end else begin
      {s1_1_carry_q, s1_0_q} <= s1_0_sum;
      {s1_2_carry_q, s1_1_q} <= s1_1_sum;
      s1_2_q                 <= s1_2_sum;
      {s2_1_carry_q, s2_0_q} <= s2_0_sum;
      {s2_2_carry_q, s2_1_q} <= s2_1_sum;
      s2_2_q                 <= s2_2_sum;
      {s3_1_carry_q, s3_0_q} <= s3_0_sum;
      {s3_2_carry_q, s3_1_q} <= s3_1_sum;
      s3_2_q                 <= s3_2_sum;
      {s4_2_carry_q, s4_1_q} <= s4_1_sum;
      s4_2_q                 <= s4_2_sum;
      {s5_2_carry_q, s5_1_q} <= s5_1_sum;
      s5_2_q                 <= s5_2_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture for the combs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_o <= '0;
    end else begin
      if (take_i[6]) value_o[13:0] <= s5_1_q;
      if (take_i[7]) value_o[33:14] <= s5_2_q;
    end
  end

  `MBT_ASSERT(take_is_valid_a, take_i[6] |-> $past(valid_i[5]), clk_i, rst_ni)

endmodule
