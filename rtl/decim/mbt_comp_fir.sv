// Folded compensating FIR, decimating by 2, shared by all lanes. A full input
// instant shifts into a register delay line when its last lane arrives, and
// every second instant starts one pass over the lanes, 3 steps each, in which
// four multipliers each take one symmetric tap pair into a common accumulator
// (one multiplier and 10 steps in the demodulator). The
// delay line has one spare entry so a pass can read on while the next instant
// shifts in.
module mbt_comp_fir
  import mbt_pkg::*;
#(
    parameter int unsigned LANE_COUNT  = LANES,
    parameter int unsigned MULTIPLIERS = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  lane_sample_t lane_i,
    output lane_sample_t lane_o,
    output logic         sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAPS = mbt_decim_coefs::COMP_TAPS;
  localparam int unsigned PAIRS = TAPS / 2;
  localparam int unsigned MACS = MULTIPLIERS;
  localparam int unsigned STEPS = (PAIRS + MACS - 1) / MACS;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned DEPTH = TAPS + 1;
  localparam int unsigned TAG_DELAY = 5;
  localparam int unsigned COUNT_W = (LANE_COUNT > 2) ? $clog2(LANE_COUNT) : 1;
  localparam logic [COUNT_W-1:0] LAST_LANE = COUNT_W'(LANE_COUNT - 1);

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
  assign pass_end = busy_q && (pass_lane_q == LAST_LANE) && (step_q == STEP_W'(STEPS - 1));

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
        if (step_q == STEP_W'(STEPS - 1)) begin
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

  // Tap reads
  // Each pair sum is split at bit 4, the lower part added here behind the
  // tap select and the upper part in the next clock, so neither clock holds
  // a 24-bit carry.
  localparam int unsigned LOW_W = 4;
  localparam int unsigned HIGH_W = DATA_W - LOW_W;

  data_t                    tap_a        [MACS];
  data_t                    tap_b        [MACS];
  coef_t                    tap_coef     [MACS];
  logic        [LANE_W-1:0] read_lane_q;
  logic                     read_valid_q;
  logic                     read_first_q;
  logic                     read_last_q;
  logic        [   LOW_W:0] read_low_q   [MACS];
  logic signed [HIGH_W-1:0] read_a_high_q[MACS];
  logic signed [HIGH_W-1:0] read_b_high_q[MACS];
  coef_t                    read_coef_q  [MACS];

  always_comb begin
    for (int m = 0; m < MACS; m++) begin
      tap_a[m]    = '0;
      tap_b[m]    = '0;
      tap_coef[m] = '0;
      for (int s = 0; s < STEPS; s++) begin
        if (s * MACS + m < PAIRS && step_q == STEP_W'(s)) begin
          tap_a[m]    = delay_q[s*MACS+m+int'(offset_q)][pass_lane_q];
          tap_b[m]    = delay_q[TAPS-1-s*MACS-m+int'(offset_q)][pass_lane_q];
          tap_coef[m] = mbt_decim_coefs::COMP_COEF[s*MACS+m];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lane_q  <= '0;
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      for (int m = 0; m < MACS; m++) begin
        read_low_q[m]    <= '0;
        read_a_high_q[m] <= '0;
        read_b_high_q[m] <= '0;
        read_coef_q[m]   <= '0;
      end
    end else begin
      read_valid_q <= busy_q && !flush_i;
      read_lane_q  <= LANE_W'(pass_lane_q);
      read_first_q <= (step_q == '0);
      read_last_q  <= (step_q == STEP_W'(STEPS - 1));
      for (int m = 0; m < MACS; m++) begin
        read_low_q[m]    <= (LOW_W + 1)'(tap_a[m][LOW_W-1:0]) + (LOW_W + 1)'(tap_b[m][LOW_W-1:0]);
        read_a_high_q[m] <= tap_a[m][DATA_W-1:LOW_W];
        read_b_high_q[m] <= tap_b[m][DATA_W-1:LOW_W];
        read_coef_q[m]   <= tap_coef[m];
      end
    end
  end

  // Pair sums, upper part
  logic                   pre_valid_q;
  logic                   pre_first_q;
  logic                   pre_last_q;
  logic signed [DATA_W:0] pre_sum_q   [MACS];
  coef_t                  pre_coef_q  [MACS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
      for (int m = 0; m < MACS; m++) begin
        pre_sum_q[m]  <= '0;
        pre_coef_q[m] <= '0;
      end
    end else begin
      pre_valid_q <= read_valid_q && !flush_i;
      pre_first_q <= read_first_q;
      pre_last_q  <= read_last_q;
      for (int m = 0; m < MACS; m++) begin
        pre_sum_q[m] <= {
          (HIGH_W + 1)'(read_a_high_q[m]) + (HIGH_W + 1)'(read_b_high_q[m])
              + (HIGH_W + 1)'(read_low_q[m][LOW_W]),
          read_low_q[m][LOW_W-1:0]
        };
        pre_coef_q[m] <= read_coef_q[m];
      end
    end
  end

  // Multiply-accumulate, four tap pairs per clock into one sum
  logic                         mac_valid;
  logic signed [    47:0]       mac_sum;
  coef_t       [MACS-1:0]       mac_coef;
  logic        [MACS-1:0][24:0] mac_data;

  always_comb begin
    for (int m = 0; m < MACS; m++) begin
      mac_coef[m] = pre_coef_q[m];
      mac_data[m] = pre_sum_q[m];
    end
  end

  mbt_decim_mac #(
      .PRODUCTS  (MACS),
      .INTERLEAVE(1)
  ) u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(pre_valid_q),
      .first_i(pre_first_q),
      .last_i (pre_last_q),
      .coef_i (mac_coef),
      .data_i (mac_data),
      .valid_o(mac_valid),
      .sum_o  (mac_sum)
  );

  // Lane tag, from the last read of a lane to the accumulator output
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

  // Sum register ahead of the rounding
  logic signed [      47:0] total_q;
  logic                     total_valid_q;
  logic        [LANE_W-1:0] total_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q       <= '0;
      total_valid_q <= 1'b0;
      total_lane_q  <= '0;
    end else begin
      total_valid_q <= mac_valid && !flush_i;
      total_lane_q  <= tag_q[TAG_DELAY-1];
      if (mac_valid) begin
        total_q <= mac_sum;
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
      .valid_i(total_valid_q && !flush_i),
      .data_i (total_q),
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
      out_lane_q[0]  <= total_lane_q;
      out_lane_q[1]  <= out_lane_q[0];
      flush_shadow_q <= {flush_shadow_q[0], flush_i};
    end
  end

  always_comb begin
    lane_o.valid = round_valid && !flush_i && !(|flush_shadow_q);
    lane_o.lane  = out_lane_q[1];
    lane_o.data  = round_data;
    sat_o        = round_sat && lane_o.valid;
  end

  // Checks
  `MBT_ASSERT(comp_pass_overrun_a, start |-> (!busy_q || pass_end), clk_i, rst_ni)
  `MBT_ASSERT(comp_read_hazard_a, (complete && busy_q && !start) |-> !offset_q, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(comp_valid_known_a, lane_o.valid, clk_i, rst_ni)

endmodule
