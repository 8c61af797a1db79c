// Tracking testbench: closed loop through a behavioural NCO at the loop rate
module tb_track #(
    parameter bit WITH_AGC = 1'b1
);
  import mbt_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam int unsigned HISTORY = 65536;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  track_cfg_t track_cfg;
  track_ctrl_t track_ctrl;
  agc_cfg_t agc_cfg;
  logic agc_freeze;
  logic agc_reset_gain;
  loop_set_t set_in;
  loop_set_t agc_set_in;
  loop_set_t agc_set;
  loop_set_t track_set;
  nco_status_t nco_status;
  nco_cmd_t nco_cmd;
  coh_sum_t sum;
  track_status_t track_status;
  agc_status_t agc_status;
  bit use_agc;

  // The AGC takes most of the simulation time, so the long loop runs leave it out
  if (WITH_AGC) begin : g_agc
    mbt_agc u_agc (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .cfg_i       (agc_cfg),
        .freeze_i    (agc_freeze),
        .reset_gain_i(agc_reset_gain),
        .set_i       (agc_set_in),
        .sum_i       (sum),
        .set_o       (agc_set),
        .status_o    (agc_status)
    );
  end else begin : g_no_agc
    assign agc_set = '0;
    assign agc_status = '0;
  end

  // The AGC only sees sets when it is in the path, since it needs them spaced
  assign agc_set_in = use_agc ? set_in : '0;
  assign track_set  = use_agc ? agc_set : set_in;

  mbt_track u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (track_cfg),
      .ctrl_i      (track_ctrl),
      .set_i       (track_set),
      .nco_status_i(nco_status),
      .nco_cmd_o   (nco_cmd),
      .sum_o       (sum),
      .status_o    (track_status)
  );

  always #1 clk = ~clk;

  // Settings
  string out_dir;
  string test_name;
  string settings[string];
  longint unsigned samples;
  longint unsigned measure_from;
  longint unsigned max_cycles;
  longint unsigned ratio;
  int unsigned gap;
  int unsigned write_wait;
  int unsigned nco_delay;
  real amplitude;
  real sigma;
  real side_gain[CHANNELS];
  real side_phase[CHANNELS];
  bit trace_sums;

  // Counters
  longint unsigned cycle;
  longint unsigned sample_index;
  int unsigned errors;
  int unsigned checks;

  // Carrier and NCO, phases in 2^-64 cycle
  longint unsigned carrier_phase;
  longint carrier_freq;
  longint carrier_rate;
  longint unsigned nco_phase;
  longint nco_freq;
  longint nco_rate;

  // Phase error statistics, and the unwrapped error in turns averaged over each sum
  real error_sum;
  real error_square_sum;
  real error_peak;
  longint unsigned error_count;
  real unwrapped_turns;
  real previous_cycles;
  bit unwrap_started;
  real sum_phase;
  int unsigned sum_phase_count;

  // Files
  int event_file;
  int write_log;
  int sum_log;
  int status_log;
  int agc_log;
  int phase_log;
  int mode_log;

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  // Settings file, one "name value" per line
  task automatic read_settings();
    int file;
    string name;
    string value;
    file = $fopen(path("settings.txt"), "r");
    if (file == 0) $fatal(1, "missing settings.txt in %s", out_dir);
    while ($fscanf(file, "%s %s\n", name, value) == 2) settings[name] = value;
    $fclose(file);
  endtask

  function automatic longint setting_int(string name, longint fallback);
    longint value;
    if (!settings.exists(name)) return fallback;
    if ($sscanf(settings[name], "%d", value) != 1) $fatal(1, "setting %s: not an integer", name);
    return value;
  endfunction

  function automatic real setting_real(string name, real fallback);
    real value;
    if (!settings.exists(name)) return fallback;
    if ($sscanf(settings[name], "%f", value) != 1) $fatal(1, "setting %s: not a number", name);
    return value;
  endfunction

  task automatic apply_settings();
    track_cfg.fll_sum_log2     = SUM_LOG2_W'(setting_int("fll_sum_log2", 4));
    track_cfg.pll_sum_log2     = SUM_LOG2_W'(setting_int("pll_sum_log2", 6));
    track_cfg.fll_c1           = loop_coef_t'(setting_int("fll_c1", 0));
    track_cfg.fll_c2           = loop_coef_t'(setting_int("fll_c2", 0));
    track_cfg.pll_c1           = loop_coef_t'(setting_int("pll_c1", 0));
    track_cfg.pll_c2           = loop_coef_t'(setting_int("pll_c2", 0));
    track_cfg.pll_c3           = loop_coef_t'(setting_int("pll_c3", 0));
    track_cfg.pll_third_order  = setting_int("pll_third_order", 0) != 0;
    track_cfg.handover_updates = 16'(setting_int("handover_updates", 0));
    track_cfg.fll_conv_thresh  = 16'(setting_int("fll_conv_thresh", 0));
    track_cfg.fll_conv_dwell   = 16'(setting_int("fll_conv_dwell", 0));
    track_cfg.lock_thresh      = 16'(setting_int("lock_thresh", 0));
    track_cfg.unlock_thresh    = 16'(setting_int("unlock_thresh", 0));
    track_cfg.lock_avg_shift   = 4'(setting_int("lock_avg_shift", 0));
    track_cfg.fll_avg_shift    = 4'(setting_int("fll_avg_shift", 0));
    track_cfg.loop_decim       = 20'(setting_int("ratio", 600));
    track_cfg.limit_lo         = freq_t'(setting_int("limit_lo", -64'sd9223372036854775807));
    track_cfg.limit_hi         = freq_t'(setting_int("limit_hi", 64'sd9223372036854775807));
    agc_cfg.target             = log2_t'(setting_int("agc_target", 0));
    agc_cfg.loop_shift         = 4'(setting_int("agc_loop_shift", 0));
    agc_cfg.gain_init          = 16'(setting_int("agc_gain_init", 0));
    agc_cfg.gain_max           = 16'(setting_int("agc_gain_max", 16'h7fff));
  endtask

  // Gaussian noise from xorshift64*, so every simulator draws the same values
  longint unsigned random_state;

  function automatic real uniform_open();
    longint unsigned x;
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    x = random_state * 64'h2545_f491_4f6c_dd1d;
    return ($itor(x >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  real spare_normal;
  bit  have_spare;

  function automatic real normal();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 1'b0;
      return spare_normal;
    end
    radius = $sqrt(-2.0 * $ln(uniform_open()));
    angle = TWO_PI * uniform_open();
    spare_normal = radius * $sin(angle);
    have_spare = 1'b1;
    return radius * $cos(angle);
  endfunction

  localparam real DATA_MAX = 8388607.0;

  function automatic data_t to_data(real value);
    real limit;
    real rounded;
    limit   = DATA_MAX;
    rounded = (value < 0.0) ? -$floor(-value + 0.5) : $floor(value + 0.5);
    if (rounded > limit) rounded = limit;
    if (rounded < -limit - 1.0) rounded = -limit - 1.0;
    return data_t'($rtoi(rounded));
  endfunction

  function automatic real data_real(data_t value);
    longint wide;
    wide = value;
    return $itor(wide);
  endfunction

  function automatic real magnitude_of(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real phase_cycles(longint unsigned phase);
    longint signed_phase;
    signed_phase = phase;
    return $itor(signed_phase) / TWO_POW_64;
  endfunction

  // Behavioural NCO and carrier over one loop sample of `ratio` ADC samples
  task automatic advance_one_sample();
    longint unsigned ramp_steps;
    ramp_steps = ratio * (ratio - 1) / 2;
    carrier_phase += longint'(ratio) * carrier_freq + carrier_rate * longint'(ramp_steps);
    carrier_freq += longint'(ratio) * carrier_rate;
    nco_phase += longint'(ratio) * nco_freq + nco_rate * longint'(ramp_steps);
    nco_freq += longint'(ratio) * nco_rate;
  endtask

  // NCO writes, applied nco_delay samples after they arrive
  typedef struct {
    longint unsigned due;
    nco_cmd_t cmd;
  } pending_write_t;
  pending_write_t pending[$];
  int unsigned writes_seen;
  int unsigned sums_seen;

  task automatic apply_nco_write(nco_cmd_t cmd);
    if (cmd.mode == NCO_LOAD) begin
      if (cmd.freq_en) nco_freq = cmd.freq;
      if (cmd.rate_en) nco_rate = longint'(cmd.rate);
    end else begin
      if (cmd.freq_en) nco_freq += cmd.freq;
      if (cmd.rate_en) nco_rate += longint'(cmd.rate);
    end
  endtask

  task automatic apply_due_writes();
    while (pending.size() > 0 && pending[0].due <= sample_index) begin
      apply_nco_write(pending[0].cmd);
      void'(pending.pop_front());
    end
  endtask

  always_comb begin
    nco_status = '0;
    nco_status.freq = freq_t'(nco_freq);
    nco_status.rate = rate_t'(nco_rate);
  end

  // Input history for the coherent sum check
  longint history_re[HISTORY];
  longint history_im[HISTORY];
  longint running_re;
  longint running_im;

  longint unsigned track_sets;

  always @(posedge clk) begin
    if (rst_n && track_set.valid) begin
      running_re += longint'(track_set.ch[0].re);
      running_im += longint'(track_set.ch[0].im);
      track_sets++;
      history_re[track_sets%HISTORY] = running_re;
      history_im[track_sets%HISTORY] = running_im;
    end
  end

  function automatic bit sum_matches(int unsigned count, longint re, longint im, int unsigned back);
    longint unsigned last;
    longint unsigned first;
    longint expect_re;
    longint expect_im;
    if (track_sets < longint'(count) + back) return 1'b0;
    last = track_sets - back;
    first = last - count;
    expect_re = history_re[last%HISTORY] - history_re[first%HISTORY];
    expect_im = history_im[last%HISTORY] - history_im[first%HISTORY];
    return expect_re == re && expect_im == im;
  endfunction

  // NCO status by clock, so a write is logged with the status its update sampled
  localparam int unsigned WRITE_DELAY = 27;
  longint status_freq_ring[32];
  longint status_rate_ring[32];

  // Output capture and checks
  track_status_t status_q;
  rate_t loop_rate_q;
  int unsigned loop_rate_pulses;
  always @(posedge clk) begin
    if (rst_n) begin
      status_freq_ring[cycle%32] = nco_freq;
      status_rate_ring[cycle%32] = nco_rate;
      if (nco_cmd.valid) begin
        writes_seen++;
        pending.push_back('{due: sample_index + 1 + nco_delay, cmd: nco_cmd});
        $fdisplay(write_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  sample_index, track_ctrl.mode, nco_cmd.mode, nco_cmd.freq_en, nco_cmd.rate_en,
                  longint'(nco_cmd.freq), longint'(nco_cmd.rate),
                  status_freq_ring[(cycle-WRITE_DELAY)%32], status_rate_ring[(cycle-WRITE_DELAY)%32],
                  track_status.loop_rate_valid, longint'(track_status.loop_rate));
      end

      // loop rate, a pulse only with a third-order PLL write and held between pulses
      if (track_status.loop_rate_valid) begin
        checks++;
        loop_rate_pulses++;
        if (!nco_cmd.valid || track_ctrl.mode != TRK_PLL || !track_cfg.pll_third_order
            || track_status.loop_rate != nco_cmd.rate) begin
          if (errors < 20)
            $error("sample %0d: loop_rate_valid with write %0d, mode %0d, third order %0d, loop_rate %0d, written rate %0d",
                   sample_index, nco_cmd.valid, track_ctrl.mode, track_cfg.pll_third_order,
                   longint'(track_status.loop_rate), longint'(nco_cmd.rate));
          errors++;
        end
      end else if (track_status.loop_rate != loop_rate_q) begin
        if (errors < 20)
          $error("sample %0d: loop_rate moved from %0d to %0d without loop_rate_valid",
                 sample_index, longint'(loop_rate_q), longint'(track_status.loop_rate));
        errors++;
      end
      loop_rate_q <= track_status.loop_rate;
      if (track_status != status_q || track_status.integrator_sat)
        $fdisplay(
            status_log,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            sample_index,
            track_status.fll_converged,
            track_status.handover_done,
            track_status.pll_locked,
            track_status.integrator_sat,
            longint'(track_status.lock_metric),
            longint'(track_status.phase_error),
            track_status.loop_rate_valid,
            longint'(track_status.loop_rate)
        );
      status_q <= track_status;
      if (sum.valid) begin
        int unsigned count;
        sums_seen++;
        count = 1 << sum.sum_log2;
        if (trace_sums)
          $fdisplay(
              sum_log,
              "%0d %0d %0d %0d %0d %0d %0d",
              cycle,
              sample_index,
              track_ctrl.mode,
              sum.sum_log2,
              longint'(sum.re),
              longint'(sum.im),
              longint'(agc_status.gain_log2)
          );
        begin
          checks++;
          if (!sum_matches(
                  count, longint'(sum.re), longint'(sum.im), 0
              ) && !sum_matches(
                  count, longint'(sum.re), longint'(sum.im), 1
              ) && !sum_matches(
                  count, longint'(sum.re), longint'(sum.im), 2
              )) begin
            if (errors < 20)
              $error(
                  "sample %0d: coherent sum %0d %0d is not the sum of the last %0d inputs",
                  sample_index,
                  longint'(sum.re),
                  longint'(sum.im),
                  count
              );
            errors++;
          end
        end
      end
    end
  end

  // One gain for every lane of a set
  cplx_t [CHANNELS-1:0] agc_in_q;
  always @(posedge clk) begin
    if (rst_n && set_in.valid) agc_in_q <= set_in.ch;
    if (rst_n && use_agc && agc_set.valid) begin
      real gain;
      real magnitude;
      real best;
      best = 0.0;
      gain = 0.0;
      for (int c = 0; c < CHANNELS; c++) begin
        magnitude = data_real(agc_in_q[c].re);
        if (magnitude < 0) magnitude = -magnitude;
        if (magnitude > best) begin
          best = magnitude;
          gain = data_real(agc_set.ch[c].re) / data_real(agc_in_q[c].re);
        end
      end
      if (best >= 4096.0) begin
        for (int c = 0; c < CHANNELS; c++) begin
          real expect_re;
          real expect_im;
          expect_re = gain * data_real(agc_in_q[c].re);
          expect_im = gain * data_real(agc_in_q[c].im);
          checks++;
          if (magnitude_of(
                  expect_re - data_real(agc_set.ch[c].re)
              ) > 2.0 + gain || magnitude_of(
                  expect_im - data_real(agc_set.ch[c].im)
              ) > 2.0 + gain) begin
            if (errors < 20)
              $error(
                  "sample %0d: channel %0d not scaled by the gain %f of the set",
                  sample_index,
                  c,
                  gain
              );
            errors++;
          end
        end
      end
      $fwrite(agc_log, "%0d %0d %0d %0d %0d", cycle, sample_index, longint'(agc_status.gain_log2),
              agc_status.frozen, agc_set.flags.agc);
      for (int c = 0; c < CHANNELS; c++)
      $fwrite(
          agc_log,
          " %0d %0d %0d %0d",
          longint'(agc_in_q[c].re),
          longint'(agc_in_q[c].im),
          longint'(agc_set.ch[c].re),
          longint'(agc_set.ch[c].im)
      );
      $fwrite(agc_log, "\n");
    end
  end

  // Schedule of events by loop sample
  bit event_pending;
  longint unsigned event_sample;
  string event_kind;
  string event_value;
  string event_extra;

  task automatic read_event();
    int count;
    count =
        $fscanf(event_file, "%d %s %s %s\n", event_sample, event_kind, event_value, event_extra);
    event_pending = (count == 4);
    if (count > 0 && count != 4)
      $fatal(1, "events.txt: malformed line near sample %0d", sample_index);
  endtask

  bit load_pending;
  bit agc_reset_pending;
  int unsigned sum_fill;
  int unsigned sum_length;
  track_mode_e sum_mode;
  int unsigned sums_expected;
  int unsigned writes_expected;

  task automatic apply_events();
    longint value;
    real scale;
    load_pending = 1'b0;
    agc_reset_pending = 1'b0;
    while (event_pending && event_sample == sample_index) begin
      case (event_kind)
        "mode": begin
          void'($sscanf(event_value, "%d", value));
          track_ctrl.mode = track_mode_e'(value);
          load_pending = event_extra == "load";
          $fdisplay(mode_log, "%0d %0d %0d %0d", sample_index, cycle, value, load_pending);
        end
        "amplitude": begin
          void'($sscanf(event_value, "%f", scale));
          amplitude = scale;
        end
        "carrier_freq": begin
          void'($sscanf(event_value, "%d", value));
          carrier_freq = value;
        end
        "carrier_rate": begin
          void'($sscanf(event_value, "%d", value));
          carrier_rate = value;
        end
        "nco": begin
          void'($sscanf(event_value, "%d", value));
          nco_freq = value;
          void'($sscanf(event_extra, "%d", value));
          nco_rate = value;
        end
        "freeze": begin
          void'($sscanf(event_value, "%d", value));
          agc_freeze = value != 0;
        end
        "agc_reset": agc_reset_pending = 1'b1;
        "setting": begin
          settings[event_value] = event_extra;
          apply_settings();
        end
        default: $fatal(1, "events.txt: unknown event %s", event_kind);
      endcase
      read_event();
    end
    if (event_pending && event_sample < sample_index)
      $fatal(1, "events.txt: sample %0d out of order", event_sample);
  endtask

  // One loop sample into the unit
  task automatic drive_sample();
    real cycles;
    real angle;
    real z_re;
    real z_im;
    cycles = phase_cycles(carrier_phase - nco_phase);
    angle  = TWO_PI * cycles;
    if (!unwrap_started) begin
      unwrapped_turns = cycles;
      unwrap_started  = 1'b1;
    end else begin
      unwrapped_turns += cycles - previous_cycles - $floor(cycles - previous_cycles + 0.5);
    end
    previous_cycles = cycles;
    sum_phase += unwrapped_turns;
    sum_phase_count++;
    if (sample_index >= measure_from) begin
      error_sum += angle;
      error_square_sum += angle * angle;
      if (magnitude_of(angle) > error_peak) error_peak = magnitude_of(angle);
      error_count++;
    end
    set_in = '0;
    set_in.valid = 1'b1;
    set_in.index = SET_INDEX_W'(sample_index);
    z_re = amplitude * $cos(angle) + sigma * normal();
    z_im = amplitude * $sin(angle) + sigma * normal();
    set_in.ch[0].re = to_data(z_re);
    set_in.ch[0].im = to_data(z_im);
    for (int c = 1; c < CHANNELS; c++) begin
      set_in.ch[c].re =
          to_data(side_gain[c] * (z_re * $cos(side_phase[c]) - z_im * $sin(side_phase[c])));
      set_in.ch[c].im =
          to_data(side_gain[c] * (z_re * $sin(side_phase[c]) + z_im * $cos(side_phase[c])));
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  initial begin
    longint seed;
    track_cfg = '0;
    track_ctrl = '0;
    agc_cfg = '0;
    agc_freeze = 1'b0;
    agc_reset_gain = 1'b0;
    set_in = '0;
    errors = 0;
    checks = 0;
    cycle = 0;
    sample_index = 0;
    writes_seen = 0;
    sums_seen = 0;
    error_sum = 0.0;
    error_square_sum = 0.0;
    error_peak = 0.0;
    error_count = 0;
    running_re = 0;
    running_im = 0;
    history_re[0] = 0;
    history_im[0] = 0;
    track_sets = 0;
    sum_fill = 0;
    sum_length = 1;
    sums_expected = 0;
    writes_expected = 0;
    have_spare = 1'b0;
    unwrap_started = 1'b0;
    sum_phase = 0.0;
    sum_phase_count = 0;
    loop_rate_q = '0;
    loop_rate_pulses = 0;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_settings();
    apply_settings();
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) * 64'h0000_0001_0000_01b3;
    samples = setting_int("samples", 1000);
    if (!$value$plusargs("samples=%d", samples)) samples = samples;
    measure_from = setting_int("measure_from", samples);
    ratio = setting_int("ratio", 600);
    gap = setting_int("gap", 0);
    write_wait = setting_int("write_wait", 200);
    nco_delay = setting_int("nco_delay", 0);
    use_agc = setting_int("use_agc", 0) != 0;
    if (use_agc && gap < 120) $fatal(1, "with the AGC in the path the gap must cover its latency");
    if (use_agc && !WITH_AGC) $fatal(1, "this bench has no AGC");
    trace_sums = setting_int("trace_sums", 1) != 0;
    amplitude = setting_real("amplitude", 0.0);
    sigma = setting_real("sigma", 0.0);
    for (int c = 1; c < CHANNELS; c++) begin
      side_gain[c]  = setting_real($sformatf("gain%0d", c), 0.0);
      side_phase[c] = setting_real($sformatf("phase%0d", c), 0.0);
    end
    carrier_phase = setting_int("carrier_phase", 0);
    carrier_freq = setting_int("carrier_freq", 0);
    carrier_rate = setting_int("carrier_rate", 0);
    nco_phase = 0;
    nco_freq = setting_int("nco_freq", 0);
    nco_rate = setting_int("nco_rate", 0);
    max_cycles = samples * (gap + 8) + 100_000;
    if ($value$plusargs("max_cycles=%d", max_cycles)) max_cycles = max_cycles;

    event_file = $fopen(path("events.txt"), "r");
    if (event_file == 0) $fatal(1, "missing events.txt in %s", out_dir);
    write_log = $fopen(path("writes.txt"), "w");
    sum_log = $fopen(path("sums.txt"), "w");
    status_log = $fopen(path("status.txt"), "w");
    agc_log = $fopen(path("agc.txt"), "w");
    phase_log = $fopen(path("phase_sums.txt"), "w");
    mode_log = $fopen(path("mode_cycles.txt"), "w");
    read_event();

    repeat (8) tick();
    rst_n = 1'b1;
    tick();
    checks++;
    if (track_status.loop_rate != '0) begin
      $error("loop_rate %0d after reset", longint'(track_status.loop_rate));
      errors++;
    end
    repeat (3) tick();

    // Feed loop samples back to back. At the end of each sum, as the sum rules
    // place it, hold the next sample until the sum and its NCO write are out.
    while (sample_index < samples) begin
      apply_events();
      apply_due_writes();

      // Pulses go out on a clock of their own, ahead of the set
      if (load_pending || agc_reset_pending) begin
        track_ctrl.load = load_pending;
        agc_reset_gain  = agc_reset_pending;
        tick();
        track_ctrl.load = 1'b0;
        agc_reset_gain  = 1'b0;
        tick();
        if (load_pending) begin
          sum_fill = 0;
          sum_phase = 0.0;
          sum_phase_count = 0;
        end
      end
      if (sum_fill == 0) begin
        sum_mode   = track_ctrl.mode;
        sum_length = 1 << (sum_mode == TRK_FLL ? track_cfg.fll_sum_log2 : track_cfg.pll_sum_log2);
      end
      drive_sample();
      tick();
      set_in.valid = 1'b0;
      repeat (gap) tick();
      sum_fill++;
      if (sum_fill == sum_length) begin
        int unsigned waited;
        $fdisplay(phase_log, "%0d %0d %.9f", sample_index, sum_mode, sum_phase / sum_phase_count);
        sum_phase = 0.0;
        sum_phase_count = 0;
        sum_fill = 0;
        waited   = 0;
        while (sums_seen == sums_expected && waited < write_wait) begin
          tick();
          waited++;
        end
        sums_expected++;
        if ((sum_mode == TRK_FLL || sum_mode == TRK_PLL)
            && (track_ctrl.mode == TRK_FLL || track_ctrl.mode == TRK_PLL)) begin
          waited = 0;
          while (writes_seen == writes_expected && waited < write_wait) begin
            tick();
            waited++;
          end
          writes_expected++;
        end
      end
      advance_one_sample();
      sample_index++;
    end
    // a write of the last sum is still on its way when the bench does not wait for it
    repeat (write_wait + 100) tick();

    $fclose(write_log);
    $fclose(sum_log);
    $fclose(status_log);
    $fclose(agc_log);
    $fclose(phase_log);
    $fclose(mode_log);
    begin
      int file;
      file = $fopen(path("phase_stats.txt"), "w");
      $fdisplay(file, "count %0d", error_count);
      $fdisplay(file, "mean %.12e", error_count > 0 ? error_sum / error_count : 0.0);
      $fdisplay(file, "mean_square %.12e", error_count > 0 ? error_square_sum / error_count : 0.0);
      $fdisplay(file, "peak %.12e", error_peak);
      $fdisplay(file, "writes %0d", writes_seen);
      $fdisplay(file, "sums %0d", sums_seen);
      $fdisplay(file, "nco_freq %0d", nco_freq);
      $fdisplay(file, "nco_rate %0d", nco_rate);
      $fdisplay(file, "carrier_freq %0d", carrier_freq);
      $fdisplay(file, "carrier_rate %0d", carrier_rate);
      $fdisplay(file, "loop_rate_pulses %0d", loop_rate_pulses);
      $fclose(file);
    end
    $display("%s: %0d samples, %0d sums, %0d writes, %0d cycles, %0d checks, %0d errors",
             test_name, sample_index, sums_seen, writes_seen, cycle, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
