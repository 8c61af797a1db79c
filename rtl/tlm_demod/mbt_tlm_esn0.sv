// M2M4 Es/N0 estimator over blocks of on-time symbols
//
// Every symbol adds |r|^2 and |r|^4 / 2^20 to two exact block sums. At the end
// of a block the shared log2 turns both sums into log2(M4 / M2^2), and a
// 257-entry table with linear interpolation maps that to Es/N0 in dB. Each
// sum reaches the log2 as a 32-bit window that holds its leading one and the
// 16 bits below, and the window's place is added to the integer part.
module mbt_tlm_esn0
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
  import mbt_tlm_esn0_table_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               run_i,
    input  logic               clear_i,
    input  logic        [ 3:0] block_log2_i,
    input  tlm_interp_t        symbol_i,
    output logic               valid_o,
    output logic signed [15:0] esn0_o
);

  `include "mbt_assert.svh"

  localparam int unsigned COUNT_W = 22;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned HALF_W = POWER_W / 2;
  localparam int unsigned ACC_W = 72;
  localparam int unsigned LOG_W = 64;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned SQUARE_SHIFT = 20;
  localparam int unsigned BLOCK_BASE = 6;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned X_W = 24;
  localparam logic signed [15:0] DB_FLOOR = ESN0_DB[ESN0_ENTRIES-1];

  // Block count
  logic               symbol_valid;
  logic [COUNT_W-1:0] count_q;
  logic [        3:0] block_log2_q;
  logic [        3:0] block_log2;
  logic [COUNT_W-1:0] last_count;
  logic               first;
  logic               last;

  assign symbol_valid = symbol_i.valid && symbol_i.on_time && run_i && !clear_i;
  assign first        = count_q == '0;
  assign block_log2   = first ? block_log2_i : block_log2_q;
  assign last_count   = (COUNT_W'(1) << (block_log2 + 4'(BLOCK_BASE))) - COUNT_W'(1);
  assign last         = count_q == last_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      block_log2_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (symbol_valid) begin
      count_q <= last ? '0 : count_q + COUNT_W'(1);
      if (first) begin
        block_log2_q <= block_log2_i;
      end
    end
  end

  // Symbol power
  // I^2 and Q^2 leave their multipliers in carry-save form, one tree folds the
  // four words to two, and the final add is split into two 16-bit halves.
  logic [POWER_W-1:0] re_sum;
  logic [POWER_W-1:0] re_carry;
  logic [POWER_W-1:0] im_sum;
  logic [POWER_W-1:0] im_carry;

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_re_square (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(symbol_valid),
      .a_i     (symbol_i.data.re),
      .b_i     (symbol_i.data.re),
      .sum_o   (re_sum),
      .carry_o (re_carry)
  );

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_im_square (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(symbol_valid),
      .a_i     (symbol_i.data.im),
      .b_i     (symbol_i.data.im),
      .sum_o   (im_sum),
      .carry_o (im_carry)
  );

  logic [POWER_W-1:0] power_sum;
  logic [POWER_W-1:0] power_carry;

  mbt_carry_save_tree #(
      .ROWS (4),
      .WIDTH(POWER_W)
  ) u_power_tree (
      .rows_i ({re_sum, re_carry, im_sum, im_carry}),
      .sum_o  (power_sum),
      .carry_o(power_carry)
  );

  logic [ HALF_W-1:0] low_sum;
  logic               low_carry;
  logic [ HALF_W-1:0] high_sum;
  logic               unused_high_carry;
  logic [       2:0] power_valid_q;
  logic [       2:0] first_q;
  logic [       2:0] last_q;
  logic [ HALF_W-1:0] low_q;
  logic               low_carry_q;
  logic [ HALF_W-1:0] sum_high_q;
  logic [ HALF_W-1:0] carry_high_q;
  logic [POWER_W-1:0] power_q;

  mbt_prefix_add #(
      .WIDTH(HALF_W)
  ) u_low_add (
      .a_i    (power_sum[HALF_W-1:0]),
      .b_i    (power_carry[HALF_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (low_sum),
      .carry_o(low_carry)
  );

  mbt_prefix_add #(
      .WIDTH(HALF_W)
  ) u_high_add (
      .a_i    (sum_high_q),
      .b_i    (carry_high_q),
      .carry_i(low_carry_q),
      .sum_o  (high_sum),
      .carry_o(unused_high_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= '0;
      first_q       <= '0;
      last_q        <= '0;
    end else if (clear_i) begin
      power_valid_q <= '0;
    end else begin
      power_valid_q <= {power_valid_q[1:0], symbol_valid};
      first_q       <= {first_q[1:0], first};
      last_q        <= {last_q[1:0], last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid_q[0]) begin
      low_q        <= low_sum;
      low_carry_q  <= low_carry;
      sum_high_q   <= power_sum[POWER_W-1:HALF_W];
      carry_high_q <= power_carry[POWER_W-1:HALF_W];
    end
    if (power_valid_q[1]) begin
      power_q <= {high_sum, low_q};
    end
  end

  // Block sums
  logic                    power_ready;
  logic signed [ACC_W-1:0] sum2;
  logic signed [ACC_W-1:0] sum4;
  logic signed [ACC_W-1:0] square;
  logic signed [ACC_W-1:0] unused_product;
  logic                    square_done;
  logic                    square_live_q;
  logic                    square_first_q;
  logic                    square_last_q;
  logic                    unused_settled_2;
  logic                    unused_settled_4;

  assign power_ready = power_valid_q[2];

  mbt_wide_acc u_sum2 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (power_ready && first_q[2]),
      .add_i    (power_ready),
      .addend_i (ACC_W'(power_q)),
      .sum_o    (sum2),
      .settled_o(unused_settled_2)
  );

  mbt_scale_mult u_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (power_ready),
      .a_i      ({1'b0, power_q}),
      .b_i      ({1'b0, power_q}),
      .shift_i  (-7'sd20),
      .done_o   (square_done),
      .product_o(unused_product),
      .result_o (square)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_live_q  <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
    end else if (clear_i) begin
      square_live_q <= 1'b0;
    end else if (power_ready) begin
      square_live_q  <= 1'b1;
      square_first_q <= first_q[2];
      square_last_q  <= last_q[2];
    end else if (square_done) begin
      square_live_q <= 1'b0;
    end
  end

  mbt_wide_acc u_sum4 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (square_done && square_live_q && square_first_q),
      .add_i    (square_done && square_live_q),
      .addend_i (square),
      .sum_o    (sum4),
      .settled_o(unused_settled_4)
  );

  // Block end sequence
  // One-hot steps from the last square: two clocks for the sum carries, the
  // windows, the two logs, the exponent sums, the table and the
  // interpolation.
  localparam int unsigned STEPS = 18;
  localparam int unsigned WINDOW2_STEP = 3;
  localparam int unsigned WINDOW4_STEP = 4;
  localparam int unsigned LOG2_IN = 4;
  localparam int unsigned LOG4_IN = 5;
  localparam int unsigned LOG2_OUT = 10;
  localparam int unsigned LOG4_OUT = 11;
  localparam int unsigned X_STEP = 12;
  localparam int unsigned INDEX_STEP = 13;
  localparam int unsigned TABLE_STEP = 14;
  localparam int unsigned DELTA_STEP = 15;
  localparam int unsigned MULT_STEP = 16;
  localparam int unsigned PRODUCT_STEP = 17;
  localparam int unsigned OUTPUT_STEP = 18;

  logic [STEPS-1:0] step_q;
  logic [      3:0] end_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= '0;
      end_log2_q <= '0;
    end else if (clear_i) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], square_done && square_live_q && square_last_q};
      if (square_done && square_live_q && square_last_q) begin
        end_log2_q <= block_log2_q;
      end
    end
  end

  // Windows
  // The window starts 0, 16 or 32 bits up, so that it holds the 16-bit group
  // of the leading one and the group below it.
  logic [   LOG_W-1:0] sum_value;
  logic [WINDOW_W-1:0] window;
  logic [         5:0] window_shift;
  logic [WINDOW_W-1:0] window_q;
  logic [         5:0] shift2_q;
  logic [         5:0] shift4_q;

  logic unused_sum_bits;
  assign unused_sum_bits = ^{sum2[ACC_W-1:LOG_W], sum4[ACC_W-1:LOG_W]};

  assign sum_value = step_q[WINDOW2_STEP-1] ? LOG_W'(sum2) : LOG_W'(sum4);

  always_comb begin
    if (sum_value[LOG_W-1-:GROUP_W] != '0) begin
      window       = sum_value[LOG_W-1-:WINDOW_W];
      window_shift = 6'(2 * GROUP_W);
    end else if (sum_value[LOG_W-GROUP_W-1-:GROUP_W] != '0) begin
      window       = sum_value[LOG_W-GROUP_W-1-:WINDOW_W];
      window_shift = 6'(GROUP_W);
    end else begin
      window       = sum_value[WINDOW_W-1:0];
      window_shift = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[WINDOW2_STEP-1] || step_q[WINDOW4_STEP-1]) begin
      window_q <= window;
    end
    if (step_q[WINDOW2_STEP-1]) begin
      shift2_q <= window_shift;
    end
    if (step_q[WINDOW4_STEP-1]) begin
      shift4_q <= window_shift;
    end
  end

  // Logs
  logic              log_valid;
  logic              log_valid_out;
  logic [       5:0] log_int;
  logic [FRAC_W-1:0] log_frac;
  logic              log_zero;
  logic [   X_W-1:0] log2_q;
  logic [   X_W-1:0] log4_q;
  logic              zero_q;

  assign log_valid = step_q[LOG2_IN-1] || step_q[LOG4_IN-1];

  mbt_log2 #(
      .IN_W(WINDOW_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(log_valid),
      .value_i(window_q),
      .valid_o(log_valid_out),
      .int_o  (log_int),
      .frac_o (log_frac),
      .zero_o (log_zero)
  );

  // x = L4 + 20 + log2(N) - 2 L2 in Q7.16
  logic [X_W-1:0] offset_q;
  logic [X_W-1:0] offset_sum;
  logic [X_W-1:0] x_sum;
  logic [X_W-1:0] x_q;
  logic           unused_carry_0;
  logic           unused_carry_1;

  mbt_prefix_add #(
      .WIDTH(X_W)
  ) u_offset_add (
      .a_i    (X_W'(SQUARE_SHIFT + BLOCK_BASE + end_log2_q) << FRAC_W),
      .b_i    (~(log2_q << 1)),
      .carry_i(1'b1),
      .sum_o  (offset_sum),
      .carry_o(unused_carry_0)
  );

  mbt_prefix_add #(
      .WIDTH(X_W)
  ) u_x_add (
      .a_i    (offset_q),
      .b_i    (log4_q),
      .carry_i(1'b0),
      .sum_o  (x_sum),
      .carry_o(unused_carry_1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log2_q   <= '0;
      log4_q   <= '0;
      zero_q   <= 1'b0;
      offset_q <= '0;
      x_q      <= '0;
    end else begin
      if (step_q[LOG2_OUT-1]) begin
        log2_q <= X_W'({log_int + shift2_q, log_frac});
        zero_q <= log_zero;
      end
      if (step_q[LOG4_OUT-1]) begin
        log4_q   <= X_W'({log_int + shift4_q, log_frac});
        zero_q   <= zero_q || log_zero;
        offset_q <= offset_sum;
      end
      if (step_q[X_STEP-1]) begin
        x_q <= x_sum;
      end
    end
  end

  // Table and interpolation
  // An x of 1 or more reads the last entry, G[256], with a zero fraction.
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned TABLE_INDEX_W = INDEX_W + 1;
  localparam int unsigned PRODUCT_W = 25;
  localparam int unsigned KEEP_W = 21;
  localparam logic [INDEX_W-1:0] INDEX_LAST = '1;

  logic [ INDEX_W-1:0] index_q;
  logic                top_q;
  logic [         7:0] fraction_q;
  logic                floor_q;
  logic signed [15:0] base;
  logic signed [15:0] upper;
  logic signed [15:0] base_q;
  logic signed [15:0] upper_q;
  logic signed [16:0] delta_q;
  logic [ PRODUCT_W-1:0] product_sum;
  logic [ PRODUCT_W-1:0] product_carry;
  logic [    KEEP_W-1:0] product;
  logic [    KEEP_W-1:0] product_q;
  logic                  unused_carry_2;

  assign base  = top_q ? DB_FLOOR : ESN0_DB[TABLE_INDEX_W'(index_q)];
  assign upper = (top_q || index_q == INDEX_LAST) ? DB_FLOOR
      : ESN0_DB[TABLE_INDEX_W'(index_q + INDEX_W'(1))];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q    <= '0;
      top_q      <= 1'b0;
      fraction_q <= '0;
      floor_q    <= 1'b0;
      base_q     <= '0;
      upper_q    <= '0;
      delta_q    <= '0;
      product_q  <= '0;
    end else begin
      if (step_q[INDEX_STEP-1]) begin
        floor_q <= zero_q;
        top_q   <= 1'b0;
        if (x_q[X_W-1]) begin
          index_q    <= '0;
          fraction_q <= '0;
        end else if (|x_q[X_W-2:FRAC_W]) begin
          index_q    <= '0;
          top_q      <= 1'b1;
          fraction_q <= '0;
        end else begin
          index_q    <= x_q[15:8];
          fraction_q <= x_q[7:0];
        end
      end
      if (step_q[TABLE_STEP-1]) begin
        base_q  <= base;
        upper_q <= upper;
      end
      if (step_q[DELTA_STEP-1]) begin
        delta_q <= 17'(upper_q) - 17'(base_q);
      end
      if (step_q[PRODUCT_STEP-1]) begin
        product_q <= product;
      end
    end
  end

  mbt_carry_save_mult #(
      .A_W     (17),
      .B_W     (8),
      .B_SIGNED(1'b0)
  ) u_slope (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(step_q[MULT_STEP-1]),
      .a_i     (delta_q),
      .b_i     (fraction_q),
      .sum_o   (product_sum),
      .carry_o (product_carry)
  );

  // The product stays within 2^20 in magnitude, so 21 bits of the add are
  // enough and the top bits of the carry-save pair are dropped
  mbt_prefix_add #(
      .WIDTH(KEEP_W)
  ) u_product_add (
      .a_i    (product_sum[KEEP_W-1:0]),
      .b_i    (product_carry[KEEP_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (product),
      .carry_o(unused_carry_2)
  );

  logic unused_product_bits;
  assign unused_product_bits = ^{product_sum[PRODUCT_W-1:KEEP_W],
                                 product_carry[PRODUCT_W-1:KEEP_W], log_valid_out};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      esn0_o  <= '0;
    end else begin
      valid_o <= step_q[OUTPUT_STEP-1];
      if (step_q[OUTPUT_STEP-1]) begin
        esn0_o <= floor_q ? DB_FLOOR : base_q + 16'($signed(product_q) >>> 8);
      end
    end
  end

  `MBT_ASSERT_KNOWN(valid_known_a, valid_o, clk_i, rst_ni)
  `MBT_ASSERT(log_outputs_on_time_a, (step_q[LOG2_OUT-1] || step_q[LOG4_OUT-1]) |-> log_valid_out,
              clk_i, rst_ni)
  `MBT_ASSERT(square_idle_at_symbol_a, power_ready |-> !square_live_q || square_done, clk_i,
              rst_ni)
  `MBT_ASSERT(block_end_idle_a, symbol_valid |-> step_q == '0, clk_i, rst_ni)
  `MBT_COVER(estimate_c, valid_o, clk_i, rst_ni)

endmodule
