// Telemetry decimation chain from the two CIC lanes to the matched-filter
// rate: the compensating FIR with one multiplier, halfband 1 and the shared
// engine for halfbands 2 to 6 holding one channel. H picks the stage whose
// output leaves, and each I and Q pair goes out as one complex sample with
// the saturations seen since the previous one.
module mbt_tlm_decim
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  tlm_front_cfg_t    cfg_i,
    input  logic              flush_i,
    input  lane_sample_t      lane_i,
    input  tlm_chain_flags_t  sat_i,
    output tlm_chain_sample_t sample_o
);

  `include "mbt_assert.svh"

  localparam int unsigned COMP_MULTIPLIERS = 1;

  // Halfband count
  // The count is registered, which keeps the configuration off the lane
  // paths. It changes only with a flush, and every stage holds its output
  // back for two clocks after one.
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

  mbt_comp_fir #(
      .LANE_COUNT (TLM_LANES),
      .MULTIPLIERS(COMP_MULTIPLIERS)
  ) u_comp_fir (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .lane_i (lane_i),
      .lane_o (comp_lane),
      .sat_o  (comp_sat)
  );

  // Halfband 1
  lane_sample_t hb1_in;
  lane_sample_t hb1_lane;
  logic         hb1_sat;

  always_comb begin
    hb1_in       = comp_lane;
    hb1_in.valid = comp_lane.valid && (hb_count_q != '0);
  end

  mbt_halfband #(
      .LANE_COUNT(TLM_LANES)
  ) u_halfband1 (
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
      .STAGES       (HB_MAX - 1),
      .CHANNEL_COUNT(TLM_LANES / 2)
  ) u_halfband (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .active_i(shared_active),
      .lane_i  (hb1_lane),
      .lane_o  (shared_lane),
      .sat_o   (shared_sat)
  );

  // Last stage
  lane_sample_t last_lane;

  always_comb begin
    if (hb_count_q == '0) begin
      last_lane = comp_lane;
    end else if (hb_count_q == HB_COUNT_W'(1)) begin
      last_lane = hb1_lane;
    end else begin
      last_lane = shared_lane;
    end
  end

  // Saturation events
  tlm_chain_flags_t front_q;
  tlm_chain_flags_t events;
  tlm_chain_flags_t sticky_q;

  always_comb begin
    events           = front_q;
    events.comp_fir  = comp_sat;
    events.halfband1 = hb1_sat;
    events.halfband  = shared_sat;
  end

  // Sample assembly
  // Halfband 1 and the engine do not gate their lanes with the flush, so a
  // lane that arrives with one is dropped here.
  logic  in_phase_take;
  logic  sample_done;
  data_t in_phase_q;
  logic  in_phase_held_q;

  assign in_phase_take = last_lane.valid && !flush_i && (last_lane.lane == '0);
  assign sample_done   = last_lane.valid && !flush_i && (last_lane.lane == LANE_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q         <= '0;
      sticky_q        <= '0;
      in_phase_q      <= '0;
      in_phase_held_q <= 1'b0;
      sample_o        <= '0;
    end else begin
      front_q          <= '0;
      front_q.mixer    <= sat_i.mixer;
      front_q.cic_comb <= sat_i.cic_comb;
      front_q.cic_gain <= sat_i.cic_gain;
      sample_o.valid   <= 1'b0;

      if (in_phase_take) begin
        in_phase_q      <= last_lane.data;
        in_phase_held_q <= 1'b1;
      end

      if (sample_done) begin
        in_phase_held_q  <= 1'b0;
        sticky_q         <= '0;
        sample_o.valid   <= 1'b1;
        sample_o.flags   <= sticky_q | events;
        sample_o.data.re <= in_phase_q;
        sample_o.data.im <= last_lane.data;
      end else begin
        sticky_q <= sticky_q | events;
      end

      if (flush_i) begin
        in_phase_held_q <= 1'b0;
      end
    end
  end

  // Checks
  `MBT_ASSERT(tlm_decim_lane_range_a, last_lane.valid |-> 32'(last_lane.lane) < TLM_LANES, clk_i,
              rst_ni)
  `MBT_ASSERT(tlm_decim_pair_a, sample_done |-> in_phase_held_q, clk_i, rst_ni)
  `MBT_ASSERT(tlm_decim_no_overwrite_a, in_phase_take |-> !in_phase_held_q, clk_i, rst_ni)
  `MBT_ASSERT(tlm_decim_one_valid_a, sample_o.valid |=> !sample_o.valid, clk_i, rst_ni)
  `MBT_ASSERT(tlm_decim_sat_sticky_a, (|events && !sample_done) |=> (sticky_q & $past(events)
                                      ) == $past(events), clk_i, rst_ni)
  `MBT_ASSERT(tlm_decim_sat_reported_a, (|events && sample_done) |=> (sample_o.flags & $past
                                        (events)) == $past(events), clk_i, rst_ni)
  `MBT_ASSERT(tlm_decim_front_reported_a, sat_i.cic_gain |=> front_q.cic_gain, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tlm_decim_valid_known_a, sample_o.valid, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tlm_decim_flags_known_a, sample_o.flags, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tlm_decim_data_known_a, sample_o.valid ? sample_o.data : '0, clk_i, rst_ni)
  `MBT_COVER(tlm_decim_sat_seen_c, sample_o.valid && |sample_o.flags, clk_i, rst_ni)

endmodule
