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
  logic signed [     23:0] x_q       [DEPTH];
  logic signed [     23:0] y_q       [DEPTH];
  logic signed [     23:0] z_q       [DEPTH];
  logic        [TAG_W-1:0] tag_q     [DEPTH];

  // Three copies of the sign of y, one for each of the x, y and z adds, so
  // that one flop does not drive all 72 bits of a stage
  (* keep *)logic        [      2:0] negative_q[DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], valid_i};
    end
  end

  // Pre-rotation
  logic signed [23:0] y_start;

  assign y_start = x_i[23] ? -y_i : y_i;

  always_ff @(posedge clk_i) begin
    tag_q[0]      <= tag_i;
    y_q[0]        <= y_start;
    negative_q[0] <= {3{y_start[23]}};
    if (x_i[23]) begin
      x_q[0] <= -x_i;
      z_q[0] <= 24'sh800000;
    end else begin
      x_q[0] <= x_i;
      z_q[0] <= '0;
    end
  end

  // Iterations
  // The adds are prefix adds, because a 24-bit ripple add behind the fan-out
  // of the sign does not fit one clock. Both results of the x, y and z adds are
  // formed and the sign of y picks one at the end, so the sign's fan-out is
  // off the carry path.
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_stage
    logic signed [23:0] x_shifted;
    logic signed [23:0] y_shifted;
    logic        [23:0] x_next;
    logic        [23:0] y_next;
    logic        [23:0] y_up;
    logic        [23:0] y_down;
    logic        [23:0] z_next;
    logic        [23:0] z_up;
    logic        [23:0] z_down;
    logic        [23:0] x_up;
    logic        [23:0] x_down;
    logic               unused_carry_x_up;
    logic               unused_carry_x_down;
    logic               unused_carry_up;
    logic               unused_carry_down;
    logic               unused_carry_z_up;
    logic               unused_carry_z_down;

    assign x_shifted = x_q[i] >>> i;
    assign y_shifted = y_q[i] >>> i;

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_x_up_add (
        .a_i    (x_q[i]),
        .b_i    (y_shifted),
        .carry_i(1'b0),
        .sum_o  (x_up),
        .carry_o(unused_carry_x_up)
    );

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_x_down_add (
        .a_i    (x_q[i]),
        .b_i    (~y_shifted),
        .carry_i(1'b1),
        .sum_o  (x_down),
        .carry_o(unused_carry_x_down)
    );

    assign x_next = negative_q[i][0] ? x_down : x_up;

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_y_up_add (
        .a_i    (y_q[i]),
        .b_i    (x_shifted),
        .carry_i(1'b0),
        .sum_o  (y_up),
        .carry_o(unused_carry_up)
    );

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_y_down_add (
        .a_i    (y_q[i]),
        .b_i    (~x_shifted),
        .carry_i(1'b1),
        .sum_o  (y_down),
        .carry_o(unused_carry_down)
    );

    assign y_next = negative_q[i][1] ? y_up : y_down;

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_z_up_add (
        .a_i    (z_q[i]),
        .b_i    (CORDIC_ANGLE[i]),
        .carry_i(1'b0),
        .sum_o  (z_up),
        .carry_o(unused_carry_z_up)
    );

    mbt_prefix_add #(
        .WIDTH(24)
    ) u_z_down_add (
        .a_i    (z_q[i]),
        .b_i    (-CORDIC_ANGLE[i]),
        .carry_i(1'b0),
        .sum_o  (z_down),
        .carry_o(unused_carry_z_down)
    );

    assign z_next = negative_q[i][2] ? z_down : z_up;

    always_ff @(posedge clk_i) begin
      tag_q[i+1] <= tag_q[i];
      x_q[i+1] <= x_next;
      y_q[i+1] <= y_next;
      negative_q[i+1] <= {3{y_next[23]}};
      z_q[i+1] <= z_next;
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
