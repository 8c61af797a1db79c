// Phase and frequency discriminators on the coherent sums
//
// Each sum is normalized so that its larger part lies in [2^20, 2^21), then
// the CORDIC gives its angle. The phase error is that angle, the frequency
// error is the wrapped difference from the previous sum's angle, and the
// lock input is the cosine of the angle from a quarter-wave table.
module mbt_discriminator
  import mbt_pkg::*;
  import mbt_track_tables_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  logic        [           1:0] epoch_i,
    input  coh_sum_t                     sum_i,
    input  track_mode_e                  sum_mode_i,
    output logic                         valid_o,
    output logic signed [          23:0] phase_o,
    output logic signed [          23:0] freq_o,
    output logic                         freq_valid_o,
    output logic signed [          15:0] cos_o,
    output logic        [SUM_LOG2_W-1:0] sum_log2_o,
    output track_mode_e                  mode_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAG_W = SUM_LOG2_W + 2 + 2 + 1;
  localparam int unsigned NORM_BIT = 20;

  typedef struct packed {
    logic [SUM_LOG2_W-1:0] sum_log2;
    track_mode_e           mode;
    logic [1:0]            epoch;
    logic                  empty;
  } tag_t;

  // Leading bit that differs from the sign, searched in groups of eight bits
  // and combined one clock later to keep the priority encoder off one path
  localparam int unsigned MARK_W = SUM_W - 1;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (MARK_W + GROUP_W - 1) / GROUP_W;

  logic [GROUPS*GROUP_W-1:0]      marks;
  logic [        GROUPS-1:0]      group_any;
  logic [        GROUPS-1:0][2:0] group_top;

  logic [        MARK_W-1:0]      sign_marks;

  assign sign_marks = (sum_i.re[SUM_W-2:0] ^ sum_i.re[SUM_W-1:1])
                    | (sum_i.im[SUM_W-2:0] ^ sum_i.im[SUM_W-1:1]);
  assign marks = (GROUPS * GROUP_W)'(sign_marks);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |marks[g*GROUP_W+:GROUP_W];
      group_top[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        if (marks[g*GROUP_W+i]) begin
          group_top[g] = 3'(i);
        end
      end
    end
  end

  logic                          search_valid_q;
  logic signed [ SUM_W-1:0]      search_re_q;
  logic signed [ SUM_W-1:0]      search_im_q;
  logic        [GROUPS-1:0]      group_any_q;
  logic        [GROUPS-1:0][2:0] group_top_q;
  tag_t                          search_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= sum_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    search_re_q <= sum_i.re;
    search_im_q <= sum_i.im;
    group_any_q <= group_any;
    group_top_q <= group_top;
    search_tag_q <= '{
        sum_log2: sum_i.sum_log2,
        mode: sum_mode_i,
        epoch: epoch_i,
        empty: !(|group_any)
    };
  end

  // Shift distance and direction
  logic [5:0] top;

  always_comb begin
    top = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any_q[g]) begin
        top = 6'(g * GROUP_W) + 6'(group_top_q[g]);
      end
    end
  end

  logic                    norm_valid_q;
  logic signed [SUM_W-1:0] re_q;
  logic signed [SUM_W-1:0] im_q;
  logic                    shift_right_q;
  logic        [      5:0] distance_q;
  tag_t                    norm_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= search_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    re_q <= search_re_q;
    im_q <= search_im_q;
    shift_right_q <= top >= 6'(NORM_BIT);
    distance_q <= (top >= 6'(NORM_BIT)) ? top - 6'(NORM_BIT) : 6'(NORM_BIT) - top;
    norm_tag_q <= search_tag_q;
  end

  // Normalizing shift
  logic               cordic_valid_q;
  logic signed [23:0] x_q;
  logic signed [23:0] y_q;
  tag_t               cordic_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_valid_q <= 1'b0;
    end else begin
      cordic_valid_q <= norm_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cordic_tag_q <= norm_tag_q;
    if (shift_right_q) begin
      x_q <= 24'(re_q >>> distance_q);
      y_q <= 24'(im_q >>> distance_q);
    end else begin
      x_q <= 24'(re_q <<< distance_q);
      y_q <= 24'(im_q <<< distance_q);
    end
  end

  // Angle
  logic               angle_valid;
  logic signed [23:0] angle;
  tag_t               angle_tag;

  mbt_cordic #(
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid_q),
      .x_i    (x_q),
      .y_i    (y_q),
      .tag_i  (cordic_tag_q),
      .valid_o(angle_valid),
      .angle_o(angle),
      .tag_o  (angle_tag)
  );

  // Phase, frequency and cosine
  logic                         current;
  logic signed [          23:0] phase;
  logic        [           9:0] index;
  logic        [           7:0] entry;
  logic                         prev_valid_q;
  logic signed [          23:0] prev_phase_q;
  logic        [SUM_LOG2_W-1:0] prev_log2_q;

  assign current = angle_valid && angle_tag.epoch == epoch_i && !restart_i;
  assign phase   = angle_tag.empty ? '0 : angle;
  assign index   = phase[23:14];
  assign entry   = index[8] ? ~index[7:0] : index[7:0];

  // Frequency error as a prefix add, because the ripple subtract behind the
  // empty select misses the clock. The difference is formed for the angle and
  // for an empty sum, and the empty flag picks one after the add.
  logic [23:0] difference;
  logic [23:0] angle_difference;
  logic [23:0] empty_difference;
  logic        unused_carry;
  logic        unused_empty_carry;

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_difference (
      .a_i    (angle),
      .b_i    (~prev_phase_q),
      .carry_i(1'b1),
      .sum_o  (angle_difference),
      .carry_o(unused_carry)
  );

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_empty_difference (
      .a_i    ('0),
      .b_i    (~prev_phase_q),
      .carry_i(1'b1),
      .sum_o  (empty_difference),
      .carry_o(unused_empty_carry)
  );

  assign difference = angle_tag.empty ? empty_difference : angle_difference;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_phase_q <= '0;
      prev_log2_q  <= '0;
      valid_o      <= 1'b0;
      phase_o      <= '0;
      freq_o       <= '0;
      freq_valid_o <= 1'b0;
      cos_o        <= '0;
      sum_log2_o   <= '0;
      mode_o       <= TRK_OFF;
    end else begin
      valid_o <= current;
      if (restart_i) begin
        prev_valid_q <= 1'b0;
      end else if (current) begin
        prev_valid_q <= 1'b1;
        prev_phase_q <= phase;
        prev_log2_q  <= angle_tag.sum_log2;
      end
      if (current) begin
        phase_o      <= phase;
        freq_o       <= $signed(difference);
        freq_valid_o <= prev_valid_q && prev_log2_q == angle_tag.sum_log2;
        sum_log2_o   <= angle_tag.sum_log2;
        mode_o       <= angle_tag.mode;
        if (angle_tag.empty) begin
          cos_o <= 16'sd32767;
        end else if (index[9] ^ index[8]) begin
          cos_o <= -$signed(COS_QUARTER[entry]);
        end else begin
          cos_o <= $signed(COS_QUARTER[entry]);
        end
      end
    end
  end

  `MBT_ASSERT(cos_range_a, valid_o |-> cos_o != -16'sd32768, clk_i, rst_ni)

endmodule
