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
  localparam int unsigned SPLIT = 9;
  localparam int unsigned PART_HI_W = DELTA_W + TABLE_W - SPLIT + 1;
  localparam int unsigned PART_LO_W = DELTA_W + SPLIT + 1;
  localparam int unsigned PART_SUM_W = PART_HI_W + 1;
  localparam int unsigned CORR_W = DELTA_W + TABLE_W - 16;
  localparam int unsigned FRAC = 4;
  localparam int unsigned CORRECTED_W = SINE_W + FRAC;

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
  // Stage 3: partial products
  // ---------------------------------------------------------------------------
  logic signed [PART_HI_W-1:0] sine_part_hi_q;
  logic signed [PART_LO_W-1:0] sine_part_lo_q;
  logic signed [PART_HI_W-1:0] cosine_part_hi_q;
  logic signed [PART_LO_W-1:0] cosine_part_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_part_hi_q   <= '0;
      sine_part_lo_q   <= '0;
      cosine_part_hi_q <= '0;
      cosine_part_lo_q <= '0;
    end else begin
      sine_part_hi_q   <= delta_q * $signed({1'b0, cosine_q[1][TABLE_W-1:SPLIT]});
      sine_part_lo_q   <= delta_q * $signed({1'b0, cosine_q[1][SPLIT-1:0]});
      cosine_part_hi_q <= delta_q * $signed({1'b0, sine_q[1][TABLE_W-1:SPLIT]});
      cosine_part_lo_q <= delta_q * $signed({1'b0, sine_q[1][SPLIT-1:0]});
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: corrections, 4 fraction bits
  // ---------------------------------------------------------------------------
  logic signed [CORR_W-1:0] sine_corr_q;
  logic signed [CORR_W-1:0] cosine_corr_q;

  // floor(delta * entry / 2^17), exact, since the low partial product only
  // contributes through its bits above the split
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_corr_q   <= '0;
      cosine_corr_q <= '0;
    end else begin
      sine_corr_q <= CORR_W'((PART_SUM_W'(sine_part_hi_q) + PART_SUM_W'(sine_part_lo_q >>> SPLIT))
          >>> 8);
      cosine_corr_q <= CORR_W'((PART_SUM_W'(cosine_part_hi_q)
          + PART_SUM_W'(cosine_part_lo_q >>> SPLIT)) >>> 8);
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
      sine_first_q <= SINE_W'(($signed(
          {1'b0, sine_q[3], 4'b1000}
      ) + CORRECTED_W'(sine_corr_q)) >>> FRAC);
      cosine_first_q <= SINE_W'(($signed(
          {1'b0, cosine_q[3], 4'b1000}
      ) - CORRECTED_W'(cosine_corr_q)) >>> FRAC);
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
