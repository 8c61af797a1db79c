// Holdover: frequency and rate estimate, loss and recovery, open-loop NCO load
//
// Every loop sample adds the NCO frequency and rate into interval sums. At the
// end of each C/N0 interval an alpha-beta tracker predicts its frequency to
// the interval midpoint and, if the interval was locked with a good C/N0,
// corrects frequency and rate by shifts. When the sequencer enters HOLDOVER
// the unit writes the extrapolated frequency and the rate into the NCO. The
// arithmetic is sequenced through one chunked adder and one limb multiplier,
// since an interval end comes at most once per 1,200 clocks.
module mbt_holdover
  import mbt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  holdover_cfg_t    cfg_i,
    input  cn0_status_t      cn0_i,
    input  nco_status_t      nco_status_i,
    input  logic             locked_i,
    input  logic             seed_i,
    input  logic             hold_i,
    output nco_cmd_t         nco_cmd_o,
    output holdover_status_t status_o
);

  `include "mbt_assert.svh"

  localparam int unsigned WIDE_W = 72;
  localparam int unsigned OP_W = 33;
  localparam int unsigned DIV_W = 64;
  localparam int unsigned TS_W = 33;
  localparam int unsigned HOLD_LATENCY = 28;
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
    ST_COMMIT,
    ST_HIGH,
    ST_LOW,
    ST_CONVERT,
    ST_DONE,
    ST_LOAD_DT,
    ST_LOAD_EXT,
    ST_LOAD_FREQ,
    ST_LOAD_OUT
  } state_e;

  typedef enum logic [1:0] {
    OP_ADD,
    OP_SUB,
    OP_MUL
  } op_e;

  state_e state_q;

  // Sample labels
  label_t tau;
  logic   tau_settled;

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (2)
  ) u_tau (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (1'b0),
      .add_i    (cn0_i.tick),
      .addend_i (TIME_W'(cfg_i.loop_decim)),
      .sum_o    (tau),
      .settled_o(tau_settled)
  );

  // Interval sums of NCO frequency and rate
  logic first_tick_q;
  logic lock_all_q;
  logic seed_armed_q;
  logic seed_take;

  assign seed_take = cn0_i.tick && (seed_armed_q || seed_i);

  logic [95:0] freq_sum_wide;
  wide_t rate_sum;
  logic freq_settled;
  logic rate_settled;

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (4)
  ) u_freq_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (cn0_i.tick && first_tick_q),
      .add_i    (cn0_i.tick),
      .addend_i (96'(nco_status_i.freq)),
      .sum_o    (freq_sum_wide),
      .settled_o(freq_settled)
  );

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (3)
  ) u_rate_sum (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (cn0_i.tick && first_tick_q),
      .add_i    (cn0_i.tick),
      .addend_i (WIDE_W'(nco_status_i.rate)),
      .sum_o    (rate_sum),
      .settled_o(rate_settled)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tick_q <= 1'b1;
      lock_all_q   <= 1'b0;
    end else if (cn0_i.tick) begin
      first_tick_q <= cn0_i.last;
      lock_all_q   <= (first_tick_q || lock_all_q) && locked_i && !seed_take;
    end
  end

  // Interval end snapshot
  logic [3:0] snap_q;
  logic process_pending_q;
  logic process_start;
  label_t tau_last_q;
  logic [CN0_INTERVAL_LOG2_W-1:0] interval_q;
  logic [19:0] decim_q;
  logic [95:0] freq_snap_q;
  wide_t rate_snap_q;
  logic lock_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q            <= '0;
      process_pending_q <= 1'b0;
    end else begin
      snap_q <= {snap_q[2:0], cn0_i.tick && cn0_i.last};
      if (snap_q[3]) begin
        process_pending_q <= 1'b1;
      end else if (process_start) begin
        process_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cn0_i.tick && cn0_i.last) begin
      tau_last_q <= tau;
      interval_q <= cn0_i.interval_log2;
      decim_q    <= cfg_i.loop_decim;
    end
    if (snap_q[3]) begin
      freq_snap_q <= freq_sum_wide;
      rate_snap_q <= rate_sum;
      lock_snap_q <= lock_all_q;
    end
  end

  // C/N0 counts
  logic    cn0_pending_q;
  cn0_db_t cn0_q;
  logic    cn0_bad_q;
  logic [7:0] below_q;
  logic [7:0] above_q;
  logic [15:0] held_q;
  logic below;
  logic above;

  assign below = cn0_i.no_signal || cn0_i.cn0 < cfg_i.loss_thresh;
  assign above = !cn0_i.no_signal && cn0_i.cn0 >= cfg_i.recovery_thresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_pending_q <= 1'b0;
      cn0_q         <= '0;
      cn0_bad_q     <= 1'b1;
      below_q       <= '0;
      above_q       <= '0;
      held_q        <= '0;
    end else begin
      if (cn0_i.valid) begin
        cn0_pending_q <= 1'b1;
        cn0_q         <= cn0_i.cn0;
        cn0_bad_q     <= cn0_i.no_signal || cn0_i.cn0 < cfg_i.qualify_thresh;
        below_q       <= below ? ((below_q == 8'hff) ? below_q : below_q + 1'b1) : '0;
        above_q       <= above ? ((above_q == 8'hff) ? above_q : above_q + 1'b1) : '0;
      end else if (process_start) begin
        cn0_pending_q <= 1'b0;
      end
      if (!hold_i) begin
        held_q <= '0;
      end else if (cn0_i.valid && held_q != 16'hffff) begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  // Seed capture and load arming
  logic   seed_pending_q;
  freq_t  seed_freq_q;
  rate_t  seed_rate_q;
  label_t seed_tau_q;
  logic   hold_q;
  logic   load_armed_q;
  logic   load_start;
  label_t load_tau_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_armed_q   <= 1'b0;
      seed_pending_q <= 1'b0;
      hold_q         <= 1'b0;
      load_armed_q   <= 1'b0;
    end else begin
      if (seed_take) begin
        seed_armed_q   <= 1'b0;
        seed_pending_q <= 1'b1;
      end else begin
        if (seed_i) begin
          seed_armed_q <= 1'b1;
        end
        if (state_q == ST_SEED) begin
          seed_pending_q <= 1'b0;
        end
      end
      hold_q <= hold_i;
      if (!hold_i || load_start) begin
        load_armed_q <= 1'b0;
      end else if (!hold_q) begin
        load_armed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_take) begin
      seed_freq_q <= nco_status_i.freq;
      seed_rate_q <= nco_status_i.rate;
      seed_tau_q  <= tau;
    end
    if (load_start) begin
      load_tau_q <= tau;
    end
  end

  // Arithmetic engine: add, subtract (x - y) or multiply, one at a time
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

  op_e op_kind_q;
  logic [2:0] add_step_q;
  logic adding_q;
  wide_t op_y_q;
  logic [7:0] op_extra_q;
  wide_t add_sum;
  wide_t add_addend;
  logic add_settled;
  logic mul_done;
  wide_t mul_result;
  wide_t unused_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adding_q   <= 1'b0;
      add_step_q <= '0;
      op_kind_q  <= OP_ADD;
    end else if (op_go && op_kind != OP_MUL) begin
      adding_q   <= 1'b1;
      add_step_q <= '0;
      op_kind_q  <= op_kind;
    end else if (adding_q) begin
      add_step_q <= add_step_q + 1'b1;
      if (add_step_q == 3'd4) begin
        adding_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_go) begin
      op_y_q     <= op_y;
      op_extra_q <= op_extra;
    end
  end

  always_comb begin
    add_addend = '0;
    if (op_go) begin
      add_addend = op_x;
    end else if (adding_q && add_step_q == 3'd0) begin
      add_addend = (op_kind_q == OP_SUB) ? ~op_y_q : op_y_q;
    end else if (adding_q && add_step_q == 3'd1) begin
      add_addend = WIDE_W'(op_extra_q) + WIDE_W'(op_kind_q == OP_SUB);
    end
  end

  mbt_wide_acc #(
      .CHUNK_W(24),
      .CHUNKS (3)
  ) u_adder (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (op_go && op_kind != OP_MUL),
      .add_i    ((op_go && op_kind != OP_MUL) || (adding_q && add_step_q <= 3'd1)),
      .addend_i (add_addend),
      .sum_o    (add_sum),
      .settled_o(add_settled)
  );

  mbt_scale_mult #(
      .OP_W (OP_W),
      .OUT_W(WIDE_W)
  ) u_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (op_go && op_kind == OP_MUL),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .shift_i  (mul_shift),
      .done_o   (mul_done),
      .product_o(unused_product),
      .result_o (mul_result)
  );

  logic add_done;
  assign add_done  = adding_q && add_step_q == 3'd4;
  assign op_done   = add_done || mul_done;
  assign op_result = add_done ? add_sum : mul_result;

  logic  hit;
  logic  hit_rate;
  freq_t limited;
  rate_t limited_rate;

  always_comb begin
    limited      = limit64(op_result, hit);
    limited_rate = limit32(op_result, hit_rate);
  end

  // Limits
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
  rate_t mean_rate_q;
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

  assign span_full = 41'(cfg_i.loop_decim) << interval_q;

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

  assign process_start = state_q == ST_IDLE && process_pending_q && cn0_pending_q;
  assign load_start = state_q == ST_IDLE && !process_start && !process_pending_q &&
      !seed_pending_q && load_armed_q && cn0_i.tick;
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
          op_y    = WIDE_W'(decim_q);
        end
        ST_MID: begin
          op_go   = 1'b1;
          op_kind = OP_SUB;
          op_x    = WIDE_W'(tau_last_q);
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
          mul_a   = operand_t'(mean_rate_q);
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
            qualify_q <= lock_snap_q && !cn0_bad_q && seeded_q;
          end else if (seed_pending_q && !process_pending_q) begin
            state_q <= ST_SEED;
          end else if (load_start) begin
            state_q <= ST_LOAD_DT;
          end
        end
        ST_SEED: begin
          freq_q   <= seed_freq_q;
          rate_q   <= seed_rate_q;
          ref_q    <= seed_tau_q;
          fresh_q  <= 1'b1;
          seeded_q <= 1'b1;
          state_q  <= ST_IDLE;
        end
        ST_PREP: begin
          span_q        <= TS_W'(span_full);
          mean_freq_q   <= freq_t'($signed(freq_snap_q) >>> interval_q);
          mean_rate_q   <= rate_t'(rate_snap_q >>> interval_q);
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
          if (skip) begin
            state_q <= ST_COMMIT;
          end else if (op_done) begin
            step_q     <= WIDE_W'(limited);
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          freq_q  <= (qualify_q && fresh_q) ? mean_freq_q : predict_q;
          ref_q   <= mid_q;
          fresh_q <= fresh_q && !qualify_q;
          state_q <= ST_HIGH;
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
            cmd_q.freq <= limited;
            sat_seen_q <= sat_seen_q || hit;
            state_q    <= ST_LOAD_OUT;
          end
        end
        ST_LOAD_OUT: begin
          cmd_q.valid   <= hold_i;
          cmd_q.mode    <= NCO_LOAD;
          cmd_q.freq_en <= 1'b1;
          cmd_q.rate_en <= 1'b1;
          cmd_q.rate    <= rate_q;
          loaded_q      <= hold_i;
          updated_q     <= 1'b0;
          state_q       <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign nco_cmd_o = cmd_q;

  // Status
  logic sat_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_pulse_q <= 1'b0;
    end else begin
      sat_pulse_q <= (state_q == ST_DONE || state_q == ST_LOAD_OUT) && sat_seen_q;
    end
  end

  assign status_o.low       = below_q != '0;
  assign status_o.loss      = below_q >= cfg_i.loss_count;
  assign status_o.recovered = above_q >= cfg_i.recovery_count;
  assign status_o.timeout   = hold_i && held_q >= cfg_i.timeout;
  assign status_o.loaded    = loaded_q;
  assign status_o.seeded    = seeded_q;
  assign status_o.fresh     = fresh_q;
  assign status_o.updated   = updated_q;
  assign status_o.qualified = qualify_q;
  assign status_o.sat       = sat_pulse_q;
  assign status_o.freq      = freq_q;
  assign status_o.rate      = rate_q;
  assign status_o.cn0       = cn0_q;

  logic unused;
  assign unused = ^{tau_settled, freq_settled, rate_settled, add_settled, divider_busy,
                    unused_product, unused_remainder, quotient[DIV_W-1:32], nco_status_i.clamp_hit,
                    nco_status_i.valid_gap, span_full[40:TS_W], cn0_i.sat};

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

  `MBT_ASSERT(snapshot_free_a, snap_q[3] |-> !process_pending_q, clk_i, rst_ni)
  `MBT_ASSERT(snapshot_settled_a, snap_q[3] |-> freq_settled && rate_settled, clk_i, rst_ni)
  `MBT_ASSERT(process_bounded_a, process_clocks_q < 9'(PROCESS_CLOCKS), clk_i, rst_ni)
  `MBT_ASSERT(span_fits_a, state_q == ST_PREP |-> span_full[40:32] == '0, clk_i, rst_ni)
  `MBT_ASSERT(recip_fits_a, divider_done |-> quotient[DIV_W-1:32] == '0, clk_i, rst_ni)
  `MBT_ASSERT(load_only_in_hold_a, nco_cmd_o.valid |-> hold_i, clk_i, rst_ni)
  `MBT_ASSERT(one_load_a, nco_cmd_o.valid |-> !$past(loaded_q), clk_i, rst_ni)
  `MBT_ASSERT(load_latency_a, nco_cmd_o.valid |-> load_clocks_q == 6'(HOLD_LATENCY), clk_i, rst_ni)
  `MBT_ASSERT(label_settled_a, cn0_i.tick |-> tau_settled, clk_i, rst_ni)
  `MBT_ASSERT(
      time_fits_a,
      state_q == ST_DT && op_done |-> op_result[TIME_W-1:OP_W-1] == '0 || op_result[TIME_W-1:OP_W-1] == '1,
      clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(cmd_known_a, nco_cmd_o.valid, clk_i, rst_ni)

endmodule
