// Root-raised-cosine matched filter on one time-shared MAC
//
// The history of complex samples sits in a one-port RAM. Each input sample is
// written and then the pairs x[n-k] and x[n-64+k] are read for k = 0 to 32,
// added per component and multiplied by h[k], I and Q in turn through one
// multiply-accumulate unit with two interleaved sums. Samples older than the
// last clear read as zero.
module mbt_tlm_mf
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [MF_UNIQUE-1:0][COEF_W-1:0] coef_i,
    input  logic                             clear_i,
    input  tlm_sample_t                      sample_i,
    output tlm_sample_t                      sample_o,
    output logic                             sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = 2 * TLM_W;
  localparam int unsigned READS = 2 * MF_UNIQUE;
  localparam int unsigned READ_W = $clog2(READS + 1);
  localparam int unsigned TAP_W = $clog2(MF_UNIQUE);
  localparam int unsigned FILL_W = $clog2(MF_TAPS + 1);
  localparam int unsigned PAIR_W = TLM_W + 1;
  localparam int unsigned MAC_DATA_W = 25;
  localparam int unsigned SPACING = 76;

  // Read sequencer
  // Read r fetches x[n-k] for even r and x[n-64+k] for odd r, k = r / 2.
  logic                busy_q;
  logic [  READ_W-1:0] read_q;
  logic [  ADDR_W-1:0] newest_q;
  logic [  FILL_W-1:0] fill_q;
  logic [  ADDR_W-1:0] write_addr;
  logic [   TAP_W-1:0] read_tap;
  logic [  FILL_W-1:0] read_age;
  logic [  ADDR_W-1:0] read_addr;
  logic                read_zero;

  assign write_addr = newest_q + ADDR_W'(1);
  assign read_tap   = TAP_W'(read_q >> 1);
  assign read_age   = read_q[0] ? FILL_W'(MF_TAPS - 1) - FILL_W'(read_tap) : FILL_W'(read_tap);
  assign read_addr  = newest_q - ADDR_W'(read_age);
  assign read_zero  = read_age >= fill_q || (read_q[0] && read_tap == TAP_W'(MF_UNIQUE - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      read_q   <= '0;
      newest_q <= '0;
      fill_q   <= '0;
    end else begin
      if (sample_i.valid) begin
        busy_q   <= 1'b1;
        read_q   <= '0;
        newest_q <= write_addr;
        if (clear_i) begin
          fill_q <= FILL_W'(1);
        end else if (fill_q != FILL_W'(MF_TAPS)) begin
          fill_q <= fill_q + FILL_W'(1);
        end
      end else begin
        if (clear_i) begin
          fill_q <= '0;
        end
        if (busy_q) begin
          read_q <= read_q + READ_W'(1);
          if (read_q == READ_W'(READS - 1)) begin
            busy_q <= 1'b0;
          end
        end
      end
    end
  end

  // History RAM
  logic [WORD_W-1:0] read_word;

  mbt_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_history (
      .clk_i  (clk_i),
      .ce_i   (sample_i.valid || busy_q),
      .we_i   (sample_i.valid),
      .addr_i (sample_i.valid ? write_addr : read_addr),
      .wdata_i({sample_i.data.re, sample_i.data.im}),
      .rdata_o(read_word)
  );

  // Pair sums
  // The MAC takes its data and coefficient straight from registers: the I sum
  // and the tap's coefficient are loaded together, and the Q sum follows in
  // the next clock. The tap table is padded to a power of two with zeros.
  logic [2**TAP_W-1:0][COEF_W-1:0] coef_table;
  logic                            fetched_q;
  logic                            fetched_odd_q;
  logic                            fetched_zero_q;
  logic        [       TAP_W-1:0]  fetched_tap_q;
  tlm_cplx_t                       fetched;
  tlm_cplx_t                       first_q;
  logic signed [      PAIR_W-1:0]  pair_re;
  logic signed [      PAIR_W-1:0]  pair_im_q;
  logic        [  MAC_DATA_W-1:0]  operand_q;
  coef_t                           coef_q;
  logic                            tap_first_q;
  logic                            tap_last_q;
  logic                            pair_valid_q;
  logic                            pair_quad_q;

  assign coef_table = (2 ** TAP_W * COEF_W)'(coef_i);
  assign fetched    = fetched_zero_q ? '0 : tlm_cplx_t'(read_word);
  assign pair_re    = PAIR_W'(first_q.re) + PAIR_W'(fetched.re);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q    <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_quad_q  <= 1'b0;
    end else begin
      fetched_q    <= busy_q && !sample_i.valid;
      pair_valid_q <= fetched_q && fetched_odd_q;
      pair_quad_q  <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fetched_odd_q  <= read_q[0];
    fetched_zero_q <= read_zero;
    fetched_tap_q  <= read_tap;
    if (fetched_q && !fetched_odd_q) begin
      first_q <= fetched;
    end
    if (fetched_q && fetched_odd_q) begin
      pair_im_q   <= PAIR_W'(first_q.im) + PAIR_W'(fetched.im);
      operand_q   <= MAC_DATA_W'(pair_re);
      coef_q      <= coef_t'(coef_table[fetched_tap_q]);
      tap_first_q <= fetched_tap_q == '0;
      tap_last_q  <= fetched_tap_q == TAP_W'(MF_UNIQUE - 1);
    end else if (pair_valid_q) begin
      operand_q <= MAC_DATA_W'(pair_im_q);
    end
  end

  // Products, I then Q of each tap
  logic                   mac_valid;
  logic signed [    47:0] mac_sum;

  mbt_decim_mac #(
      .PRODUCTS  (1),
      .INTERLEAVE(2)
  ) u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(pair_valid_q || pair_quad_q),
      .first_i(tap_first_q),
      .last_i (tap_last_q),
      .coef_i (coef_q),
      .data_i (operand_q),
      .valid_o(mac_valid),
      .sum_o  (mac_sum)
  );

  // Rounding, I then Q
  logic             round_valid;
  tlm_data_t        round_data;
  logic             round_sat;
  logic             round_quad_q;
  tlm_data_t        held_re_q;
  logic             held_sat_q;

  mbt_round_sat #(
      .IN_W (48),
      .OUT_W(TLM_W),
      .SHIFT(17)
  ) u_round (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mac_valid),
      .data_i (mac_sum),
      .valid_o(round_valid),
      .data_o (round_data),
      .sat_o  (round_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_quad_q <= 1'b0;
      held_re_q    <= '0;
      held_sat_q   <= 1'b0;
      sample_o     <= '0;
      sat_o        <= 1'b0;
    end else begin
      sample_o.valid <= 1'b0;
      sat_o          <= 1'b0;
      if (round_valid) begin
        round_quad_q <= !round_quad_q;
        if (round_quad_q) begin
          sample_o.valid   <= 1'b1;
          sample_o.data.re <= held_re_q;
          sample_o.data.im <= round_data;
          sat_o            <= held_sat_q || round_sat;
        end else begin
          held_re_q  <= round_data;
          held_sat_q <= round_sat;
        end
      end
    end
  end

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

  `MBT_ASSERT(mf_spacing_a, sample_i.valid |-> since_input_q >= SPACING, clk_i, rst_ni)
`endif
  `MBT_ASSERT(mf_idle_at_input_a, sample_i.valid |-> !busy_q, clk_i, rst_ni)
  `MBT_ASSERT(mf_pair_order_a, pair_quad_q |-> !pair_valid_q, clk_i, rst_ni)
  `MBT_ASSERT(mf_sat_extreme_a,
              sat_o |-> (sample_o.data.re == 16'sh7fff || sample_o.data.re == -16'sh8000
                         || sample_o.data.im == 16'sh7fff || sample_o.data.im == -16'sh8000),
              clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(mf_valid_known_a, sample_o.valid, clk_i, rst_ni)

endmodule
