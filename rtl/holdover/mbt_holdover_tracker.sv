// Alpha-beta tracker of the held frequency and rate, and the NCO load. At
// each interval end it predicts to the interval midpoint, corrects by shifts
// when the interval qualifies, stops at the tracking limits and converts the
// rate to NCO units. All of it runs through one chunked adder, one limb
// multiplier and the shared divider, since an interval ends at most once per
// 1,200 clocks.
module mbt_holdover_tracker
  import mbt_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input holdover_cfg_t cfg_i,
    input freq_t         limit_lo_i,
    input freq_t         limit_hi_i,
    input logic          third_order_i,
    input logic          hold_i,

    // Ticks and the interval snapshot
    input logic                            tick_i,
    input logic  [             TIME_W-1:0] tau_i,
    input logic                            end_i,
    input logic  [             TIME_W-1:0] tau_last_i,
    input logic  [CN0_INTERVAL_LOG2_W-1:0] interval_i,
    input logic  [                   19:0] decim_i,
    input logic  [                   95:0] freq_sum_i,
    input logic                            locked_i,
    input rate_t                           loop_rate_i,
    input logic                            cn0_valid_i,
    input logic                            cn0_bad_i,

    // Seed and load requests
    input  logic               seed_pending_i,
    input  freq_t              seed_freq_i,
    input  rate_t              seed_rate_i,
    input  logic  [TIME_W-1:0] seed_tau_i,
    output logic               seed_done_o,
    input  logic               load_armed_i,
    output logic               load_start_o,

    output nco_cmd_t nco_cmd_o,
    output freq_t    freq_o,
    output rate_t    rate_o,
    output logic     fresh_o,
    output logic     seeded_o,
    output logic     updated_o,
    output logic     qualified_o,
    output logic     sat_o,
    output logic     loaded_o
);

  `include "mbt_assert.svh"

  localparam int unsigned WIDE_W = 72;
  localparam int unsigned OP_W = 33;
  localparam int unsigned DIV_W = 64;
  localparam int unsigned TS_W = 33;
  localparam int unsigned HOLD_LATENCY = 29;
  localparam int unsigned LOAD_LEAD = HOLD_LATENCY + 7;
  localparam int unsigned PROCESS_CLOCKS = 400;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [OP_W-1:0] operand_t;
  typedef logic [TIME_W-1:0] label_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SEED,
    ST_PREP,
    ST_RECIP,
    ST_HALF,
    ST_MID,
    ST_DT,
    ST_EXT,
    ST_PREDICT,
    ST_FIRST,
    ST_ERROR,
    ST_FREQ,
    ST_RATE_EST,
    ST_LIMIT,
    ST_COMMIT,
    ST_HIGH,
    ST_LOW,
    ST_CONVERT,
    ST_DONE,
    ST_LOAD_DT,
    ST_LOAD_EXT,
    ST_LOAD_FREQ,
    ST_LOAD_LIMIT,
    ST_LOAD_OUT
  } state_e;

  typedef enum logic [1:0] {
    OP_ADD,
    OP_SUB,
    OP_MUL
  } op_e;

  state_e state_q;

  // Interval and C/N0 handshake
  logic   process_pending_q;
  logic   cn0_pending_q;
  logic   process_start;
  logic   load_start;
  label_t load_tau_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      process_pending_q <= 1'b0;
      cn0_pending_q     <= 1'b0;
    end else begin
      if (end_i) begin
        process_pending_q <= 1'b1;
      end else if (process_start) begin
        process_pending_q <= 1'b0;
      end
      if (cn0_valid_i) begin
        cn0_pending_q <= 1'b1;
      end else if (process_start) begin
        cn0_pending_q <= 1'b0;
      end
    end
  end

  assign process_start = state_q == ST_IDLE && process_pending_q && cn0_pending_q;
  assign load_start = state_q == ST_IDLE && !process_start && !process_pending_q &&
      !seed_pending_i && load_armed_i && tick_i;

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      load_tau_q <= tau_i;
    end
  end

  // Arithmetic requests
  logic op_go;
  op_e op_kind;
  wide_t op_x;
  wide_t op_y;
  logic [7:0] op_extra;
  operand_t mul_a;
  operand_t mul_b;
  logic signed [6:0] mul_shift;
  logic op_done;
  wide_t op_result;

  mbt_holdover_engine #(
      .WIDE_W(WIDE_W),
      .OP_W  (OP_W)
  ) u_engine (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .go_i      (op_go),
      .multiply_i(op_kind == OP_MUL),
      .subtract_i(op_kind == OP_SUB),
      .x_i       (op_x),
      .y_i       (op_y),
      .extra_i   (op_extra),
      .a_i       (mul_a),
      .b_i       (mul_b),
      .shift_i   (mul_shift),
      .done_o    (op_done),
      .result_o  (op_result)
  );

  logic  hit;
  logic  hit_rate;
  freq_t limited;
  rate_t limited_rate;

  always_comb begin
    limited      = limit64(op_result, hit);
    limited_rate = limit32(op_result, hit_rate);
  end

  // Format limits
  function automatic freq_t limit64(wide_t value, output logic over);
    over = value[WIDE_W-1:63] != {(WIDE_W - 63) {value[63]}};
    if (!over) return value[63:0];
    return value[WIDE_W-1] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
  endfunction

  function automatic rate_t limit32(wide_t value, output logic over);
    over = value[WIDE_W-1:31] != {(WIDE_W - 31) {value[31]}};
    if (!over) return value[31:0];
    return value[WIDE_W-1] ? {1'b1, 31'd0} : {1'b0, {31{1'b1}}};
  endfunction

  // Estimates
  freq_t freq_q;
  wide_t step_q;
  rate_t rate_q;
  label_t ref_q;
  logic fresh_q;
  logic seeded_q;

  // Work registers
  logic [TS_W-1:0] span_q;
  logic [5:0] span_bits_q;
  freq_t mean_freq_q;
  rate_t first_rate_q;
  label_t mid_q;
  wide_t work_q;
  freq_t predict_q;
  wide_t error_q;
  wide_t high_part_q;
  logic qualify_q;
  logic issued_q;
  logic sat_seen_q;
  logic updated_q;
  logic [40:0] span_full;
  logic [5:0] span_bits;
  logic [DIV_W-1:0] dividend;
  logic divider_start;
  logic divider_busy;
  logic divider_done;
  logic [DIV_W-1:0] quotient;
  logic [TS_W-1:0] unused_remainder;
  logic [31:0] recip_q;
  logic recip_ready_q;
  nco_cmd_t cmd_q;
  logic loaded_q;

  assign span_full = 41'(cfg_i.loop_decim) << interval_i;

  always_comb begin
    span_bits = '0;
    for (int i = 0; i < TS_W; i++) begin
      if (span_q[i]) span_bits = 6'(i + 1);
    end
  end

  assign dividend = ~({DIV_W{1'b1}} << (6'd31 + span_bits));

  mbt_divider #(
      .DIVIDEND_W(DIV_W),
      .DIVISOR_W (TS_W)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divider_start),
      .dividend_i (dividend),
      .divisor_i  (span_q),
      .busy_o     (divider_busy),
      .done_o     (divider_done),
      .quotient_o (quotient),
      .remainder_o(unused_remainder)
  );

  assign divider_start = state_q == ST_RECIP && !issued_q;

  // Operation select
  always_comb begin
    op_go     = 1'b0;
    op_kind   = OP_ADD;
    op_x      = '0;
    op_y      = '0;
    op_extra  = '0;
    mul_a     = '0;
    mul_b     = '0;
    mul_shift = '0;
    if (!issued_q) begin
      unique case (state_q)
        ST_HALF: begin
          op_go   = 1'b1;
          op_kind = OP_SUB;
          op_x    = WIDE_W'(span_q);
          op_y    = WIDE_W'(decim_i);
        end
        ST_MID: begin
          op_go   = 1'b1;
          op_kind = OP_SUB;
          op_x    = WIDE_W'(tau_last_i);
          op_y    = work_q >>> 1;
        end
        ST_DT: begin
          op_go   = fresh_q;
          op_kind = OP_SUB;
          op_x    = WIDE_W'(mid_q);
          op_y    = WIDE_W'(ref_q);
        end
        ST_EXT: begin
          op_go   = fresh_q;
          op_kind = OP_MUL;
          mul_a   = operand_t'(rate_q);
          mul_b   = operand_t'(work_q[OP_W-1:0]);
        end
        ST_PREDICT: begin
          op_go   = 1'b1;
          op_kind = OP_ADD;
          op_x    = WIDE_W'(freq_q);
          op_y    = fresh_q ? work_q : step_q;
        end
        ST_FIRST: begin
          op_go   = qualify_q && fresh_q;
          op_kind = OP_MUL;
          mul_a   = operand_t'(first_rate_q);
          mul_b   = operand_t'(span_q);
        end
        ST_ERROR: begin
          op_go   = qualify_q && !fresh_q;
          op_kind = OP_SUB;
          op_x    = WIDE_W'(mean_freq_q);
          op_y    = WIDE_W'(predict_q);
        end
        ST_FREQ: begin
          op_go   = qualify_q && !fresh_q;
          op_kind = OP_ADD;
          op_x    = WIDE_W'(predict_q);
          op_y    = error_q >>> cfg_i.alpha_shift;
        end
        ST_RATE_EST: begin
          op_go   = qualify_q && !fresh_q;
          op_kind = OP_ADD;
          op_x    = step_q;
          op_y    = error_q >>> cfg_i.beta_shift;
        end
        ST_HIGH: begin
          op_go     = !fresh_q && recip_ready_q;
          op_kind   = OP_MUL;
          mul_a     = operand_t'($signed(step_q[63:32]));
          mul_b     = operand_t'({1'b0, recip_q});
          mul_shift = 7'sd1 - 7'(span_bits_q);
        end
        ST_LOW: begin
          op_go     = !fresh_q;
          op_kind   = OP_MUL;
          mul_a     = operand_t'({1'b0, step_q[31:0]});
          mul_b     = operand_t'({1'b0, recip_q});
          mul_shift = -(7'sd31 + 7'(span_bits_q));
        end
        ST_CONVERT: begin
          op_go   = !fresh_q;
          op_kind = OP_ADD;
          op_x    = high_part_q;
          op_y    = work_q;
        end
        ST_LOAD_DT: begin
          op_go    = 1'b1;
          op_kind  = OP_SUB;
          op_x     = WIDE_W'(load_tau_q);
          op_y     = WIDE_W'(ref_q);
          op_extra = 8'(LOAD_LEAD);
        end
        ST_LOAD_EXT: begin
          op_go   = 1'b1;
          op_kind = OP_MUL;
          mul_a   = operand_t'(rate_q);
          mul_b   = operand_t'(work_q[OP_W-1:0]);
        end
        ST_LOAD_FREQ: begin
          op_go   = 1'b1;
          op_kind = OP_ADD;
          op_x    = WIDE_W'(freq_q);
          op_y    = work_q;
        end
        default: ;
      endcase
    end
  end

  // Tracking limits, compared as 32-bit halves in the clock before use
  freq_t candidate_q;
  freq_t clamped;
  logic  lower_high_lt_q;
  logic  lower_high_eq_q;
  logic  lower_low_lt_q;
  logic  upper_high_gt_q;
  logic  upper_high_eq_q;
  logic  upper_low_gt_q;
  logic  below;
  logic  above;
  logic  outside;

  always_ff @(posedge clk_i) begin
    lower_high_lt_q <= $signed(candidate_q[63:32]) < $signed(limit_lo_i[63:32]);
    lower_high_eq_q <= candidate_q[63:32] == limit_lo_i[63:32];
    lower_low_lt_q  <= candidate_q[31:0] < limit_lo_i[31:0];
    upper_high_gt_q <= $signed(candidate_q[63:32]) > $signed(limit_hi_i[63:32]);
    upper_high_eq_q <= candidate_q[63:32] == limit_hi_i[63:32];
    upper_low_gt_q  <= candidate_q[31:0] > limit_hi_i[31:0];
  end

  assign below   = lower_high_lt_q || (lower_high_eq_q && lower_low_lt_q);
  assign above   = upper_high_gt_q || (upper_high_eq_q && upper_low_gt_q);
  assign outside = below || above;

  always_comb begin
    if (below) begin
      clamped = limit_lo_i;
    end else if (above) begin
      clamped = limit_hi_i;
    end else begin
      clamped = candidate_q;
    end
  end

  // Sequence
  logic skip;
  assign skip = !issued_q && !op_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      issued_q      <= 1'b0;
      freq_q        <= '0;
      step_q        <= '0;
      rate_q        <= '0;
      ref_q         <= '0;
      fresh_q       <= 1'b0;
      seeded_q      <= 1'b0;
      recip_q       <= '0;
      recip_ready_q <= 1'b0;
      sat_seen_q    <= 1'b0;
      updated_q     <= 1'b0;
      qualify_q     <= 1'b0;
      cmd_q         <= '0;
      loaded_q      <= 1'b0;
    end else begin
      updated_q   <= 1'b0;
      cmd_q.valid <= 1'b0;
      if (op_go) begin
        issued_q <= 1'b1;
      end
      if (op_done) begin
        issued_q <= 1'b0;
      end
      if (divider_done) begin
        recip_q       <= quotient[31:0];
        recip_ready_q <= 1'b1;
      end
      if (!hold_i) begin
        loaded_q <= 1'b0;
      end

      unique case (state_q)
        ST_IDLE: begin
          sat_seen_q <= 1'b0;
          if (process_start) begin
            state_q   <= ST_PREP;
            qualify_q <= locked_i && !cn0_bad_i && seeded_q;
          end else if (seed_pending_i && !process_pending_q) begin
            state_q <= ST_SEED;
          end else if (load_start) begin
            state_q <= ST_LOAD_DT;
          end
        end
        ST_SEED: begin
          freq_q   <= seed_freq_i;
          rate_q   <= seed_rate_i;
          ref_q    <= seed_tau_i;
          fresh_q  <= 1'b1;
          seeded_q <= 1'b1;
          state_q  <= ST_IDLE;
        end
        ST_PREP: begin
          span_q        <= TS_W'(span_full);
          mean_freq_q   <= freq_t'($signed(freq_sum_i) >>> interval_i);
          first_rate_q  <= third_order_i ? loop_rate_i : rate_q;
          recip_ready_q <= 1'b0;
          state_q       <= ST_RECIP;
        end
        ST_RECIP: begin
          span_bits_q <= span_bits;
          if (!issued_q) begin
            issued_q <= 1'b1;
          end else begin
            issued_q <= 1'b0;
            state_q  <= ST_HALF;
          end
        end
        ST_HALF: begin
          if (op_done) begin
            work_q  <= op_result;
            state_q <= ST_MID;
          end
        end
        ST_MID: begin
          if (op_done) begin
            mid_q   <= label_t'(op_result);
            state_q <= ST_DT;
          end
        end
        ST_DT: begin
          if (skip) begin
            state_q <= ST_EXT;
          end else if (op_done) begin
            work_q  <= WIDE_W'(operand_t'(op_result[OP_W-1:0]));
            state_q <= ST_EXT;
          end
        end
        ST_EXT: begin
          if (skip) begin
            state_q <= ST_PREDICT;
          end else if (op_done) begin
            work_q  <= op_result;
            state_q <= ST_PREDICT;
          end
        end
        ST_PREDICT: begin
          if (op_done) begin
            predict_q  <= limited;
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_FIRST;
          end
        end
        ST_FIRST: begin
          if (skip) begin
            state_q <= ST_ERROR;
          end else if (op_done) begin
            step_q     <= WIDE_W'(limited);
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_ERROR;
          end
        end
        ST_ERROR: begin
          if (skip) begin
            state_q <= ST_FREQ;
          end else if (op_done) begin
            error_q <= op_result;
            state_q <= ST_FREQ;
          end
        end
        ST_FREQ: begin
          if (skip) begin
            state_q <= ST_RATE_EST;
          end else if (op_done) begin
            predict_q  <= limited;
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_RATE_EST;
          end
        end
        ST_RATE_EST: begin
          candidate_q <= (qualify_q && fresh_q) ? mean_freq_q : predict_q;
          if (skip) begin
            state_q <= ST_LIMIT;
          end else if (op_done) begin
            step_q     <= WIDE_W'(limited);
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_LIMIT;
          end
        end
        ST_LIMIT: begin
          state_q <= ST_COMMIT;
        end
        ST_COMMIT: begin
          freq_q  <= clamped;
          ref_q   <= mid_q;
          fresh_q <= fresh_q && !qualify_q;
          if (outside) begin
            step_q     <= '0;
            rate_q     <= '0;
            sat_seen_q <= 1'b1;
            state_q    <= ST_DONE;
          end else begin
            state_q <= ST_HIGH;
          end
        end
        ST_HIGH: begin
          if (fresh_q) begin
            state_q <= ST_DONE;
          end else if (op_done) begin
            high_part_q <= op_result;
            state_q     <= ST_LOW;
          end
        end
        ST_LOW: begin
          if (op_done) begin
            work_q  <= op_result;
            state_q <= ST_CONVERT;
          end
        end
        ST_CONVERT: begin
          if (op_done) begin
            rate_q     <= limited_rate;
            sat_seen_q <= sat_seen_q || hit_rate;
            state_q    <= ST_DONE;
          end
        end
        ST_DONE: begin
          updated_q <= 1'b1;
          state_q   <= ST_IDLE;
        end
        ST_LOAD_DT: begin
          if (op_done) begin
            work_q  <= WIDE_W'(operand_t'(op_result[OP_W-1:0]));
            state_q <= ST_LOAD_EXT;
          end
        end
        ST_LOAD_EXT: begin
          if (op_done) begin
            work_q  <= op_result;
            state_q <= ST_LOAD_FREQ;
          end
        end
        ST_LOAD_FREQ: begin
          if (op_done) begin
            candidate_q <= limited;
            sat_seen_q  <= sat_seen_q || hit;
            state_q     <= ST_LOAD_LIMIT;
          end
        end
        ST_LOAD_LIMIT: begin
          state_q <= ST_LOAD_OUT;
        end
        ST_LOAD_OUT: begin
          cmd_q.valid   <= hold_i;
          cmd_q.mode    <= NCO_LOAD;
          cmd_q.freq_en <= 1'b1;
          cmd_q.rate_en <= 1'b1;
          cmd_q.freq    <= clamped;
          cmd_q.rate    <= outside ? '0 : rate_q;
          loaded_q      <= hold_i;
          updated_q     <= 1'b0;
          state_q       <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end


  // A hold that falls while the load is on its way cancels it
  assign nco_cmd_o.valid   = cmd_q.valid && hold_i;
  assign nco_cmd_o.mode    = cmd_q.mode;
  assign nco_cmd_o.freq_en = cmd_q.freq_en;
  assign nco_cmd_o.rate_en = cmd_q.rate_en;
  assign nco_cmd_o.freq    = cmd_q.freq;
  assign nco_cmd_o.rate    = cmd_q.rate;

  // Status
  logic sat_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_pulse_q <= 1'b0;
    end else begin
      sat_pulse_q <= (state_q == ST_DONE && sat_seen_q) ||
          (state_q == ST_LOAD_OUT && (sat_seen_q || outside));
    end
  end

  assign seed_done_o  = state_q == ST_SEED;
  assign load_start_o = load_start;
  assign freq_o       = freq_q;
  assign rate_o       = rate_q;
  assign fresh_o      = fresh_q;
  assign seeded_o     = seeded_q;
  assign updated_o    = updated_q;
  assign qualified_o  = qualify_q;
  assign sat_o        = sat_pulse_q;
  assign loaded_o     = loaded_q;

  logic unused;
  assign unused = ^{divider_busy, unused_remainder,
                    quotient[DIV_W-1:32], span_full[40:TS_W], cfg_i.loss_thresh,
                    cfg_i.recovery_thresh, cfg_i.qualify_thresh, cfg_i.loss_count,
                    cfg_i.recovery_count, cfg_i.timeout};

  // Checks
  logic [8:0] process_clocks_q;
  logic [5:0] load_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      process_clocks_q <= '0;
      load_clocks_q    <= '0;
    end else begin
      process_clocks_q <= (state_q == ST_IDLE) ? '0 : process_clocks_q + 1'b1;
      load_clocks_q    <= load_start ? 6'd1 : ((load_clocks_q != '0) ? load_clocks_q + 1'b1 : '0);
    end
  end

  `MBT_ASSERT(snapshot_free_a, end_i |-> !process_pending_q, clk_i, rst_ni)
  `MBT_ASSERT(process_bounded_a, process_clocks_q < 9'(PROCESS_CLOCKS), clk_i, rst_ni)
  `MBT_ASSERT(span_fits_a, state_q == ST_PREP |-> span_full[40:32] == '0, clk_i, rst_ni)
  `MBT_ASSERT(recip_fits_a, divider_done |-> quotient[DIV_W-1:32] == '0, clk_i, rst_ni)
  `MBT_ASSERT(load_only_in_hold_a, nco_cmd_o.valid |-> hold_i, clk_i, rst_ni)
  `MBT_ASSERT(one_load_a, nco_cmd_o.valid |-> !$past(loaded_q), clk_i, rst_ni)
  `MBT_ASSERT(load_latency_a, nco_cmd_o.valid |-> load_clocks_q == 6'(HOLD_LATENCY), clk_i, rst_ni)
  `MBT_ASSERT(load_inside_limits_a, nco_cmd_o.valid && $stable(limit_lo_i) && $stable(limit_hi_i)
                                    |-> $signed(nco_cmd_o.freq) >= $signed(limit_lo_i) && $signed
                                    (nco_cmd_o.freq) <= $signed(limit_hi_i), clk_i, rst_ni)
  `MBT_ASSERT(load_at_limit_stops_a, state_q == ST_LOAD_OUT && outside |=> cmd_q.rate == '0, clk_i,
              rst_ni)
  `MBT_ASSERT(limit_clears_rate_a,
              state_q == ST_COMMIT && outside |=> rate_q == '0 && step_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(
      time_fits_a,
      state_q == ST_DT && op_done |-> op_result[TIME_W-1:OP_W-1] == '0 || op_result[TIME_W-1:OP_W-1] == '1,
      clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(cmd_known_a, nco_cmd_o.valid, clk_i, rst_ni)

endmodule
