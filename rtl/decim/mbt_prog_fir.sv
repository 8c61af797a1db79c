// Programmable 63-tap FIR decimating by D. The in-phase and quadrature
// samples of a channel share one word of a circular buffer in one-port RAM,
// channels 0 and 1 in one RAM and 2 and 3 in the other. Every D-th input
// instant starts a pass that reads the taps from oldest to newest, the four
// channels in turn for each tap, into two interleaved multipliers.
module mbt_prog_fir
  import mbt_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic         [FIR_DECIM_W-1:0]             decim_i,
    input  logic         [   FIR_TAPS-1:0][COEF_W-1:0] coef_i,
    input  lane_sample_t                               lane_i,
    output logic                                       valid_o,
    output logic         [  CHANNEL_W-1:0]             channel_o,
    output cplx_t                                      sample_o,
    output logic                                       sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SLOT_W = 6;
  localparam int unsigned RAM_DEPTH = 2 << SLOT_W;
  localparam int unsigned RAM_ADDR_W = SLOT_W + 1;
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned TAP_W = $clog2(FIR_TAPS);
  localparam logic [TAP_W-1:0] OLDEST_TAP = TAP_W'(FIR_TAPS - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);
  localparam logic [CHANNEL_W-1:0] LAST_CHANNEL = CHANNEL_W'(CHANNELS - 1);
  localparam int unsigned TAG_DELAY = 6;

  // Decimation, out-of-range values clamped
  logic [FIR_DECIM_W-1:0] decim;

  always_comb begin
    decim = decim_i;
    if (decim_i == '0) begin
      decim = FIR_DECIM_W'(1);
    end else if (decim_i > FIR_DECIM_W'(FIR_DECIM_MAX)) begin
      decim = FIR_DECIM_W'(FIR_DECIM_MAX);
    end
  end

  // The last phase of a decimation cycle is registered to keep the
  // configuration off the RAM address path. It changes only with a flush, and
  // the first trigger after one is at least one input instant later.
  logic [FIR_DECIM_W-1:0] last_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_phase_q <= '0;
    end else begin
      last_phase_q <= decim - 1'b1;
    end
  end

  // Input pairing and pending writes
  logic  [   LANE_W-1:0] expected_q;
  data_t                 held_re_q;
  logic  [ CHANNELS-1:0] pending_q;
  logic  [   WORD_W-1:0] pending_word_q[CHANNELS];
  logic  [   SLOT_W-1:0] pending_slot_q[CHANNELS];
  logic  [ CHANNELS-1:0] write_taken;
  logic  [CHANNEL_W-1:0] in_channel;
  logic                  in_quadrature;
  logic                  last_lane;
  logic                  complete;

  assign in_channel = lane_i.lane[LANE_W-1:1];
  assign in_quadrature = lane_i.valid && lane_i.lane[0] && !flush_i;
  assign last_lane = lane_i.valid && (lane_i.lane == LAST_LANE);
  assign complete = last_lane && !flush_i;

  // Instant slots, fill count and phase
  logic [     SLOT_W-1:0] slot_q;
  logic [     SLOT_W-1:0] count_q;
  logic [FIR_DECIM_W-1:0] phase_q;
  logic                   trigger;

  assign trigger = complete && (phase_q == last_phase_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      held_re_q  <= '0;
      slot_q     <= '0;
      count_q    <= '0;
      phase_q    <= '0;
    end else if (flush_i) begin
      expected_q <= '0;
      slot_q     <= '0;
      count_q    <= '0;
      phase_q    <= '0;
    end else begin
      if (lane_i.valid) begin
        expected_q <= lane_i.lane + 1'b1;
        if (!lane_i.lane[0]) begin
          held_re_q <= lane_i.data;
        end
      end
      if (complete) begin
        slot_q <= slot_q + 1'b1;
        if (count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
        phase_q <= trigger ? '0 : phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        pending_word_q[c] <= '0;
        pending_slot_q[c] <= '0;
      end
    end else if (flush_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q & ~write_taken;
      if (in_quadrature) begin
        pending_q[in_channel]      <= 1'b1;
        pending_word_q[in_channel] <= {held_re_q, lane_i.data};
        pending_slot_q[in_channel] <= slot_q;
      end
    end
  end

  // Pass counters
  // Taps are read oldest first because later instants overwrite the oldest
  // slots of the circular buffer while a pass is still running.
  // The first read of a pass is in the clock of its trigger, and the
  // counters hold the next read. A pass may start in the clock of a flush,
  // which keeps the flush off the RAM address. The flush stops it and its
  // first read is dropped.
  logic                 running_q;
  logic [    TAP_W-1:0] tap_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic [   SLOT_W-1:0] base_q;
  logic [   SLOT_W-1:0] limit_q;
  logic                 start;
  logic                 point_valid;
  logic [    TAP_W-1:0] point_tap;
  logic [CHANNEL_W-1:0] point_channel;
  logic [   SLOT_W-1:0] point_base;
  logic [   SLOT_W-1:0] point_limit;

  assign start = last_lane && (phase_q == last_phase_q) && !running_q;

  always_comb begin
    if (start) begin
      point_valid   = 1'b1;
      point_tap     = OLDEST_TAP;
      point_channel = '0;
      point_base    = slot_q;
      point_limit   = (count_q > SLOT_W'(FIR_TAPS - 1)) ? SLOT_W'(FIR_TAPS - 1) : count_q;
    end else begin
      point_valid   = running_q;
      point_tap     = tap_q;
      point_channel = channel_q;
      point_base    = base_q;
      point_limit   = limit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      tap_q     <= '0;
      channel_q <= '0;
      base_q    <= '0;
      limit_q   <= '0;
    end else if (flush_i) begin
      running_q <= 1'b0;
      tap_q     <= '0;
      channel_q <= '0;
    end else if (point_valid) begin
      running_q <= !((point_tap == '0) && (point_channel == LAST_CHANNEL));
      tap_q     <= point_tap;
      channel_q <= point_channel + 1'b1;
      base_q    <= point_base;
      limit_q   <= point_limit;
      if (point_channel == LAST_CHANNEL) begin
        tap_q <= point_tap - 1'b1;
      end
    end
  end

  // RAM ports
  logic [1:0] ram_read;
  logic [1:0] ram_write;
  logic [RAM_ADDR_W-1:0] ram_addr[2];
  logic [WORD_W-1:0] ram_wdata[2];
  logic [WORD_W-1:0] ram_rdata[2];
  logic [SLOT_W-1:0] read_slot;

  assign read_slot = point_base - SLOT_W'(point_tap);

  // Reads take the port, and a waiting write goes in the next free clock.
  // The write word is chosen without the read, which keeps the trigger off
  // the write data.
  always_comb begin
    write_taken = '0;
    for (int r = 0; r < 2; r++) begin
      ram_read[r]  = point_valid && (point_channel[1] == 1'(r));
      ram_write[r] = !ram_read[r] && (pending_q[2*r] || pending_q[2*r+1]);
      if (pending_q[2*r]) begin
        ram_wdata[r] = pending_word_q[2*r];
        ram_addr[r]  = {1'b0, pending_slot_q[2*r]};
      end else begin
        ram_wdata[r] = pending_word_q[2*r+1];
        ram_addr[r]  = {1'b1, pending_slot_q[2*r+1]};
      end
      if (ram_read[r]) begin
        ram_addr[r] = {point_channel[0], read_slot};
      end
      write_taken[2*r]   = ram_write[r] && pending_q[2*r];
      write_taken[2*r+1] = ram_write[r] && !pending_q[2*r];
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_ram
    mbt_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ram_read[r] || ram_write[r]),
        .we_i   (ram_write[r]),
        .addr_i (ram_addr[r]),
        .wdata_i(ram_wdata[r]),
        .rdata_o(ram_rdata[r])
    );
  end

  // Read stage
  // The coefficient select runs from the tap counter, and the start of a pass
  // only picks the oldest tap at its end.
  coef_t running_coef;
  coef_t tap_coef;

  always_comb begin
    running_coef = '0;
    for (int k = 0; k < FIR_TAPS; k++) begin
      if (tap_q == TAP_W'(k)) begin
        running_coef = coef_i[k];
      end
    end
    tap_coef = start ? coef_i[FIR_TAPS-1] : running_coef;
  end

  logic                  read_valid_q;
  logic                  read_first_q;
  logic                  read_last_q;
  logic                  read_used_q;
  logic                  read_ram_q;
  logic  [CHANNEL_W-1:0] read_channel_q;
  coef_t                 read_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_first_q   <= 1'b0;
      read_last_q    <= 1'b0;
      read_used_q    <= 1'b0;
      read_ram_q     <= 1'b0;
      read_channel_q <= '0;
      read_coef_q    <= '0;
    end else begin
      read_valid_q   <= point_valid && !flush_i;
      read_first_q   <= (point_tap == OLDEST_TAP);
      read_last_q    <= (point_tap == '0);
      read_used_q    <= (SLOT_W'(point_tap) <= point_limit);
      read_ram_q     <= point_channel[1];
      read_channel_q <= point_channel;
      read_coef_q    <= tap_coef;
    end
  end

  // Operands, taps from before the flush masked to zero
  logic                        op_valid_q;
  logic                        op_first_q;
  logic                        op_last_q;
  logic signed [         24:0] op_re_q;
  logic signed [         24:0] op_im_q;
  coef_t                       op_coef_q;
  logic        [CHANNEL_W-1:0] op_channel_q;
  logic        [   WORD_W-1:0] read_word;

  assign read_word = ram_rdata[read_ram_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      op_first_q   <= 1'b0;
      op_last_q    <= 1'b0;
      op_re_q      <= '0;
      op_im_q      <= '0;
      op_coef_q    <= '0;
      op_channel_q <= '0;
    end else begin
      op_valid_q   <= read_valid_q && !flush_i;
      op_first_q   <= read_first_q;
      op_last_q    <= read_last_q;
      op_coef_q    <= read_coef_q;
      op_channel_q <= read_channel_q;
      op_re_q      <= '0;
      op_im_q      <= '0;
      if (read_valid_q && read_used_q) begin
        op_re_q <= 25'($signed(read_word[WORD_W-1:DATA_W]));
        op_im_q <= 25'($signed(read_word[DATA_W-1:0]));
      end
    end
  end

  // Multipliers
  logic [1:0] mac_valid;
  logic signed [47:0] mac_sum[2];

  for (genvar p = 0; p < 2; p++) begin : g_mac
    mbt_decim_mac #(
        .INTERLEAVE(CHANNELS)
    ) u_mac (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(op_valid_q),
        .first_i(op_first_q),
        .last_i (op_last_q),
        .coef_i (op_coef_q),
        .data_i ((p == 0) ? op_re_q : op_im_q),
        .valid_o(mac_valid[p]),
        .sum_o  (mac_sum[p])
    );
  end

  // Requantize
  logic [1:0] round_valid;
  data_t round_data[2];
  logic [1:0] round_sat;

  for (genvar p = 0; p < 2; p++) begin : g_round
    mbt_round_sat #(
        .IN_W (48),
        .OUT_W(DATA_W),
        .SHIFT(COEF_W - 1)
    ) u_round (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(mac_valid[p] && !flush_i),
        .data_i (mac_sum[p]),
        .valid_o(round_valid[p]),
        .data_o (round_data[p]),
        .sat_o  (round_sat[p])
    );
  end

  // Channel tag, from the operand stage to the rounding output
  logic [CHANNEL_W-1:0] tag_q[TAG_DELAY];
  logic [1:0] flush_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TAG_DELAY; i++) begin
        tag_q[i] <= '0;
      end
      flush_shadow_q <= '0;
    end else begin
      tag_q[0] <= op_channel_q;
      for (int i = 1; i < TAG_DELAY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      flush_shadow_q <= {flush_shadow_q[0], flush_i};
    end
  end

  always_comb begin
    valid_o     = (&round_valid) && !flush_i && !(|flush_shadow_q);
    channel_o   = tag_q[TAG_DELAY-1];
    sample_o.re = round_data[0];
    sample_o.im = round_data[1];
    sat_o       = valid_o && (|round_sat);
  end

  // Checks
  `MBT_ASSERT(prog_lane_order_a, lane_i.valid |-> (lane_i.lane == expected_q), clk_i, rst_ni)
  `MBT_ASSERT(prog_pass_overrun_a, trigger |-> !running_q, clk_i, rst_ni)
  `MBT_ASSERT(prog_write_overrun_a,
              in_quadrature |-> (!pending_q[in_channel] || write_taken[in_channel]), clk_i, rst_ni)
  `MBT_ASSERT(prog_macs_aligned_a, mac_valid[0] == mac_valid[1], clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(prog_valid_known_a, valid_o, clk_i, rst_ni)

endmodule
