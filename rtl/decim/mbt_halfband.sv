// One halfband stage of a halfband engine: input staging, the register delay
// line of all eight lanes and the decimation phase. Every second input
// instant raises a request, and the engine reads the folded tap pairs through
// the read port until it reports the pass done. The delay line has one spare
// entry so the pass can read on while the next instant shifts in.
module mbt_halfband
  import mbt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  lane_sample_t              lane_i,
    output logic                      request_o,
    input  logic                      grant_i,
    input  logic                      done_i,
    input  logic         [LANE_W-1:0] read_lane_i,
    input  logic         [       2:0] read_index_i,
    output data_t                     read_a_o,
    output data_t                     read_b_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAPS = mbt_decim_coefs::HB_TAPS;
  localparam int unsigned PAIRS = (TAPS + 1) / 4;
  localparam int unsigned CENTRE = (TAPS - 1) / 2;
  localparam int unsigned DEPTH = TAPS + 1;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  // Input staging
  data_t              staged_q   [LANES-1];
  logic  [LANE_W-1:0] expected_q;
  logic               complete;

  assign complete = lane_i.valid && (lane_i.lane == LAST_LANE) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < LANES - 1; l++) begin
        staged_q[l] <= '0;
      end
      expected_q <= '0;
    end else if (flush_i) begin
      expected_q <= '0;
    end else if (lane_i.valid) begin
      if (lane_i.lane != LAST_LANE) begin
        staged_q[lane_i.lane] <= lane_i.data;
      end
      expected_q <= lane_i.lane + 1'b1;
    end
  end

  // Delay line
  data_t delay_q[DEPTH][LANES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < DEPTH; t++) begin
        for (int l = 0; l < LANES; l++) begin
          delay_q[t][l] <= '0;
        end
      end
    end else if (flush_i) begin
      for (int t = 0; t < DEPTH; t++) begin
        for (int l = 0; l < LANES; l++) begin
          delay_q[t][l] <= '0;
        end
      end
    end else if (complete) begin
      for (int l = 0; l < LANES - 1; l++) begin
        delay_q[0][l] <= staged_q[l];
      end
      delay_q[0][LANES-1] <= lane_i.data;
      for (int t = 1; t < DEPTH; t++) begin
        delay_q[t] <= delay_q[t-1];
      end
    end
  end

  // Request and read offset
  logic phase_q;
  logic held_q;
  logic granted_q;
  logic offset_q;
  logic odd_instant;

  assign odd_instant = complete && phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= 1'b0;
      held_q    <= 1'b0;
      granted_q <= 1'b0;
      offset_q  <= 1'b0;
    end else if (flush_i) begin
      phase_q   <= 1'b0;
      held_q    <= 1'b0;
      granted_q <= 1'b0;
      offset_q  <= 1'b0;
    end else begin
      if (complete) begin
        phase_q <= !phase_q;
      end

      if (odd_instant) begin
        held_q    <= 1'b1;
        granted_q <= 1'b0;
        offset_q  <= 1'b0;
      end else begin
        if (grant_i) begin
          granted_q <= 1'b1;
        end
        if (done_i) begin
          held_q    <= 1'b0;
          granted_q <= 1'b0;
        end
        if (complete && held_q && !done_i) begin
          offset_q <= 1'b1;
        end
      end
    end
  end

  assign request_o = held_q && !granted_q;

  // Read port
  always_comb begin
    read_a_o = '0;
    read_b_o = '0;
    for (int j = 0; j < PAIRS; j++) begin
      if (read_index_i == 3'(j)) begin
        read_a_o = delay_q[2*j+int'(offset_q)][read_lane_i];
        read_b_o = delay_q[TAPS-1-2*j+int'(offset_q)][read_lane_i];
      end
    end
    if (read_index_i == 3'(PAIRS)) begin
      read_a_o = delay_q[CENTRE+int'(offset_q)][read_lane_i];
    end
  end

  // Checks
  `MBT_ASSERT(hb_lane_order_a, lane_i.valid |-> (lane_i.lane == expected_q), clk_i, rst_ni)
  `MBT_ASSERT(hb_request_overrun_a, odd_instant |-> (!held_q || done_i), clk_i, rst_ni)
  `MBT_ASSERT(hb_read_hazard_a, (complete && held_q && !done_i && !odd_instant) |-> !offset_q,
              clk_i, rst_ni)
  `MBT_ASSERT(hb_grant_has_request_a, grant_i |-> request_o, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(hb_request_known_a, request_o, clk_i, rst_ni)

endmodule
