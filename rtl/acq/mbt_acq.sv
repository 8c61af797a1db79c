// Carrier acquisition. The NCO is stepped centre out across the span with
// add-mode writes, so the search ramp keeps running, and at every step the
// unit captures channel 0, runs the FFT and the power pass, and tests the best
// window against the noise density. A candidate is verified at once with the
// NCO moved onto it, and a rejected one goes into a four-entry exclusion list.
// With a sideband search set, a verified line is held while the steps around
// the one that found it are searched again. The verified line with the
// largest window power is handed over with the NCO left on it.
module mbt_acq
  import mbt_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  acq_cfg_t    cfg_i,
    input  freq_t       centre_i,
    input  acq_ctrl_t   ctrl_i,
    input  loop_set_t   set_i,
    // Only the frequency of the NCO status is used.
    // verilator lint_off UNUSEDSIGNAL
    input  nco_status_t nco_status_i,
    // verilator lint_on UNUSEDSIGNAL
    output nco_cmd_t    nco_cmd_o,
    output acq_status_t status_o
);

  `include "mbt_assert.svh"

  localparam int unsigned SAMPLE_W = 18;
  localparam int unsigned POWER_W = 36;
  localparam int unsigned WINDOW_W = 40;
  localparam int unsigned INBAND_W = 48;
  localparam int unsigned EXCL_W = 22;
  localparam int unsigned SEARCH_EXCL = 5;
  localparam int unsigned TAPS = 7;
  localparam int unsigned METRIC_W = 18;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned MULT_W = OFFSET_W + 7;
  localparam int unsigned HANDOVER_CLOCKS = 64;
  localparam int unsigned DC_BIN = FFT_POINTS / 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PRODUCT,
    ST_WRITE,
    ST_CAPTURE,
    ST_FFT,
    ST_ACCUM,
    ST_PEAK,
    ST_DECIDE,
    ST_JUDGE,
    ST_ADVANCE,
    ST_SIDEBAND,
    ST_HANDOVER
  } acq_state_e;

  typedef enum logic [1:0] {
    MOVE_STEP,
    MOVE_CANDIDATE,
    MOVE_FINAL
  } move_kind_e;

  // 64 d + frac as a narrow add on d, since |frac| < 256
  function automatic logic signed [MULT_W-1:0] sixty_fourths(
      input logic signed [OFFSET_W:0] distance, input logic signed [FRAC_W-1:0] fraction);
    logic signed [OFFSET_W:0] whole;
    whole         = distance + (OFFSET_W + 1)'(fraction >>> 6);
    sixty_fourths = (MULT_W'(whole) << 6) | MULT_W'(fraction[5:0]);
  endfunction

  acq_state_e state_q;
  move_kind_e move_kind_q;
  logic       narrow_q;
  logic       verifying_q;
  logic       cancel;
  logic       restart;
  logic       abort;

  assign cancel  = ctrl_i.cancel;
  assign restart = ctrl_i.start && !ctrl_i.cancel;
  assign abort   = cancel || restart;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  logic                       nco_write;
  logic                       capture_active;
  logic                       capture_clear;
  logic                       load_valid;
  logic        [   BIN_W-1:0] load_addr;
  logic signed [SAMPLE_W-1:0] sample_re;
  logic signed [SAMPLE_W-1:0] sample_im;
  logic                       capture_full;

  assign capture_active = (state_q == ST_CAPTURE) && !abort;

  mbt_acq_capture u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (set_i),
      .settle_i    (cfg_i.settle),
      .nco_write_i (nco_write),
      .active_i    (capture_active),
      .clear_i     (capture_clear),
      .load_valid_o(load_valid),
      .load_addr_o (load_addr),
      .load_re_o   (sample_re),
      .load_im_o   (sample_im),
      .full_o      (capture_full)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  logic                       fft_start;
  logic                       fft_busy;
  logic                       fft_done;
  logic        [         3:0] fft_exponent;
  logic                       fft_read_en;
  logic        [   BIN_W-1:0] fft_read_bin;
  logic signed [SAMPLE_W-1:0] fft_re;
  logic signed [SAMPLE_W-1:0] fft_im;

  mbt_fft u_fft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .abort_i     (abort),
      .load_valid_i(load_valid),
      .load_addr_i (load_addr),
      .load_re_i   (sample_re),
      .load_im_i   (sample_im),
      .start_i     (fft_start),
      .busy_o      (fft_busy),
      .done_o      (fft_done),
      .exponent_o  (fft_exponent),
      .read_en_i   (fft_read_en),
      .read_bin_i  (fft_read_bin),
      .read_re_o   (fft_re),
      .read_im_o   (fft_im)
  );

  logic [        7:0] spectra_q;
  logic [        7:0] spectra_target;
  logic               accum_start;
  logic               accum_busy;
  logic               accum_done;
  logic               last_spectrum;
  logic               bin_valid;
  logic [  BIN_W-1:0] bin;
  logic [POWER_W-1:0] bin_power;
  logic [        3:0] reference_exponent;

  assign spectra_target = verifying_q ? cfg_i.n_verify_m1 : cfg_i.n_spectra_m1;
  assign last_spectrum  = (spectra_q == spectra_target);

  mbt_spectrum_accum u_accum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .start_i       (accum_start),
      .first_i       (spectra_q == '0),
      .stream_i      (last_spectrum),
      .exponent_i    (fft_exponent),
      .busy_o        (accum_busy),
      .done_o        (accum_done),
      .fft_read_en_o (fft_read_en),
      .fft_read_bin_o(fft_read_bin),
      .fft_re_i      (fft_re),
      .fft_im_i      (fft_im),
      .bin_valid_o   (bin_valid),
      .bin_o         (bin),
      .power_o       (bin_power),
      .reference_o   (reference_exponent)
  );

  logic        [SEARCH_EXCL-1:0] excl_valid;
  logic signed [     EXCL_W-1:0] excl_lo      [SEARCH_EXCL];
  logic signed [     EXCL_W-1:0] excl_hi      [SEARCH_EXCL];
  logic                          side_phase_q;
  logic                          peak_done;
  logic                          peak_found;
  logic        [      BIN_W-1:0] peak_bin;
  logic        [   WINDOW_W-1:0] window_power;
  logic        [   INBAND_W-1:0] inband_power;
  logic        [    POWER_W-1:0] neighbours   [       TAPS];

  mbt_peak_search #(
      .EXCL_ENTRIES(SEARCH_EXCL)
  ) u_peak (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .start_i       (accum_start && last_spectrum),
      .window_half_i (cfg_i.window_half),
      .inband_lo_i   (cfg_i.inband_lo),
      .inband_hi_i   (cfg_i.inband_hi),
      .line_ratio_i  (cfg_i.line_ratio),
      .guard_gap_i   (cfg_i.guard_gap),
      .guard_bins_i  (cfg_i.guard_bins),
      .excl_valid_i  (excl_valid),
      .excl_lo_i     (excl_lo),
      .excl_hi_i     (excl_hi),
      .bin_valid_i   (bin_valid),
      .bin_i         (bin),
      .power_i       (bin_power),
      .done_o        (peak_done),
      .found_o       (peak_found),
      .peak_bin_o    (peak_bin),
      .window_power_o(window_power),
      .inband_power_o(inband_power),
      .neighbours_o  (neighbours)
  );

  logic                       interp_start;
  logic                       interp_busy;
  logic                       interp_done;
  logic signed [METRIC_W-1:0] metric;
  logic signed [  FRAC_W-1:0] frac;
  log2_t                      window_log2;
  logic signed [        11:0] noise_bins_q;

  // Configuration is static while busy, so the bin count is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_bins_q <= '0;
    end else begin
      noise_bins_q <= $signed({2'b00, cfg_i.inband_hi}) - $signed({2'b00, cfg_i.inband_lo}) -
          $signed({9'b0, cfg_i.window_half, 1'b0});
    end
  end

  mbt_freq_interp u_interp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .start_i       (interp_start),
      .want_frac_i   (verifying_q),
      .noise_bins_i  (noise_bins_q),
      .window_power_i(window_power),
      .inband_power_i(inband_power),
      .neighbours_i  (neighbours),
      .busy_o        (interp_busy),
      .done_o        (interp_done),
      .metric_o      (metric),
      .frac_o        (frac),
      .window_log2_o (window_log2)
  );

  // ---------------------------------------------------------------------------
  // Decision terms
  // ---------------------------------------------------------------------------
  logic signed [  BIN_W:0] peak_offset;
  logic        [BIN_W-1:0] peak_distance;
  logic                    candidate_pass_q;
  logic                    verify_pass_q;
  logic                    better_q;
  logic        [     15:0] metric_clamped;
  log2_t                   reference_log2;
  log2_t                   power_key_q;
  log2_t                   best_key_q;
  logic                    peak_counts;
  logic        [     15:0] step_log2_q;
  logic        [     15:0] sweep_best_q;

  assign peak_offset = $signed({1'b0, peak_bin}) - $signed((BIN_W + 1)'(DC_BIN));
  assign peak_distance = peak_offset[BIN_W] ? BIN_W'(-peak_offset) : BIN_W'(peak_offset);
  assign metric_clamped = metric[METRIC_W-1] ? '0 : (|metric[METRIC_W-2:16]) ? '1 : metric[15:0];

  // A silent input makes the metric L(K) from 0/0, so a peak counts only when
  // the window power exceeds the noise density
  assign peak_counts = peak_found && (window_power != '0) && (metric > 0);

  // Power RAM units of 4^E_ref, that is 512 E_ref in Q8.8
  assign reference_log2 = log2_t'({reference_exponent, 9'b0});

  // The threshold tests are registered on every clock. The metric and the
  // peak are stable from the clock before interp_done, so ST_JUDGE sees them
  // settled. The window log settles three clocks before the metric, which
  // leaves time for the power key sum and its compare in separate clocks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_pass_q <= 1'b0;
      verify_pass_q    <= 1'b0;
      power_key_q      <= '0;
      better_q         <= 1'b0;
      step_log2_q      <= '0;
    end else begin
      candidate_pass_q <= peak_counts && (metric >= $signed({2'b00, cfg_i.cand_thresh}));
      step_log2_q <= peak_counts ? metric_clamped : '0;
      verify_pass_q <= peak_counts && (metric >= $signed(
          {2'b00, cfg_i.verify_thresh}
      )) && (peak_distance <= {2'b00, cfg_i.verify_window});
      power_key_q <= window_log2 + reference_log2;
      better_q <= power_key_q > best_key_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep and sideband position, and the plan of the next move
  // ---------------------------------------------------------------------------
  // The plan runs freely from the step, sideband, best-line and offset
  // registers. ST_ADVANCE and ST_SIDEBAND wait PLAN_DEPTH clocks after the last
  // change of any of them before they use it.
  localparam int unsigned PLAN_DEPTH = 4;

  logic        [         7:0] step_index_q;
  logic                       step_negative_q;
  logic        [OFFSET_W-1:0] step_magnitude_q;
  logic signed [OFFSET_W-1:0] nco_offset_q;
  logic signed [OFFSET_W-1:0] candidate_offset_q;
  logic        [         7:0] span;
  logic        [         7:0] side_k_q;
  logic                       side_negative_q;
  logic        [OFFSET_W-1:0] side_magnitude_q;
  logic signed [OFFSET_W-1:0] best_line_q;
  logic        [   BIN_W-1:0] best_bin_q;
  logic        [        15:0] best_log2_q;
  logic signed [  FRAC_W-1:0] best_frac_q;
  logic        [         2:0] plan_wait_q;
  logic                       plan_ready;

  logic                       plan_last;
  logic        [         7:0] plan_index;
  logic                       plan_negative;
  logic        [OFFSET_W-1:0] plan_magnitude;
  logic signed [OFFSET_W-1:0] plan_offset;
  logic        [         7:0] plan_side_k;
  logic        [OFFSET_W-1:0] plan_side_magnitude;
  logic                       plan_side_done;
  logic                       plan_in_span;
  logic signed [OFFSET_W-1:0] plan_side_offset;
  logic signed [  OFFSET_W:0] move_next;
  logic signed [  OFFSET_W:0] move_side;
  logic signed [  OFFSET_W:0] move_best;

  assign span       = narrow_q ? cfg_i.narrow_steps : cfg_i.span_steps;
  assign plan_ready = (plan_wait_q == '0);

  // Line offset of the peak, registered because the NCO offset only changes
  // long after the peak has settled
  logic signed [OFFSET_W-1:0] found_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_offset_q <= '0;
    end else begin
      found_offset_q <= nco_offset_q + OFFSET_W'(peak_offset);
    end
  end

  mbt_acq_plan u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_bins_i     (cfg_i.step_bins),
      .sideband_steps_i(cfg_i.sideband_steps),
      .span_i          (span),
      .step_index_i    (step_index_q),
      .step_negative_i (step_negative_q),
      .step_magnitude_i(step_magnitude_q),
      .side_k_i        (side_k_q),
      .side_negative_i (side_negative_q),
      .side_magnitude_i(side_magnitude_q),
      .nco_offset_i    (nco_offset_q),
      .best_line_i     (best_line_q),
      .last_o          (plan_last),
      .index_o         (plan_index),
      .negative_o      (plan_negative),
      .magnitude_o     (plan_magnitude),
      .offset_o        (plan_offset),
      .side_k_o        (plan_side_k),
      .side_magnitude_o(plan_side_magnitude),
      .side_done_o     (plan_side_done),
      .side_in_span_o  (plan_in_span),
      .side_offset_o   (plan_side_offset),
      .move_next_o     (move_next),
      .move_side_o     (move_side),
      .move_best_o     (move_best)
  );

  // ---------------------------------------------------------------------------
  // Exclusion list
  // ---------------------------------------------------------------------------
  logic excl_insert;
  logic excl_age;

  assign excl_insert = (state_q == ST_JUDGE) && verifying_q && !verify_pass_q && !abort;
  assign excl_age    = (state_q == ST_ADVANCE) && plan_ready && plan_last && !abort;

  mbt_acq_exclusion u_exclusion (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .excl_bins_i    (cfg_i.excl_bins),
      .excl_sweeps_i  (cfg_i.excl_sweeps),
      .clear_i        (restart),
      .insert_i       (excl_insert),
      .insert_offset_i(candidate_offset_q),
      .age_i          (excl_age),
      .nco_offset_i   (nco_offset_q),
      .best_valid_i   (side_phase_q),
      .best_line_i    (best_line_q),
      .valid_o        (excl_valid),
      .lo_o           (excl_lo),
      .hi_o           (excl_hi)
  );

  // ---------------------------------------------------------------------------
  // NCO move product and status frequency
  // ---------------------------------------------------------------------------
  nco_cmd_t                 nco_cmd_q;
  logic signed [MULT_W-1:0] move_q;
  logic                     product_run;
  logic                     product_done;
  freq_t                    product;
  logic                     sum_start;
  logic                     freq_busy;
  freq_t                    freq_sum;

  assign product_run = (state_q == ST_PRODUCT);
  assign sum_start   = nco_cmd_q.valid && nco_cmd_q.mode == NCO_ADD;

  mbt_acq_freq u_freq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bin_freq_i    (cfg_i.bin_freq),
      .run_i         (product_run),
      .move_i        (move_q),
      .product_done_o(product_done),
      .product_o     (product),
      .abort_i       (abort),
      .sum_start_i   (sum_start),
      .sum_base_i    (nco_status_i.freq),
      .sum_add_i     (nco_cmd_q.freq),
      .sum_busy_o    (freq_busy),
      .sum_o         (freq_sum)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic        [       6:0] handover_q;
  acq_status_t              status_q;
  logic                     pending_candidate_q;
  logic        [ BIN_W-1:0] pending_bin_q;
  logic        [      15:0] pending_log2_q;
  logic signed [FRAC_W-1:0] pending_frac_q;

  assign fft_start = (state_q == ST_CAPTURE) && capture_full && !abort;
  assign capture_clear = !abort && (state_q == ST_LOAD || state_q == ST_WRITE
      || (state_q == ST_ACCUM && accum_done && !last_spectrum));
  assign accum_start = (state_q == ST_FFT) && fft_done && !abort;
  assign interp_start = (state_q == ST_PEAK) && peak_done && !abort;
  assign nco_write = nco_cmd_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= ST_IDLE;
      move_kind_q         <= MOVE_STEP;
      narrow_q            <= 1'b0;
      verifying_q         <= 1'b0;
      spectra_q           <= '0;
      step_index_q        <= '0;
      step_negative_q     <= 1'b0;
      step_magnitude_q    <= '0;
      nco_offset_q        <= '0;
      candidate_offset_q  <= '0;
      move_q              <= '0;
      handover_q          <= '0;
      status_q            <= '0;
      nco_cmd_q           <= '0;
      pending_candidate_q <= 1'b0;
      pending_bin_q       <= '0;
      pending_log2_q      <= '0;
      pending_frac_q      <= '0;
      side_phase_q        <= 1'b0;
      plan_wait_q         <= '0;
      side_k_q            <= '0;
      side_negative_q     <= 1'b0;
      side_magnitude_q    <= '0;
      best_key_q          <= '0;
      best_line_q         <= '0;
      best_bin_q          <= '0;
      best_log2_q         <= '0;
      best_frac_q         <= '0;
      sweep_best_q        <= '0;
    end else begin
      nco_cmd_q           <= '0;
      status_q.event_kind <= ACQ_EV_NONE;

      // Candidate event once the status frequency is summed
      if (!freq_busy && !nco_write && pending_candidate_q && !abort) begin
        pending_candidate_q  <= 1'b0;
        verifying_q          <= 1'b1;
        status_q.event_kind  <= side_phase_q ? ACQ_EV_SIDE_CANDIDATE : ACQ_EV_CANDIDATE;
        status_q.verifying   <= 1'b1;
        status_q.freq        <= freq_sum;
        status_q.frac_bin    <= '0;
        status_q.peak_bin    <= pending_bin_q;
        status_q.peak_log2   <= pending_log2_q;
        status_q.line_offset <= candidate_offset_q;
      end

      if (cancel) begin
        side_phase_q        <= 1'b0;
        state_q             <= ST_IDLE;
        status_q.busy       <= 1'b0;
        status_q.verifying  <= 1'b0;
        verifying_q         <= 1'b0;
        pending_candidate_q <= 1'b0;
      end else if (restart) begin
        side_phase_q         <= 1'b0;
        narrow_q             <= ctrl_i.narrow;
        verifying_q          <= 1'b0;
        pending_candidate_q  <= 1'b0;
        status_q.busy        <= 1'b1;
        status_q.verifying   <= 1'b0;
        status_q.sweep_count <= '0;
        sweep_best_q         <= '0;
        step_index_q         <= '0;
        step_negative_q      <= 1'b0;
        step_magnitude_q     <= '0;
        nco_offset_q         <= '0;
        move_kind_q          <= MOVE_STEP;
        if (ctrl_i.narrow) begin
          state_q <= ST_PRODUCT;
          move_q  <= '0;
        end else begin
          state_q <= ST_LOAD;
        end
      end else begin
        case (state_q)
          ST_LOAD: begin
            nco_cmd_q <= '{
                valid: 1'b1,
                mode: NCO_LOAD,
                freq_en: 1'b1,
                rate_en: 1'b1,
                freq: centre_i,
                rate: cfg_i.search_rate
            };
            spectra_q <= '0;
            state_q <= ST_CAPTURE;
          end

          ST_PRODUCT: begin
            if (product_done) begin
              state_q <= ST_WRITE;
            end
          end

          ST_WRITE: begin
            nco_cmd_q <= '{
                valid: 1'b1,
                mode: NCO_ADD,
                freq_en: 1'b1,
                rate_en: 1'b0,
                freq: product << 10,
                rate: '0
            };
            spectra_q <= '0;
            if (move_kind_q == MOVE_FINAL) begin
              handover_q <= '0;
              state_q    <= ST_HANDOVER;
            end else begin
              pending_candidate_q <= (move_kind_q == MOVE_CANDIDATE);
              state_q             <= ST_CAPTURE;
            end
          end

          ST_CAPTURE: begin
            if (capture_full) begin
              state_q <= ST_FFT;
            end
          end

          ST_FFT: begin
            if (fft_done) begin
              state_q <= ST_ACCUM;
            end
          end

          ST_ACCUM: begin
            if (accum_done) begin
              if (last_spectrum) begin
                state_q <= ST_PEAK;
              end else begin
                spectra_q <= spectra_q + 1'b1;
                state_q   <= ST_CAPTURE;
              end
            end
          end

          ST_PEAK: begin
            if (peak_done) begin
              state_q <= ST_DECIDE;
            end
          end

          ST_DECIDE: begin
            if (interp_done) begin
              state_q <= ST_JUDGE;
            end
          end

          ST_JUDGE: begin
            plan_wait_q <= 3'(PLAN_DEPTH);
            if (!verifying_q && !side_phase_q && step_log2_q > sweep_best_q) begin
              sweep_best_q <= step_log2_q;
            end
            if (!verifying_q) begin
              if (candidate_pass_q) begin
                candidate_offset_q <= found_offset_q;
                nco_offset_q       <= found_offset_q;
                pending_bin_q      <= peak_bin;
                pending_log2_q     <= metric_clamped;
                move_q             <= MULT_W'(peak_offset) <<< 6;
                move_kind_q        <= MOVE_CANDIDATE;
                state_q            <= ST_PRODUCT;
              end else begin
                state_q <= side_phase_q ? ST_SIDEBAND : ST_ADVANCE;
              end
            end else if (verify_pass_q && cfg_i.sideband_steps != '0) begin
              // Hold the line and search around the step that found it
              verifying_q          <= 1'b0;
              status_q.event_kind  <= ACQ_EV_LINE_HELD;
              status_q.frac_bin    <= frac;
              status_q.peak_bin    <= peak_bin;
              status_q.peak_log2   <= metric_clamped;
              status_q.line_offset <= found_offset_q;
              if (!side_phase_q || better_q) begin
                best_key_q  <= power_key_q;
                best_line_q <= found_offset_q;
                best_bin_q  <= peak_bin;
                best_log2_q <= metric_clamped;
                best_frac_q <= frac;
              end
              if (!side_phase_q) begin
                side_phase_q     <= 1'b1;
                side_k_q         <= '0;
                side_negative_q  <= 1'b1;
                side_magnitude_q <= '0;
              end
              state_q <= ST_SIDEBAND;
            end else if (verify_pass_q) begin
              candidate_offset_q <= found_offset_q;
              pending_bin_q      <= peak_bin;
              pending_log2_q     <= metric_clamped;
              pending_frac_q     <= frac;
              move_q             <= sixty_fourths((OFFSET_W + 1)'(peak_offset), frac);
              move_kind_q        <= MOVE_FINAL;
              state_q            <= ST_PRODUCT;
            end else begin
              verifying_q         <= 1'b0;
              status_q.verifying  <= side_phase_q;
              status_q.event_kind <= side_phase_q ? ACQ_EV_SIDE_REJECTED : ACQ_EV_REJECTED;
              status_q.peak_bin   <= peak_bin;
              status_q.peak_log2  <= metric_clamped;
              status_q.frac_bin   <= '0;
              state_q             <= side_phase_q ? ST_SIDEBAND : ST_ADVANCE;
            end
          end

          // Next sideband step inside the span, or the hand-over
          ST_SIDEBAND: begin
            if (!plan_ready) begin
              plan_wait_q <= plan_wait_q - 1'b1;
            end else if (plan_side_done) begin
              candidate_offset_q <= best_line_q;
              pending_bin_q      <= best_bin_q;
              pending_log2_q     <= best_log2_q;
              pending_frac_q     <= best_frac_q;
              move_q             <= sixty_fourths(move_best, best_frac_q);
              move_kind_q        <= MOVE_FINAL;
              state_q            <= ST_PRODUCT;
            end else begin
              side_k_q         <= plan_side_k;
              side_negative_q  <= !side_negative_q;
              side_magnitude_q <= plan_side_magnitude;
              plan_wait_q      <= 3'(PLAN_DEPTH);
              if (plan_in_span) begin
                nco_offset_q <= plan_side_offset;
                move_q       <= MULT_W'(move_side) <<< 6;
                move_kind_q  <= MOVE_STEP;
                state_q      <= ST_PRODUCT;
              end
            end
          end

          ST_ADVANCE: begin
            if (!plan_ready) begin
              plan_wait_q <= plan_wait_q - 1'b1;
            end else begin
              if (plan_last) begin
                status_q.event_kind  <= ACQ_EV_SWEEP_END;
                status_q.sweep_count <= status_q.sweep_count + 1'b1;
                status_q.peak_log2   <= sweep_best_q;
                status_q.peak_bin    <= '0;
                status_q.frac_bin    <= '0;
                sweep_best_q         <= '0;
              end
              step_index_q     <= plan_index;
              step_negative_q  <= plan_negative;
              step_magnitude_q <= plan_magnitude;
              nco_offset_q     <= plan_offset;
              move_q           <= MULT_W'(move_next) <<< 6;
              move_kind_q      <= MOVE_STEP;
              state_q          <= ST_PRODUCT;
            end
          end

          ST_HANDOVER: begin
            handover_q <= handover_q + 1'b1;
            if (32'(handover_q) >= HANDOVER_CLOCKS - 1 && !freq_busy) begin
              status_q.event_kind  <= ACQ_EV_VERIFIED;
              status_q.busy        <= 1'b0;
              status_q.verifying   <= 1'b0;
              status_q.freq        <= freq_sum;
              status_q.frac_bin    <= pending_frac_q;
              status_q.peak_bin    <= pending_bin_q;
              status_q.peak_log2   <= pending_log2_q;
              status_q.line_offset <= candidate_offset_q;
              verifying_q          <= 1'b0;
              side_phase_q         <= 1'b0;
              state_q              <= ST_IDLE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  assign nco_cmd_o = nco_cmd_q;
  assign status_o  = status_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic load_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_seen_q <= 1'b0;
    end else if (nco_cmd_q.valid) begin
      load_seen_q <= 1'b1;
    end
  end

  `MBT_ASSERT(load_only_at_start_a, nco_cmd_q.valid && nco_cmd_q.mode == NCO_LOAD |-> $past
                                    (state_q == ST_LOAD), clk_i, rst_ni)
  `MBT_ASSERT(
      add_writes_offset_only_a,
      nco_cmd_q.valid && nco_cmd_q.mode == NCO_ADD |-> nco_cmd_q.freq_en && !nco_cmd_q.rate_en,
      clk_i, rst_ni)
  `MBT_ASSERT(no_write_after_cancel_a, $past(cancel) |-> !nco_cmd_q.valid, clk_i, rst_ni)
  `MBT_ASSERT(idle_after_cancel_a, $past(cancel) |-> !status_q.busy, clk_i, rst_ni)
  `MBT_ASSERT(engines_exclusive_a, !(fft_busy && accum_busy), clk_i, rst_ni)
  `MBT_ASSERT(decision_engine_idle_a, interp_busy |-> !fft_busy && !accum_busy, clk_i, rst_ni)
  for (genvar e = 0; e < SEARCH_EXCL - 1; e++) begin : g_excl_check
    `MBT_ASSERT(excl_kept_while_verifying_a,
                verifying_q && $past(verifying_q) && $past(excl_valid[e]) |-> excl_valid[e], clk_i,
                rst_ni)
  end
  `MBT_ASSERT(
      insert_on_reject_a,
      excl_insert |=> status_q.event_kind == ACQ_EV_REJECTED || status_q.event_kind == ACQ_EV_SIDE_REJECTED,
      clk_i, rst_ni)
  `MBT_ASSERT(
      plan_settled_a,
      (state_q == ST_ADVANCE || state_q == ST_SIDEBAND) && plan_ready |-> nco_offset_q == $past
      (nco_offset_q, PLAN_DEPTH) && step_magnitude_q == $past(step_magnitude_q, PLAN_DEPTH)
      && side_magnitude_q == $past(side_magnitude_q, PLAN_DEPTH) && side_negative_q == $past
      (side_negative_q, PLAN_DEPTH) && best_line_q == $past(best_line_q, PLAN_DEPTH), clk_i, rst_ni)
  `MBT_ASSERT(side_phase_busy_a, side_phase_q |-> status_q.busy && status_q.verifying, clk_i,
              rst_ni)
  `MBT_ASSERT(held_only_with_sideband_a,
              status_q.event_kind == ACQ_EV_LINE_HELD |-> cfg_i.sideband_steps != '0, clk_i, rst_ni)
  `MBT_ASSERT(side_step_bounded_a, side_phase_q |-> side_k_q <= cfg_i.sideband_steps, clk_i, rst_ni)
  `MBT_ASSERT(best_replaced_by_larger_key_a,
              side_phase_q && $past(side_phase_q) && (best_line_q != $past(best_line_q)
              || best_key_q != $past(best_key_q)) |-> best_key_q > $past(best_key_q), clk_i, rst_ni)
  `MBT_ASSERT(best_key_from_held_line_a, best_key_q != $past(best_key_q)
                                         |-> status_q.event_kind == ACQ_EV_LINE_HELD, clk_i, rst_ni)
  `MBT_ASSERT(power_key_settled_a,
              state_q == ST_JUDGE |-> power_key_q == window_log2 + reference_log2, clk_i, rst_ni)
  `MBT_ASSERT(better_settled_a, state_q == ST_JUDGE |-> better_q == (power_key_q > best_key_q),
              clk_i, rst_ni)
  `MBT_COVER(best_line_kept_c,
             side_phase_q && state_q == ST_JUDGE && verifying_q && verify_pass_q && !better_q,
             clk_i, rst_ni)
  `MBT_COVER(best_line_replaced_c,
             side_phase_q && state_q == ST_JUDGE && verifying_q && verify_pass_q && better_q,
             clk_i, rst_ni)
  `MBT_ASSERT(product_in_state_a, product_done |-> state_q == ST_PRODUCT, clk_i, rst_ni)
  `MBT_COVER(write_after_load_c, load_seen_q && nco_cmd_q.valid, clk_i, rst_ni)

endmodule
