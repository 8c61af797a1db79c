// Decimation chain from the CIC lanes to the loop rate: compensating FIR,
// halfband 1, the shared engine for halfbands 2 to 6 and the programmable
// FIR. H picks the stage that feeds the programmable FIR, and the channels of
// each FIR output are gathered into one loop set with the sticky flags.
module mbt_decim
  import mbt_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  decim_cfg_t   cfg_i,
    input  lane_sample_t lane_i,
    input  sat_flags_t   sat_i,
    output loop_set_t    set_o
);

  `include "mbt_assert.svh"

  // Halfband count, values above HB_MAX clamped
  // The count is registered, which keeps the configuration off the lane
  // paths. It changes only with a flush, and every stage output is held off
  // for two clocks after one.
  logic [HB_COUNT_W-1:0] hb_count;
  logic [HB_COUNT_W-1:0] hb_count_q;
  logic [HB_COUNT_W-1:0] shared_active;

  assign hb_count = (cfg_i.hb_count > HB_COUNT_W'(HB_MAX)) ? HB_COUNT_W'(HB_MAX) : cfg_i.hb_count;
  assign shared_active = (hb_count > HB_COUNT_W'(1)) ? hb_count - 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_count_q <= '0;
    end else begin
      hb_count_q <= hb_count;
    end
  end

  // Compensating FIR
  lane_sample_t comp_lane;
  logic         comp_sat;

  mbt_comp_fir u_comp_fir (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .lane_i (lane_i),
      .lane_o (comp_lane),
      .sat_o  (comp_sat)
  );

  // Halfband 1
  lane_sample_t hb1_lane;
  logic         hb1_sat;

  lane_sample_t hb1_in;

  always_comb begin
    hb1_in       = comp_lane;
    hb1_in.valid = comp_lane.valid && (hb_count_q != '0);
  end

  mbt_halfband u_halfband1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .lane_i (hb1_in),
      .lane_o (hb1_lane),
      .sat_o  (hb1_sat)
  );

  // Halfbands 2 to 6
  lane_sample_t shared_lane;
  logic         shared_sat;

  mbt_halfband_engine #(
      .STAGES(HB_MAX - 1)
  ) u_halfband (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .active_i(shared_active),
      .lane_i  (hb1_lane),
      .lane_o  (shared_lane),
      .sat_o   (shared_sat)
  );

  // Programmable FIR input
  lane_sample_t fir_lane;

  always_comb begin
    if (hb_count_q == '0) begin
      fir_lane = comp_lane;
    end else if (hb_count_q == HB_COUNT_W'(1)) begin
      fir_lane = hb1_lane;
    end else begin
      fir_lane = shared_lane;
    end
  end

  // Programmable FIR
  logic                  fir_valid;
  logic  [CHANNEL_W-1:0] fir_channel;
  cplx_t                 fir_sample;
  logic                  fir_sat;

  mbt_prog_fir u_prog_fir (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .decim_i  (cfg_i.fir_decim),
      .coef_i   (cfg_i.fir_coef),
      .lane_i   (fir_lane),
      .valid_o  (fir_valid),
      .channel_o(fir_channel),
      .sample_o (fir_sample),
      .sat_o    (fir_sat)
  );

  // Saturation events
  localparam sat_flags_t FRONTEND_FLAGS = '{
      mixer: 1'b1,
      cic_comb: 1'b1,
      cic_gain: 1'b1,
      default: 1'b0
  };

  sat_flags_t sat_in_q;
  sat_flags_t events;
  sat_flags_t sticky_q;

  always_comb begin
    events           = sat_in_q;
    events.agc       = 1'b0;
    events.prog_fir  = fir_sat;
    events.halfband  = shared_sat;
    events.halfband1 = hb1_sat;
    events.comp_fir  = comp_sat;
  end

  // Set assembly
  // The set index steps in the clock after a set leaves, so the incrementer
  // starts from registers and not from the FIR valid, which the flush gates.
  cplx_t [   CHANNELS-1:0] gather_q;
  logic                    set_done;
  logic                    set_sent_q;
  logic  [SET_INDEX_W-1:0] index_q;

  assign set_done = fir_valid && (fir_channel == CHANNEL_W'(CHANNELS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_in_q   <= '0;
      sticky_q   <= '0;
      gather_q   <= '0;
      set_sent_q <= 1'b0;
      index_q    <= '0;
      set_o      <= '0;
    end else begin
      sat_in_q    <= sat_i & FRONTEND_FLAGS;
      set_o.valid <= 1'b0;
      set_sent_q  <= set_done;

      if (fir_valid) begin
        gather_q[fir_channel] <= fir_sample;
      end

      if (set_done) begin
        sticky_q             <= '0;
        set_o.valid          <= 1'b1;
        set_o.index          <= index_q;
        set_o.flags          <= sticky_q | events;
        set_o.ch             <= gather_q;
        set_o.ch[CHANNELS-1] <= fir_sample;
      end else begin
        sticky_q <= sticky_q | events;
      end

      if (set_sent_q) begin
        index_q <= index_q + 1'b1;
      end

      if (flush_i) begin
        index_q <= '0;
      end
    end
  end

  // Checks
  logic [  CHANNEL_W-1:0] expected_channel_q;
  logic [SET_INDEX_W-1:0] expected_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_channel_q <= '0;
      expected_index_q   <= '0;
    end else if (flush_i) begin
      expected_channel_q <= '0;
      expected_index_q   <= '0;
    end else begin
      if (fir_valid) begin
        expected_channel_q <= fir_channel + 1'b1;
      end
      if (set_o.valid) begin
        expected_index_q <= set_o.index + 1'b1;
      end
    end
  end

  `MBT_ASSERT(decim_channel_order_a, fir_valid |-> (fir_channel == expected_channel_q), clk_i,
              rst_ni)
  `MBT_ASSERT(decim_one_valid_a, set_o.valid |=> !set_o.valid, clk_i, rst_ni)
  `MBT_ASSERT(decim_set_spacing_a, set_done |-> !set_sent_q, clk_i, rst_ni)
  `MBT_ASSERT(decim_index_step_a, set_o.valid |-> (set_o.index == expected_index_q), clk_i, rst_ni)
  `MBT_ASSERT(decim_sat_sticky_a, (|events && !set_done) |=> (sticky_q & $past(events)) == $past
                                  (events), clk_i, rst_ni)
  `MBT_ASSERT(decim_sat_reported_a, (|events && set_done) |=> ((set_o.flags & $past(events)
                                    ) == $past(events)), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(decim_set_valid_known_a, set_o.valid, clk_i, rst_ni)

endmodule
