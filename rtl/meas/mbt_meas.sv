// Measurement unit: channel-0 power, relative amplitude and relative phase
//
// The integrate-and-dump hands over the channel sums and the gain sum at the
// end of each interval. A fixed schedule then takes each active channel
// through one normalizer, one squarer, the log2 unit and the CORDIC, one
// channel every two clocks, and converts the log2 results to dB with one
// constant multiply. The result leaves a fixed number of clocks after the last
// set of the interval, whatever the channel mask.
module mbt_meas
  import mbt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  meas_cfg_t                 cfg_i,
    input  logic                      restart_i,
    input  loop_set_t                 set_i,
    input  logic signed  [LOG2_W-1:0] set_gain_i,
    output meas_result_t              result_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SET_SPACING = 64;
  localparam int unsigned LAST_STEP = 35;
  localparam int unsigned LOG2_LATENCY = 6;
  localparam int unsigned JOB_STAGES = 11;
  localparam int unsigned NORM_W = 22;
  localparam int unsigned SQUARE_IN_W = 16;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned LOG_FIX_W = 23;

  // Schedule, in clocks after dump
  localparam int unsigned GAIN_LOG_STEP = 4;
  localparam int unsigned POWER_STEP = 18;
  localparam int unsigned DB_STEP = 24;
  localparam int unsigned PHASE_STEP = 34;

  localparam db_t DB_MAX = {1'b0, {(DB_W - 1) {1'b1}}};
  localparam db_t DB_MIN = {1'b1, {(DB_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Integrate and dump
  // ---------------------------------------------------------------------------
  logic                                             dump;
  logic       [       CHANNELS-1:0][MEAS_SUM_W-1:0] sum_re;
  logic       [       CHANNELS-1:0][MEAS_SUM_W-1:0] sum_im;
  logic       [MEAS_GAIN_SUM_W-1:0]                 gain_sum;
  logic       [       CHANNELS-1:0]                 dump_active;
  logic       [    SET_INDEX_W-1:0]                 dump_index;
  sat_flags_t                                       dump_flags;
  logic                                             dump_sat;

  mbt_integrate_dump #(
      .SET_SPACING(SET_SPACING)
  ) u_integrate_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .restart_i   (restart_i),
      .set_i       (set_i),
      .set_gain_i  (set_gain_i),
      .dump_o      (dump),
      .sum_re_o    (sum_re),
      .sum_im_o    (sum_im),
      .gain_sum_o  (gain_sum),
      .active_o    (dump_active),
      .last_index_o(dump_index),
      .flags_o     (dump_flags),
      .sat_o       (dump_sat)
  );

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // One-hot step register, so that no step needs a decoder
  logic [  LAST_STEP:1] step_q;
  logic                 busy;
  logic [LAST_STEP-1:0] at;
  logic                 finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[LAST_STEP-1:1], dump};
    end
  end

  assign busy   = |step_q;
  assign at     = {step_q[LAST_STEP-1:1], dump};
  assign finish = step_q[LAST_STEP];

  logic       [   CHANNELS-1:0] rec_active_q;
  logic       [SET_INDEX_W-1:0] rec_index_q;
  sat_flags_t                   rec_flags_q;
  logic                         rec_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_active_q <= CHANNELS'(1);
      rec_index_q  <= '0;
      rec_flags_q  <= '0;
      rec_sat_q    <= 1'b0;
    end else if (dump) begin
      rec_active_q <= dump_active;
      rec_index_q  <= dump_index;
      rec_flags_q  <= dump_flags;
      rec_sat_q    <= dump_sat;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain sum: leading one in two clocks, then scaled into [2^20, 2^21)
  // ---------------------------------------------------------------------------
  localparam int unsigned GAIN_GROUPS = 6;

  logic [GAIN_GROUPS-1:0]      gain_any_q;
  logic [GAIN_GROUPS-1:0][3:0] gain_pos_q;
  logic [            6:0]      lead_q;
  logic [           27:0]      gain_coarse_q;
  logic [           20:0]      gain_norm_q;
  logic [           95:0]      gain_padded;
  logic [            6:0]      gain_drop;

  assign gain_padded = 96'(gain_sum);
  assign gain_drop   = lead_q - 7'd17;

  always_ff @(posedge clk_i) begin
    if (at[0]) begin
      for (int g = 0; g < GAIN_GROUPS; g++) begin
        gain_any_q[g] <= |gain_padded[16*g+:16];
        gain_pos_q[g] <= lead16(gain_padded[16*g+:16]);
      end
    end
    if (at[1]) begin
      lead_q <= '0;
      for (int g = 0; g < GAIN_GROUPS; g++) begin
        if (gain_any_q[g]) begin
          lead_q <= {3'(g), gain_pos_q[g]};
        end
      end
    end
    if (at[2]) begin
      gain_coarse_q <= 28'({gain_sum, 3'd0} >> {gain_drop[6:3], 3'd0});
    end
    if (at[3]) begin
      gain_norm_q <= 21'(gain_coarse_q >> gain_drop[2:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Channel jobs: one channel every two clocks
  // ---------------------------------------------------------------------------
  // The jobs read the sums in place up to step 6. The next set cannot reach
  // them before SET_SPACING clocks, so the sums need no copy.
  localparam int unsigned MARK_GROUPS = 3;

  logic                 job_issue;
  logic [CHANNEL_W-1:0] job_channel;
  logic [ JOB_STAGES:1] job_q;
  logic [ JOB_STAGES:1] job_empty_q;
  logic [CHANNEL_W-1:0] job_tag_q   [1:JOB_STAGES];

  always_comb begin
    job_issue   = 1'b0;
    job_channel = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (at[2*c] && (c == 0 || rec_active_q[c])) begin
        job_issue   = 1'b1;
        job_channel = CHANNEL_W'(c);
      end
    end
  end

  logic signed [MEAS_SUM_W-1:0] job_re;
  logic signed [MEAS_SUM_W-1:0] job_im;
  logic        [MEAS_SUM_W-2:0] marks;
  logic        [          47:0] marks_padded;

  assign job_re = sum_re[job_channel];
  assign job_im = sum_im[job_channel];
  assign marks        = (job_re[MEAS_SUM_W-2:0] ^ job_re[MEAS_SUM_W-1:1])
                      | (job_im[MEAS_SUM_W-2:0] ^ job_im[MEAS_SUM_W-1:1]);
  assign marks_padded = 48'(marks);

  logic signed [ MEAS_SUM_W-1:0]      norm_re_q;
  logic signed [ MEAS_SUM_W-1:0]      norm_im_q;
  logic        [MARK_GROUPS-1:0]      mark_any_q;
  logic        [MARK_GROUPS-1:0][3:0] mark_pos_q;
  logic        [            5:0]      top_q;
  logic signed [           28:0]      coarse_re_q;
  logic signed [           28:0]      coarse_im_q;
  logic signed [     NORM_W-1:0]      vector_re_q;
  logic signed [     NORM_W-1:0]      vector_im_q;
  logic        [   CHANNELS-1:0][5:0] channel_top_q;
  logic        [   CHANNELS-1:0]      channel_empty_q;

  logic        [            5:0]      top;
  logic                               empty;

  always_comb begin
    top   = '0;
    empty = 1'b1;
    for (int g = 0; g < MARK_GROUPS; g++) begin
      if (mark_any_q[g]) begin
        top   = {2'(g), mark_pos_q[g]};
        empty = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q       <= '0;
      job_empty_q <= '0;
    end else begin
      job_q       <= {job_q[JOB_STAGES-1:1], job_issue};
      job_empty_q <= {job_empty_q[JOB_STAGES-1:2], job_q[1] && empty, 1'b0};
    end
  end

  always_ff @(posedge clk_i) begin
    job_tag_q[1] <= job_channel;
    for (int s = 2; s <= JOB_STAGES; s++) begin
      job_tag_q[s] <= job_tag_q[s-1];
    end
    if (job_issue) begin
      norm_re_q <= job_re;
      norm_im_q <= job_im;
      for (int g = 0; g < MARK_GROUPS; g++) begin
        mark_any_q[g] <= |marks_padded[16*g+:16];
        mark_pos_q[g] <= lead16(marks_padded[16*g+:16]);
      end
    end
    if (job_q[1]) begin
      top_q <= top;
      channel_top_q[job_tag_q[1]] <= top;
      channel_empty_q[job_tag_q[1]] <= empty;
    end
    if (job_q[2]) begin
      coarse_re_q <= 29'({norm_re_q, 20'd0} >>> {top_q[5:3], 3'd0});
      coarse_im_q <= 29'({norm_im_q, 20'd0} >>> {top_q[5:3], 3'd0});
    end
    if (job_q[3]) begin
      vector_re_q <= NORM_W'(coarse_re_q >>> top_q[2:0]);
      vector_im_q <= NORM_W'(coarse_im_q >>> top_q[2:0]);
    end
  end

  // Squares through one multiplier, real part first
  // The square is three 8 x 8 pieces. The cross product joins at bit 9, so
  // the pieces are added in two clocks, bits 9 to 15 first and the upper
  // half with that carry on the next.
  localparam int unsigned HALF_W = SQUARE_IN_W / 2;
  localparam int unsigned JOIN_W = SQUARE_IN_W - HALF_W - 1;

  // The operand is registered whole for the cross product and again in halves
  // for the two squares, so that no operand bit drives more than one multiplier
  // array. The copies are kept apart in synthesis.
  (* keep *)logic signed [     SQUARE_IN_W-1:0] square_in_q;
  (* keep *)logic signed [          HALF_W-1:0] square_top_q;
  (* keep *)logic        [          HALF_W-1:0] square_bottom_q;
  logic        [     SQUARE_IN_W-1:0] square_low_q;
  logic        [     SQUARE_IN_W-1:0] square_high_q;
  logic signed [       SQUARE_IN_W:0] square_cross_q;
  logic        [       SQUARE_IN_W:0] square_lower_q;
  logic        [     SQUARE_IN_W-1:0] square_upper_q;
  logic signed [SQUARE_IN_W-JOIN_W:0] square_join_q;
  logic signed [   2*SQUARE_IN_W-1:0] square_qq;
  logic        [         POWER_W-1:0] square_re_q;
  logic        [                16:0] power_low_q;
  logic        [                15:0] power_high_re_q;
  logic        [                15:0] power_high_im_q;
  logic        [         POWER_W-1:0] power_q;

  always_ff @(posedge clk_i) begin
    square_in_q <= job_q[4] ? SQUARE_IN_W'(vector_re_q >>> 6) : SQUARE_IN_W'(vector_im_q >>> 6);
    {square_top_q, square_bottom_q} <= job_q[4] ? SQUARE_IN_W'(vector_re_q >>> 6)
                                                : SQUARE_IN_W'(vector_im_q >>> 6);
    square_low_q <= square_bottom_q * square_bottom_q;
    square_high_q <= $signed(square_top_q) * $signed(square_top_q);
    square_cross_q <= $signed(
        square_in_q[SQUARE_IN_W-1:HALF_W]
    ) * $signed(
        {1'b0, square_in_q[HALF_W-1:0]}
    );
    square_lower_q <= {
      (JOIN_W + 1)'(square_low_q[SQUARE_IN_W-1:HALF_W+1]) + (JOIN_W + 1)'(square_cross_q[JOIN_W-1:0]),
      square_low_q[HALF_W:0]
    };
    square_upper_q <= square_high_q;
    square_join_q <= square_cross_q[SQUARE_IN_W:JOIN_W];
    square_qq <= {
      square_upper_q + SQUARE_IN_W'(square_join_q) + SQUARE_IN_W'(square_lower_q[SQUARE_IN_W]),
      square_lower_q[SQUARE_IN_W-1:0]
    };
    if (job_q[8]) begin
      square_re_q <= square_qq;
    end
    if (job_q[9]) begin
      power_low_q     <= {1'b0, square_re_q[15:0]} + {1'b0, square_qq[15:0]};
      power_high_re_q <= square_re_q[31:16];
      power_high_im_q <= square_qq[31:16];
    end
    if (job_q[10]) begin
      power_q <= {power_high_re_q + power_high_im_q + 16'(power_low_q[16]), power_low_q[15:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Shared log2 and CORDIC
  // ---------------------------------------------------------------------------
  logic                    log_valid_in;
  logic [     POWER_W-1:0] log_value;
  logic [     CHANNEL_W:0] log_tag_in;
  logic                    log_valid;
  logic [             5:0] log_int;
  logic [            15:0] log_frac;
  logic                    log_zero;
  logic [LOG2_LATENCY-1:0] log_busy_q;
  logic [     CHANNEL_W:0] log_tag_q    [LOG2_LATENCY];

  assign log_valid_in = at[GAIN_LOG_STEP] || (job_q[JOB_STAGES] && !job_empty_q[JOB_STAGES]);
  assign log_value    = at[GAIN_LOG_STEP] ? POWER_W'(gain_norm_q) : power_q;
  assign log_tag_in   = at[GAIN_LOG_STEP] ? {1'b1, CHANNEL_W'(0)} : {1'b0, job_tag_q[JOB_STAGES]};

  mbt_log2 #(
      .IN_W(POWER_W)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(log_valid_in),
      .value_i(log_value),
      .valid_o(log_valid),
      .int_o  (log_int),
      .frac_o (log_frac),
      .zero_o (log_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_busy_q <= '0;
    end else begin
      log_busy_q <= {log_busy_q[LOG2_LATENCY-2:0], log_valid_in};
    end
  end

  always_ff @(posedge clk_i) begin
    log_tag_q[0] <= log_tag_in;
    for (int s = 1; s < LOG2_LATENCY; s++) begin
      log_tag_q[s] <= log_tag_q[s-1];
    end
  end

  logic [  CHANNEL_W:0]                log_tag;
  logic [LOG_FIX_W-1:0]                gain_log_q;
  logic [ CHANNELS-1:0][LOG_FIX_W-1:0] power_log_q;
  logic [          6:0]                power_whole;

  assign log_tag     = log_tag_q[LOG2_LATENCY-1];
  assign power_whole = 7'(log_int) + {channel_top_q[log_tag[CHANNEL_W-1:0]], 1'b0} - 7'd28;

  always_ff @(posedge clk_i) begin
    if (log_valid) begin
      if (log_tag[CHANNEL_W]) begin
        gain_log_q <= {lead_q, log_frac};
      end else begin
        power_log_q[log_tag[CHANNEL_W-1:0]] <= {power_whole, log_frac};
      end
    end
  end

  logic                              angle_valid;
  logic signed [         23:0]       angle;
  logic        [CHANNEL_W-1:0]       angle_tag;
  logic signed [ CHANNELS-1:0][23:0] angle_q;

  mbt_cordic #(
      .TAG_W(CHANNEL_W)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(job_q[4] && !job_empty_q[4]),
      .x_i    (24'(vector_re_q)),
      .y_i    (24'(vector_im_q)),
      .tag_i  (job_tag_q[4]),
      .valid_o(angle_valid),
      .angle_o(angle),
      .tag_o  (angle_tag)
  );

  // An empty sum keeps the angle 0 loaded at dump
  always_ff @(posedge clk_i) begin
    if (dump) begin
      angle_q <= '0;
    end else if (angle_valid) begin
      angle_q[angle_tag] <= angle;
    end
  end

  // ---------------------------------------------------------------------------
  // Power and ratios to dB
  // ---------------------------------------------------------------------------
  logic signed [17:0] power_frac_q;
  logic signed [23:0] power_x_q;
  logic signed [ 8:0] power_int;

  assign power_int = 9'(power_log_q[0][LOG_FIX_W-1:16]) - {1'b0, gain_log_q[LOG_FIX_W-1:16], 1'b0}
                   + 9'sd36 + 9'($signed(
      power_frac_q[17:16]
  ));

  always_ff @(posedge clk_i) begin
    if (at[POWER_STEP]) begin
      power_frac_q <= {2'b00, power_log_q[0][15:0]} - {1'b0, gain_log_q[15:0], 1'b0};
    end
    if (at[POWER_STEP+1]) begin
      if (power_int > 9'sd127) begin
        power_x_q <= {1'b0, {23{1'b1}}};
      end else if (power_int < -9'sd128) begin
        power_x_q <= {1'b1, 23'd0};
      end else begin
        power_x_q <= {power_int[7:0], power_frac_q[15:0]};
      end
    end
  end

  logic                              db_valid_in;
  logic signed [         23:0]       db_in;
  logic        [CHANNEL_W-1:0]       db_tag_in;
  logic                              db_valid;
  db_t                               db;
  logic                              db_limited;
  logic        [CHANNEL_W-1:0]       db_tag;

  // Ratios to channel 0, low half at DB_STEP when every power log is in and
  // high half on the next clock. The logs hold still until the next dump.
  localparam int unsigned RATIO_LOW_W = 12;

  logic        [ CHANNELS-1:1][RATIO_LOW_W:0] ratio_low_q;
  logic signed [ CHANNELS-1:1][         23:0] ratio_q;

  always_ff @(posedge clk_i) begin
    if (at[DB_STEP]) begin
      for (int k = 1; k < CHANNELS; k++) begin
        ratio_low_q[k] <= {1'b0, power_log_q[k][RATIO_LOW_W-1:0]}
            - {1'b0, power_log_q[0][RATIO_LOW_W-1:0]};
      end
    end
    if (at[DB_STEP+1]) begin
      for (int k = 1; k < CHANNELS; k++) begin
        ratio_q[k] <= {
          (24 - RATIO_LOW_W)'({1'b0, power_log_q[k][LOG_FIX_W-1:RATIO_LOW_W]})
              - (24 - RATIO_LOW_W)'({1'b0, power_log_q[0][LOG_FIX_W-1:RATIO_LOW_W]})
              - (24 - RATIO_LOW_W)'(ratio_low_q[k][RATIO_LOW_W]),
          ratio_low_q[k][RATIO_LOW_W-1:0]
        };
      end
    end
  end

  always_comb begin
    db_valid_in = 1'b0;
    db_in       = power_x_q;
    db_tag_in   = '0;
    if (at[DB_STEP]) begin
      db_valid_in = 1'b1;
    end
    for (int k = 1; k < CHANNELS; k++) begin
      if (at[DB_STEP+1+k] && rec_active_q[k]) begin
        db_valid_in = 1'b1;
        db_in       = ratio_q[k];
        db_tag_in   = CHANNEL_W'(k);
      end
    end
  end

  mbt_log_db #(
      .TAG_W(CHANNEL_W)
  ) u_log_db (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (db_valid_in),
      .log2_i   (db_in),
      .tag_i    (db_tag_in),
      .valid_o  (db_valid),
      .db_o     (db),
      .limited_o(db_limited),
      .tag_o    (db_tag)
  );

  db_t  [CHANNELS-1:0] db_q;
  logic [CHANNELS-1:0] limited_q;

  always_ff @(posedge clk_i) begin
    if (dump) begin
      limited_q <= '0;
    end else if (db_valid) begin
      db_q[db_tag]      <= db;
      limited_q[db_tag] <= db_limited;
    end
  end

  // ---------------------------------------------------------------------------
  // Relative phase and result
  // ---------------------------------------------------------------------------
  logic signed [CHANNELS-1:1][23:0] phase_q;

  always_ff @(posedge clk_i) begin
    if (at[PHASE_STEP]) begin
      for (int k = 1; k < CHANNELS; k++) begin
        phase_q[k] <= angle_q[k] - angle_q[0];
      end
    end
  end

  logic [CHANNELS-1:0] used;
  logic                result_sat;

  always_comb begin
    used[0] = !channel_empty_q[0];
    for (int k = 1; k < CHANNELS; k++) begin
      used[k] = rec_active_q[k] && !channel_empty_q[k] && !channel_empty_q[0];
    end
  end

  assign result_sat = rec_sat_q || |(used & limited_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_o <= '0;
    end else begin
      result_o.valid <= finish;
      if (finish) begin
        result_o.active     <= rec_active_q;
        result_o.last_index <= rec_index_q;
        result_o.flags      <= rec_flags_q;
        result_o.sat        <= result_sat;
        result_o.power_db   <= channel_empty_q[0] ? DB_MIN : db_q[0];
        for (int k = 1; k < CHANNELS; k++) begin
          if (!rec_active_q[k]) begin
            result_o.rel_db[k]    <= '0;
            result_o.rel_phase[k] <= '0;
          end else begin
            result_o.rel_db[k] <= channel_empty_q[k] ? DB_MIN
                : channel_empty_q[0] ? DB_MAX : db_q[k];
            result_o.rel_phase[k] <= phase_q[k][23:8] + 16'(phase_q[k][7]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers and assertions
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] lead16(input logic [15:0] bits);
    lead16 = '0;
    for (int i = 0; i < 16; i++) begin
      if (bits[i]) begin
        lead16 = 4'(i);
      end
    end
  endfunction

  logic unused_log;
  assign unused_log = log_zero;

  `MBT_ASSERT(dump_when_idle_a, dump |-> !busy, clk_i, rst_ni)
  `MBT_ASSERT(one_result_a, result_o.valid == $past(finish), clk_i, rst_ni)
  `MBT_ASSERT(result_sat_flag_a, finish && result_sat |=> result_o.sat, clk_i, rst_ni)
  `MBT_ASSERT(log_schedule_a, log_valid == log_busy_q[LOG2_LATENCY-1], clk_i, rst_ni)
  `MBT_ASSERT(gain_log_whole_a, log_valid && log_tag[CHANNEL_W] |-> log_int == 6'd20, clk_i, rst_ni)
  `MBT_ASSERT(gain_lead_range_a, at[2] |-> lead_q >= 7'd17 && lead_q <= 7'd84, clk_i, rst_ni)
  `MBT_ASSERT(power_logs_done_a, at[DB_STEP] |-> log_busy_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(angles_done_a, at[PHASE_STEP] |-> !angle_valid, clk_i, rst_ni)
  `MBT_ASSERT(db_done_a, finish |-> !db_valid, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(result_valid_known_a, result_o.valid, clk_i, rst_ni)

endmodule
