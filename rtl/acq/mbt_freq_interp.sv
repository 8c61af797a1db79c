// Decision arithmetic after a peak search. It forms the noise power, takes
// log2 of the window power, the noise power and the noise bin count to give the
// window-to-noise-density metric without a divide. For a verification it also
// divides out the noise density, takes it off every window bin (limited at
// zero) and computes the weighted mean of what is left to 1/64 bin. Wide sums
// go through one shared carry-select adder, three clocks per add.
module mbt_freq_interp #(
    localparam int unsigned POWER_W = 36,
    localparam int unsigned WINDOW_W = 40,
    localparam int unsigned INBAND_W = 48,
    localparam int unsigned COUNT_W = 12,
    localparam int unsigned METRIC_W = 18,
    localparam int unsigned FRAC_W = 16,
    localparam int unsigned TAPS = 7,
    localparam int unsigned LOG_W = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       abort_i,
    input  logic                       start_i,
    input  logic                       want_frac_i,
    input  logic signed [ COUNT_W-1:0] noise_bins_i,
    input  logic        [WINDOW_W-1:0] window_power_i,
    input  logic        [INBAND_W-1:0] inband_power_i,
    input  logic        [ POWER_W-1:0] neighbours_i  [TAPS],
    output logic                       busy_o,
    output logic                       done_o,
    output logic signed [METRIC_W-1:0] metric_o,
    output logic signed [  FRAC_W-1:0] frac_o,
    output logic        [   LOG_W-1:0] window_log2_o
);

  `include "mbt_assert.svh"

  localparam int unsigned ACC_W = 48;
  localparam int unsigned POS_W = 6;
  localparam int unsigned DIVIDEND_W = 46;
  localparam int unsigned DIVISOR_W = 20;
  localparam int unsigned TERMS = 8;
  localparam int unsigned DEN_W = POWER_W + 3;

  typedef enum logic [3:0] {
    IP_IDLE,
    IP_NOISE,
    IP_LOG,
    IP_METRIC,
    IP_CLEAN,
    IP_DEN,
    IP_SUM,
    IP_ABS,
    IP_SCALE,
    IP_SHIFT,
    IP_DIVIDE,
    IP_WAIT,
    IP_ROUND,
    IP_DONE
  } interp_state_e;

  // ---------------------------------------------------------------------------
  // Shared adder: acc +/- operand in three clocks
  // ---------------------------------------------------------------------------
  // The first clock registers the selected operands. The second adds three
  // 16-bit parts side by side, the upper two both with and without a carry in,
  // and the third picks the upper parts by the carries below them.
  localparam int unsigned PART_W = 16;

  logic [ ACC_W-1:0] add_a;
  logic [ ACC_W-1:0] add_b_eff;
  logic              add_subtract;
  logic [       1:0] add_phase_q;
  logic              add_last;
  logic [ ACC_W-1:0] op_a_q;
  logic [ ACC_W-1:0] op_b_q;
  logic              op_carry_q;
  logic [  PART_W:0] part_low_q;
  logic [  PART_W:0] part_mid_zero_q;
  logic [  PART_W:0] part_mid_one_q;
  logic [PART_W-1:0] part_high_zero_q;
  logic [PART_W-1:0] part_high_one_q;
  logic [  PART_W:0] part_mid;
  logic [ ACC_W-1:0] add_sum;

  assign add_last = (add_phase_q == 2'd2);
  assign part_mid = part_low_q[PART_W] ? part_mid_one_q : part_mid_zero_q;
  assign add_sum = {
    part_mid[PART_W] ? part_high_one_q : part_high_zero_q,
    part_mid[PART_W-1:0],
    part_low_q[PART_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_a_q           <= '0;
      op_b_q           <= '0;
      op_carry_q       <= 1'b0;
      part_low_q       <= '0;
      part_mid_zero_q  <= '0;
      part_mid_one_q   <= '0;
      part_high_zero_q <= '0;
      part_high_one_q  <= '0;
    end else begin
      op_a_q <= add_a;
      op_b_q <= add_b_eff;
      op_carry_q <= add_subtract;
      part_low_q       <= {1'b0, op_a_q[PART_W-1:0]} + {1'b0, op_b_q[PART_W-1:0]}
          + (PART_W + 1)'(op_carry_q);
      part_mid_zero_q <= {1'b0, op_a_q[2*PART_W-1:PART_W]} + {1'b0, op_b_q[2*PART_W-1:PART_W]};
      part_mid_one_q   <= {1'b0, op_a_q[2*PART_W-1:PART_W]} + {1'b0, op_b_q[2*PART_W-1:PART_W]}
          + (PART_W + 1)'(1);
      part_high_zero_q <= op_a_q[ACC_W-1:2*PART_W] + op_b_q[ACC_W-1:2*PART_W];
      part_high_one_q <= op_a_q[ACC_W-1:2*PART_W] + op_b_q[ACC_W-1:2*PART_W] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Log2 in Q8.8: leading one, then eight mantissa bits through the table
  // ---------------------------------------------------------------------------
  function automatic logic [POS_W-1:0] leading_one(input logic [ACC_W-1:0] value);
    leading_one = '0;
    for (int unsigned k = 0; k < ACC_W; k++) begin
      if (value[k]) leading_one = POS_W'(k);
    end
  endfunction

  logic [ACC_W-1:0] log_operand;
  logic [ACC_W-1:0] log_operand_q;
  logic [POS_W-1:0] log_position_q;
  logic             log_zero_q;
  logic [      7:0] log_mantissa;
  logic [      7:0] log_mantissa_q;
  logic [POS_W-1:0] log_whole_q;
  logic             log_empty_q;
  logic [LOG_W-1:0] log_value;

  // Eight bits below the leading one, zero-filled on the right. The shift and
  // the table read are registered apart.
  assign log_mantissa = 8'({log_operand_q, 8'b0} >> log_position_q);
  assign log_value = log_empty_q ? '0 :
      {2'b00, log_whole_q, 8'b0} + LOG_W'(mbt_acq_tables::LOG2_FRAC[log_mantissa_q]);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  interp_state_e                  state_q;
  logic                           want_frac_q;
  logic          [     ACC_W-1:0] acc_q;
  logic          [           2:0] step_q;
  logic          [     LOG_W-1:0] log_window_q;
  logic          [     LOG_W-1:0] log_noise_q;
  logic          [     LOG_W-1:0] log_bins_q;
  logic signed   [  METRIC_W-1:0] metric_q;
  logic signed   [    FRAC_W-1:0] frac_q;
  logic                           negative_q;
  logic          [     POS_W-1:0] window_shift_q;
  logic          [DIVIDEND_W-1:0] dividend_q;
  logic          [ DIVISOR_W-1:0] divisor_q;
  logic                           done_q;
  logic                           zero_window_q;
  logic                           density_phase_q;
  logic          [   POWER_W-1:0] density_q;
  logic          [   POWER_W-1:0] clean_q         [TAPS];
  logic          [     DEN_W-1:0] den_q;
  logic                           last_tap;

  logic                           divider_start;
  logic                           divider_busy;
  logic                           divider_done;
  logic          [DIVIDEND_W-1:0] quotient;
  logic          [ DIVISOR_W-1:0] remainder;

  // Terms of the three passes over the window: the bins less the density
  // (CLEAN), their sum (DEN) and the weighted sum +t(c+1), -t(c-1), +2t(c+2),
  // -2t(c-2), +3t(c+3), -3t(c-3) (SUM). The term of the next step is
  // registered one clock ahead of its add, already inverted when it is to be
  // subtracted, so the select mux stays out of the adder path.
  typedef enum logic [1:0] {
    TERM_CLEAN,
    TERM_DEN,
    TERM_SUM
  } term_pass_e;

  term_pass_e             term_pass;
  logic       [      2:0] term_select;
  logic       [ACC_W-1:0] term_value;
  logic                   term_negative;
  logic       [ACC_W-1:0] term_q;
  logic                   term_negative_q;

  assign last_tap = (step_q == 3'(TAPS - 1));

  always_comb begin
    term_pass   = TERM_CLEAN;
    term_select = '0;
    case (state_q)
      IP_CLEAN: begin
        term_pass   = (add_last && last_tap) ? TERM_DEN : TERM_CLEAN;
        term_select = (add_last && !last_tap) ? step_q + 1'b1 : add_last ? '0 : step_q;
      end
      IP_DEN: begin
        term_pass   = (add_last && last_tap) ? TERM_SUM : TERM_DEN;
        term_select = (add_last && !last_tap) ? step_q + 1'b1 : add_last ? '0 : step_q;
      end
      IP_SUM: begin
        term_pass   = TERM_SUM;
        term_select = add_last ? step_q + 1'b1 : step_q;
      end
      default: ;
    endcase
  end

  always_comb begin
    term_value    = '0;
    term_negative = 1'b0;
    case (term_pass)
      TERM_CLEAN: term_value = (term_select < 3'(TAPS)) ? ACC_W'(neighbours_i[term_select]) : '0;
      TERM_DEN:   term_value = (term_select < 3'(TAPS)) ? ACC_W'(clean_q[term_select]) : '0;
      default: begin
        case (term_select)
          3'd0: term_value = ACC_W'(clean_q[4]);
          3'd1: term_value = ACC_W'(clean_q[2]);
          3'd2: term_value = ACC_W'(clean_q[5]) << 1;
          3'd3: term_value = ACC_W'(clean_q[1]) << 1;
          3'd4: term_value = ACC_W'(clean_q[6]);
          3'd5: term_value = ACC_W'(clean_q[6]) << 1;
          3'd6: term_value = ACC_W'(clean_q[0]);
          default: term_value = ACC_W'(clean_q[0]) << 1;
        endcase
        term_negative = (term_select == 3'd1) || (term_select == 3'd3) ||
            (term_select == 3'd6) || (term_select == 3'd7);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q          <= '0;
      term_negative_q <= 1'b0;
    end else begin
      term_q          <= term_negative ? ~term_value : term_value;
      term_negative_q <= term_negative;
    end
  end

  // Each cleaned bin is limited at zero and written a clock after its
  // subtraction, which keeps the clamp and the write select off the adder.
  logic               clean_write_q;
  logic [        2:0] clean_index_q;
  logic [POWER_W-1:0] clean_diff_q;
  logic               clean_negative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_write_q    <= 1'b0;
      clean_index_q    <= '0;
      clean_diff_q     <= '0;
      clean_negative_q <= 1'b0;
      clean_q          <= '{default: '0};
    end else begin
      clean_write_q    <= (state_q == IP_CLEAN) && add_last && !abort_i;
      clean_index_q    <= step_q;
      clean_diff_q     <= POWER_W'(add_sum);
      clean_negative_q <= add_sum[ACC_W-1];
      if (clean_write_q) begin
        clean_q[clean_index_q] <= clean_negative_q ? '0 : clean_diff_q;
      end
    end
  end

  // Adder operand modes as flags that track IP_NOISE, IP_CLEAN and IP_ABS, so
  // no state decode sits in front of the adder
  logic noise_mode_q;
  logic clean_mode_q;
  logic abs_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_mode_q <= 1'b0;
      clean_mode_q <= 1'b0;
      abs_mode_q   <= 1'b0;
    end else if (abort_i) begin
      noise_mode_q <= 1'b0;
      clean_mode_q <= 1'b0;
      abs_mode_q   <= 1'b0;
    end else begin
      if (state_q == IP_WAIT && divider_done && density_phase_q) begin
        clean_mode_q <= 1'b1;
      end else if (state_q == IP_CLEAN && add_last && last_tap) begin
        clean_mode_q <= 1'b0;
      end
      if (state_q == IP_IDLE && start_i) begin
        noise_mode_q <= 1'b1;
      end else if (state_q == IP_NOISE && add_last) begin
        noise_mode_q <= 1'b0;
      end
      if (state_q == IP_SUM && add_last && step_q == 3'(TERMS - 1)) begin
        abs_mode_q <= 1'b1;
      end else if (state_q == IP_ABS && (!acc_q[ACC_W-1] || add_last)) begin
        abs_mode_q <= 1'b0;
      end
    end
  end

  // A subtracted operand enters inverted, with the carry-in set
  always_comb begin
    add_a        = acc_q;
    add_b_eff    = term_q;
    add_subtract = term_negative_q;
    log_operand  = ACC_W'(window_power_i);
    if (noise_mode_q) begin
      add_a        = ACC_W'(inband_power_i);
      add_b_eff    = ~ACC_W'(window_power_i);
      add_subtract = 1'b1;
    end else if (clean_mode_q) begin
      add_a        = term_q;
      add_b_eff    = ~ACC_W'(density_q);
      add_subtract = 1'b1;
    end else if (abs_mode_q) begin
      add_a        = '0;
      add_b_eff    = ~acc_q;
      add_subtract = 1'b1;
    end
    case (step_q)
      3'd0: log_operand = ACC_W'(window_power_i);
      3'd1: log_operand = acc_q;
      default: log_operand = ACC_W'(unsigned'(noise_bins_i));
    endcase
  end

  assign divider_start = (state_q == IP_DIVIDE) && !divider_busy;

  // A density beyond the bin width clears every bin anyway
  logic [POWER_W-1:0] density;
  assign density = (|quotient[DIVIDEND_W-1:POWER_W]) ? '1 : quotient[POWER_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= IP_IDLE;
      want_frac_q     <= 1'b0;
      acc_q           <= '0;
      step_q          <= '0;
      add_phase_q     <= '0;
      log_operand_q   <= '0;
      log_position_q  <= '0;
      log_zero_q      <= 1'b1;
      log_mantissa_q  <= '0;
      log_whole_q     <= '0;
      log_empty_q     <= 1'b1;
      log_window_q    <= '0;
      log_noise_q     <= '0;
      log_bins_q      <= '0;
      metric_q        <= '0;
      frac_q          <= '0;
      negative_q      <= 1'b0;
      window_shift_q  <= '0;
      dividend_q      <= '0;
      divisor_q       <= '0;
      done_q          <= 1'b0;
      zero_window_q   <= 1'b0;
      density_phase_q <= 1'b0;
      density_q       <= '0;
      den_q           <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        state_q <= IP_IDLE;
      end else begin
        case (state_q)
          IP_IDLE: begin
            if (start_i) begin
              state_q     <= IP_NOISE;
              want_frac_q <= want_frac_i;
              add_phase_q <= '0;
              frac_q      <= '0;
            end
          end

          // Noise power, inband minus window
          IP_NOISE: begin
            add_phase_q <= add_last ? '0 : add_phase_q + 1'b1;
            if (add_last) begin
              acc_q   <= add_sum;
              step_q  <= '0;
              state_q <= IP_LOG;
            end
          end

          // Three logs through a three-stage pipe: window, noise, bins
          IP_LOG: begin
            step_q         <= step_q + 1'b1;
            log_operand_q  <= log_operand;
            log_position_q <= leading_one(log_operand);
            log_zero_q     <= (log_operand == '0);
            log_mantissa_q <= log_mantissa;
            log_whole_q    <= log_position_q;
            log_empty_q    <= log_zero_q;
            case (step_q)
              3'd2: log_window_q <= log_value;
              3'd3: log_noise_q <= log_value;
              3'd4: begin
                log_bins_q <= (noise_bins_i > 0) ? log_value : '0;
                state_q    <= IP_METRIC;
              end
              default: ;
            endcase
          end

          // The noise power is still in acc_q and goes to the divider
          IP_METRIC: begin
            metric_q <= $signed(
                {2'b00, log_window_q}
            ) - $signed(
                {2'b00, log_noise_q}
            ) + $signed(
                {2'b00, log_bins_q}
            );
            dividend_q <= DIVIDEND_W'(acc_q);
            divisor_q <= (noise_bins_i > 0) ? DIVISOR_W'(unsigned'(noise_bins_i)) : '0;
            density_phase_q <= 1'b1;
            step_q <= '0;
            add_phase_q <= '0;
            state_q <= want_frac_q ? IP_DIVIDE : IP_DONE;
          end

          // Window bins less the density, limited at zero
          IP_CLEAN: begin
            add_phase_q <= add_last ? '0 : add_phase_q + 1'b1;
            if (add_last) begin
              step_q <= last_tap ? '0 : step_q + 1'b1;
              if (last_tap) begin
                acc_q   <= '0;
                state_q <= IP_DEN;
              end
            end
          end

          // Sum of the cleaned bins
          IP_DEN: begin
            add_phase_q <= add_last ? '0 : add_phase_q + 1'b1;
            if (add_last) begin
              step_q <= last_tap ? '0 : step_q + 1'b1;
              if (last_tap) begin
                den_q   <= DEN_W'(add_sum);
                acc_q   <= '0;
                state_q <= IP_SUM;
              end else begin
                acc_q <= add_sum;
              end
            end
          end

          // Weighted sum of the cleaned bins
          IP_SUM: begin
            add_phase_q <= add_last ? '0 : add_phase_q + 1'b1;
            if (add_last) begin
              acc_q  <= add_sum;
              step_q <= step_q + 1'b1;
              if (step_q == 3'(TERMS - 1)) begin
                state_q <= IP_ABS;
              end
            end
          end

          IP_ABS: begin
            negative_q <= acc_q[ACC_W-1];
            if (!acc_q[ACC_W-1]) begin
              state_q <= IP_SCALE;
            end else begin
              add_phase_q <= add_last ? '0 : add_phase_q + 1'b1;
              if (add_last) begin
                acc_q   <= add_sum;
                state_q <= IP_SCALE;
              end
            end
          end

          // Keep 20 significant bits of the cleaned window sum
          IP_SCALE: begin
            window_shift_q <= (leading_one(
                ACC_W'(den_q)
            ) >= POS_W'(DIVISOR_W)) ? leading_one(
                ACC_W'(den_q)
            ) - POS_W'(DIVISOR_W - 1) : '0;
            zero_window_q <= (den_q == '0);
            state_q <= IP_SHIFT;
          end

          IP_SHIFT: begin
            dividend_q      <= DIVIDEND_W'((acc_q << 7) >> window_shift_q);
            divisor_q       <= DIVISOR_W'(den_q >> window_shift_q);
            density_phase_q <= 1'b0;
            state_q         <= zero_window_q ? IP_DONE : IP_DIVIDE;
          end

          IP_DIVIDE: begin
            if (!divider_busy) begin
              state_q <= IP_WAIT;
            end
          end

          IP_WAIT: begin
            if (divider_done) begin
              if (density_phase_q) begin
                density_q   <= density;
                add_phase_q <= '0;
                state_q     <= IP_CLEAN;
              end else begin
                state_q <= IP_ROUND;
              end
            end
          end

          IP_ROUND: begin
            frac_q  <= negative_q ? -FRAC_W'((quotient + 1'b1) >> 1) : FRAC_W'((quotient + 1'b1) >> 1);
            state_q <= IP_DONE;
          end

          default: begin
            done_q  <= 1'b1;
            state_q <= IP_IDLE;
          end
        endcase
      end
    end
  end

  mbt_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divider_start),
      .dividend_i (dividend_q),
      .divisor_i  (divisor_q),
      .busy_o     (divider_busy),
      .done_o     (divider_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  assign busy_o        = (state_q != IP_IDLE);
  assign done_o        = done_q;
  assign metric_o      = metric_q;
  assign frac_o        = frac_q;
  assign window_log2_o = log_window_q;

  `MBT_ASSERT(noise_mode_tracks_a, noise_mode_q == (state_q == IP_NOISE), clk_i, rst_ni)
  `MBT_ASSERT(clean_mode_tracks_a, clean_mode_q == (state_q == IP_CLEAN), clk_i, rst_ni)
  `MBT_ASSERT(abs_mode_tracks_a, abs_mode_q == (state_q == IP_ABS), clk_i, rst_ni)
  `MBT_ASSERT(start_when_idle_a, start_i |-> state_q == IP_IDLE, clk_i, rst_ni)
  `MBT_ASSERT(remainder_below_divisor_a, divider_done |-> remainder < divisor_q, clk_i, rst_ni)
  `MBT_ASSERT(quotient_in_range_a, state_q == IP_ROUND |-> quotient < DIVIDEND_W'(1024), clk_i,
              rst_ni)
  `MBT_ASSERT(noise_fits_divider_a, state_q == IP_METRIC |-> acc_q[ACC_W-1:DIVIDEND_W] == '0,
              clk_i, rst_ni)
  `MBT_ASSERT(
      clean_not_above_bin_a,
      state_q == IP_CLEAN && add_last && !add_sum[ACC_W-1] |-> POWER_W'(add_sum) <= neighbours_i[step_q],
      clk_i, rst_ni)
  `MBT_ASSERT(den_fits_a,
              state_q == IP_DEN && add_last && last_tap |-> add_sum < (ACC_W'(1) << DEN_W), clk_i,
              rst_ni)
  `MBT_ASSERT(sum_not_negative_a, state_q == IP_DEN |-> !acc_q[ACC_W-1], clk_i, rst_ni)
  `MBT_ASSERT(noise_not_negative_a, state_q == IP_LOG && step_q == 3'd1 |-> !acc_q[ACC_W-1], clk_i,
              rst_ni)

endmodule
