// Holdover interval accumulation: sample labels, the NCO frequency sum, the
// lock and owner flags and the loop rate of each C/N0 interval. The inputs are taken a
// clock late and the sums settle over four clocks after that. end_o marks the
// clock in which the snapshot is taken, and the outputs hold it from the next.
module mbt_holdover_sums
  import mbt_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic        [19:0] loop_decim_i,
    input cn0_status_t        cn0_i,
    input freq_t              nco_freq_i,
    input logic               locked_i,
    input logic               owned_i,
    input logic               seed_take_i,
    input rate_t              loop_rate_i,
    input logic               loop_rate_valid_i,

    output logic  [             TIME_W-1:0] tau_o,
    output logic                            end_o,
    output logic  [             TIME_W-1:0] tau_last_o,
    output logic  [CN0_INTERVAL_LOG2_W-1:0] interval_o,
    output logic  [                   19:0] decim_o,
    output logic  [                   95:0] freq_sum_o,
    output logic                            locked_o,
    output logic                            owned_o,
    output rate_t                           loop_rate_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SETTLE = 4;

  // Inputs a clock late, so no accumulator starts from an input path. The label
  // is read in the tick clock itself, which is fine because the previous add
  // settled long before.
  logic                           tick_q;
  logic                           last_q;
  logic                           locked_q;
  logic                           owned_q;
  logic                           seed_take_q;
  logic                           clear_q;
  logic                           first_tick_q;
  logic [CN0_INTERVAL_LOG2_W-1:0] interval_q;
  logic [                   95:0] freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q      <= 1'b0;
      last_q      <= 1'b0;
      locked_q    <= 1'b0;
      owned_q     <= 1'b0;
      seed_take_q <= 1'b0;
      clear_q     <= 1'b0;
      freq_q      <= '0;
    end else begin
      tick_q      <= cn0_i.tick;
      last_q      <= cn0_i.tick && cn0_i.last;
      locked_q    <= locked_i;
      owned_q     <= owned_i;
      seed_take_q <= seed_take_i;
      clear_q     <= cn0_i.tick && first_tick_q;
      freq_q      <= cn0_i.tick ? 96'(nco_freq_i) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cn0_i.tick) begin
      interval_q <= cn0_i.interval_log2;
    end
  end

  // Sample labels
  logic [TIME_W-1:0] tau;
  logic              tau_settled;

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (2)
  ) u_tau (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (1'b0),
      .add_i    (tick_q),
      .addend_i (TIME_W'(loop_decim_i)),
      .sum_o    (tau),
      .settled_o(tau_settled)
  );

  // Frequency sum, lock and owner flags
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned CHUNKS = 4;

  logic                           lock_all_q;
  logic                           owned_all_q;
  logic [      95:0]              freq_sum;
  logic                           freq_settled;
  logic [CHUNKS-1:0][CHUNK_W-1:0] sum_q;
  logic [CHUNKS-2:0]              sum_carry_q;
  logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_sum;
  logic [CHUNKS-1:0]              chunk_carry;
  logic [CHUNKS-1:0][CHUNK_W-1:0] addend;
  logic [CHUNKS-1:0]              carry_into;

  // The frequency register is zero between ticks, so the sum adds on every
  // clock. The first tick of an interval loads its frequency through a mux
  // after the adders, which keeps the clear off the carry chains. The
  // register holds the sign extension too, so each adder bit of the upper
  // chunks reads its own flop. Synthesis keeps these copies, and the fan-out
  // of the sign bit moves ahead of them to their 32 D pins, which layout
  // buffers off the adder path.
  assign addend     = freq_q;
  assign carry_into = {sum_carry_q, 1'b0};

  for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
    mbt_prefix_add #(
        .WIDTH(CHUNK_W)
    ) u_add (
        .a_i    (sum_q[i]),
        .b_i    (addend[i]),
        .carry_i(carry_into[i]),
        .sum_o  (chunk_sum[i]),
        .carry_o(chunk_carry[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_carry_q <= '0;
    end else if (clear_q) begin
      sum_q       <= addend;
      sum_carry_q <= '0;
    end else begin
      sum_q       <= chunk_sum;
      sum_carry_q <= chunk_carry[CHUNKS-2:0];
    end
  end

  assign freq_sum     = sum_q;
  assign freq_settled = sum_carry_q == '0;

  // The seed tick clears both flags, since the first samples of its interval
  // can still come from the acquisition's NCO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tick_q <= 1'b1;
      lock_all_q   <= 1'b0;
      owned_all_q  <= 1'b0;
    end else if (tick_q) begin
      first_tick_q <= last_q;
      lock_all_q   <= (first_tick_q || lock_all_q) && locked_q && !seed_take_q;
      owned_all_q  <= (first_tick_q || owned_all_q) && owned_q && !seed_take_q;
    end
  end

  // Loop rate of the last update
  rate_t loop_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_rate_q <= '0;
    end else if (loop_rate_valid_i) begin
      loop_rate_q <= loop_rate_i;
    end
  end

  // Interval end snapshot
  logic [SETTLE-1:0] settle_q;
  logic              last_tick;

  assign last_tick = tick_q && last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[SETTLE-2:0], last_tick};
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_tick) begin
      tau_last_o  <= tau;
      interval_o  <= interval_q;
      decim_o     <= loop_decim_i;
      loop_rate_o <= loop_rate_q;
    end
    if (settle_q[SETTLE-1]) begin
      freq_sum_o <= freq_sum;
      locked_o   <= lock_all_q;
      owned_o    <= owned_all_q;
    end
  end

  assign end_o = settle_q[SETTLE-1];
  assign tau_o = tau;

  logic unused;
  assign unused = ^{cn0_i.valid, cn0_i.cn0, cn0_i.no_signal, cn0_i.sat, chunk_carry[CHUNKS-1]};

  `MBT_ASSERT(ticks_apart_a, tick_q |-> !cn0_i.tick, clk_i, rst_ni)

  `MBT_ASSERT(seed_clears_flags_a, tick_q && seed_take_q |=> !lock_all_q && !owned_all_q, clk_i,
              rst_ni)
  `MBT_ASSERT(snapshot_settled_a, settle_q[SETTLE-1] |-> freq_settled, clk_i, rst_ni)
  `MBT_ASSERT(label_settled_a, cn0_i.tick |-> tau_settled, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(end_known_a, end_o, clk_i, rst_ni)

endmodule
