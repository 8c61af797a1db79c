// Two-flop synchronizer for a single-bit asynchronous input
module mbt_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  `include "mbt_assert.svh"

  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {STAGES{RESET_VALUE}};
    end else begin
      chain_q <= {chain_q[STAGES-2:0], async_i};
    end
  end

  assign sync_o = chain_q[STAGES-1];

  `MBT_ASSERT_KNOWN(sync_known_a, sync_o, clk_i, rst_ni)

endmodule
