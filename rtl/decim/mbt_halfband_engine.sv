// Halfband engine: STAGES cascaded halfband stages that share one multiplier.
// A pass serves one output instant of one stage, 8 lanes x 6 products, and
// the lowest waiting stage goes first. Each output lane goes on to the next
// active stage, or leaves the engine when its stage is the last active one.
module mbt_halfband_engine
  import mbt_pkg::*;
#(
    parameter  int unsigned STAGES  = 5,
    localparam int unsigned STAGE_W = (STAGES > 1) ? $clog2(STAGES) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic         [HB_COUNT_W-1:0] active_i,
    input  lane_sample_t                  lane_i,
    output lane_sample_t                  lane_o,
    output logic                          sat_o
);

  `include "mbt_assert.svh"

  localparam int unsigned TAPS = mbt_decim_coefs::HB_TAPS;
  localparam int unsigned PAIRS = (TAPS + 1) / 4;
  localparam int unsigned CENTRE = (TAPS - 1) / 2;
  localparam logic [2:0] LAST_INDEX = 3'(PAIRS);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);
  localparam int unsigned TAG_DELAY = 6;

  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    logic [LANE_W-1:0]  lane;
  } tag_t;

  // Stages
  lane_sample_t               stage_in       [STAGES];
  lane_sample_t               feedback;
  logic         [ STAGES-1:0] request;
  logic         [ STAGES-1:0] grant;
  logic         [ STAGES-1:0] done;
  data_t                      read_a         [STAGES];
  data_t                      read_b         [STAGES];
  logic         [STAGE_W-1:0] pass_stage_q;
  logic         [ LANE_W-1:0] pass_lane_q;
  logic         [        2:0] pass_index_q;
  logic                       out_valid;
  logic         [STAGE_W-1:0] feedback_stage;
  logic                       to_next;

  always_comb begin
    for (int j = 0; j < STAGES; j++) begin
      stage_in[j] = '0;
    end
    if (active_i != '0) begin
      stage_in[0] = lane_i;
    end
    for (int j = 1; j < STAGES; j++) begin
      if (feedback.valid && 32'(feedback_stage) == j - 1) begin
        stage_in[j] = feedback;
      end
    end
  end

  for (genvar j = 0; j < STAGES; j++) begin : g_stage
    mbt_halfband u_halfband (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .lane_i      (stage_in[j]),
        .request_o   (request[j]),
        .grant_i     (grant[j]),
        .done_i      (done[j]),
        .read_lane_i (pass_lane_q),
        .read_index_i(pass_index_q),
        .read_a_o    (read_a[j]),
        .read_b_o    (read_b[j])
    );
  end

  // Arbiter, lowest stage first
  logic busy_q;
  logic pass_end;

  always_comb begin
    grant = '0;
    if (!busy_q && !flush_i) begin
      for (int j = STAGES - 1; j >= 0; j--) begin
        if (request[j]) begin
          grant = '0;
          grant[j] = 1'b1;
        end
      end
    end
  end

  assign pass_end = busy_q && (pass_lane_q == LAST_LANE) && (pass_index_q == LAST_INDEX);

  always_comb begin
    done = '0;
    if (pass_end) begin
      done[pass_stage_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      pass_stage_q <= '0;
      pass_lane_q  <= '0;
      pass_index_q <= '0;
    end else if (flush_i) begin
      busy_q       <= 1'b0;
      pass_stage_q <= '0;
      pass_lane_q  <= '0;
      pass_index_q <= '0;
    end else if (busy_q) begin
      if (pass_index_q == LAST_INDEX) begin
        pass_index_q <= '0;
        pass_lane_q  <= pass_lane_q + 1'b1;
        if (pass_lane_q == LAST_LANE) begin
          busy_q <= 1'b0;
        end
      end else begin
        pass_index_q <= pass_index_q + 1'b1;
      end
    end else if (|grant) begin
      busy_q       <= 1'b1;
      pass_lane_q  <= '0;
      pass_index_q <= '0;
      for (int j = 0; j < STAGES; j++) begin
        if (grant[j]) begin
          pass_stage_q <= STAGE_W'(j);
        end
      end
    end
  end

  // Tap reads
  data_t stage_a;
  data_t stage_b;

  always_comb begin
    stage_a = '0;
    stage_b = '0;
    for (int j = 0; j < STAGES; j++) begin
      if (pass_stage_q == STAGE_W'(j)) begin
        stage_a = read_a[j];
        stage_b = read_b[j];
      end
    end
  end

  logic  read_valid_q;
  logic  read_first_q;
  logic  read_last_q;
  tag_t  read_tag_q;
  data_t read_a_q;
  data_t read_b_q;
  coef_t read_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_tag_q   <= '0;
      read_a_q     <= '0;
      read_b_q     <= '0;
      read_coef_q  <= '0;
    end else begin
      read_valid_q <= busy_q && !flush_i;
      read_first_q <= (pass_index_q == '0);
      read_last_q  <= (pass_index_q == LAST_INDEX);
      read_tag_q   <= '{stage: pass_stage_q, lane: pass_lane_q};
      read_a_q     <= stage_a;
      read_b_q     <= stage_b;
      read_coef_q  <= mbt_decim_coefs::HB_COEF[CENTRE];
      for (int j = 0; j < PAIRS; j++) begin
        if (pass_index_q == 3'(j)) begin
          read_coef_q <= mbt_decim_coefs::HB_COEF[2*j];
        end
      end
    end
  end

  // Pair sum
  logic               pre_valid_q;
  logic               pre_first_q;
  logic               pre_last_q;
  logic signed [24:0] pre_sum_q;
  coef_t              pre_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
      pre_sum_q   <= '0;
      pre_coef_q  <= '0;
    end else begin
      pre_valid_q <= read_valid_q && !flush_i;
      pre_first_q <= read_first_q;
      pre_last_q  <= read_last_q;
      pre_sum_q   <= 25'(read_a_q) + 25'(read_b_q);
      pre_coef_q  <= read_coef_q;
    end
  end

  // Multiplier
  logic               mac_valid;
  logic signed [47:0] mac_sum;

  mbt_decim_mac #(
      .INTERLEAVE(1)
  ) u_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(pre_valid_q),
      .first_i(pre_first_q),
      .last_i (pre_last_q),
      .coef_i (pre_coef_q),
      .data_i (pre_sum_q),
      .valid_o(mac_valid),
      .sum_o  (mac_sum)
  );

  // Requantize
  logic  round_valid;
  data_t round_data;
  logic  round_sat;

  mbt_round_sat #(
      .IN_W (48),
      .OUT_W(DATA_W),
      .SHIFT(COEF_W - 1)
  ) u_round (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mac_valid && !flush_i),
      .data_i (mac_sum),
      .valid_o(round_valid),
      .data_o (round_data),
      .sat_o  (round_sat)
  );

  // Tag of each output, from the read stage to the rounding output
  tag_t       tag_q          [TAG_DELAY];
  logic [1:0] flush_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TAG_DELAY; i++) begin
        tag_q[i] <= '0;
      end
      flush_shadow_q <= '0;
    end else begin
      tag_q[0] <= read_tag_q;
      for (int i = 1; i < TAG_DELAY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      flush_shadow_q <= {flush_shadow_q[0], flush_i};
    end
  end

  // Output routing
  assign out_valid = round_valid && !flush_i && !(|flush_shadow_q);
  assign feedback_stage = tag_q[TAG_DELAY-1].stage;
  assign to_next = (32'(feedback_stage) + 1) < 32'(active_i);

  always_comb begin
    feedback.valid = out_valid && to_next;
    feedback.lane  = tag_q[TAG_DELAY-1].lane;
    feedback.data  = round_data;
    lane_o.valid   = out_valid && !to_next;
    lane_o.lane    = tag_q[TAG_DELAY-1].lane;
    lane_o.data    = round_data;
  end

  assign sat_o = round_sat && out_valid;

  // Checks
  `MBT_ASSERT(hb_one_grant_a, $onehot0(grant), clk_i, rst_ni)
  `MBT_ASSERT(hb_active_range_a, 32'(active_i) <= STAGES, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(hb_out_valid_known_a, lane_o.valid, clk_i, rst_ni)

endmodule
