// Two-flop synchronizer for a single-bit asynchronous input
module mbt_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  `include "mbt_assert.svh"

  logic [STAGES-1:0] chain_q;

  // The chain has no reset and keeps sampling while the block is in reset, so
  // its output after the release is the input's real level and not a reset
  // value that an edge detector would take for a sample. The reset
  // synchronizer gives it two clocks after rst_ni rises to fill.
  always_ff @(posedge clk_i) begin
    chain_q <= {chain_q[STAGES-2:0], async_i};
  end

  assign sync_o = chain_q[STAGES-1];

  `MBT_ASSERT_KNOWN(sync_known_a, sync_o, clk_i, rst_ni)

endmodule
