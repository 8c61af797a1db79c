// Integrate and dump of the channel sums and the linear AGC gain
//
// Every active channel is summed exactly over dump_length sets, and the gain of
// each set is turned into a linear term through the AGC antilog table and
// summed beside it. The first set of an interval loads the sums instead of
// adding, so nothing has to be cleared, and dump_o marks the clock in which
// every sum holds the finished interval.
module mbt_integrate_dump
  import mbt_pkg::*;
  import mbt_track_tables_pkg::*;
#(
    parameter int unsigned SET_SPACING = 64
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  meas_cfg_t                                         cfg_i,
    input  logic                                              restart_i,
    input  loop_set_t                                         set_i,
    input  logic signed [         LOG2_W-1:0]                 set_gain_i,
    output logic                                              dump_o,
    output logic        [       CHANNELS-1:0][MEAS_SUM_W-1:0] sum_re_o,
    output logic        [       CHANNELS-1:0][MEAS_SUM_W-1:0] sum_im_o,
    output logic        [MEAS_GAIN_SUM_W-1:0]                 gain_sum_o,
    output logic        [       CHANNELS-1:0]                 active_o,
    output logic        [    SET_INDEX_W-1:0]                 last_index_o,
    output sat_flags_t                                        flags_o,
    output logic                                              sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LOW_W = 22;
  localparam int unsigned MID_W = 11;
  localparam int unsigned HIGH_W = MEAS_SUM_W - LOW_W - MID_W;
  localparam int unsigned TERM_W = 65;
  localparam int unsigned DUMP_DELAY = 8;
  localparam int signed SHIFT_MIN = -24;
  localparam int signed SHIFT_MAX = 23;

  // ---------------------------------------------------------------------------
  // Interval control
  // ---------------------------------------------------------------------------
  logic                accept;
  logic                open_q;
  logic                first;
  logic [  DUMP_W-1:0] left_q;
  logic [  DUMP_W-1:0] left;
  logic [CHANNELS-1:0] mask_q;
  logic [CHANNELS-1:0] mask;
  logic                last;

  // left counts the sets still due in the interval, this one included
  assign accept = set_i.valid && !restart_i;
  assign first  = !open_q;
  assign mask   = first ? (cfg_i.active | CHANNELS'(1)) : mask_q;
  assign left   = first ? cfg_i.dump_length : left_q;
  assign last   = left <= DUMP_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      left_q <= '0;
      mask_q <= CHANNELS'(1);
    end else if (restart_i) begin
      open_q <= 1'b0;
    end else if (set_i.valid) begin
      open_q <= !last;
      left_q <= left - DUMP_W'(1);
      if (first) begin
        mask_q <= mask;
      end
    end
  end

  logic [DUMP_DELAY-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[DUMP_DELAY-2:0], accept && last};
    end
  end

  assign dump_o   = last_q[DUMP_DELAY-1];
  assign active_o = mask_q;

  // Flags and index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_o      <= '0;
      last_index_o <= '0;
    end else if (accept) begin
      flags_o      <= (first ? '0 : flags_o) | set_i.flags;
      last_index_o <= set_i.index;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel sums, low chunk then middle and high chunks on the next two clocks
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0]             add_q;
  logic [CHANNELS-1:0]             add_high_q;
  logic                            add_first_q;
  logic                            add_high_first_q;
  logic [CHANNELS-1:0][ LOW_W-1:0] low_re_q;
  logic [CHANNELS-1:0][ LOW_W-1:0] low_im_q;
  logic [CHANNELS-1:0]             carry_re_q;
  logic [CHANNELS-1:0]             carry_im_q;
  logic [CHANNELS-1:0][       1:0] top_re_q;
  logic [CHANNELS-1:0][       1:0] top_im_q;
  logic [CHANNELS-1:0][ MID_W-1:0] mid_re_q;
  logic [CHANNELS-1:0][ MID_W-1:0] mid_im_q;
  logic [CHANNELS-1:0]             mid_carry_re_q;
  logic [CHANNELS-1:0]             mid_carry_im_q;
  logic [CHANNELS-1:0]             sign_re_q;
  logic [CHANNELS-1:0]             sign_im_q;
  logic [CHANNELS-1:0][HIGH_W-1:0] high_re_q;
  logic [CHANNELS-1:0][HIGH_W-1:0] high_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q      <= '0;
      add_high_q <= '0;
    end else begin
      add_q      <= accept ? mask : '0;
      add_high_q <= add_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      add_first_q <= first;
    end
    add_high_first_q <= add_first_q;
    for (int c = 0; c < CHANNELS; c++) begin
      if (accept && mask[c]) begin
        // The first set is selected after the add, to keep the select's
        // fan-out off the carry chain
        {carry_re_q[c], low_re_q[c]} <= first ? {1'b0, set_i.ch[c].re[LOW_W-1:0]}
            : {1'b0, low_re_q[c]} + {1'b0, set_i.ch[c].re[LOW_W-1:0]};
        {carry_im_q[c], low_im_q[c]} <= first ? {1'b0, set_i.ch[c].im[LOW_W-1:0]}
            : {1'b0, low_im_q[c]} + {1'b0, set_i.ch[c].im[LOW_W-1:0]};
        top_re_q[c] <= set_i.ch[c].re[DATA_W-1:LOW_W];
        top_im_q[c] <= set_i.ch[c].im[DATA_W-1:LOW_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (add_q[c]) begin
        {mid_carry_re_q[c], mid_re_q[c]} <= (add_first_q ? (MID_W + 1)'(0) : {1'b0, mid_re_q[c]})
            + {1'b0, MID_W'($signed(
            top_re_q[c]
        ))} + (MID_W + 1)'(carry_re_q[c]);
        {mid_carry_im_q[c], mid_im_q[c]} <= (add_first_q ? (MID_W + 1)'(0) : {1'b0, mid_im_q[c]})
            + {1'b0, MID_W'($signed(
            top_im_q[c]
        ))} + (MID_W + 1)'(carry_im_q[c]);
        sign_re_q[c] <= top_re_q[c][1];
        sign_im_q[c] <= top_im_q[c][1];
      end
    end
  end

  // The high chunk is kept one bit wider here to see a signed overflow
  logic [CHANNELS-1:0][HIGH_W:0] high_re_next;
  logic [CHANNELS-1:0][HIGH_W:0] high_im_next;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      high_re_next[c] = (add_high_first_q ? '0 : {high_re_q[c][HIGH_W-1], high_re_q[c]})
          + {(HIGH_W + 1) {sign_re_q[c]}} + (HIGH_W + 1)'(mid_carry_re_q[c]);
      high_im_next[c] = (add_high_first_q ? '0 : {high_im_q[c][HIGH_W-1], high_im_q[c]})
          + {(HIGH_W + 1) {sign_im_q[c]}} + (HIGH_W + 1)'(mid_carry_im_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (add_high_q[c]) begin
        high_re_q[c] <= high_re_next[c][HIGH_W-1:0];
        high_im_q[c] <= high_im_next[c][HIGH_W-1:0];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      sum_re_o[c] = {high_re_q[c], mid_re_q[c], low_re_q[c]};
      sum_im_o[c] = {high_im_q[c], mid_im_q[c], low_im_q[c]};
    end
  end

  // ---------------------------------------------------------------------------
  // Gain term: antilog mantissa shifted by the integer part plus 24
  // ---------------------------------------------------------------------------
  logic        [       6:0] gain_stage_q;
  logic        [       6:0] gain_first_q;
  logic signed [LOG2_W-1:0] gain_q;
  logic        [      17:0] mantissa_q;
  logic        [       5:0] position_q;
  logic        [      57:0] coarse_q;
  logic        [TERM_W-1:0] term_q;

  logic signed [       7:0] whole;
  logic                     whole_low;
  logic                     whole_high;
  logic                     gain_clip;

  assign whole      = gain_q[LOG2_W-1:8];
  assign whole_low  = whole < 8'(SHIFT_MIN);
  assign whole_high = whole > 8'(SHIFT_MAX);
  assign gain_clip  = gain_stage_q[0] && (whole_low || whole_high);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_stage_q <= '0;
      gain_first_q <= '0;
      sat_o        <= 1'b0;
    end else begin
      gain_stage_q <= {gain_stage_q[5:0], accept};
      gain_first_q <= {gain_first_q[5:0], accept && first};
      if (gain_stage_q[0]) begin
        sat_o <= (gain_first_q[0] ? 1'b0 : sat_o) | gain_clip;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      gain_q <= set_gain_i;
    end
    if (gain_stage_q[0]) begin
      mantissa_q <= ANTILOG[gain_q[7:0]];
      position_q <= whole_low ? 6'd0 : whole_high ? 6'(SHIFT_MAX + 24) : 6'(whole + 8'sd24);
    end
    if (gain_stage_q[1]) begin
      coarse_q <= 58'(mantissa_q) << {position_q[5:3], 3'd0};
    end
    if (gain_stage_q[2]) begin
      term_q <= TERM_W'(coarse_q) << position_q[2:0];
    end
  end

  // Gain sum in four chunks, one per clock
  logic [21:0] gain_sum0_q;
  logic [20:0] gain_sum1_q;
  logic [20:0] gain_sum2_q;
  logic [20:0] gain_sum3_q;
  logic        gain_carry0_q;
  logic        gain_carry1_q;
  logic        gain_carry2_q;
  logic [21:0] gain_base0_q;
  logic [20:0] gain_base1_q;
  logic [20:0] gain_base2_q;

  logic [21:0] gain_sum3_next;

  assign gain_sum3_next = (gain_first_q[6] ? 22'd0 : {1'b0, gain_sum3_q}) + 22'(term_q[64])
      + 22'(gain_carry2_q);

  // The start of an interval clears each chunk's addend a clock ahead, so the
  // adds start at a register and not at the wide select. A chunk holds still
  // between its own adds, which are a set apart.
  always_ff @(posedge clk_i) begin
    if (gain_stage_q[2]) begin
      gain_base0_q <= gain_first_q[2] ? '0 : gain_sum0_q;
    end
    if (gain_stage_q[3]) begin
      gain_base1_q <= gain_first_q[3] ? '0 : gain_sum1_q;
    end
    if (gain_stage_q[4]) begin
      gain_base2_q <= gain_first_q[4] ? '0 : gain_sum2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_stage_q[3]) begin
      {gain_carry0_q, gain_sum0_q} <= {1'b0, gain_base0_q} + {1'b0, term_q[21:0]};
    end
    if (gain_stage_q[4]) begin
      {gain_carry1_q, gain_sum1_q} <= {1'b0, gain_base1_q}
          + {1'b0, term_q[42:22]} + 22'(gain_carry0_q);
    end
    if (gain_stage_q[5]) begin
      {gain_carry2_q, gain_sum2_q} <= {1'b0, gain_base2_q}
          + {1'b0, term_q[63:43]} + 22'(gain_carry1_q);
    end
    if (gain_stage_q[6]) begin
      gain_sum3_q <= gain_sum3_next[20:0];
    end
  end

  assign gain_sum_o = {gain_sum3_q, gain_sum2_q, gain_sum1_q, gain_sum0_q};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [7:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else if (set_i.valid) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 8'd1;
    end
  end

  logic [CHANNELS-1:0] overflow;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      overflow[c] = add_high_q[c] && (high_re_next[c][HIGH_W] != high_re_next[c][HIGH_W-1]
          || high_im_next[c][HIGH_W] != high_im_next[c][HIGH_W-1]);
    end
  end
`endif

  `MBT_ASSERT(set_spacing_a, set_i.valid |-> idle_q >= 8'(SET_SPACING - 1), clk_i, rst_ni)
  `MBT_ASSERT(active_stable_a, mask_q != $past(mask_q) |-> $past(accept && first), clk_i, rst_ni)
  `MBT_ASSERT(gain_sat_flag_a, gain_clip |=> sat_o, clk_i, rst_ni)
  `MBT_ASSERT(sum_no_overflow_a, overflow == '0, clk_i, rst_ni)
  `MBT_ASSERT(gain_no_overflow_a, gain_stage_q[6] |-> !gain_sum3_next[21], clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(dump_known_a, dump_o, clk_i, rst_ni)

endmodule
