// Band-edge frequency detector
//
// On every fourth input sample the two real tap sets are applied to both
// components of the last 33 samples, giving A = sum(be_re x) and
// B = sum(be_im x). The upper filter output is A + jB and the lower one A - jB,
// so their power difference is 4 (A_im B_re - A_re B_im), and only that product
// difference is formed. It is summed over a block and scaled into 24 bits.
module mbt_tlm_band_edge
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  tlm_filter_cfg_t cfg_i,
    input  logic            clear_i,
    input  tlm_sample_t     sample_i,
    output tlm_be_error_t   error_o
);

  `include "mbt_assert.svh"

  localparam int unsigned RAM_DEPTH = 64;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = 2 * TLM_W;
  localparam int unsigned TAP_W = $clog2(BE_TAPS);
  localparam int unsigned FILL_W = $clog2(BE_TAPS + 1);
  localparam int unsigned SUMS = 4;
  localparam int unsigned PHASES = SUMS + 2;
  localparam int unsigned TAP_PHASE_W = $clog2(PHASES);
  localparam int unsigned MAC_DATA_W = 25;
  localparam int unsigned DIFF_W = 2 * TLM_W;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned ACC_W = 2 * CHUNK_W;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned SPACING = 76;

  // Input count and trigger
  logic [  ADDR_W-1:0] newest_q;
  logic [  FILL_W-1:0] fill_q;
  logic [         1:0] decim_q;
  logic [  ADDR_W-1:0] write_addr;
  logic                trigger;

  assign write_addr = newest_q + ADDR_W'(1);
  assign trigger    = sample_i.valid && decim_q == 2'd3 && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q <= '0;
      fill_q   <= '0;
      decim_q  <= '0;
    end else begin
      if (sample_i.valid) begin
        newest_q <= write_addr;
      end
      if (clear_i) begin
        fill_q  <= FILL_W'(sample_i.valid);
        decim_q <= 2'(sample_i.valid);
      end else if (sample_i.valid) begin
        decim_q <= decim_q + 2'd1;
        if (fill_q != FILL_W'(BE_TAPS)) begin
          fill_q <= fill_q + FILL_W'(1);
        end
      end
    end
  end

  // Tap sequencer
  // Each tap takes a read, a clock for the data and four products. A write
  // takes the RAM port first and the read waits a clock.
  logic                busy_q;
  logic [   TAP_W-1:0] tap_q;
  logic [ TAP_PHASE_W-1:0] phase_q;
  logic [  ADDR_W-1:0] base_q;
  logic [  FILL_W-1:0] base_fill_q;
  logic                read_stall;

  assign read_stall = phase_q == '0 && sample_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      tap_q       <= '0;
      phase_q     <= '0;
      base_q      <= '0;
      base_fill_q <= '0;
    end else if (trigger) begin
      busy_q      <= 1'b1;
      tap_q       <= '0;
      phase_q     <= '0;
      base_q      <= write_addr;
      base_fill_q <= (fill_q == FILL_W'(BE_TAPS)) ? fill_q : fill_q + FILL_W'(1);
    end else if (clear_i) begin
      busy_q <= 1'b0;
    end else if (busy_q && !read_stall) begin
      if (phase_q == TAP_PHASE_W'(PHASES - 1)) begin
        phase_q <= '0;
        tap_q   <= tap_q + TAP_W'(1);
        if (tap_q == TAP_W'(BE_TAPS - 1)) begin
          busy_q <= 1'b0;
        end
      end else begin
        phase_q <= phase_q + TAP_PHASE_W'(1);
      end
    end
  end

  // History RAM
  logic [WORD_W-1:0] read_word;
  logic              read_now;

  assign read_now = busy_q && phase_q == '0 && !sample_i.valid;

  mbt_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_history (
      .clk_i  (clk_i),
      .ce_i   (sample_i.valid || read_now),
      .we_i   (sample_i.valid),
      .addr_i (sample_i.valid ? write_addr : base_q - ADDR_W'(tap_q)),
      .wdata_i({sample_i.data.re, sample_i.data.im}),
      .rdata_o(read_word)
  );

  tlm_cplx_t word;
  tlm_cplx_t word_q;

  assign word = (FILL_W'(tap_q) >= base_fill_q) ? '0 : tlm_cplx_t'(read_word);

  always_ff @(posedge clk_i) begin
    if (busy_q && phase_q == TAP_PHASE_W'(1)) begin
      word_q <= word;
    end
  end

  // Products: be_re x_re, be_re x_im, be_im x_re, be_im x_im
  // Phases 2 to 5 of a tap feed the MAC. Its operands are registered one
  // phase ahead, so the tap mux and the data select stay out of the product
  // clock. The tap tables are padded to a power of two with zeros.
  logic [2**TAP_W-1:0][COEF_W-1:0] be_re_table;
  logic [2**TAP_W-1:0][COEF_W-1:0] be_im_table;
  logic                            operand_valid_q;
  logic [      MAC_DATA_W-1:0]     operand_q;
  coef_t                           coef_q;
  logic                            tap_first_q;
  logic                            tap_last_q;
  logic                            mac_valid;
  logic signed [            47:0]  mac_sum;

  assign be_re_table = (2 ** TAP_W * COEF_W)'(cfg_i.be_re);
  assign be_im_table = (2 ** TAP_W * COEF_W)'(cfg_i.be_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= busy_q && phase_q >= TAP_PHASE_W'(1)
          && phase_q <= TAP_PHASE_W'(PHASES - 2) && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tap_first_q <= tap_q == '0;
    tap_last_q  <= tap_q == TAP_W'(BE_TAPS - 1);
    unique case (phase_q)
      TAP_PHASE_W'(1): begin
        operand_q <= MAC_DATA_W'(word.re);
        coef_q    <= coef_t'(be_re_table[tap_q]);
      end
      TAP_PHASE_W'(2): begin
        operand_q <= MAC_DATA_W'(word_q.im);
      end
      TAP_PHASE_W'(3): begin
        operand_q <= MAC_DATA_W'(word_q.re);
        coef_q    <= coef_t'(be_im_table[tap_q]);
      end
      TAP_PHASE_W'(4): begin
        operand_q <= MAC_DATA_W'(word_q.im);
      end
      default: ;
    endcase
  end

  mbt_decim_mac #(
      .PRODUCTS  (1),
      .INTERLEAVE(SUMS)
  ) u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear_i),
      .valid_i(operand_valid_q),
      .first_i(tap_first_q),
      .last_i (tap_last_q),
      .coef_i (coef_q),
      .data_i (operand_q),
      .valid_o(mac_valid),
      .sum_o  (mac_sum)
  );

  // Filter outputs to 16 bits
  logic      round_valid;
  tlm_data_t round_data;
  logic      unused_round_sat;

  mbt_round_sat #(
      .IN_W (48),
      .OUT_W(TLM_W),
      .SHIFT(17)
  ) u_round (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mac_valid && !clear_i),
      .data_i (mac_sum),
      .valid_o(round_valid),
      .data_o (round_data),
      .sat_o  (unused_round_sat)
  );

  logic      [1:0] gathered_q;
  tlm_data_t       a_re_q;
  tlm_data_t       a_im_q;
  tlm_data_t       b_re_q;
  logic            filters_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gathered_q     <= '0;
      filters_done_q <= 1'b0;
    end else begin
      filters_done_q <= 1'b0;
      if (clear_i) begin
        gathered_q <= '0;
      end else if (round_valid) begin
        gathered_q     <= gathered_q + 2'd1;
        filters_done_q <= gathered_q == 2'd3;
      end
    end
  end

  tlm_data_t b_im_q;

  always_ff @(posedge clk_i) begin
    if (round_valid) begin
      case (gathered_q)
        2'd0:    a_re_q <= round_data;
        2'd1:    a_im_q <= round_data;
        2'd2:    b_re_q <= round_data;
        default: b_im_q <= round_data;
      endcase
    end
  end

  // Power difference d = A_im B_re - A_re B_im
  localparam int unsigned PRODUCT_W = 2 * TLM_W;

  logic [PRODUCT_W-1:0] cross_sum[2];
  logic [PRODUCT_W-1:0] cross_carry[2];
  logic                 cross_valid_q;

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_cross_plus (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(filters_done_q),
      .a_i     (a_im_q),
      .b_i     (b_re_q),
      .sum_o   (cross_sum[0]),
      .carry_o (cross_carry[0])
  );

  mbt_carry_save_mult #(
      .A_W(TLM_W),
      .B_W(TLM_W)
  ) u_cross_minus (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(filters_done_q),
      .a_i     (a_re_q),
      .b_i     (b_im_q),
      .sum_o   (cross_sum[1]),
      .carry_o (cross_carry[1])
  );

  // The minus product enters inverted, and its two missing ones come in as
  // a constant row. The difference stays below 2^31 in magnitude, so it is
  // exact modulo 2^32.
  logic [4:0][DIFF_W-1:0] diff_rows;
  logic [    DIFF_W-1:0]  diff_sum;
  logic [    DIFF_W-1:0]  diff_carry;
  logic [    DIFF_W-1:0]  diff_sum_q;
  logic [    DIFF_W-1:0]  diff_carry_q;
  logic                   diff_valid_q;

  assign diff_rows[0] = cross_sum[0];
  assign diff_rows[1] = cross_carry[0];
  assign diff_rows[2] = ~cross_sum[1];
  assign diff_rows[3] = ~cross_carry[1];
  assign diff_rows[4] = DIFF_W'(2);

  mbt_carry_save_tree #(
      .ROWS (5),
      .WIDTH(DIFF_W)
  ) u_diff_tree (
      .rows_i (diff_rows),
      .sum_o  (diff_sum),
      .carry_o(diff_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_valid_q <= 1'b0;
      diff_valid_q  <= 1'b0;
    end else begin
      cross_valid_q <= filters_done_q && !clear_i;
      diff_valid_q  <= cross_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cross_valid_q) begin
      diff_sum_q   <= diff_sum;
      diff_carry_q <= diff_carry;
    end
  end

  // Block sum, two 24-bit chunks
  // The lower chunk takes d in the clock after the difference. The top bits
  // of d are added a clock later with the registered carry (the difference
  // words hold until the next output), and the upper chunk then takes them in
  // two 12-bit halves, so the block sum is complete four clocks later. The
  // lower add reads a registered base that is already zero for the first d of
  // a block, which keeps the block start off its critical add.
  localparam int unsigned TOP_W = DIFF_W - CHUNK_W;
  localparam int unsigned HALF_W = CHUNK_W / 2;

  logic [ CHUNK_W-1:0] diff_low;
  logic                diff_low_carry;
  logic                diff_low_carry_q;
  logic [   TOP_W-1:0] diff_top;
  logic                unused_diff_top_carry;
  logic [ CHUNK_W-1:0] acc_low_q;
  logic [ CHUNK_W-1:0] acc_base_q;
  logic [ CHUNK_W-1:0] acc_high_q;
  logic [ CHUNK_W-1:0] acc_low_next;
  logic                acc_low_carry;
  logic                acc_low_carry_q;
  logic [ CHUNK_W-1:0] diff_high_q;
  logic [         3:0] sum_stage_q;
  logic                block_last_q;
  logic                block_last_low_q;
  logic                restart_q;
  logic                acc_middle_carry_q;
  logic [ BLOCK_W-1:0] block_count_q;
  logic [ BLOCK_W-1:0] block_end;

  assign block_end = BLOCK_W'((BLOCK_W + 1)'(1) << cfg_i.be_block_log2) - BLOCK_W'(1);

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_diff_add (
      .a_i    (diff_sum_q[CHUNK_W-1:0]),
      .b_i    (diff_carry_q[CHUNK_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (diff_low),
      .carry_o(diff_low_carry)
  );

  mbt_prefix_add #(
      .WIDTH(TOP_W)
  ) u_diff_top_add (
      .a_i    (diff_sum_q[DIFF_W-1:CHUNK_W]),
      .b_i    (diff_carry_q[DIFF_W-1:CHUNK_W]),
      .carry_i(diff_low_carry_q),
      .sum_o  (diff_top),
      .carry_o(unused_diff_top_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_acc_low_add (
      .a_i    (acc_base_q),
      .b_i    (diff_low),
      .carry_i(1'b0),
      .sum_o  (acc_low_next),
      .carry_o(acc_low_carry)
  );

  // The restart of the upper half is kept from the lower half's clock,
  // because block_last_q moves on in that clock
  logic [HALF_W-1:0] acc_middle_next;
  logic              acc_middle_carry;
  logic [HALF_W-1:0] acc_top_next;
  logic              unused_acc_top_carry;

  mbt_prefix_add #(
      .WIDTH(HALF_W)
  ) u_acc_middle_add (
      .a_i    (block_last_q ? '0 : acc_high_q[HALF_W-1:0]),
      .b_i    (diff_high_q[HALF_W-1:0]),
      .carry_i(acc_low_carry_q),
      .sum_o  (acc_middle_next),
      .carry_o(acc_middle_carry)
  );

  mbt_prefix_add #(
      .WIDTH(HALF_W)
  ) u_acc_top_add (
      .a_i    (restart_q ? '0 : acc_high_q[CHUNK_W-1:HALF_W]),
      .b_i    (diff_high_q[CHUNK_W-1:HALF_W]),
      .carry_i(acc_middle_carry_q),
      .sum_o  (acc_top_next),
      .carry_o(unused_acc_top_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_stage_q        <= '0;
      acc_base_q         <= '0;
      block_last_q       <= 1'b0;
      block_last_low_q   <= 1'b0;
      restart_q          <= 1'b0;
      block_count_q      <= '0;
      acc_low_q          <= '0;
      acc_high_q         <= '0;
      acc_low_carry_q    <= 1'b0;
      acc_middle_carry_q <= 1'b0;
      diff_low_carry_q   <= 1'b0;
      diff_high_q        <= '0;
    end else if (clear_i) begin
      // A clear sets block_last_q, so that the upper chunk restarts with the
      // first output after it instead of carrying the upper half of an
      // aborted block sum.
      sum_stage_q   <= '0;
      acc_base_q    <= '0;
      block_last_q  <= 1'b1;
      block_count_q <= '0;
    end else begin
      sum_stage_q <= {sum_stage_q[2:0], diff_valid_q};
      if (diff_valid_q) begin
        acc_low_q        <= acc_low_next;
        acc_low_carry_q  <= acc_low_carry;
        diff_low_carry_q <= diff_low_carry;
        acc_base_q       <= (block_count_q == block_end) ? '0 : acc_low_next;
        block_last_low_q <= block_count_q == block_end;
        block_count_q    <= (block_count_q == block_end) ? '0 : block_count_q + BLOCK_W'(1);
      end
      if (sum_stage_q[0]) begin
        diff_high_q <= CHUNK_W'($signed(diff_top));
      end
      if (sum_stage_q[1]) begin
        acc_high_q[HALF_W-1:0] <= acc_middle_next;
        acc_middle_carry_q     <= acc_middle_carry;
        restart_q              <= block_last_q;
        block_last_q           <= block_last_low_q;
      end
      if (sum_stage_q[2]) begin
        acc_high_q[CHUNK_W-1:HALF_W] <= acc_top_next;
      end
    end
  end

  // Error: D >>> (c + 8) rounded to nearest, limited to 24 bits
  // The bit below the shift is the rounding carry. It is added to the shifted
  // sum in the output clock, so the shift clock keeps its depth.
  localparam logic signed [23:0] ERROR_MAX = 24'sh7fffff;
  localparam logic signed [23:0] ERROR_MIN = -24'sh800000;

  logic signed [ACC_W-1:0] acc_total;
  logic signed [ACC_W-1:0] shifted_q;
  logic                    round_q;
  logic                    shift_valid_q;
  logic                    in_range;
  logic        [     23:0] rounded;
  logic                    rounded_over;
  logic                    unused_round_carry;

  assign acc_total = {acc_high_q, acc_low_q};
  assign in_range  = (&shifted_q[ACC_W-1:23]) || !(|shifted_q[ACC_W-1:23]);

  mbt_prefix_add #(
      .WIDTH(24)
  ) u_round_add (
      .a_i    (shifted_q[23:0]),
      .b_i    ('0),
      .carry_i(round_q),
      .sum_o  (rounded),
      .carry_o(unused_round_carry)
  );

  // Only the largest value in range overflows when rounded up
  assign rounded_over = rounded[23] && !shifted_q[23];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
      shifted_q     <= '0;
      round_q       <= 1'b0;
      error_o       <= '0;
    end else begin
      shift_valid_q <= sum_stage_q[3] && block_last_q && !clear_i;
      if (sum_stage_q[3] && block_last_q) begin
        shifted_q <= acc_total >>> (6'(cfg_i.be_block_log2) + 6'd8);
        round_q   <= acc_total[6'(cfg_i.be_block_log2)+6'd7];
      end
      error_o.valid <= shift_valid_q && !clear_i;
      if (shift_valid_q) begin
        if (!in_range) begin
          error_o.error <= shifted_q[ACC_W-1] ? ERROR_MIN : ERROR_MAX;
        end else if (rounded_over) begin
          error_o.error <= ERROR_MAX;
        end else begin
          error_o.error <= rounded;
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^cfg_i.mf_coef;

  // Checks
`ifndef SYNTHESIS
  int unsigned since_input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_input_q <= SPACING;
    end else if (sample_i.valid) begin
      since_input_q <= 1;
    end else if (since_input_q < SPACING) begin
      since_input_q <= since_input_q + 1;
    end
  end

  `MBT_ASSERT(be_spacing_a, sample_i.valid |-> since_input_q >= SPACING, clk_i, rst_ni)
`endif
  `MBT_ASSERT(be_idle_at_trigger_a, trigger |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(be_no_overlap_a, diff_valid_q |-> sum_stage_q == '0, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(be_valid_known_a, error_o.valid, clk_i, rst_ni)

endmodule
