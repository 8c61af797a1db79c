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

  // Each chunk forms the sum with and without the addend, and the add and
  // clear flags pick a result after the adds, because either flag drives
  // every bit and its fan-out in front of the carry path missed the clock.
  for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
    logic [CHUNK_W-1:0] addend;
    logic [CHUNK_W-1:0] full_sum;
    logic [CHUNK_W-1:0] hold_sum;
    logic               full_carry;
    logic               hold_carry;

    assign addend = addend_i[i*CHUNK_W+:CHUNK_W];

    mbt_prefix_add #(
        .WIDTH(CHUNK_W)
    ) u_add (
        .a_i    (chunk_q[i]),
        .b_i    (addend),
        .carry_i(carry_into[i]),
        .sum_o  (full_sum),
        .carry_o(full_carry)
    );

    mbt_prefix_add #(
        .WIDTH(CHUNK_W)
    ) u_hold (
        .a_i    (chunk_q[i]),
        .b_i    ('0),
        .carry_i(carry_into[i]),
        .sum_o  (hold_sum),
        .carry_o(hold_carry)
    );

    always_comb begin
      unique case ({
        clear_i, add_i
      })
        2'b11: begin
          chunk_sum[i]   = addend;
          chunk_carry[i] = 1'b0;
        end
        2'b10: begin
          chunk_sum[i]   = '0;
          chunk_carry[i] = 1'b0;
        end
        2'b01: begin
          chunk_sum[i]   = full_sum;
          chunk_carry[i] = full_carry;
        end
        default: begin
          chunk_sum[i]   = hold_sum;
          chunk_carry[i] = hold_carry;
        end
      endcase
    end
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
