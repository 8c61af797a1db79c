// Two-stage signed compare of wide values, 24 bits per chunk
module mbt_wide_cmp #(
    parameter int unsigned CHUNK_W = 24,
    parameter int unsigned CHUNKS  = 3
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic signed [CHUNK_W*CHUNKS-1:0] a_i,
    input  logic signed [CHUNK_W*CHUNKS-1:0] b_i,
    output logic                             less_o
);

  `include "mbt_assert.svh"

  logic [CHUNKS-1:0] less_q;
  logic [CHUNKS-1:0] equal_q;

  // Per-chunk compare, the top chunk signed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      less_q  <= '0;
      equal_q <= '0;
    end else begin
      for (int i = 0; i < CHUNKS; i++) begin
        logic [CHUNK_W-1:0] a_chunk;
        logic [CHUNK_W-1:0] b_chunk;
        a_chunk = a_i[i*CHUNK_W+:CHUNK_W];
        b_chunk = b_i[i*CHUNK_W+:CHUNK_W];
        if (i == CHUNKS - 1) begin
          less_q[i] <= $signed(a_chunk) < $signed(b_chunk);
        end else begin
          less_q[i] <= a_chunk < b_chunk;
        end
        equal_q[i] <= a_chunk == b_chunk;
      end
    end
  end

  // Combine from the top chunk down
  always_comb begin
    less_o = 1'b0;
    for (int i = 0; i < CHUNKS; i++) begin
      if (less_q[i]) begin
        less_o = 1'b1;
      end else if (!equal_q[i]) begin
        less_o = 1'b0;
      end
    end
  end

  `MBT_ASSERT_KNOWN(less_known_a, less_o, clk_i, rst_ni)

endmodule
