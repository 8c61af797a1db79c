// Coherent sum of 2^k channel-0 loop samples
//
// Each sum latches its k and the tracking mode when its first sample arrives,
// so a change of either takes effect on a sum boundary. Samples are at least
// 600 clocks apart, so the 40-bit add is done as a 24-bit low chunk and a
// 16-bit high chunk on two consecutive clocks.
module mbt_coherent_sum
  import mbt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  track_mode_e                  mode_i,
    input  logic        [SUM_LOG2_W-1:0] fll_sum_log2_i,
    input  logic        [SUM_LOG2_W-1:0] pll_sum_log2_i,
    input  loop_set_t                    set_i,
    output coh_sum_t                     sum_o,
    output track_mode_e                  sum_mode_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LOW_W = DATA_W;
  localparam int unsigned HIGH_W = SUM_W - DATA_W;
  localparam int unsigned COUNT_W = 16;

  logic                         active_q;
  logic        [   COUNT_W-1:0] count_q;
  logic        [SUM_LOG2_W-1:0] sum_log2_q;
  track_mode_e                  mode_q;

  logic                         high_pending_q;
  logic                         first_q;
  logic                         last_q;
  logic        [    HIGH_W-1:0] step_re_q;
  logic        [    HIGH_W-1:0] step_im_q;
  logic        [     LOW_W-1:0] low_re_q;
  logic        [     LOW_W-1:0] low_im_q;
  logic        [    HIGH_W-1:0] high_re_q;
  logic        [    HIGH_W-1:0] high_im_q;

  logic                         sample;
  logic                         first;
  logic        [SUM_LOG2_W-1:0] sum_log2;
  logic        [   COUNT_W-1:0] last_count;

  logic                         unused_set;
  assign unused_set = ^{set_i.index, set_i.flags, set_i.ch[CHANNELS-1:1]};

  assign sample = set_i.valid && !restart_i;
  assign first = !active_q;
  assign sum_log2 = (mode_i == TRK_FLL) ? fll_sum_log2_i : pll_sum_log2_i;
  assign last_count = first ? (COUNT_W'(1) << sum_log2) - COUNT_W'(1)
                            : (COUNT_W'(1) << sum_log2_q) - COUNT_W'(1);

  // Count and latch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      count_q    <= '0;
      sum_log2_q <= '0;
      mode_q     <= TRK_OFF;
    end else if (restart_i) begin
      active_q <= 1'b0;
      count_q  <= '0;
    end else if (sample) begin
      if (first) begin
        sum_log2_q <= sum_log2;
        mode_q     <= mode_i;
      end
      if ((first ? '0 : count_q) == last_count) begin
        active_q <= 1'b0;
        count_q  <= '0;
      end else begin
        active_q <= 1'b1;
        count_q  <= (first ? '0 : count_q) + COUNT_W'(1);
      end
    end
  end

  // The high chunk adds the sample's sign extension and the low carry, which
  // come to -1, 0 or +1. That step is formed with the low chunk, so the high
  // chunk is a plain two-input add.
  function automatic logic [HIGH_W-1:0] high_step(logic sign, logic carry);
    if (sign && !carry) begin
      return '1;
    end
    return HIGH_W'(!sign && carry);
  endfunction

  // Low chunk
  // The add takes a copy of the running sum that is already cleared between
  // sums, because the clear by first missed the clock in front of the add.
  // Samples are never in consecutive clocks, so the copy is one clock behind.
  logic [LOW_W-1:0] base_re_q;
  logic [LOW_W-1:0] base_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_re_q <= '0;
      base_im_q <= '0;
    end else begin
      base_re_q <= (active_q && !restart_i) ? low_re_q : '0;
      base_im_q <= (active_q && !restart_i) ? low_im_q : '0;
    end
  end

  logic [LOW_W-1:0] low_sum_re;
  logic [LOW_W-1:0] low_sum_im;
  logic             low_carry_re;
  logic             low_carry_im;

  mbt_prefix_add #(
      .WIDTH(LOW_W)
  ) u_low_re (
      .a_i    (base_re_q),
      .b_i    (set_i.ch[0].re),
      .carry_i(1'b0),
      .sum_o  (low_sum_re),
      .carry_o(low_carry_re)
  );

  mbt_prefix_add #(
      .WIDTH(LOW_W)
  ) u_low_im (
      .a_i    (base_im_q),
      .b_i    (set_i.ch[0].im),
      .carry_i(1'b0),
      .sum_o  (low_sum_im),
      .carry_o(low_carry_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_pending_q <= 1'b0;
      first_q        <= 1'b0;
      last_q         <= 1'b0;
      step_re_q      <= '0;
      step_im_q      <= '0;
      low_re_q       <= '0;
      low_im_q       <= '0;
    end else begin
      high_pending_q <= sample;
      if (sample) begin
        low_re_q  <= low_sum_re;
        low_im_q  <= low_sum_im;
        step_re_q <= high_step(set_i.ch[0].re[DATA_W-1], low_carry_re);
        step_im_q <= high_step(set_i.ch[0].im[DATA_W-1], low_carry_im);
        first_q   <= first;
        last_q    <= (first ? '0 : count_q) == last_count;
      end
      if (restart_i) begin
        last_q <= 1'b0;
      end
    end
  end

  // High chunk and output
  logic [HIGH_W-1:0] high_re;
  logic [HIGH_W-1:0] high_im;
  logic              unused_high_carry_re;
  logic              unused_high_carry_im;

  mbt_prefix_add #(
      .WIDTH(HIGH_W)
  ) u_high_re (
      .a_i    (first_q ? '0 : high_re_q),
      .b_i    (step_re_q),
      .carry_i(1'b0),
      .sum_o  (high_re),
      .carry_o(unused_high_carry_re)
  );

  mbt_prefix_add #(
      .WIDTH(HIGH_W)
  ) u_high_im (
      .a_i    (first_q ? '0 : high_im_q),
      .b_i    (step_im_q),
      .carry_i(1'b0),
      .sum_o  (high_im),
      .carry_o(unused_high_carry_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_re_q  <= '0;
      high_im_q  <= '0;
      sum_o      <= '0;
      sum_mode_o <= TRK_OFF;
    end else begin
      sum_o.valid <= 1'b0;
      if (high_pending_q) begin
        high_re_q <= high_re;
        high_im_q <= high_im;
        if (last_q && !restart_i) begin
          sum_o.valid    <= 1'b1;
          sum_o.sum_log2 <= sum_log2_q;
          sum_o.re       <= {high_re, low_re_q};
          sum_o.im       <= {high_im, low_im_q};
          sum_mode_o     <= mode_q;
        end
      end
    end
  end

  `MBT_ASSERT(sample_spacing_a, high_pending_q |-> !set_i.valid, clk_i, rst_ni)
  `MBT_ASSERT(
      base_cleared_a,
      sample |-> base_re_q == (first ? '0 : low_re_q) && base_im_q == (first ? '0 : low_im_q),
      clk_i, rst_ni)

endmodule
