// Cosine and negated sine of the NCO phase for the mixers.
// A quarter-wave table sampled at interval midpoints gives sin and cos of the
// interval centre with three guard bits, and a 13-bit residual corrects both
// to first order. The exact correction product is added to the table entry and
// the sum is rounded once. The quadrant is folded in after the rounding.
module mbt_sincos
  import mbt_pkg::*;
#(
    parameter int unsigned RESIDUAL_W = 13,
    parameter int unsigned PHASE_IN_W = 2 + SINE_ADDR_W + RESIDUAL_W,
    parameter int unsigned COPIES = 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic [PHASE_IN_W-1:0]             phase_i,
    output logic                              valid_o,
    output logic [    COPIES-1:0][SINE_W-1:0] cos_o,
    output logic [    COPIES-1:0][SINE_W-1:0] nsin_o
);

  `include "mbt_assert.svh"

  localparam int unsigned GUARD_W = 3;
  localparam int unsigned TABLE_W = SINE_W - 1 + GUARD_W;
  localparam int unsigned DELTA_W = 16;
  localparam int unsigned FRACTION_W = 24;
  localparam int unsigned PRODUCT_W = TABLE_W + 1 + DELTA_W;
  localparam int unsigned STEP_W = PRODUCT_W - FRACTION_W;
  localparam int unsigned TRIPLE_W = RESIDUAL_W + 2;
  localparam int unsigned PARTIAL_W = RESIDUAL_W + 8;
  localparam int unsigned ANGLE_SHIFT = RESIDUAL_W - 4;
  localparam logic signed [SINE_W-1:0] FIRST_MAX = SINE_W'(2 ** (SINE_W - 1) - 16);

  typedef logic [TABLE_W-1:0] entry_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [STEP_W-1:0] step_t;

  // ---------------------------------------------------------------------------
  // Stage 1: table and residual partial products
  // ---------------------------------------------------------------------------
  logic        [            1:0] quadrant;
  logic        [SINE_ADDR_W-1:0] address;
  logic        [ RESIDUAL_W-1:0] residual;
  logic signed [ RESIDUAL_W-1:0] offset;
  entry_t                        sine_entry;
  entry_t                        cosine_entry;

  assign {quadrant, address, residual} = phase_i;

  // Offset from the interval midpoint, -4096 .. 4095
  assign offset = {~residual[RESIDUAL_W-1], residual[RESIDUAL_W-2:0]};

  mbt_sine_table u_sine_table (
      .addr_i (address),
      .value_o(sine_entry)
  );

  mbt_sine_table u_cosine_table (
      .addr_i (~address),
      .value_o(cosine_entry)
  );

  // 3217 (pi * 2^10, rounded) is 3 * 2^10 + 145, so offset * 3217 splits
  // into a product by 3 placed at bit 10 and a product by 145 that carries the
  // rounding constant. The two meet in a 16-bit add in stage 2.
  localparam logic signed [PARTIAL_W-1:0] ANGLE_ROUND = PARTIAL_W'(2 ** (ANGLE_SHIFT - 1));

  logic        [          5:0] valid_q;
  logic        [          1:0] quadrant_q[5];
  entry_t                      sine_q    [4];
  entry_t                      cosine_q  [4];
  logic signed [ TRIPLE_W-1:0] triple_q;
  logic signed [PARTIAL_W-1:0] partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triple_q  <= '0;
      partial_q <= '0;
    end else begin
      triple_q <= (TRIPLE_W'(offset) <<< 1) + TRIPLE_W'(offset);
      partial_q <= (PARTIAL_W'(offset) <<< 7) + (PARTIAL_W'(offset) <<< 4) + PARTIAL_W'(offset)
          + ANGLE_ROUND;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: residual angle and its negation, units of 2^-24 rad
  // ---------------------------------------------------------------------------
  // The negation is formed from the inverted partials, -x = ~x + 1 for each,
  // so it needs no adder after the angle.
  delta_t angle_q;
  delta_t angle_negated_q;
  delta_t triple_scaled;
  delta_t partial_scaled;

  assign triple_scaled  = DELTA_W'(triple_q) <<< 1;
  assign partial_scaled = DELTA_W'(partial_q >>> ANGLE_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_q         <= '0;
      angle_negated_q <= '0;
    end else begin
      angle_q         <= triple_scaled + partial_scaled;
      angle_negated_q <= ~triple_scaled + ~partial_scaled + DELTA_W'(2);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: exact corrections in carry-save form
  // ---------------------------------------------------------------------------
  // The sine takes angle * C and the cosine -angle * S.
  logic [PRODUCT_W-1:0] sine_sum_q;
  logic [PRODUCT_W-1:0] sine_carry_q;
  logic [PRODUCT_W-1:0] cosine_sum_q;
  logic [PRODUCT_W-1:0] cosine_carry_q;

  mbt_carry_save_mult #(
      .A_W(TABLE_W + 1),
      .B_W(DELTA_W)
  ) u_sine_mult (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     ({1'b0, cosine_q[1]}),
      .b_i     (angle_q),
      .sum_o   (sine_sum_q),
      .carry_o (sine_carry_q)
  );

  mbt_carry_save_mult #(
      .A_W(TABLE_W + 1),
      .B_W(DELTA_W)
  ) u_cosine_mult (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .a_i     ({1'b0, sine_q[1]}),
      .b_i     (angle_negated_q),
      .sum_o   (cosine_sum_q),
      .carry_o (cosine_carry_q)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: correction in table units
  // ---------------------------------------------------------------------------
  // The fraction bits only give a carry. The upper words are summed with the
  // rounding constant 2^26, which is 4 in table units. The step is under 2^15
  // in magnitude, so the wrap at STEP_W bits never matters.
  localparam step_t ROUND_STEP = step_t'(2 ** (GUARD_W - 1));

  logic  [FRACTION_W:0] sine_fraction;
  logic  [FRACTION_W:0] cosine_fraction;
  step_t                sine_step_q;
  step_t                cosine_step_q;
  logic                 sine_carry_in_q;
  logic                 cosine_carry_in_q;

  assign sine_fraction = (FRACTION_W + 1)'(sine_sum_q[FRACTION_W-1:0])
      + (FRACTION_W + 1)'(sine_carry_q[FRACTION_W-1:0]);
  assign cosine_fraction = (FRACTION_W + 1)'(cosine_sum_q[FRACTION_W-1:0])
      + (FRACTION_W + 1)'(cosine_carry_q[FRACTION_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_step_q       <= '0;
      cosine_step_q     <= '0;
      sine_carry_in_q   <= 1'b0;
      cosine_carry_in_q <= 1'b0;
    end else begin
      sine_step_q       <= sine_sum_q[PRODUCT_W-1:FRACTION_W] + sine_carry_q[PRODUCT_W-1:FRACTION_W]
          + ROUND_STEP;
      cosine_step_q     <= cosine_sum_q[PRODUCT_W-1:FRACTION_W]
          + cosine_carry_q[PRODUCT_W-1:FRACTION_W] + ROUND_STEP;
      sine_carry_in_q <= sine_fraction[FRACTION_W];
      cosine_carry_in_q <= cosine_fraction[FRACTION_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: single rounding to the first-quadrant values
  // ---------------------------------------------------------------------------
  // The exact sum lies in 0 .. 2^24 - 1, so a 24-bit add is enough and the
  // guard bits are dropped from it. Only the low 17 bits of the entry meet
  // the step. The upper 7 bits move by at most one, and both neighbours are
  // formed a clock ahead, so the add that closes in this clock is 17 bits.
  localparam int unsigned TOP_W = TABLE_W - STEP_W;

  typedef logic [TOP_W-1:0] top_t;

  top_t sine_top_up_q;
  top_t sine_top_down_q;
  top_t cosine_top_up_q;
  top_t cosine_top_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_top_up_q     <= '0;
      sine_top_down_q   <= '0;
      cosine_top_up_q   <= '0;
      cosine_top_down_q <= '0;
    end else begin
      sine_top_up_q     <= sine_q[2][TABLE_W-1:STEP_W] + top_t'(1);
      sine_top_down_q   <= sine_q[2][TABLE_W-1:STEP_W] - top_t'(1);
      cosine_top_up_q   <= cosine_q[2][TABLE_W-1:STEP_W] + top_t'(1);
      cosine_top_down_q <= cosine_q[2][TABLE_W-1:STEP_W] - top_t'(1);
    end
  end

  // The low add is built as a prefix add, because a plain add here can end as
  // a ripple chain that leaves too little slack for the top select after it.
  function automatic entry_t add_step(top_t top_now, top_t top_up, top_t top_down, step_t step,
                                      logic [STEP_W:0] low);
    top_t top;
    top = top_now;
    if (low[STEP_W] && !step[STEP_W-1]) top = top_up;
    if (!low[STEP_W] && step[STEP_W-1]) top = top_down;
    return {top, low[STEP_W-1:0]};
  endfunction

  logic        [  STEP_W:0] sine_low;
  logic        [  STEP_W:0] cosine_low;
  entry_t                   sine_total;
  entry_t                   cosine_total;
  logic signed [SINE_W-1:0] sine_first_q;
  logic signed [SINE_W-1:0] cosine_first_q;

  mbt_prefix_add #(
      .WIDTH(STEP_W)
  ) u_sine_low_add (
      .a_i    (sine_q[3][STEP_W-1:0]),
      .b_i    (sine_step_q),
      .carry_i(sine_carry_in_q),
      .sum_o  (sine_low[STEP_W-1:0]),
      .carry_o(sine_low[STEP_W])
  );

  mbt_prefix_add #(
      .WIDTH(STEP_W)
  ) u_cosine_low_add (
      .a_i    (cosine_q[3][STEP_W-1:0]),
      .b_i    (cosine_step_q),
      .carry_i(cosine_carry_in_q),
      .sum_o  (cosine_low[STEP_W-1:0]),
      .carry_o(cosine_low[STEP_W])
  );

  assign sine_total = add_step(
      sine_q[3][TABLE_W-1:STEP_W], sine_top_up_q, sine_top_down_q, sine_step_q, sine_low
  );
  assign cosine_total = add_step(
      cosine_q[3][TABLE_W-1:STEP_W], cosine_top_up_q, cosine_top_down_q, cosine_step_q, cosine_low
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_first_q   <= '0;
      cosine_first_q <= '0;
    end else begin
      sine_first_q   <= SINE_W'(sine_total >> GUARD_W);
      cosine_first_q <= SINE_W'(cosine_total >> GUARD_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: quadrant
  // ---------------------------------------------------------------------------
  logic signed [SINE_W-1:0] cos_d;
  logic signed [SINE_W-1:0] nsin_d;

  always_comb begin
    unique case (quadrant_q[4])
      2'd0: begin
        cos_d  = cosine_first_q;
        nsin_d = -sine_first_q;
      end
      2'd1: begin
        cos_d  = -sine_first_q;
        nsin_d = -cosine_first_q;
      end
      2'd2: begin
        cos_d  = -cosine_first_q;
        nsin_d = sine_first_q;
      end
      default: begin
        cos_d  = sine_first_q;
        nsin_d = cosine_first_q;
      end
    endcase
  end

  // One output register per consumer, so that every bit drives a single
  // multiplier. The copies are kept apart in synthesis.
  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    (* keep *)logic signed [SINE_W-1:0] cos_q;
    (* keep *)logic signed [SINE_W-1:0] nsin_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cos_q  <= '0;
        nsin_q <= '0;
      end else begin
        cos_q  <= cos_d;
        nsin_q <= nsin_d;
      end
    end

    assign cos_o[k]  = cos_q;
    assign nsin_o[k] = nsin_q;
  end

  // ---------------------------------------------------------------------------
  // Side pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int i = 0; i < 5; i++) quadrant_q[i] <= '0;
      for (int i = 0; i < 4; i++) begin
        sine_q[i]   <= '0;
        cosine_q[i] <= '0;
      end
    end else begin
      valid_q       <= {valid_q[4:0], valid_i};
      quadrant_q[0] <= quadrant;
      sine_q[0]     <= sine_entry;
      cosine_q[0]   <= cosine_entry;
      for (int i = 1; i < 5; i++) quadrant_q[i] <= quadrant_q[i-1];
      for (int i = 1; i < 4; i++) begin
        sine_q[i]   <= sine_q[i-1];
        cosine_q[i] <= cosine_q[i-1];
      end
    end
  end

  assign valid_o = valid_q[5];

  logic first_in_range;

  assign first_in_range = !sine_first_q[SINE_W-1] && !cosine_first_q[SINE_W-1]
      && sine_first_q <= FIRST_MAX && cosine_first_q <= FIRST_MAX;

  `MBT_ASSERT(first_quadrant_range_a, valid_q[4] |-> first_in_range, clk_i, rst_ni)
  `MBT_ASSERT(angle_negated_a, valid_q[1] |-> angle_negated_q == -angle_q, clk_i, rst_ni)

endmodule
