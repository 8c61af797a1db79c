// Cosine and negated sine of the NCO phase for the mixers.
// A quarter-wave table sampled at interval midpoints gives sin and cos of the
// interval centre, and an 11-bit residual corrects both to first order with
// sin(a+d) = sin a + d cos a and cos(a+d) = cos a - d sin a. The quadrant is
// folded in at the end, after the correction.
module mbt_sincos
  import mbt_pkg::*;
#(
    parameter int unsigned RESIDUAL_W = 11,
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

  localparam int unsigned TABLE_W = SINE_W - 1;
  localparam int unsigned SCALED_W = 23;
  localparam int unsigned DELTA_W = 13;
  localparam int unsigned PRODUCT_W = DELTA_W + TABLE_W + 1;
  localparam int unsigned CUT = 21;
  localparam int unsigned STEP_W = PRODUCT_W - CUT;

  typedef logic [TABLE_W-1:0] entry_t;

  // ---------------------------------------------------------------------------
  // Stage 1: table and residual scaling
  // ---------------------------------------------------------------------------
  logic        [            1:0] quadrant;
  logic        [SINE_ADDR_W-1:0] address;
  logic        [ RESIDUAL_W-1:0] residual;
  logic signed [   SCALED_W-1:0] offset;
  entry_t                        sine_entry;
  entry_t                        cosine_entry;

  assign {quadrant, address, residual} = phase_i;

  // Offset from the interval midpoint, -1024 .. 1023
  assign offset = SCALED_W'($signed({~residual[RESIDUAL_W-1], residual[RESIDUAL_W-2:0]}));

  mbt_sine_table u_sine_table (
      .addr_i (address),
      .value_o(sine_entry)
  );

  mbt_sine_table u_cosine_table (
      .addr_i (~address),
      .value_o(cosine_entry)
  );

  logic        [         5:0] valid_q;
  logic        [         1:0] quadrant_q    [5];
  entry_t                     sine_q        [4];
  entry_t                     cosine_q      [4];
  logic signed [SCALED_W-1:0] scaled_high_q;
  logic signed [SCALED_W-1:0] scaled_low_q;

  // 3217 = 2^11 + 2^10 + 2^7 + 2^4 + 1 is pi * 2^10, so offset * 3217 / 2^10
  // is the residual angle in units of 2^-21 rad.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_high_q <= '0;
      scaled_low_q  <= '0;
    end else begin
      scaled_high_q <= (offset <<< 11) + (offset <<< 10);
      scaled_low_q  <= (offset <<< 7) + (offset <<< 4) + offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: residual angle
  // ---------------------------------------------------------------------------
  logic signed [DELTA_W-1:0] delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q <= '0;
    end else begin
      delta_q <= DELTA_W'((scaled_high_q + scaled_low_q) >>> 10);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: products in carry-save form
  // ---------------------------------------------------------------------------
  // The sine takes delta * C and the cosine delta * S.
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
      .b_i     (delta_q),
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
      .b_i     (delta_q),
      .sum_o   (cosine_sum_q),
      .carry_o (cosine_carry_q)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: corrections
  // ---------------------------------------------------------------------------
  // The rounded corrections of the formulas fold into single floors:
  //   s1 = S + floor((delta * C + 2^20) / 2^21)
  //   c1 = C + floor((-delta * S + 2^20 + 2^17 - 1) / 2^21)
  // The words are added in two parts at bit 21. The upper part is the step
  // without the carry from below, and the step is under 2^9 in magnitude, so
  // it never wraps. The cosine negates its product as ~sum + ~carry + 2.
  localparam logic [CUT-1:0] SINE_BIAS = CUT'(2 ** 20);
  localparam logic [CUT-1:0] COSINE_BIAS = CUT'(2 ** 20 + 2 ** 17 + 1);

  logic [       1:0] sine_carry_in;
  logic [       1:0] cosine_carry_in;
  logic [STEP_W-1:0] sine_step_q;
  logic [STEP_W-1:0] cosine_step_q;
  logic [       1:0] sine_carry_in_q;
  logic [       1:0] cosine_carry_in_q;

  assign sine_carry_in = 2'(((CUT + 2)'(sine_sum_q[CUT-1:0]) + (CUT + 2)'(sine_carry_q[CUT-1:0])
      + (CUT + 2)'(SINE_BIAS)) >> CUT);
  logic [PRODUCT_W-1:0] cosine_sum_inverted;
  logic [PRODUCT_W-1:0] cosine_carry_inverted;

  assign cosine_sum_inverted = ~cosine_sum_q;
  assign cosine_carry_inverted = ~cosine_carry_q;
  assign cosine_carry_in = 2'(((CUT + 2)'(cosine_sum_inverted[CUT-1:0])
      + (CUT + 2)'(cosine_carry_inverted[CUT-1:0]) + (CUT + 2)'(COSINE_BIAS)) >> CUT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_step_q       <= '0;
      cosine_step_q     <= '0;
      sine_carry_in_q   <= '0;
      cosine_carry_in_q <= '0;
    end else begin
      sine_step_q <= sine_sum_q[PRODUCT_W-1:CUT] + sine_carry_q[PRODUCT_W-1:CUT];
      cosine_step_q     <= cosine_sum_inverted[PRODUCT_W-1:CUT] + cosine_carry_inverted[PRODUCT_W-1:CUT];
      sine_carry_in_q <= sine_carry_in;
      cosine_carry_in_q <= cosine_carry_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: corrected first-quadrant values
  // ---------------------------------------------------------------------------
  logic signed [SINE_W-1:0] sine_first_q;
  logic signed [SINE_W-1:0] cosine_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_first_q   <= '0;
      cosine_first_q <= '0;
    end else begin
      sine_first_q <= SINE_W'({1'b0, sine_q[3]}) + SINE_W'($signed(
          sine_step_q
      )) + SINE_W'(sine_carry_in_q);
      cosine_first_q <= SINE_W'({1'b0, cosine_q[3]}) + SINE_W'($signed(
          cosine_step_q
      )) + SINE_W'(cosine_carry_in_q);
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

  `MBT_ASSERT(first_quadrant_range_a,
              valid_q[4] |-> !sine_first_q[SINE_W-1] && !cosine_first_q[SINE_W-1], clk_i, rst_ni)

endmodule
