// Iterative unsigned divider, restoring, one quotient bit per trial subtraction.
// The trial subtraction runs in 24-bit chunks, one chunk per clock, so a wide
// divisor costs more clocks per bit instead of a long carry chain.
module mbt_divider #(
    parameter int unsigned DIVIDEND_W = 32,
    parameter int unsigned DIVISOR_W  = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned TRIAL_W = DIVISOR_W + 1;
  localparam int unsigned CHUNKS = (TRIAL_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PAD_W = CHUNKS * CHUNK_W;
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  logic                   busy_q;
  logic                   done_q;
  logic [ DIVIDEND_W-1:0] shift_q;
  logic [  DIVISOR_W-1:0] divisor_q;
  logic [  DIVISOR_W-1:0] remainder_q;
  logic [    COUNT_W-1:0] bits_left_q;
  logic [CHUNK_IDX_W-1:0] chunk_q;
  logic [      PAD_W-1:0] diff_q;
  logic                   borrow_q;

  // Trial subtraction, one chunk per clock
  logic [    TRIAL_W-1:0] trial;
  logic [      PAD_W-1:0] trial_pad;
  logic [      PAD_W-1:0] divisor_pad;
  logic [    CHUNK_W-1:0] trial_chunk;
  logic [    CHUNK_W-1:0] divisor_chunk;
  logic [      CHUNK_W:0] chunk_diff;
  logic [    CHUNK_W-1:0] chunk_sum;
  logic                   chunk_carry;
  logic                   borrow_in;
  logic                   last_chunk;
  logic [      PAD_W-1:0] diff_full;
  logic                   quotient_bit;

  assign trial       = {remainder_q, shift_q[DIVIDEND_W-1]};
  assign trial_pad   = PAD_W'(trial);
  assign divisor_pad = PAD_W'(divisor_q);
  assign borrow_in   = (chunk_q != '0) && borrow_q;
  assign last_chunk  = (32'(chunk_q) == CHUNKS - 1);

  always_comb begin
    trial_chunk   = '0;
    divisor_chunk = '0;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      if (32'(chunk_q) == k) begin
        trial_chunk   = trial_pad[k*CHUNK_W+:CHUNK_W];
        divisor_chunk = divisor_pad[k*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // Trial subtraction as a prefix add of the complement, since a plain
  // subtraction is built as a ripple chain that misses the clock
  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_subtract (
      .a_i    (trial_chunk),
      .b_i    (~divisor_chunk),
      .carry_i(!borrow_in),
      .sum_o  (chunk_sum),
      .carry_o(chunk_carry)
  );

  assign chunk_diff = {!chunk_carry, chunk_sum};

  always_comb begin
    diff_full = diff_q;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      if (32'(chunk_q) == k) begin
        diff_full[k*CHUNK_W+:CHUNK_W] = chunk_diff[CHUNK_W-1:0];
      end
    end
    quotient_bit = !chunk_diff[CHUNK_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      shift_q     <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      bits_left_q <= '0;
      chunk_q     <= '0;
      diff_q      <= '0;
      borrow_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q      <= 1'b1;
        shift_q     <= dividend_i;
        divisor_q   <= divisor_i;
        remainder_q <= '0;
        bits_left_q <= COUNT_W'(DIVIDEND_W);
        chunk_q     <= '0;
      end else if (busy_q) begin
        if (last_chunk) begin
          chunk_q     <= '0;
          shift_q     <= {shift_q[DIVIDEND_W-2:0], quotient_bit};
          remainder_q <= quotient_bit ? diff_full[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
          bits_left_q <= bits_left_q - 1'b1;
          if (bits_left_q == COUNT_W'(1)) begin
            busy_q <= 1'b0;
            done_q <= 1'b1;
          end
        end else begin
          chunk_q  <= chunk_q + 1'b1;
          diff_q   <= diff_full;
          borrow_q <= chunk_diff[CHUNK_W];
        end
      end
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = shift_q;
  assign remainder_o = remainder_q;

  // Handshake
  `MBT_ASSERT(start_when_idle_a, start_i |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(start_sets_busy_a, start_i |=> busy_q, clk_i, rst_ni)
  `MBT_ASSERT(done_after_busy_a, done_q |-> !busy_q && $past(busy_q), clk_i, rst_ni)
  `MBT_ASSERT(done_single_a, done_q |=> !done_q, clk_i, rst_ni)
  `MBT_ASSERT(bits_in_range_a, busy_q |-> bits_left_q != '0, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(busy_known_a, busy_q, clk_i, rst_ni)

endmodule
