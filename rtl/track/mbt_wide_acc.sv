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
  // wait CHUNKS-1 idle clocks after the last add. The chunk adds are prefix
  // adds, because a ripple chunk add does not fit one clock.
  logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_q;
  logic [CHUNKS-1:0]              carry_q;
  logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_sum;
  logic [CHUNKS-1:0]              chunk_carry;
  logic [CHUNKS-1:0]              carry_into;

  assign carry_into = {carry_q[CHUNKS-2:0], 1'b0};

  for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
    logic [CHUNK_W-1:0] base;
    logic [CHUNK_W-1:0] addend;
    logic               carry_in;

    assign base     = clear_i ? '0 : chunk_q[i];
    assign addend   = add_i ? addend_i[i*CHUNK_W+:CHUNK_W] : '0;
    assign carry_in = clear_i ? 1'b0 : carry_into[i];

    mbt_prefix_add #(
        .WIDTH(CHUNK_W)
    ) u_add (
        .a_i    (base),
        .b_i    (addend),
        .carry_i(carry_in),
        .sum_o  (chunk_sum[i]),
        .carry_o(chunk_carry[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      carry_q <= '0;
    end else begin
      chunk_q <= chunk_sum;
      carry_q <= {1'b0, chunk_carry[CHUNKS-2:0]};
    end
  end

  // The top carry is dropped, as in a plain add of the full width
  logic unused_top_carry;
  assign unused_top_carry = chunk_carry[CHUNKS-1];

  assign sum_o            = ACC_W'(chunk_q);
  assign settled_o        = ~|carry_q;

  if (CHUNKS < 2) begin : g_bad_chunks
    $error("mbt_wide_acc needs CHUNKS of 2 or more");
  end

  `MBT_ASSERT(top_carry_dropped_a, carry_q[CHUNKS-1] == 1'b0, clk_i, rst_ni)

endmodule
