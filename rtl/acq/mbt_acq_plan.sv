// Plan of the next sweep or sideband move. From the present step, sideband
// step, best line and NCO offset it works out the next step in the centre-out
// order, the next sideband step inside the span, and the NCO moves to each, in
// four register stages. The plan runs freely, and the sweep control waits
// PLAN_DEPTH clocks after the last change of its inputs before it uses it.
module mbt_acq_plan
  import mbt_pkg::*;
#(
    localparam int unsigned INDEX_W = 11
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [   BIN_W-1:0] step_bins_i,
    input  logic        [         7:0] sideband_steps_i,
    input  logic        [         7:0] span_i,
    input  logic        [         7:0] step_index_i,
    input  logic                       step_negative_i,
    input  logic        [OFFSET_W-1:0] step_magnitude_i,
    input  logic        [         7:0] side_k_i,
    input  logic                       side_negative_i,
    input  logic        [OFFSET_W-1:0] side_magnitude_i,
    input  logic signed [OFFSET_W-1:0] nco_offset_i,
    input  logic signed [OFFSET_W-1:0] best_line_i,
    output logic                       last_o,
    output logic        [         7:0] index_o,
    output logic                       negative_o,
    output logic        [OFFSET_W-1:0] magnitude_o,
    output logic signed [OFFSET_W-1:0] offset_o,
    output logic        [         7:0] side_k_o,
    output logic        [OFFSET_W-1:0] side_magnitude_o,
    output logic                       side_done_o,
    output logic                       side_in_span_o,
    output logic signed [OFFSET_W-1:0] side_offset_o,
    output logic signed [  OFFSET_W:0] move_next_o,
    output logic signed [  OFFSET_W:0] move_side_o,
    output logic signed [  OFFSET_W:0] move_best_o
);

  `include "mbt_assert.svh"

  // Step order: 0, +1, -1, +2, -2 ... +S, -S
  logic       last_step;
  logic [7:0] next_index;
  logic       next_negative;
  logic       next_grow;

  assign last_step = (step_index_i == span_i) && (step_negative_i || (span_i == '0));

  always_comb begin
    next_index    = '0;
    next_negative = 1'b0;
    next_grow     = 1'b0;
    if (!last_step) begin
      if (step_index_i == '0 || step_negative_i) begin
        next_index = step_index_i + 1'b1;
        next_grow  = 1'b1;
      end else begin
        next_index    = step_index_i;
        next_negative = 1'b1;
      end
    end
  end

  // Sideband steps: origin +1, -1, +2, -2 ... +D, -D, inside the span
  logic        [         8:0] side_next_k;
  logic        [OFFSET_W-1:0] side_grown;
  logic signed [ INDEX_W-1:0] origin_index;

  always_comb begin
    side_next_k = side_negative_i ? 9'(side_k_i) + 9'd1 : 9'(side_k_i);
    side_grown = side_magnitude_i + OFFSET_W'(step_bins_i);
    origin_index = step_negative_i ? -$signed(INDEX_W'(step_index_i)) :
        $signed(INDEX_W'(step_index_i));
  end

  // Four register stages
  logic                       plan_last_q;
  logic        [         7:0] plan_index_q;
  logic                       plan_negative_q;
  logic        [OFFSET_W-1:0] plan_magnitude_q;
  logic        [OFFSET_W-1:0] plan_step_grown_q;
  logic        [OFFSET_W-1:0] plan_step_kept_q;
  logic                       plan_step_grow_q;
  logic                       plan_step_last_q;
  logic                       plan_step_negative_q;
  logic        [         7:0] plan_side_k_q;
  logic        [OFFSET_W-1:0] plan_side_grown_q;
  logic        [OFFSET_W-1:0] plan_side_kept_q;
  logic        [OFFSET_W-1:0] plan_side_magnitude;
  logic                       plan_side_done_q;
  logic signed [ INDEX_W-1:0] plan_side_index_q;
  logic signed [OFFSET_W-1:0] plan_origin_q;
  logic                       plan_side_up_q;
  logic                       plan_side_rise_q;
  logic signed [OFFSET_W-1:0] plan_side_above_q;
  logic signed [OFFSET_W-1:0] plan_side_below_q;
  logic signed [OFFSET_W-1:0] plan_offset_q;
  logic signed [OFFSET_W-1:0] plan_side_offset_q;
  logic                       plan_in_span_q;
  logic signed [  OFFSET_W:0] move_next_q;
  logic signed [  OFFSET_W:0] move_side_q;
  logic signed [  OFFSET_W:0] move_best_q;
  logic        [ INDEX_W-1:0] plan_side_distance;
  // Local copy of the NCO offset, which drives many subtractors in the unit
  (* keep *)logic signed [OFFSET_W-1:0] nco_local_q;

  // The step is added whether or not it is taken, and the choice is made after
  // the register, which keeps the direction bit out of the adder
  assign plan_side_magnitude = plan_side_up_q ? plan_side_grown_q : plan_side_kept_q;

  assign plan_side_distance = plan_side_index_q[INDEX_W-1] ? INDEX_W'(-plan_side_index_q) :
      INDEX_W'(plan_side_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_last_q          <= 1'b0;
      plan_index_q         <= '0;
      plan_negative_q      <= 1'b0;
      plan_magnitude_q     <= '0;
      plan_step_grown_q    <= '0;
      plan_step_kept_q     <= '0;
      plan_step_grow_q     <= 1'b0;
      plan_step_last_q     <= 1'b0;
      plan_step_negative_q <= 1'b0;
      plan_side_k_q        <= '0;
      plan_side_grown_q    <= '0;
      plan_side_kept_q     <= '0;
      plan_side_done_q     <= 1'b0;
      plan_side_index_q    <= '0;
      plan_origin_q        <= '0;
      plan_side_up_q       <= 1'b0;
      plan_side_rise_q     <= 1'b0;
      plan_side_above_q    <= '0;
      plan_side_below_q    <= '0;
      plan_offset_q        <= '0;
      plan_side_offset_q   <= '0;
      plan_in_span_q       <= 1'b0;
      move_next_q          <= '0;
      move_side_q          <= '0;
      move_best_q          <= '0;
      nco_local_q          <= '0;
    end else begin
      nco_local_q <= nco_offset_i;

      // Compare and step add
      plan_last_q <= last_step;
      plan_index_q <= next_index;
      plan_negative_q <= next_negative;
      plan_step_grown_q <= step_magnitude_i + OFFSET_W'(step_bins_i);
      plan_step_kept_q <= step_magnitude_i;
      plan_step_grow_q <= next_grow;
      plan_side_k_q <= side_next_k[7:0];
      plan_side_grown_q <= side_grown;
      plan_side_kept_q <= side_magnitude_i;
      plan_side_done_q <= side_next_k > 9'(sideband_steps_i);
      plan_side_index_q <= side_negative_i ? origin_index + $signed(
          INDEX_W'(side_next_k)
      ) : origin_index - $signed(
          INDEX_W'(side_next_k)
      );
      plan_origin_q <= step_negative_i ? -$signed(step_magnitude_i) : $signed(step_magnitude_i);
      plan_side_up_q <= side_negative_i;

      // The step is added whether or not it is taken and chosen a stage later,
      // to keep the step compare out of the adder
      plan_magnitude_q <= plan_last_q ? '0 : plan_step_grow_q ? plan_step_grown_q :
          plan_step_kept_q;
      plan_step_last_q <= plan_last_q;
      plan_step_negative_q <= plan_negative_q;

      // Signed offsets
      plan_offset_q <= plan_step_negative_q ? -$signed(
          plan_magnitude_q
      ) : $signed(
          plan_magnitude_q
      );
      // Both directions are summed and the choice is registered on its own,
      // which keeps the direction bit out of the carry chain
      plan_side_above_q <= plan_origin_q + $signed(plan_side_grown_q);
      plan_side_below_q <= plan_origin_q - $signed(plan_side_kept_q);
      plan_side_rise_q <= plan_side_up_q;
      plan_side_offset_q <= plan_side_rise_q ? plan_side_above_q : plan_side_below_q;
      plan_in_span_q <= plan_side_distance <= INDEX_W'(span_i);

      // Moves from the present NCO offset
      move_next_q <= $signed(
          (OFFSET_W + 1)'(plan_offset_q)
      ) - $signed(
          (OFFSET_W + 1)'(nco_local_q)
      );
      move_side_q <= $signed(
          (OFFSET_W + 1)'(plan_side_offset_q)
      ) - $signed(
          (OFFSET_W + 1)'(nco_local_q)
      );
      move_best_q <= $signed((OFFSET_W + 1)'(best_line_i)) - $signed((OFFSET_W + 1)'(nco_local_q));
    end
  end

  assign last_o           = plan_last_q;
  assign index_o          = plan_index_q;
  assign negative_o       = plan_negative_q;
  assign magnitude_o      = plan_magnitude_q;
  assign offset_o         = plan_offset_q;
  assign side_k_o         = plan_side_k_q;
  assign side_magnitude_o = plan_side_magnitude;
  assign side_done_o      = plan_side_done_q;
  assign side_in_span_o   = plan_in_span_q;
  assign side_offset_o    = plan_side_offset_q;
  assign move_next_o      = move_next_q;
  assign move_side_o      = move_side_q;
  assign move_best_o      = move_best_q;

  `MBT_ASSERT(wrap_index_a, plan_last_q |-> plan_index_q == '0 && !plan_negative_q, clk_i, rst_ni)
  `MBT_ASSERT(wrap_to_centre_a,
              plan_step_last_q |-> !plan_step_negative_q && plan_magnitude_q == '0, clk_i, rst_ni)

endmodule
