// Shared engine for halfbands 2 to 6 with one multiplier. The lane history of
// every stage sits in two one-port RAM banks as circular buffers, one word
// per channel and input instant holding its in-phase and quadrature samples.
// A pass serves one output instant of one stage, 6 steps per lane, and the
// lowest waiting stage goes first. The reads of an in-phase lane fetch the
// quadrature lane's taps too, so both banks are free for writes while the
// quadrature lane is computed.
module mbt_halfband_engine
  import mbt_pkg::*;
#(
    parameter  int unsigned STAGES        = 5,
    parameter  int unsigned CHANNEL_COUNT = CHANNELS,
    localparam int unsigned STAGE_W       = (STAGES > 1) ? $clog2(STAGES) : 1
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
  localparam int unsigned STEPS = PAIRS + 1;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);
  localparam int unsigned LANE_COUNT = 2 * CHANNEL_COUNT;
  localparam int unsigned COUNT_W = (LANE_COUNT > 2) ? $clog2(LANE_COUNT) : 1;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANE_COUNT - 1);
  localparam int unsigned TAG_DELAY = 7;

  // Instants are counted modulo 32 per stage. An odd instant n = 2m + 1
  // completes output m. Odd samples live in 8 slots per bank and even ones,
  // read only as the centre tap, in 4.
  localparam int unsigned INSTANT_W = 5;
  localparam int unsigned OUTPUT_W = INSTANT_W - 1;
  localparam int unsigned FILL_W = 4;
  localparam int unsigned ODD_SLOT_W = 3;
  localparam int unsigned EVEN_SLOT_W = 2;
  localparam int unsigned ODD_WORDS = STAGES * CHANNEL_COUNT << ODD_SLOT_W;
  localparam int unsigned EVEN_WORDS = STAGES * CHANNEL_COUNT << EVEN_SLOT_W;
  localparam int unsigned RAM_DEPTH = 1 << $clog2(ODD_WORDS + EVEN_WORDS);
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORD_W = 2 * DATA_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [INSTANT_W-1:0] instant_t;
  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [FILL_W-1:0] fill_t;

  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    logic [LANE_W-1:0]  lane;
  } tag_t;

  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    output_t            index;
    fill_t              fill;
    logic [LANE_W-1:0]  lane;
    logic [STEP_W-1:0]  step;
  } point_t;

  typedef struct packed {
    logic  bank;
    addr_t addr;
  } location_t;

  // RAM location of a channel's sample of instant n in a stage. The bank is
  // bit 1 of n, so the two taps of a folded pair always sit in different
  // banks.
  function automatic location_t locate(logic [STAGE_W-1:0] stage, logic [CHANNEL_W-1:0] channel,
                                       instant_t instant);
    location_t location;
    location.bank = instant[1];
    if (CHANNEL_COUNT == 1) begin
      if (instant[0]) begin
        location.addr = addr_t'({stage, instant[INSTANT_W-1:2]});
      end else begin
        location.addr = addr_t'(ODD_WORDS) + addr_t'({stage, instant[EVEN_SLOT_W+1:2]});
      end
    end else begin
      if (instant[0]) begin
        location.addr = addr_t'({stage, channel, instant[INSTANT_W-1:2]});
      end else begin
        location.addr = addr_t'(ODD_WORDS) + addr_t'({stage, channel, instant[EVEN_SLOT_W+1:2]});
      end
    end
    return location;
  endfunction

  // Stage count
  // The count is registered to keep the configuration off the RAM address
  // path. It changes only with a flush, and no lane reaches the engine in the
  // two clocks after one.
  logic [HB_COUNT_W-1:0] active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      active_q <= active_i;
    end
  end

  // Stage inputs
  // The flush is kept off the paths from a lane to the RAM address. A lane,
  // request or write in the clock of a flush may reach the RAM, but the flush
  // clears every register it would leave behind.
  lane_sample_t               stage_in          [STAGES];
  lane_sample_t               feedback;
  logic         [STAGE_W-1:0] feedback_stage;
  logic         [ STAGES-1:0] feedback_target_q;
  logic                       to_next_q;

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      stage_in[s] = '0;
    end
    if (active_q != '0) begin
      stage_in[0] = lane_i;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (feedback.valid && feedback_target_q[s]) begin
        stage_in[s] = feedback;
      end
    end
  end

  // Instant counters and requests
  instant_t               instant_q    [STAGES];
  fill_t                  fill_q       [STAGES];
  logic     [COUNT_W-1:0] expected_q   [STAGES];
  logic     [ STAGES-1:0] waiting_q;
  output_t                wait_index_q [STAGES];
  fill_t                  wait_fill_q  [STAGES];
  logic     [ STAGES-1:0] arrival;
  logic     [ STAGES-1:0] request;
  output_t                request_index[STAGES];
  fill_t                  request_fill [STAGES];

  // A request is seen in the clock of the lane 7 that completes the instant,
  // and is held until the engine grants it.
  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      arrival[s] = stage_in[s].valid && (stage_in[s].lane == LAST_LANE) && instant_q[s][0];
      request[s] = waiting_q[s] || arrival[s];
      request_index[s] = waiting_q[s] ? wait_index_q[s] : instant_q[s][INSTANT_W-1:1];
      request_fill[s] = waiting_q[s] ? wait_fill_q[s] : fill_q[s];
    end
  end

  // Arbiter, lowest stage first
  // With one channel the newest word of a stage completes in the clock of
  // its request, and the first read of the pass wants it. We hold every
  // grant while a word arrives or waits for its bank, so the pass reads it
  // from the RAM.
  logic                  grant_hold;
  logic    [ STAGES-1:0] grant_request;
  logic                  busy_q;
  logic                  grant_valid;
  logic    [STAGE_W-1:0] grant_stage;
  output_t               grant_index;
  fill_t                 grant_fill;
  logic    [ STAGES-1:0] grant;

  always_comb begin
    grant_valid = 1'b0;
    grant_stage = '0;
    grant_index = '0;
    grant_fill  = '0;
    grant       = '0;
    if (!busy_q && !grant_hold) begin
      for (int s = STAGES - 1; s >= 0; s--) begin
        if (grant_request[s]) begin
          grant_valid = 1'b1;
          grant_stage = STAGE_W'(s);
          grant_index = request_index[s];
          grant_fill  = request_fill[s];
          grant       = '0;
          grant[s]    = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        instant_q[s]    <= '0;
        fill_q[s]       <= '0;
        expected_q[s]   <= '0;
        wait_index_q[s] <= '0;
        wait_fill_q[s]  <= '0;
      end
      waiting_q <= '0;
    end else if (flush_i) begin
      for (int s = 0; s < STAGES; s++) begin
        instant_q[s]  <= '0;
        fill_q[s]     <= '0;
        expected_q[s] <= '0;
      end
      waiting_q <= '0;
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        if (stage_in[s].valid) begin
          expected_q[s] <= COUNT_W'(stage_in[s].lane) + 1'b1;
          if (stage_in[s].lane == LAST_LANE) begin
            instant_q[s] <= instant_q[s] + 1'b1;
          end
        end
        if (arrival[s]) begin
          if (fill_q[s] != '1) begin
            fill_q[s] <= fill_q[s] + 1'b1;
          end
          wait_index_q[s] <= instant_q[s][INSTANT_W-1:1];
          wait_fill_q[s]  <= fill_q[s];
        end
        waiting_q[s] <= request[s] && !grant[s];
      end
    end
  end

  // Pass counters
  // The read point of a granted pass is taken from the request in the same
  // clock, and the counters hold the next point.
  logic   point_valid;
  point_t point;
  point_t pass_q;

  always_comb begin
    point_valid = grant_valid || busy_q;
    if (grant_valid) begin
      point = '{stage: grant_stage, index: grant_index, fill: grant_fill, lane: '0, step: '0};
    end else begin
      point = pass_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pass_q <= '0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
      pass_q <= '0;
    end else begin
      busy_q <= point_valid && !((point.lane == LAST_LANE) && (point.step == LAST_STEP));
      if (point_valid) begin
        pass_q <= point;
        if (point.step == LAST_STEP) begin
          pass_q.step <= '0;
          pass_q.lane <= point.lane + 1'b1;
        end else begin
          pass_q.step <= point.step + 1'b1;
        end
      end
    end
  end

  // Tap addresses
  // Pair i of output m reads odd instants 2(m - i) + 1 and 2(m - 9 + i) + 1,
  // and the centre tap reads even instant 2m - 8. Taps from before the
  // first instant after a flush are masked, so the RAM is never cleared. The
  // first taps of every waiting stage are found ahead of the grant, which
  // then only selects them.
  typedef struct packed {
    location_t a;
    location_t b;
    location_t centre;
    logic      zero_a;
    logic      zero_b;
    logic      zero_centre;
  } taps_t;

  function automatic taps_t find_taps(point_t at);
    taps_t                   taps;
    logic    [CHANNEL_W-1:0] channel;
    output_t                 index_a;
    output_t                 index_b;
    output_t                 index_centre;
    channel          = at.lane[LANE_W-1:1];
    index_a          = at.index - OUTPUT_W'(at.step);
    index_b          = at.index - OUTPUT_W'(TAPS / 2) + OUTPUT_W'(at.step);
    index_centre     = at.index - OUTPUT_W'(CENTRE / 2);
    taps.a           = locate(at.stage, channel, {index_a, 1'b1});
    taps.b           = locate(at.stage, channel, {index_b, 1'b1});
    taps.centre      = locate(at.stage, channel, {index_centre, 1'b0});
    taps.zero_a      = at.fill < FILL_W'(at.step);
    taps.zero_b      = at.fill < FILL_W'(TAPS / 2) - FILL_W'(at.step);
    taps.zero_centre = at.fill < FILL_W'(CENTRE / 2);
    return taps;
  endfunction

  taps_t pass_taps;
  taps_t first_taps  [STAGES];
  taps_t grant_taps;
  taps_t taps;
  logic  read_pair;
  logic  read_centre;

  always_comb begin
    pass_taps  = find_taps(pass_q);
    grant_taps = '0;
    for (int s = 0; s < STAGES; s++) begin
      first_taps[s] = find_taps(
        '{
            stage: STAGE_W'(s),
            index: request_index[s],
            fill: request_fill[s],
            lane: '0,
            step: '0
        }
      );
      if (grant[s]) begin
        grant_taps = grant_taps | first_taps[s];
      end
    end
    taps = grant_valid ? grant_taps : pass_taps;
  end

  assign read_pair   = grant_valid || (busy_q && !pass_q.lane[0] && (pass_q.step != LAST_STEP));
  assign read_centre = !grant_valid && busy_q && !pass_q.lane[0] && (pass_q.step == LAST_STEP);

  // Write buffers, one per source
  // Source 0 is the input of the lowest stage and source 1 the engine's own
  // output on its way to the next stage. The in-phase sample waits for its
  // quadrature partner, and the word waits for a clock in which its bank is
  // not read.
  localparam int unsigned SOURCES = 2;

  lane_sample_t               source_lane   [SOURCES];
  logic         [STAGE_W-1:0] source_stage  [SOURCES];
  data_t                      held_q        [SOURCES];
  logic         [SOURCES-1:0] pending_q;
  location_t                  pending_at_q  [SOURCES];
  word_t                      pending_word_q[SOURCES];
  logic         [SOURCES-1:0] write_taken;

  instant_t                   source_instant[SOURCES];

  assign source_lane[0]  = stage_in[0];
  assign source_stage[0] = '0;
  assign source_lane[1]  = feedback;
  assign source_stage[1] = feedback_stage + 1'b1;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      source_instant[k] = '0;
      for (int s = 0; s < STAGES; s++) begin
        if (source_stage[k] == STAGE_W'(s)) begin
          source_instant[k] = instant_q[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int k = 0; k < SOURCES; k++) begin
        held_q[k]         <= '0;
        pending_at_q[k]   <= '0;
        pending_word_q[k] <= '0;
      end
    end else if (flush_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q & ~write_taken;
      for (int k = 0; k < SOURCES; k++) begin
        if (source_lane[k].valid) begin
          if (!source_lane[k].lane[0]) begin
            held_q[k] <= source_lane[k].data;
          end else begin
            pending_q[k] <= 1'b1;
            pending_at_q[k] <= locate(
                source_stage[k], source_lane[k].lane[LANE_W-1:1], source_instant[k]
            );
            pending_word_q[k] <= {held_q[k], source_lane[k].data};
          end
        end
      end
    end
  end

  // RAM banks
  // Reads take the bank, and a waiting write goes in the next clock that
  // leaves its bank free, source 0 first. The write word is chosen without
  // the read, which keeps the grant off the write data.
  logic  [1:0] bank_read;
  logic  [1:0] bank_write;
  addr_t       bank_addr    [2];
  word_t       bank_wdata   [2];
  word_t       bank_rdata   [2];

  logic  [1:0] write_wanted;
  logic  [1:0] write_source;

  always_comb begin
    write_taken = '0;
    for (int b = 0; b < 2; b++) begin
      bank_read[b]    = read_pair || (read_centre && (taps.centre.bank == 1'(b)));
      write_wanted[b] = 1'b0;
      write_source[b] = 1'b0;
      for (int k = SOURCES - 1; k >= 0; k--) begin
        if (pending_q[k] && (pending_at_q[k].bank == 1'(b))) begin
          write_wanted[b] = 1'b1;
          write_source[b] = 1'(k);
        end
      end
      bank_write[b] = write_wanted[b] && !bank_read[b];
      bank_wdata[b] = pending_word_q[write_source[b]];
      bank_addr[b]  = pending_at_q[write_source[b]].addr;
      if (read_centre && bank_read[b]) begin
        bank_addr[b] = taps.centre.addr;
      end else if (bank_read[b]) begin
        bank_addr[b] = (taps.a.bank == 1'(b)) ? taps.a.addr : taps.b.addr;
      end
      if (bank_write[b]) begin
        write_taken[write_source[b]] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mbt_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_read[b] || bank_write[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Fetch stage, while the RAM reads
  logic               fetch_valid_q;
  logic               fetch_first_q;
  logic               fetch_last_q;
  logic               fetch_quadrature_q;
  logic  [STEP_W-1:0] fetch_step_q;
  tag_t               fetch_tag_q;
  logic               fetch_bank_a_q;
  logic               fetch_zero_a_q;
  logic               fetch_zero_b_q;
  coef_t              fetch_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q      <= 1'b0;
      fetch_first_q      <= 1'b0;
      fetch_last_q       <= 1'b0;
      fetch_quadrature_q <= 1'b0;
      fetch_step_q       <= '0;
      fetch_tag_q        <= '0;
      fetch_bank_a_q     <= 1'b0;
      fetch_zero_a_q     <= 1'b0;
      fetch_zero_b_q     <= 1'b0;
      fetch_coef_q       <= '0;
    end else begin
      fetch_valid_q      <= point_valid && !flush_i;
      fetch_first_q      <= (point.step == '0);
      fetch_last_q       <= (point.step == LAST_STEP);
      fetch_quadrature_q <= point.lane[0];
      fetch_step_q       <= point.step;
      fetch_tag_q        <= '{stage: point.stage, lane: point.lane};
      fetch_bank_a_q     <= read_centre ? taps.centre.bank : taps.a.bank;
      fetch_zero_a_q     <= read_centre ? taps.zero_centre : taps.zero_a;
      fetch_zero_b_q     <= read_centre || taps.zero_b;
      fetch_coef_q       <= mbt_decim_coefs::HB_COEF[CENTRE];
      for (int j = 0; j < PAIRS; j++) begin
        if (point.step == STEP_W'(j)) begin
          fetch_coef_q <= mbt_decim_coefs::HB_COEF[2*j];
        end
      end
    end
  end

  // Read stage
  // Both pair sums are split at bit 8, the lower parts added here behind the
  // RAM and the upper parts in the next clock, so neither clock holds a
  // 24-bit carry.
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = DATA_W - LOW_W;

  typedef struct packed {
    logic [LOW_W:0]           low;
    logic signed [HIGH_W-1:0] high_a;
    logic signed [HIGH_W-1:0] high_b;
  } split_sum_t;

  word_t                   word_a;
  word_t                   word_b;
  logic                    read_valid_q;
  logic                    read_first_q;
  logic                    read_last_q;
  logic                    read_quadrature_q;
  logic       [STEP_W-1:0] read_step_q;
  tag_t                    read_tag_q;
  coef_t                   read_coef_q;
  split_sum_t              read_in_phase_q;
  split_sum_t              read_quadrature_sum_q;

  assign word_a = fetch_zero_a_q ? '0 : bank_rdata[fetch_bank_a_q];
  assign word_b = fetch_zero_b_q ? '0 : bank_rdata[!fetch_bank_a_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q          <= 1'b0;
      read_first_q          <= 1'b0;
      read_last_q           <= 1'b0;
      read_quadrature_q     <= 1'b0;
      read_step_q           <= '0;
      read_tag_q            <= '0;
      read_coef_q           <= '0;
      read_in_phase_q       <= '0;
      read_quadrature_sum_q <= '0;
    end else begin
      read_valid_q      <= fetch_valid_q && !flush_i;
      read_first_q      <= fetch_first_q;
      read_last_q       <= fetch_last_q;
      read_quadrature_q <= fetch_quadrature_q;
      read_step_q       <= fetch_step_q;
      read_tag_q        <= fetch_tag_q;
      read_coef_q       <= fetch_coef_q;
      if (fetch_valid_q && !fetch_quadrature_q) begin
        read_in_phase_q.low <= (LOW_W + 1)'(word_a[DATA_W+LOW_W-1:DATA_W])
            + (LOW_W + 1)'(word_b[DATA_W+LOW_W-1:DATA_W]);
        read_in_phase_q.high_a <= word_a[WORD_W-1:DATA_W+LOW_W];
        read_in_phase_q.high_b <= word_b[WORD_W-1:DATA_W+LOW_W];
        read_quadrature_sum_q.low <= (LOW_W + 1)'(word_a[LOW_W-1:0])
            + (LOW_W + 1)'(word_b[LOW_W-1:0]);
        read_quadrature_sum_q.high_a <= word_a[DATA_W-1:LOW_W];
        read_quadrature_sum_q.high_b <= word_b[DATA_W-1:LOW_W];
      end
    end
  end

  // Pair sums, upper parts
  // The quadrature sums of an in-phase lane wait six clocks for their lane.
  logic signed [DATA_W:0] in_phase_sum;
  logic signed [DATA_W:0] quadrature_sum;
  logic signed [DATA_W:0] quadrature_q   [STEPS];
  logic                   pre_valid_q;
  logic                   pre_first_q;
  logic                   pre_last_q;
  logic signed [DATA_W:0] pre_sum_q;
  coef_t                  pre_coef_q;

  assign in_phase_sum = {
    (HIGH_W + 1)'(read_in_phase_q.high_a) + (HIGH_W + 1)'(read_in_phase_q.high_b)
        + (HIGH_W + 1)'(read_in_phase_q.low[LOW_W]),
    read_in_phase_q.low[LOW_W-1:0]
  };
  assign quadrature_sum = {
    (HIGH_W + 1)'(read_quadrature_sum_q.high_a) + (HIGH_W + 1)'(read_quadrature_sum_q.high_b)
        + (HIGH_W + 1)'(read_quadrature_sum_q.low[LOW_W]),
    read_quadrature_sum_q.low[LOW_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < STEPS; i++) begin
        quadrature_q[i] <= '0;
      end
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
      pre_sum_q   <= '0;
      pre_coef_q  <= '0;
    end else begin
      pre_valid_q <= read_valid_q && !flush_i;
      pre_first_q <= read_first_q;
      pre_last_q  <= read_last_q;
      pre_coef_q  <= read_coef_q;
      pre_sum_q   <= in_phase_sum;
      for (int i = 0; i < STEPS; i++) begin
        if (read_step_q == STEP_W'(i)) begin
          if (read_quadrature_q) begin
            pre_sum_q <= quadrature_q[i];
          end else if (read_valid_q) begin
            quadrature_q[i] <= quadrature_sum;
          end
        end
      end
    end
  end

  // Multiplier
  logic               mac_valid;
  logic signed [47:0] mac_sum;

  mbt_decim_mac #(
      .PRODUCTS  (1),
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
  // The stage that takes an output is decoded from the tag a clock ahead,
  // which keeps the decode off the path from the output to the RAM address.
  // The stage count may be a clock old here, but it changes only with a
  // flush, and the flush shadow holds back the outputs of the next two clocks.
  logic out_ready;
  logic out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feedback_target_q <= '0;
      to_next_q         <= 1'b0;
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        feedback_target_q[s] <= s > 0 && 32'(tag_q[TAG_DELAY-2].stage) == s - 1;
      end
      to_next_q <= (32'(tag_q[TAG_DELAY-2].stage) + 1) < 32'(active_q);
    end
  end

  assign out_ready = round_valid && !(|flush_shadow_q);
  assign out_valid = out_ready && !flush_i;
  assign feedback_stage = tag_q[TAG_DELAY-1].stage;

  always_comb begin
    feedback.valid = out_ready && to_next_q;
    feedback.lane  = tag_q[TAG_DELAY-1].lane;
    feedback.data  = round_data;
    lane_o.valid   = out_valid && !to_next_q;
    lane_o.lane    = tag_q[TAG_DELAY-1].lane;
    lane_o.data    = round_data;
  end

  assign sat_o = round_sat && out_valid;

  // Grant hold
  if (CHANNEL_COUNT == 1) begin : g_grant_hold
    // An arrival always comes with its word, which holds the grant, so only a
    // waiting request can be granted. The feedback word is known a clock
    // ahead from the rounding valid, the flush shadow and the tag. Both keep
    // the engine's output off the RAM address, with the same grants as before.
    logic [SOURCES-1:0] word_arriving;
    logic               round_ahead_q;
    logic               feedback_arriving_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_ahead_q       <= 1'b0;
        feedback_arriving_q <= 1'b0;
      end else begin
        round_ahead_q <= mac_valid && !flush_i;
        feedback_arriving_q <= round_ahead_q && !flush_i && !flush_shadow_q[0]
            && ((32'(tag_q[TAG_DELAY-2].stage) + 1) < 32'(active_q))
            && tag_q[TAG_DELAY-2].lane[0];
      end
    end

    assign word_arriving[0] = source_lane[0].valid && source_lane[0].lane[0];
    assign word_arriving[1] = feedback_arriving_q;
    assign grant_hold       = |pending_q || |word_arriving;
    assign grant_request    = waiting_q;

    `MBT_ASSERT(hb_grant_after_write_a, grant_valid |-> pending_q == '0, clk_i, rst_ni)
    `MBT_ASSERT(hb_feedback_ahead_a,
                feedback_arriving_q == (source_lane[1].valid && source_lane[1].lane[0]), clk_i,
                rst_ni)
    `MBT_ASSERT(hb_arrival_held_a, |arrival |-> grant_hold, clk_i, rst_ni)
  end else begin : g_no_grant_hold
    assign grant_hold    = 1'b0;
    assign grant_request = request;
  end

  // Checks
  // A new request while the last one of its stage is waiting or in its pass
  // would let the writes overtake the reads in the circular buffers.
  logic [SOURCES-1:0] read_pending_hazard;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      read_pending_hazard[k] = pending_q[k] && bank_read[pending_at_q[k].bank]
          && (bank_addr[pending_at_q[k].bank] == pending_at_q[k].addr);
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage_checks
    `MBT_ASSERT(hb_lane_order_a, stage_in[s].valid |-> (stage_in[s].lane == LANE_W'(expected_q[s])),
                clk_i, rst_ni)
    `MBT_ASSERT(hb_request_overrun_a,
                arrival[s] |-> !(waiting_q[s] || (busy_q && (pass_q.stage == STAGE_W'(s)))), clk_i,
                rst_ni)
  end

  for (genvar k = 0; k < SOURCES; k++) begin : g_source_checks
    `MBT_ASSERT(
        hb_write_overrun_a,
        (source_lane[k].valid && source_lane[k].lane[0]) |-> (!pending_q[k] || write_taken[k]),
        clk_i, rst_ni)
    `MBT_ASSERT(hb_read_before_write_a, !read_pending_hazard[k], clk_i, rst_ni)
  end

  `MBT_ASSERT(hb_feedback_target_a,
              feedback.valid |-> feedback_target_q == STAGES'(1) << (feedback_stage + 1'b1), clk_i,
              rst_ni)
  `MBT_ASSERT(hb_pair_banks_a, read_pair |-> (taps.a.bank != taps.b.bank), clk_i, rst_ni)
  `MBT_ASSERT(hb_one_grant_a, $onehot0(grant), clk_i, rst_ni)
  `MBT_ASSERT(hb_active_range_a, 32'(active_q) <= STAGES, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(hb_out_valid_known_a, lane_o.valid, clk_i, rst_ni)

endmodule
