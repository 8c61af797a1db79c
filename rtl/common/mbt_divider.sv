// Iterative unsigned divider, restoring, one quotient bit per trial subtraction.
// The trial value and the divisor sit in registers that rotate by one chunk per
// clock, so the adder always works on the bottom chunk and takes its borrow from
// a register. The restore-or-keep choice waits for one more clock, after the top
// chunk's borrow has been registered, and no mux sits in front of the adder.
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

  localparam int unsigned MAX_CHUNK_W = 24;
  localparam int unsigned TRIAL_W = DIVISOR_W + 1;
  localparam int unsigned CHUNKS = (TRIAL_W + MAX_CHUNK_W - 1) / MAX_CHUNK_W;
  localparam int unsigned CHUNK_W = (TRIAL_W + CHUNKS - 1) / CHUNKS;
  localparam int unsigned PAD_W = CHUNKS * CHUNK_W;
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned PHASE_W = $clog2(CHUNKS + 1);

  logic                  busy_q;
  logic                  done_q;
  logic [DIVIDEND_W-1:0] shift_q;
  logic [     PAD_W-1:0] trial_q;
  logic [     PAD_W-1:0] divisor_q;
  logic [     PAD_W-1:0] diff_q;
  logic                  borrow_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [   COUNT_W-1:0] bits_left_q;
  logic [   PHASE_W-1:0] phase_q;
  logic                  restore;

  assign restore = 32'(phase_q) == CHUNKS;

  // Bottom chunk
  logic [CHUNK_W-1:0] chunk_diff;
  logic               chunk_carry;

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_subtract (
      .a_i    (trial_q[CHUNK_W-1:0]),
      .b_i    (~divisor_q[CHUNK_W-1:0]),
      .carry_i(!borrow_q),
      .sum_o  (chunk_diff),
      .carry_o(chunk_carry)
  );

  // Rotation by one chunk
  logic [PAD_W-1:0] trial_rotated;
  logic [PAD_W-1:0] divisor_rotated;
  logic [PAD_W-1:0] diff_shifted;

  if (CHUNKS > 1) begin : g_rotate
    assign trial_rotated   = {trial_q[CHUNK_W-1:0], trial_q[PAD_W-1:CHUNK_W]};
    assign divisor_rotated = {divisor_q[CHUNK_W-1:0], divisor_q[PAD_W-1:CHUNK_W]};
    assign diff_shifted    = {chunk_diff, diff_q[PAD_W-1:CHUNK_W]};
  end else begin : g_single
    assign trial_rotated   = trial_q;
    assign divisor_rotated = divisor_q;
    assign diff_shifted    = chunk_diff;
  end

  // Restore or keep
  logic [DIVISOR_W-1:0] kept;
  logic                 next_bit;

  assign kept     = borrow_q ? trial_q[DIVISOR_W-1:0] : diff_q[DIVISOR_W-1:0];
  assign next_bit = shift_q[DIVIDEND_W-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      shift_q     <= '0;
      trial_q     <= '0;
      divisor_q   <= '0;
      diff_q      <= '0;
      borrow_q    <= 1'b0;
      remainder_q <= '0;
      bits_left_q <= '0;
      phase_q     <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q      <= 1'b1;
        shift_q     <= dividend_i;
        trial_q     <= PAD_W'(dividend_i[DIVIDEND_W-1]);
        divisor_q   <= PAD_W'(divisor_i);
        borrow_q    <= 1'b0;
        bits_left_q <= COUNT_W'(DIVIDEND_W);
        phase_q     <= '0;
      end else if (busy_q && !restore) begin
        trial_q   <= trial_rotated;
        divisor_q <= divisor_rotated;
        diff_q    <= diff_shifted;
        borrow_q  <= !chunk_carry;
        phase_q   <= phase_q + 1'b1;
      end else if (busy_q) begin
        shift_q     <= {shift_q[DIVIDEND_W-2:0], !borrow_q};
        trial_q     <= PAD_W'({kept, next_bit});
        remainder_q <= kept;
        borrow_q    <= 1'b0;
        bits_left_q <= bits_left_q - 1'b1;
        phase_q     <= '0;
        if (bits_left_q == COUNT_W'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = shift_q;
  assign remainder_o = remainder_q;

  // The top of the difference is the trial's own top bit, never kept
  logic unused;
  assign unused = ^diff_q[PAD_W-1:DIVISOR_W];

  // Handshake
  `MBT_ASSERT(start_when_idle_a, start_i |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(start_sets_busy_a, start_i |=> busy_q, clk_i, rst_ni)
  `MBT_ASSERT(done_after_busy_a, done_q |-> !busy_q && $past(busy_q), clk_i, rst_ni)
  `MBT_ASSERT(done_single_a, done_q |=> !done_q, clk_i, rst_ni)
  `MBT_ASSERT(bits_in_range_a, busy_q |-> bits_left_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(phase_in_range_a, 32'(phase_q) <= CHUNKS, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(busy_known_a, busy_q, clk_i, rst_ni)

  // Datapath
  `MBT_ASSERT(first_chunk_no_borrow_a, busy_q && phase_q == '0 |-> !borrow_q, clk_i, rst_ni)
  `MBT_ASSERT(divisor_in_place_a, busy_q && restore |-> divisor_q[PAD_W-1:DIVISOR_W] == '0, clk_i,
              rst_ni)
  `MBT_ASSERT(remainder_below_divisor_a,
              done_q && divisor_q != '0 |-> PAD_W'(remainder_q) < divisor_q, clk_i, rst_ni)

endmodule
