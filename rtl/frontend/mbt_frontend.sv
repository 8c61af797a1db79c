// Mixer and CIC front end: NCO, sine unit, four mixers, eight integrator
// chains and the shared comb engine. The sample data are delayed to meet the
// NCO phase at the mixers, and the valid, flush and take tokens of the CIC
// travel beside the integrator chunks.
module mbt_frontend
  import mbt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  frontend_cfg_t                cfg_i,
    input  logic                         adc_valid_i,
    input  adc_word_t     [CHANNELS-1:0] adc_data_i,
    input  nco_cmd_t                     nco_cmd_i,
    output nco_status_t                  nco_status_o,
    output logic          [ PHASE_W-1:0] nco_phase_o,
    output lane_sample_t                 lane_o,
    output sat_flags_t                   sat_o
);

  `include "mbt_assert.svh"

  // Clocks from the ADC port to the sine unit output, to the CIC input
  // register (position 0) and to the comb start (position 8)
  localparam int unsigned SAMPLE_DELAY = 10;
  localparam int unsigned PHASE_DELAY = 6;
  localparam int unsigned PHASE_IN_W = 24;
  localparam int unsigned FLUSH_DELAY = 15;
  localparam int unsigned TOKEN_DEPTH = 7;
  localparam int unsigned TAKE_DEPTH = 9;
  localparam int unsigned FLUSH_SPAN = FLUSH_DELAY + TAKE_DEPTH;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic                       adc_valid_q;
  adc_sample_t [CHANNELS-1:0] sample_q    [SAMPLE_DELAY-1];
  nco_cmd_t                   nco_cmd_q;

  // The last delay stage is doubled, one copy for the in-phase products and
  // one for the quadrature, to halve the load on each bit.
  (* keep *)adc_sample_t [CHANNELS-1:0] sample_i_q;
  (* keep *)adc_sample_t [CHANNELS-1:0] sample_q_q;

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
      for (int c = 0; c < CHANNELS; c++) sample_q[0][c] <= adc_data_i[c][ADC_WORD_W-1-:ADC_W];
      for (int i = 1; i < SAMPLE_DELAY - 1; i++) sample_q[i] <= sample_q[i-1];
      sample_i_q <= sample_q[SAMPLE_DELAY-2];
      sample_q_q <= sample_q[SAMPLE_DELAY-2];
    end
  end

  // ---------------------------------------------------------------------------
  // NCO and sine unit
  // ---------------------------------------------------------------------------
  logic                            theta_valid;
  logic [ PHASE_W-1:0]             theta;
  logic                            wave_valid;
  logic [CHANNELS-1:0][SINE_W-1:0] wave_cos;
  logic [CHANNELS-1:0][SINE_W-1:0] wave_nsin;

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
      .COPIES(CHANNELS)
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

  // ---------------------------------------------------------------------------
  // Mixers
  // ---------------------------------------------------------------------------
  logic        [CHANNELS-1:0]            mix_valid;
  logic        [CHANNELS-1:0]            mix_sat;
  logic signed [   LANES-1:0][MIX_W-1:0] mix_data;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_mixer
    mbt_mixer u_mixer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (wave_valid),
        .sample_i_i(sample_i_q[c]),
        .sample_q_i(sample_q_q[c]),
        .cos_i     (wave_cos[c]),
        .nsin_i    (wave_nsin[c]),
        .valid_o   (mix_valid[c]),
        .i_o       (mix_data[2*c]),
        .q_o       (mix_data[2*c+1]),
        .sat_o     (mix_sat[c])
    );
  end

  // ---------------------------------------------------------------------------
  // CIC tokens
  // ---------------------------------------------------------------------------
  // The flush is delayed to meet the ADC sample of the next clock at the CIC
  // input. The decimation counter runs on the mixer output.
  logic [FLUSH_DELAY-1:0] flush_delay_q;
  logic [CIC_RATIO_W-1:0] count_q;
  logic [CIC_RATIO_W-1:0] count_base;
  logic                   take;
  logic [ TAKE_DEPTH-1:0] take_pos_q;

  // The CIC settings change only together with a flush, which reaches the
  // integrators many clocks later, so they are registered once here.
  logic [CIC_RATIO_W-1:0] cic_ratio_q;
  logic [CIC_SHIFT_W-1:0] cic_shift_q;
  logic [     GAIN_W-1:0] cic_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cic_ratio_q <= '0;
      cic_shift_q <= '0;
      cic_gain_q  <= '0;
    end else begin
      cic_ratio_q <= cfg_i.cic_ratio;
      cic_shift_q <= cfg_i.cic_shift;
      cic_gain_q  <= cfg_i.cic_gain;
    end
  end

  assign count_base = flush_delay_q[FLUSH_DELAY-1] ? '0 : count_q;
  assign take       = mix_valid[0] & (count_base == cic_ratio_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_delay_q <= '0;
      count_q       <= '0;
      take_pos_q    <= '0;
    end else begin
      flush_delay_q <= {flush_delay_q[FLUSH_DELAY-2:0], flush_i};
      count_q       <= take ? '0 : count_base + CIC_RATIO_W'(mix_valid[0]);
      take_pos_q    <= {take_pos_q[TAKE_DEPTH-2:0], take};
    end
  end

  // ---------------------------------------------------------------------------
  // CIC
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][33:0] integrated;

  for (genvar l = 0; l < LANES; l++) begin : g_integrator
    // Every lane has its own copy of the tokens, because one token bit
    // selects a whole chunk of every stage.
    (* keep *)logic [TOKEN_DEPTH-1:0] valid_pos_q;
    (* keep *)logic [TOKEN_DEPTH-1:0] flush_pos_q;
    (* keep *)logic [            7:6] take_lane_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_pos_q <= '0;
        flush_pos_q <= '0;
        take_lane_q <= '0;
      end else begin
        valid_pos_q <= {valid_pos_q[TOKEN_DEPTH-2:0], mix_valid[0]};
        flush_pos_q <= {flush_pos_q[TOKEN_DEPTH-2:0], flush_delay_q[FLUSH_DELAY-1]};
        take_lane_q <= take_pos_q[6:5];
      end
    end

    mbt_cic_integrator u_integrator (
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

  logic sat_comb;
  logic sat_gain;

  mbt_cic_comb #(
      .FLUSH_SPAN(FLUSH_SPAN)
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
    sat_o.mixer    = |mix_sat;
    sat_o.cic_comb = sat_comb;
    sat_o.cic_gain = sat_gain;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `MBT_ASSERT(adc_known_a, adc_valid_i |-> !$isunknown(adc_data_i), clk_i, rst_ni)
  `MBT_ASSERT(mixers_aligned_a, mix_valid == '0 || mix_valid == '1, clk_i, rst_ni)

endmodule
