// Vectoring CORDIC, one iteration per stage, angle in turns
//
// A pre-rotation by half a turn brings the vector into the right half plane,
// then each stage rotates it towards the x axis and adds the stage angle.
// Inputs must stay below 2^21 in magnitude so that x never overflows.
module mbt_cordic
  import mbt_track_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [     23:0] x_i,
    input  logic signed [     23:0] y_i,
    input  logic        [TAG_W-1:0] tag_i,
    output logic                    valid_o,
    output logic signed [     23:0] angle_o,
    output logic        [TAG_W-1:0] tag_o
);

  `include "mbt_assert.svh"

  localparam int unsigned DEPTH = CORDIC_STAGES + 1;

  logic        [DEPTH-1:0] valid_q;
  logic signed [     23:0] x_q     [DEPTH];
  logic signed [     23:0] y_q     [DEPTH];
  logic signed [     23:0] z_q     [DEPTH];
  logic        [TAG_W-1:0] tag_q   [DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], valid_i};
    end
  end

  // Pre-rotation
  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    if (x_i[23]) begin
      x_q[0] <= -x_i;
      y_q[0] <= -y_i;
      z_q[0] <= 24'sh800000;
    end else begin
      x_q[0] <= x_i;
      y_q[0] <= y_i;
      z_q[0] <= '0;
    end
  end

  // Iterations
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_stage
    always_ff @(posedge clk_i) begin
      tag_q[i+1] <= tag_q[i];
      if (!y_q[i][23]) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + $signed(CORDIC_ANGLE[i]);
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - $signed(CORDIC_ANGLE[i]);
      end
    end
  end

  logic unused_vector;
  assign unused_vector = ^{x_q[DEPTH-1], y_q[DEPTH-1]};

  assign valid_o = valid_q[DEPTH-1];
  assign angle_o = z_q[DEPTH-1];
  assign tag_o = tag_q[DEPTH-1];

  `MBT_ASSERT(
      input_range_a,
      valid_i |-> (x_i < 24'sd2097152 && x_i >= -24'sd2097152 && y_i < 24'sd2097152 && y_i >= -24'sd2097152),
      clk_i, rst_ni)

endmodule
