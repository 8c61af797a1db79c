// Wide accumulator built from 24-bit chunks with registered carries
module mbt_wide_acc #(
    parameter int unsigned CHUNK_W = 24,
    parameter int unsigned CHUNKS  = 3
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             add_i,
    input  logic signed [CHUNK_W*CHUNKS-1:0] addend_i,
    output logic signed [CHUNK_W*CHUNKS-1:0] sum_o,
    output logic                             settled_o
);

  `include "mbt_assert.svh"

  localparam int unsigned ACC_W = CHUNK_W * CHUNKS;

  // A carry out of chunk i waits one clock in carry_q[i] before it reaches
  // chunk i+1, so the value is only final once every carry is zero. Callers
  // wait CHUNKS-1 idle clocks after the last add.
  logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_q;
  logic [CHUNKS-1:0]              carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      carry_q <= '0;
    end else begin
      for (int i = 0; i < CHUNKS; i++) begin
        logic [CHUNK_W:0] total;
        logic [CHUNK_W-1:0] base;
        logic carry_in;
        base = clear_i ? '0 : chunk_q[i];
        carry_in = (i == 0 || clear_i) ? 1'b0 : carry_q[i-1];
        total = {1'b0, base} + {1'b0, add_i ? addend_i[i*CHUNK_W+:CHUNK_W] : {CHUNK_W{1'b0}}}
            + {{CHUNK_W{1'b0}}, carry_in};
        chunk_q[i] <= total[CHUNK_W-1:0];
        carry_q[i] <= (i == CHUNKS - 1) ? 1'b0 : total[CHUNK_W];
      end
    end
  end

  assign sum_o     = ACC_W'(chunk_q);
  assign settled_o = ~|carry_q;

  `MBT_ASSERT(top_carry_dropped_a, carry_q[CHUNKS-1] == 1'b0, clk_i, rst_ni)

endmodule
