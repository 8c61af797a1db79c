// On-the-fly peak search over the bins of the last accumulation pass. A
// shift register keeps the latest bins, a carry-save tree and a two-chunk add
// form the 2M+1 window sum, and the best eligible window is kept with its bin
// values. The in-band power is summed in the same pass, so nothing reads the
// power RAM afterwards.
module mbt_peak_search #(
    localparam int unsigned BIN_W = 10,
    localparam int unsigned POWER_W = 36,
    localparam int unsigned WINDOW_W = 40,
    localparam int unsigned INBAND_W = 48,
    localparam int unsigned EXCL_W = 22,
    parameter int unsigned EXCL_ENTRIES = 5,
    localparam int unsigned TAPS = 7
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           abort_i,
    input  logic                           start_i,
    input  logic        [             1:0] window_half_i,
    input  logic        [       BIN_W-1:0] inband_lo_i,
    input  logic        [       BIN_W-1:0] inband_hi_i,
    input  logic        [EXCL_ENTRIES-1:0] excl_valid_i,
    input  logic signed [      EXCL_W-1:0] excl_lo_i     [EXCL_ENTRIES],
    input  logic signed [      EXCL_W-1:0] excl_hi_i     [EXCL_ENTRIES],
    input  logic                           bin_valid_i,
    input  logic        [       BIN_W-1:0] bin_i,
    input  logic        [     POWER_W-1:0] power_i,
    output logic                           done_o,
    output logic                           found_o,
    output logic        [       BIN_W-1:0] peak_bin_o,
    output logic        [    WINDOW_W-1:0] window_power_o,
    output logic        [    INBAND_W-1:0] inband_power_o,
    output logic        [     POWER_W-1:0] neighbours_o  [        TAPS]
);

  `include "mbt_assert.svh"

  localparam int unsigned DEPTH = TAPS + 1;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_W = WINDOW_W - LOW_W;
  localparam int unsigned IN_LOW_W = 24;
  localparam int unsigned IN_HIGH_W = INBAND_W - IN_LOW_W;
  localparam logic [BIN_W-1:0] LAST_BIN = '1;

  function automatic logic [2*WINDOW_W-1:0] csa(
      input logic [WINDOW_W-1:0] a, input logic [WINDOW_W-1:0] b, input logic [WINDOW_W-1:0] c);
    csa = {a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  // ---------------------------------------------------------------------------
  // Bin window
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] window_q [DEPTH];
  logic               arrive_q;
  logic [  BIN_W-1:0] bin_q;
  logic               flush_q;
  logic               last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '{default: '0};
      arrive_q <= 1'b0;
      bin_q    <= '0;
      flush_q  <= 1'b0;
      last_q   <= 1'b0;
    end else begin
      arrive_q <= bin_valid_i && !abort_i;
      last_q   <= bin_valid_i && (bin_i == LAST_BIN) && !abort_i;
      flush_q  <= last_q && !abort_i;
      if (bin_valid_i) begin
        bin_q <= bin_i;
      end
      if (start_i) begin
        window_q <= '{default: '0};
      end else if (bin_valid_i || flush_q) begin
        window_q[0] <= bin_valid_i ? power_i : '0;
        for (int unsigned k = 1; k < DEPTH; k++) begin
          window_q[k] <= window_q[k-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum and eligibility (stages A to C)
  // ---------------------------------------------------------------------------
  logic        [  WINDOW_W-1:0] term        [TAPS];
  logic        [2*WINDOW_W-1:0] level_one_a;
  logic        [2*WINDOW_W-1:0] level_one_b;
  logic        [2*WINDOW_W-1:0] level_two;
  logic        [2*WINDOW_W-1:0] level_three;
  logic        [2*WINDOW_W-1:0] level_four;
  logic        [           3:0] span;
  logic signed [    EXCL_W-1:0] centre;
  logic                         in_range;
  logic                         excluded;

  assign span = {1'b0, window_half_i, 1'b0};

  always_comb begin
    for (int unsigned k = 0; k < TAPS; k++) begin
      term[k] = (4'(k) <= span) ? WINDOW_W'(window_q[k]) : '0;
    end
    level_one_a = csa(term[0], term[1], term[2]);
    level_one_b = csa(term[3], term[4], term[5]);
    level_two = csa(
      level_one_a[2*WINDOW_W-1:WINDOW_W],
      level_one_a[WINDOW_W-1:0],
      level_one_b[2*WINDOW_W-1:WINDOW_W]
    );
    level_three =
        csa(level_two[2*WINDOW_W-1:WINDOW_W], level_two[WINDOW_W-1:0], level_one_b[WINDOW_W-1:0]);
    level_four = csa(level_three[2*WINDOW_W-1:WINDOW_W], level_three[WINDOW_W-1:0], term[6]);

    centre = EXCL_W'(bin_q) - EXCL_W'(window_half_i);
    in_range = ({2'b00, bin_q} >= {2'b00, inband_lo_i} + 12'(span)) && (bin_q <= inband_hi_i);
    excluded = 1'b0;
    for (int unsigned e = 0; e < EXCL_ENTRIES; e++) begin
      if (excl_valid_i[e] && centre >= excl_lo_i[e] && centre <= excl_hi_i[e]) begin
        excluded = 1'b1;
      end
    end
  end

  logic [WINDOW_W-1:0] sum_a_q;
  logic [WINDOW_W-1:0] carry_a_q;
  logic                valid_a_q;
  logic                eligible_a_q;
  logic [   BIN_W-1:0] centre_a_q;
  logic [   LOW_W-1:0] low_b_q;
  logic                low_carry_b_q;
  logic [  HIGH_W-1:0] high_sum_b_q;
  logic [  HIGH_W-1:0] high_carry_b_q;
  logic                valid_b_q;
  logic                eligible_b_q;
  logic [   BIN_W-1:0] centre_b_q;
  logic [WINDOW_W-1:0] window_c_q;
  logic                valid_c_q;
  logic                eligible_c_q;
  logic [   BIN_W-1:0] centre_c_q;
  logic                last_a_q;
  logic                last_b_q;
  logic                last_c_q;

  logic [     LOW_W:0] low_sum;
  assign low_sum = {1'b0, sum_a_q[LOW_W-1:0]} + {1'b0, carry_a_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_a_q        <= '0;
      carry_a_q      <= '0;
      valid_a_q      <= 1'b0;
      eligible_a_q   <= 1'b0;
      centre_a_q     <= '0;
      low_b_q        <= '0;
      low_carry_b_q  <= 1'b0;
      high_sum_b_q   <= '0;
      high_carry_b_q <= '0;
      valid_b_q      <= 1'b0;
      eligible_b_q   <= 1'b0;
      centre_b_q     <= '0;
      window_c_q     <= '0;
      valid_c_q      <= 1'b0;
      eligible_c_q   <= 1'b0;
      centre_c_q     <= '0;
      last_a_q       <= 1'b0;
      last_b_q       <= 1'b0;
      last_c_q       <= 1'b0;
    end else begin
      valid_a_q <= arrive_q && !abort_i;
      last_a_q  <= last_q && !abort_i;
      if (arrive_q) begin
        sum_a_q      <= level_four[2*WINDOW_W-1:WINDOW_W];
        carry_a_q    <= level_four[WINDOW_W-1:0];
        eligible_a_q <= in_range && !excluded;
        centre_a_q   <= BIN_W'(centre);
      end

      valid_b_q <= valid_a_q && !abort_i;
      last_b_q  <= last_a_q && !abort_i;
      if (valid_a_q) begin
        low_b_q        <= low_sum[LOW_W-1:0];
        low_carry_b_q  <= low_sum[LOW_W];
        high_sum_b_q   <= sum_a_q[WINDOW_W-1:LOW_W];
        high_carry_b_q <= carry_a_q[WINDOW_W-1:LOW_W];
        eligible_b_q   <= eligible_a_q;
        centre_b_q     <= centre_a_q;
      end

      valid_c_q <= valid_b_q && !abort_i;
      last_c_q  <= last_b_q && !abort_i;
      if (valid_b_q) begin
        window_c_q   <= {high_sum_b_q + high_carry_b_q + HIGH_W'(low_carry_b_q), low_b_q};
        eligible_c_q <= eligible_b_q;
        centre_c_q   <= centre_b_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best window (stage D), compared in two chunks
  // ---------------------------------------------------------------------------
  logic                found_q;
  logic [   BIN_W-1:0] peak_bin_q;
  logic [WINDOW_W-1:0] best_q;
  logic [ POWER_W-1:0] best_taps_q[TAPS];
  logic                done_q;

  logic                greater;
  assign greater = (window_c_q[WINDOW_W-1:LOW_W] > best_q[WINDOW_W-1:LOW_W]) ||
                   ((window_c_q[WINDOW_W-1:LOW_W] == best_q[WINDOW_W-1:LOW_W]) &&
                    (window_c_q[LOW_W-1:0] > best_q[LOW_W-1:0]));

  // The window register has moved on by one bin when stage D runs, so the
  // window of centre c sits at taps 1 to 2M+1 and S(c+i) at tap 1+M-i.
  logic [POWER_W-1:0] capture[TAPS];
  always_comb begin
    capture = '{default: '0};
    for (int m = 0; m <= 3; m++) begin
      if (int'(window_half_i) == m) begin
        for (int i = -m; i <= m; i++) begin
          capture[i+3] = window_q[1+m-i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q     <= 1'b0;
      peak_bin_q  <= '0;
      best_q      <= '0;
      best_taps_q <= '{default: '0};
      done_q      <= 1'b0;
    end else begin
      done_q <= last_c_q && !abort_i;
      if (start_i) begin
        found_q <= 1'b0;
        best_q  <= '0;
      end else if (valid_c_q && eligible_c_q && (greater || !found_q)) begin
        found_q     <= 1'b1;
        peak_bin_q  <= centre_c_q;
        best_q      <= window_c_q;
        best_taps_q <= capture;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // In-band power, one chunk per clock
  // ---------------------------------------------------------------------------
  logic [ IN_LOW_W-1:0] inband_low_q;
  logic [IN_HIGH_W-1:0] inband_high_q;
  logic                 inband_carry_q;
  logic                 inband_high_go_q;
  logic [   IN_LOW_W:0] inband_low_sum;
  logic                 inband_bin;

  assign inband_bin     = (bin_q >= inband_lo_i) && (bin_q <= inband_hi_i);
  assign inband_low_sum = {1'b0, inband_low_q} + {1'b0, window_q[0][IN_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inband_low_q     <= '0;
      inband_high_q    <= '0;
      inband_carry_q   <= 1'b0;
      inband_high_go_q <= 1'b0;
    end else begin
      inband_high_go_q <= 1'b0;
      if (start_i) begin
        inband_low_q   <= '0;
        inband_high_q  <= '0;
        inband_carry_q <= 1'b0;
      end else begin
        if (arrive_q && inband_bin) begin
          inband_low_q     <= inband_low_sum[IN_LOW_W-1:0];
          inband_carry_q   <= inband_low_sum[IN_LOW_W];
          inband_high_go_q <= 1'b1;
        end
        if (inband_high_go_q) begin
          inband_high_q <= inband_high_q + IN_HIGH_W'(window_q[0][POWER_W-1:IN_LOW_W])
                           + IN_HIGH_W'(inband_carry_q);
        end
      end
    end
  end

  assign done_o         = done_q;
  assign found_o        = found_q;
  assign peak_bin_o     = peak_bin_q;
  assign window_power_o = best_q;
  assign inband_power_o = {inband_high_q, inband_low_q};
  assign neighbours_o   = best_taps_q;

  `MBT_ASSERT(bin_cadence_a, bin_valid_i |=> !bin_valid_i, clk_i, rst_ni)
  `MBT_ASSERT(flush_between_bins_a, flush_q |-> !bin_valid_i, clk_i, rst_ni)
  `MBT_ASSERT(bins_in_order_a, bin_valid_i && bin_i != '0 |-> bin_i == bin_q + 1'b1, clk_i, rst_ni)

endmodule
