// Register delay line of all lanes for a time-shared filter. Every lane but
// the last of an input instant waits in staging registers, and the instant shifts in
// whole when its last lane arrives, which is also when complete_o is high.
// A flush clears the line and drops a partly received instant.
module mbt_lane_delay
  import mbt_pkg::*;
#(
    parameter int unsigned DEPTH      = 20,
    parameter int unsigned LANE_COUNT = LANES
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  lane_sample_t                             lane_i,
    output logic                                     complete_o,
    output data_t        [DEPTH-1:0][LANE_COUNT-1:0] delay_o
);

  `include "mbt_assert.svh"

  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANE_COUNT - 1);
  localparam int unsigned COUNT_W = (LANE_COUNT > 2) ? $clog2(LANE_COUNT) : 1;

  // Input staging
  data_t               staged_q   [LANE_COUNT-1];
  logic  [COUNT_W-1:0] expected_q;

  assign complete_o = lane_i.valid && (lane_i.lane == LAST_LANE) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LANE_COUNT - 1; l++) begin
        staged_q[l] <= '0;
      end
      expected_q <= '0;
    end else if (flush_i) begin
      expected_q <= '0;
    end else if (lane_i.valid) begin
      if (lane_i.lane != LAST_LANE) begin
        staged_q[COUNT_W'(lane_i.lane)] <= lane_i.data;
      end
      expected_q <= COUNT_W'(lane_i.lane) + 1'b1;
    end
  end

  // Delay line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_o <= '0;
    end else if (flush_i) begin
      delay_o <= '0;
    end else if (complete_o) begin
      for (int l = 0; l < LANE_COUNT - 1; l++) begin
        delay_o[0][l] <= staged_q[l];
      end
      delay_o[0][LANE_COUNT-1] <= lane_i.data;
      for (int t = 1; t < DEPTH; t++) begin
        delay_o[t] <= delay_o[t-1];
      end
    end
  end

  // Checks
  `MBT_ASSERT(delay_lane_order_a, lane_i.valid |-> (lane_i.lane == LANE_W'(expected_q)), clk_i,
              rst_ni)

endmodule
