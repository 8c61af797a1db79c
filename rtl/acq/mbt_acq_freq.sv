// Frequency arithmetic of the sweep. A serial carry-save multiply forms the
// NCO move q x bin_freq for q in 1/64 bin, and a chunked adder forms the status
// frequency F + move after every add-mode write, while the capture runs.
module mbt_acq_freq
  import mbt_pkg::*;
#(
    localparam int unsigned MULT_W = OFFSET_W + 7
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [      31:0] bin_freq_i,
    input  logic                     run_i,
    input  logic signed [MULT_W-1:0] move_i,
    output logic                     product_done_o,
    output freq_t                    product_o,
    input  logic                     abort_i,
    input  logic                     sum_start_i,
    input  freq_t                    sum_base_i,
    input  freq_t                    sum_add_i,
    output logic                     sum_busy_o,
    output freq_t                    sum_o
);

  `include "mbt_assert.svh"

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = FREQ_W / CHUNK_W;
  localparam int unsigned SUM_CHUNK_W = 16;

  function automatic logic [2*FREQ_W-1:0] csa(
      input logic [FREQ_W-1:0] a, input logic [FREQ_W-1:0] b, input logic [FREQ_W-1:0] c);
    csa = {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  // ---------------------------------------------------------------------------
  // Offset product, serial carry-save then a chunked add
  // ---------------------------------------------------------------------------
  // The operand is taken straight from move_i on the first clock of a run, and
  // the registers start again from zero whenever no run is under way.
  logic signed [  MULT_W-1:0] mult_q;
  logic signed [  MULT_W-1:0] multiplier;
  logic        [  FREQ_W-1:0] mcand_q;
  logic        [  FREQ_W-1:0] psum_q;
  logic        [  FREQ_W-1:0] pcarry_q;
  logic        [         4:0] mult_iter_q;
  logic        [         2:0] final_phase_q;
  logic                       final_carry_q;
  logic        [  FREQ_W-1:0] product_q;
  logic        [2*FREQ_W-1:0] mult_csa;
  logic        [  FREQ_W-1:0] mult_term;
  logic                       mult_sign_step;
  logic        [   CHUNK_W:0] final_sum;

  assign multiplier = (mult_iter_q == '0) ? move_i : mult_q;
  assign mult_sign_step = (32'(mult_iter_q) == MULT_W - 1);
  assign mult_term = !multiplier[0] ? '0 : mult_sign_step ? ~mcand_q : mcand_q;
  assign mult_csa = csa(psum_q, pcarry_q, mult_term);

  // The sum and carry words shift down a chunk per clock and the product
  // shifts in from the top, so the final adder always takes the low chunk
  // and no select sits on either side of it
  assign final_sum = {1'b0, psum_q[CHUNK_W-1:0]} + {1'b0, pcarry_q[CHUNK_W-1:0]}
      + (CHUNK_W + 1)'(final_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_q        <= '0;
      mcand_q       <= '0;
      psum_q        <= '0;
      pcarry_q      <= '0;
      mult_iter_q   <= '0;
      final_phase_q <= '0;
      final_carry_q <= 1'b0;
    end else if (!run_i || abort_i) begin
      mcand_q       <= FREQ_W'(bin_freq_i);
      psum_q        <= '0;
      pcarry_q      <= '0;
      mult_iter_q   <= '0;
      final_phase_q <= '0;
      final_carry_q <= 1'b0;
    end else if (32'(mult_iter_q) < MULT_W) begin
      mult_iter_q <= mult_iter_q + 1'b1;
      psum_q      <= mult_csa[2*FREQ_W-1:FREQ_W];
      pcarry_q    <= mult_csa[FREQ_W-1:0] | FREQ_W'(mult_sign_step && multiplier[0]);
      mcand_q     <= mcand_q << 1;
      mult_q      <= multiplier >>> 1;
    end else if (32'(final_phase_q) < CHUNKS) begin
      final_phase_q <= final_phase_q + 1'b1;
      final_carry_q <= final_sum[CHUNK_W];
      psum_q        <= psum_q >> CHUNK_W;
      pcarry_q      <= pcarry_q >> CHUNK_W;
    end
  end

  // The chunks are written without regard to an abort, which keeps the
  // control inputs off the adder. A later run writes every chunk again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else if (run_i && 32'(mult_iter_q) == MULT_W && 32'(final_phase_q) < CHUNKS) begin
      product_q <= {final_sum[CHUNK_W-1:0], product_q[FREQ_W-1:CHUNK_W]};
    end
  end

  assign product_done_o = run_i && (32'(final_phase_q) == CHUNKS);
  assign product_o      = product_q;

  // ---------------------------------------------------------------------------
  // Status frequency F + move, chunked in parallel with the capture
  // ---------------------------------------------------------------------------
  logic [   FREQ_W-1:0] freq_a_q;
  logic [   FREQ_W-1:0] freq_b_q;
  logic [   FREQ_W-1:0] freq_sum_q;
  logic [          1:0] freq_phase_q;
  logic                 freq_busy_q;
  logic                 freq_carry_q;
  logic [SUM_CHUNK_W:0] freq_chunk;

  // Operands shift down a chunk per clock and the sum shifts in from the top,
  // so the adder always works on the low 16 bits
  assign freq_chunk = {1'b0, freq_a_q[SUM_CHUNK_W-1:0]} + {1'b0, freq_b_q[SUM_CHUNK_W-1:0]}
      + (SUM_CHUNK_W + 1)'(freq_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_a_q     <= '0;
      freq_b_q     <= '0;
      freq_sum_q   <= '0;
      freq_phase_q <= '0;
      freq_busy_q  <= 1'b0;
      freq_carry_q <= 1'b0;
    end else begin
      if (sum_start_i) begin
        freq_a_q     <= sum_base_i;
        freq_b_q     <= sum_add_i;
        freq_busy_q  <= 1'b1;
        freq_phase_q <= '0;
        freq_carry_q <= 1'b0;
      end else if (freq_busy_q) begin
        freq_phase_q <= freq_phase_q + 1'b1;
        freq_carry_q <= freq_chunk[SUM_CHUNK_W];
        freq_a_q     <= freq_a_q >> SUM_CHUNK_W;
        freq_b_q     <= freq_b_q >> SUM_CHUNK_W;
        freq_sum_q   <= {freq_chunk[SUM_CHUNK_W-1:0], freq_sum_q[FREQ_W-1:SUM_CHUNK_W]};
        if (freq_phase_q == 2'd3) begin
          freq_busy_q <= 1'b0;
        end
      end
      if (abort_i) begin
        freq_busy_q <= 1'b0;
      end
    end
  end

  assign sum_busy_o = freq_busy_q;
  assign sum_o      = freq_sum_q;

  `MBT_ASSERT(
      product_fresh_a,
      run_i && !$past(run_i)
      |-> mult_iter_q == '0 && final_phase_q == '0 && !final_carry_q && psum_q == '0 && pcarry_q == '0,
      clk_i, rst_ni)
  `MBT_ASSERT(product_ends_a, product_done_o |-> 32'(mult_iter_q) == MULT_W, clk_i, rst_ni)
  `MBT_ASSERT(sum_not_restarted_a, sum_start_i |-> !freq_busy_q || abort_i, clk_i, rst_ni)

endmodule
