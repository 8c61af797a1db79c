// Halfband 1, decimating by 2 and shared by all lanes. A full input instant
// shifts into a register delay line when its last lane arrives, and every
// second instant starts one pass over the lanes, 6 steps each: five folded tap
// pairs and the centre tap into one multiplier. The delay line has one spare
// entry so a pass can read on while the next instant shifts in.
module mbt_halfband
  import mbt_pkg::*;
#(
    parameter int unsigned LANE_COUNT = LANES
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  lane_sample_t lane_i,
    output lane_sample_t lane_o,
    output logic         sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAPS = mbt_decim_coefs::HB_TAPS;
  localparam int unsigned PAIRS = (TAPS + 1) / 4;
  localparam int unsigned CENTRE = (TAPS - 1) / 2;
  localparam int unsigned STEPS = PAIRS + 1;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned DEPTH = TAPS + 1;
  localparam int unsigned TAG_DELAY = 5;
  localparam int unsigned COUNT_W = (LANE_COUNT > 2) ? $clog2(LANE_COUNT) : 1;
  localparam logic [COUNT_W-1:0] LAST_LANE = COUNT_W'(LANE_COUNT - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);

  // Delay line
  logic                              complete;
  data_t [DEPTH-1:0][LANE_COUNT-1:0] delay_q;

  mbt_lane_delay #(
      .DEPTH     (DEPTH),
      .LANE_COUNT(LANE_COUNT)
  ) u_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .lane_i    (lane_i),
      .complete_o(complete),
      .delay_o   (delay_q)
  );

  // Pass control
  logic               phase_q;
  logic               busy_q;
  logic               offset_q;
  logic [COUNT_W-1:0] pass_lane_q;
  logic [ STEP_W-1:0] step_q;
  logic               start;
  logic               pass_end;

  assign start = complete && phase_q;
  assign pass_end = busy_q && (pass_lane_q == LAST_LANE) && (step_q == LAST_STEP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= 1'b0;
      busy_q      <= 1'b0;
      offset_q    <= 1'b0;
      pass_lane_q <= '0;
      step_q      <= '0;
    end else if (flush_i) begin
      phase_q     <= 1'b0;
      busy_q      <= 1'b0;
      offset_q    <= 1'b0;
      pass_lane_q <= '0;
      step_q      <= '0;
    end else begin
      if (complete) begin
        phase_q <= !phase_q;
      end

      if (busy_q) begin
        if (step_q == LAST_STEP) begin
          step_q      <= '0;
          pass_lane_q <= pass_lane_q + 1'b1;
        end else begin
          step_q <= step_q + 1'b1;
        end
      end

      if (start) begin
        busy_q      <= 1'b1;
        offset_q    <= 1'b0;
        pass_lane_q <= '0;
        step_q      <= '0;
      end else begin
        if (pass_end) begin
          busy_q <= 1'b0;
        end
        if (complete && busy_q) begin
          offset_q <= 1'b1;
        end
      end
    end
  end

  // Tap reads, the centre tap alone in the last step
  // The pair sum is split at bit 8, the lower part added here behind the tap
  // select and the upper part in the next clock, so neither clock holds a
  // 24-bit carry.
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = DATA_W - LOW_W;

  data_t                    tap_a;
  data_t                    tap_b;
  coef_t                    tap_coef;
  logic        [LANE_W-1:0] read_lane_q;
  logic                     read_valid_q;
  logic                     read_first_q;
  logic                     read_last_q;
  logic        [   LOW_W:0] read_low_q;
  logic signed [HIGH_W-1:0] read_a_high_q;
  logic signed [HIGH_W-1:0] read_b_high_q;
  coef_t                    read_coef_q;

  always_comb begin
    tap_a    = delay_q[CENTRE+int'(offset_q)][pass_lane_q];
    tap_b    = '0;
    tap_coef = mbt_decim_coefs::HB_COEF[CENTRE];
    for (int j = 0; j < PAIRS; j++) begin
      if (step_q == STEP_W'(j)) begin
        tap_a    = delay_q[2*j+int'(offset_q)][pass_lane_q];
        tap_b    = delay_q[TAPS-1-2*j+int'(offset_q)][pass_lane_q];
        tap_coef = mbt_decim_coefs::HB_COEF[2*j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lane_q   <= '0;
      read_valid_q  <= 1'b0;
      read_first_q  <= 1'b0;
      read_last_q   <= 1'b0;
      read_low_q    <= '0;
      read_a_high_q <= '0;
      read_b_high_q <= '0;
      read_coef_q   <= '0;
    end else begin
      read_valid_q  <= busy_q && !flush_i;
      read_lane_q   <= LANE_W'(pass_lane_q);
      read_first_q  <= (step_q == '0);
      read_last_q   <= (step_q == LAST_STEP);
      read_low_q    <= (LOW_W + 1)'(tap_a[LOW_W-1:0]) + (LOW_W + 1)'(tap_b[LOW_W-1:0]);
      read_a_high_q <= tap_a[DATA_W-1:LOW_W];
      read_b_high_q <= tap_b[DATA_W-1:LOW_W];
      read_coef_q   <= tap_coef;
    end
  end

  // Pair sum, upper part
  logic                   pre_valid_q;
  logic                   pre_first_q;
  logic                   pre_last_q;
  logic signed [DATA_W:0] pre_sum_q;
  coef_t                  pre_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
      pre_sum_q   <= '0;
      pre_coef_q  <= '0;
    end else begin
      pre_valid_q <= read_valid_q && !flush_i;
      pre_first_q <= read_first_q;
      pre_last_q <= read_last_q;
      pre_sum_q <= {
        (HIGH_W + 1)'(read_a_high_q) + (HIGH_W + 1)'(read_b_high_q)
            + (HIGH_W + 1)'(read_low_q[LOW_W]),
        read_low_q[LOW_W-1:0]
      };
      pre_coef_q <= read_coef_q;
    end
  end

  // Multiplier
  logic               mac_valid;
  logic signed [47:0] mac_sum;

  mbt_decim_mac #(
      .PRODUCTS  (1),
      .INTERLEAVE(1)
  ) u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(pre_valid_q),
      .first_i(pre_first_q),
      .last_i (pre_last_q),
      .coef_i (pre_coef_q),
      .data_i (pre_sum_q),
      .valid_o(mac_valid),
      .sum_o  (mac_sum)
  );

  // Lane tag, from the last read of a lane to the multiplier output
  logic [LANE_W-1:0] tag_q[TAG_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TAG_DELAY; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= read_lane_q;
      for (int i = 1; i < TAG_DELAY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // Requantize
  logic               round_valid;
  data_t              round_data;
  logic               round_sat;
  logic  [LANE_W-1:0] out_lane_q     [2];
  logic  [       1:0] flush_shadow_q;

  mbt_round_sat #(
      .IN_W (48),
      .OUT_W(DATA_W),
      .SHIFT(COEF_W - 1)
  ) u_round (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mac_valid && !flush_i),
      .data_i (mac_sum),
      .valid_o(round_valid),
      .data_o (round_data),
      .sat_o  (round_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_lane_q[0]  <= '0;
      out_lane_q[1]  <= '0;
      flush_shadow_q <= '0;
    end else begin
      out_lane_q[0]  <= tag_q[TAG_DELAY-1];
      out_lane_q[1]  <= out_lane_q[0];
      flush_shadow_q <= {flush_shadow_q[0], flush_i};
    end
  end

  // The lane is not gated by the flush itself, which keeps the flush off the
  // RAM address path of the next engine. Every consumer drops a lane that
  // arrives with a flush.
  always_comb begin
    lane_o.valid = round_valid && !(|flush_shadow_q);
    lane_o.lane  = out_lane_q[1];
    lane_o.data  = round_data;
    sat_o        = round_sat && lane_o.valid && !flush_i;
  end

  // Checks
  `MBT_ASSERT(hb_pass_overrun_a, start |-> (!busy_q || pass_end), clk_i, rst_ni)
  `MBT_ASSERT(hb_read_hazard_a, (complete && busy_q && !start) |-> !offset_q, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(hb_valid_known_a, lane_o.valid, clk_i, rst_ni)

endmodule
