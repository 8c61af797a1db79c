// Sample capture for the FFT. After every NCO write it drops the settle count
// of loop sets, then takes channel 0 of the next 1,024, rounds each component
// to 18 bits and hands them to the FFT load port in order.
module mbt_acq_capture
  import mbt_pkg::*;
#(
    localparam int unsigned SAMPLE_W  = 18,
    localparam int unsigned CAPTURE_W = BIN_W + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only channel 0 of the set is used.
    // verilator lint_off UNUSEDSIGNAL
    input  loop_set_t                  set_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [        15:0] settle_i,
    input  logic                       nco_write_i,
    input  logic                       active_i,
    input  logic                       clear_i,
    output logic                       load_valid_o,
    output logic        [   BIN_W-1:0] load_addr_o,
    output logic signed [SAMPLE_W-1:0] load_re_o,
    output logic signed [SAMPLE_W-1:0] load_im_o,
    output logic                       full_o
);

  `include "mbt_assert.svh"

  logic [         15:0] settle_left_q;
  logic [CAPTURE_W-1:0] take_count_q;
  logic [CAPTURE_W-1:0] load_count_q;
  logic                 take;
  logic                 sample_valid;
  logic                 sample_valid_im;
  logic                 sat_re;
  logic                 sat_im;

  assign take = active_i && set_i.valid && (settle_left_q == '0) && !nco_write_i
                && !take_count_q[CAPTURE_W-1];
  assign full_o = load_count_q[CAPTURE_W-1];
  assign load_valid_o = sample_valid && active_i && !full_o;
  assign load_addr_o = load_count_q[BIN_W-1:0];

  mbt_round_sat #(
      .IN_W (DATA_W),
      .OUT_W(SAMPLE_W),
      .SHIFT(DATA_W - SAMPLE_W)
  ) u_round_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(take),
      .data_i (set_i.ch[0].re),
      .valid_o(sample_valid),
      .data_o (load_re_o),
      .sat_o  (sat_re)
  );

  mbt_round_sat #(
      .IN_W (DATA_W),
      .OUT_W(SAMPLE_W),
      .SHIFT(DATA_W - SAMPLE_W)
  ) u_round_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(take),
      .data_i (set_i.ch[0].im),
      .valid_o(sample_valid_im),
      .data_o (load_im_o),
      .sat_o  (sat_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_left_q <= '0;
      take_count_q  <= '0;
      load_count_q  <= '0;
    end else begin
      // Settle count runs from the set after each NCO write
      if (nco_write_i) begin
        settle_left_q <= settle_i;
      end else if (set_i.valid && settle_left_q != '0) begin
        settle_left_q <= settle_left_q - 1'b1;
      end

      if (clear_i) begin
        take_count_q <= '0;
        load_count_q <= '0;
      end else begin
        if (take) begin
          take_count_q <= take_count_q + 1'b1;
        end
        if (load_valid_o) begin
          load_count_q <= load_count_q + 1'b1;
        end
      end
    end
  end

  `MBT_ASSERT(both_samples_a, sample_valid == sample_valid_im, clk_i, rst_ni)
  `MBT_ASSERT(capture_bounded_a, !(load_count_q[CAPTURE_W-1] && |load_count_q[CAPTURE_W-2:0]),
              clk_i, rst_ni)
  `MBT_ASSERT(loads_follow_takes_a, load_count_q <= take_count_q, clk_i, rst_ni)
  `MBT_ASSERT(no_clear_while_active_a, !(clear_i && active_i), clk_i, rst_ni)
  `MBT_COVER(capture_saturated_c, sat_re || sat_im, clk_i, rst_ni)

endmodule
