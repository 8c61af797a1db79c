// Telemetry front end: one IF channel, picked by the host, mixed to baseband
// with the receiver's NCO and sine unit, then two CIC lanes (I and Q) and the
// shared comb engine set to two lanes. The pipeline and its token timing are
// those of the receiver's front end, so a window's lane 0 leaves 36 clocks
// after its last ADC sample.
module mbt_tlm_frontend
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tlm_front_cfg_t                  cfg_i,
    input  logic                            flush_i,
    input  logic                            adc_valid_i,
    input  adc_word_t        [CHANNELS-1:0] adc_data_i,
    input  nco_cmd_t                        nco_cmd_i,
    output nco_status_t                     nco_status_o,
    output logic             [ PHASE_W-1:0] nco_phase_o,
    output lane_sample_t                    lane_o,
    output tlm_chain_flags_t                sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SAMPLE_DELAY = 10;
  localparam int unsigned PHASE_DELAY = 6;
  localparam int unsigned PHASE_IN_W = 24;
  localparam int unsigned FLUSH_DELAY = 15;
  localparam int unsigned TOKEN_DEPTH = 7;
  localparam int unsigned TAKE_DEPTH = 9;
  localparam int unsigned FLUSH_SPAN = FLUSH_DELAY + TAKE_DEPTH;

  // Settings
  // Channel, ratio, shift and gain change only together with a flush, which
  // reaches the CIC many clocks later, so they are registered once here.
  logic [  CHANNEL_W-1:0] channel_q;
  logic [CIC_RATIO_W-1:0] cic_ratio_q;
  logic [CIC_SHIFT_W-1:0] cic_shift_q;
  logic [     GAIN_W-1:0] cic_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q   <= '0;
      cic_ratio_q <= '0;
      cic_shift_q <= '0;
      cic_gain_q  <= '0;
    end else begin
      channel_q   <= cfg_i.channel;
      cic_ratio_q <= cfg_i.cic_ratio;
      cic_shift_q <= cfg_i.cic_shift;
      cic_gain_q  <= cfg_i.cic_gain;
    end
  end

  // Channel select and sample delay
  logic        adc_valid_q;
  adc_sample_t sample_q    [SAMPLE_DELAY-1];
  nco_cmd_t    nco_cmd_q;

  // The last stage is doubled, one copy for each product, to halve the load
  // on each bit.
  (* keep *)adc_sample_t sample_i_q;
  (* keep *)adc_sample_t sample_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_valid_q <= 1'b0;
      nco_cmd_q   <= '0;
      for (int i = 0; i < SAMPLE_DELAY - 1; i++) sample_q[i] <= '0;
      sample_i_q <= '0;
      sample_q_q <= '0;
    end else begin
      adc_valid_q <= adc_valid_i;
      nco_cmd_q   <= nco_cmd_i;
      sample_q[0] <= adc_data_i[channel_q][ADC_WORD_W-1-:ADC_W];
      for (int i = 1; i < SAMPLE_DELAY - 1; i++) sample_q[i] <= sample_q[i-1];
      sample_i_q <= sample_q[SAMPLE_DELAY-2];
      sample_q_q <= sample_q[SAMPLE_DELAY-2];
    end
  end

  // NCO and sine unit
  logic               theta_valid;
  logic [PHASE_W-1:0] theta;
  logic               wave_valid;
  logic [ SINE_W-1:0] wave_cos;
  logic [ SINE_W-1:0] wave_nsin;

  mbt_nco u_nco (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (adc_valid_q),
      .cmd_i        (nco_cmd_q),
      .phase_word_i (cfg_i.phase_word),
      .limit_lo_i   (cfg_i.limit_lo),
      .limit_hi_i   (cfg_i.limit_hi),
      .theta_valid_o(theta_valid),
      .theta_o      (theta),
      .status_o     (nco_status_o)
  );

  mbt_sincos #(
      .COPIES(1)
  ) u_sincos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(theta_valid),
      .phase_i(theta[PHASE_W-1-:PHASE_IN_W]),
      .valid_o(wave_valid),
      .cos_o  (wave_cos),
      .nsin_o (wave_nsin)
  );

  logic [PHASE_W-1:0] theta_q[PHASE_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PHASE_DELAY; i++) theta_q[i] <= '0;
    end else begin
      theta_q[0] <= theta;
      for (int i = 1; i < PHASE_DELAY; i++) theta_q[i] <= theta_q[i-1];
    end
  end

  assign nco_phase_o = theta_q[PHASE_DELAY-1];

  // Mixer
  logic                                   mix_valid;
  logic                                   mix_sat;
  logic signed [TLM_LANES-1:0][MIX_W-1:0] mix_data;

  mbt_mixer u_mixer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (wave_valid),
      .sample_i_i(sample_i_q),
      .sample_q_i(sample_q_q),
      .cos_i     (wave_cos),
      .nsin_i    (wave_nsin),
      .valid_o   (mix_valid),
      .i_o       (mix_data[0]),
      .q_o       (mix_data[1]),
      .sat_o     (mix_sat)
  );

  // CIC tokens
  // The flush is delayed to meet the ADC sample of the next clock at the CIC
  // input. The decimation counter runs on the mixer output.
  logic [FLUSH_DELAY-1:0] flush_delay_q;
  logic [CIC_RATIO_W-1:0] count_q;
  logic [CIC_RATIO_W-1:0] count_base;
  logic                   take;
  logic [ TAKE_DEPTH-1:0] take_pos_q;

  assign count_base = flush_delay_q[FLUSH_DELAY-1] ? '0 : count_q;
  assign take       = mix_valid & (count_base == cic_ratio_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_delay_q <= '0;
      count_q       <= '0;
      take_pos_q    <= '0;
    end else begin
      flush_delay_q <= {flush_delay_q[FLUSH_DELAY-2:0], flush_i};
      count_q       <= take ? '0 : count_base + CIC_RATIO_W'(mix_valid);
      take_pos_q    <= {take_pos_q[TAKE_DEPTH-2:0], take};
    end
  end

  // CIC integrators
  logic [TLM_LANES-1:0][33:0] integrated;

  for (genvar l = 0; l < TLM_LANES; l++) begin : g_integrator
    // Every lane keeps its own tokens, because one token bit selects a whole
    // chunk of every stage.
    (* keep *)logic [TOKEN_DEPTH-1:0] valid_pos_q;
    (* keep *)logic [TOKEN_DEPTH-1:0] flush_pos_q;
    (* keep *)logic [            7:6] take_lane_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_pos_q <= '0;
        flush_pos_q <= '0;
        take_lane_q <= '0;
      end else begin
        valid_pos_q <= {valid_pos_q[TOKEN_DEPTH-2:0], mix_valid};
        flush_pos_q <= {flush_pos_q[TOKEN_DEPTH-2:0], flush_delay_q[FLUSH_DELAY-1]};
        take_lane_q <= take_pos_q[6:5];
      end
    end

    mbt_cic_integrator #(
        .SPLIT_TOKENS(1'b1)
    ) u_integrator (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .data_i (mix_data[l]),
        .shift_i(cic_shift_q),
        .valid_i(valid_pos_q),
        .flush_i(flush_pos_q),
        .take_i (take_lane_q),
        .value_o(integrated[l])
    );
  end

  // Comb engine
  logic sat_comb;
  logic sat_gain;

  mbt_cic_comb #(
      .FLUSH_SPAN(FLUSH_SPAN),
      .LANE_COUNT(TLM_LANES)
  ) u_comb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .start_i   (take_pos_q[8]),
      .value_i   (integrated),
      .gain_i    (cic_gain_q),
      .lane_o    (lane_o),
      .sat_comb_o(sat_comb),
      .sat_gain_o(sat_gain)
  );

  always_comb begin
    sat_o          = '0;
    sat_o.mixer    = mix_sat;
    sat_o.cic_comb = sat_comb;
    sat_o.cic_gain = sat_gain;
  end

  // Checks
  `MBT_ASSERT(tlm_adc_known_a, adc_valid_i |-> !$isunknown(adc_data_i[channel_q]), clk_i, rst_ni)
  `MBT_ASSERT(tlm_lane_range_a, lane_o.valid |-> 32'(lane_o.lane) < TLM_LANES, clk_i, rst_ni)
  `MBT_ASSERT(
      tlm_lane_pair_a,
      lane_o.valid && lane_o.lane == '0 && !flush_i |=> lane_o.valid && lane_o.lane == LANE_W'(1),
      clk_i, rst_ni)
  `MBT_ASSERT(tlm_sat_only_front_a,
              sat_o.comp_fir == 1'b0 && sat_o.halfband1 == 1'b0 && sat_o.halfband == 1'b0, clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(tlm_lane_valid_known_a, lane_o.valid, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tlm_sat_known_a, sat_o, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tlm_phase_known_a, nco_phase_o, clk_i, rst_ni)

endmodule
