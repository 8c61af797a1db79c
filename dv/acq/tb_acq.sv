// Acquisition testbench: channel-0 sets every clock through a behavioural NCO
module tb_acq;
  import mbt_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam real DATA_MAX = 8388607.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  acq_cfg_t cfg;
  freq_t centre;
  acq_ctrl_t ctrl;
  loop_set_t set_in;
  nco_status_t nco_status;
  nco_cmd_t nco_cmd;
  acq_status_t status;

  mbt_acq u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .centre_i    (centre),
      .ctrl_i      (ctrl),
      .set_i       (set_in),
      .nco_status_i(nco_status),
      .nco_cmd_o   (nco_cmd),
      .status_o    (status)
  );

  // Transform engine alone, for the spectra against NumPy
  logic fft_abort;
  logic fft_load_valid;
  logic [BIN_W-1:0] fft_load_addr;
  logic signed [17:0] fft_load_re;
  logic signed [17:0] fft_load_im;
  logic fft_start;
  logic fft_busy;
  logic fft_done;
  logic [3:0] fft_exponent;
  logic fft_read_en;
  logic [BIN_W-1:0] fft_read_bin;
  logic signed [17:0] fft_read_re;
  logic signed [17:0] fft_read_im;

  mbt_fft u_fft (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .abort_i     (fft_abort),
      .load_valid_i(fft_load_valid),
      .load_addr_i (fft_load_addr),
      .load_re_i   (fft_load_re),
      .load_im_i   (fft_load_im),
      .start_i     (fft_start),
      .busy_o      (fft_busy),
      .done_o      (fft_done),
      .exponent_o  (fft_exponent),
      .read_en_i   (fft_read_en),
      .read_bin_i  (fft_read_bin),
      .read_re_o   (fft_read_re),
      .read_im_o   (fft_read_im)
  );

  always #1 clk = ~clk;

  // Settings
  string out_dir;
  string test_name;
  string settings[string];
  longint unsigned ratio;
  longint unsigned trial_sets;
  longint unsigned max_cycles;
  bit trace_sets;
  int unsigned trace_trials;
  real amplitude;
  real sigma;
  real hump_gain;
  int unsigned trials;

  // Run state
  longint unsigned cycle;
  longint unsigned set_count;
  int unsigned errors;
  int unsigned checks;
  int unsigned trial;
  bit cancelled;
  bit verified;
  longint unsigned quiet_until;

  // Carrier, hump and NCO, phases in 2^-64 cycle
  longint unsigned carrier_phase;
  longint carrier_freq;
  longint carrier_rate;
  longint unsigned hump_phase;
  longint hump_offset;
  longint unsigned nco_phase;
  longint nco_freq;
  longint nco_rate;

  // Hump waveform in its own frame
  real hump_re[$];
  real hump_im[$];

  // Synthetic block, replayed from the first captured set after each write
  real block_re[$];
  real block_im[$];
  longint unsigned block_origin;

  int set_log;
  int write_log;
  int event_log;
  int trial_log;
  int schedule_file;

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  task automatic read_settings(string name);
    int file;
    string key;
    string value;
    file = $fopen(path(name), "r");
    if (file == 0) $fatal(1, "missing %s in %s", name, out_dir);
    while ($fscanf(file, "%s %s\n", key, value) == 2) settings[key] = value;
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
    cfg.step_bins      = 10'(setting_int("step_bins", 0));
    cfg.bin_freq       = 32'(setting_int("bin_freq", 0));
    cfg.span_steps     = 8'(setting_int("span_steps", 0));
    cfg.narrow_steps   = 8'(setting_int("narrow_steps", 0));
    cfg.search_rate    = rate_t'(setting_int("search_rate", 0));
    cfg.n_spectra_m1   = 8'(setting_int("n_spectra_m1", 0));
    cfg.n_verify_m1    = 8'(setting_int("n_verify_m1", 0));
    cfg.window_half    = 2'(setting_int("window_half", 1));
    cfg.inband_lo      = BIN_W'(setting_int("inband_lo", 112));
    cfg.inband_hi      = BIN_W'(setting_int("inband_hi", 911));
    cfg.settle         = 16'(setting_int("settle", 0));
    cfg.cand_thresh    = log2_t'(setting_int("cand_thresh", 0));
    cfg.verify_thresh  = log2_t'(setting_int("verify_thresh", 0));
    cfg.verify_window  = 8'(setting_int("verify_window", 0));
    cfg.excl_bins      = 8'(setting_int("excl_bins", 0));
    cfg.excl_sweeps    = 8'(setting_int("excl_sweeps", 0));
    cfg.sideband_steps = 8'(setting_int("sideband_steps", 0));
    cfg.line_ratio     = LINE_RATIO_W'(setting_int("line_ratio", 0));
    cfg.guard_gap      = ACQ_GUARD_W'(setting_int("guard_gap", 0));
    cfg.guard_bins     = ACQ_GUARD_W'(setting_int("guard_bins", 0));
    centre             = freq_t'(setting_int("centre", 0));
  endtask

  // Gaussian noise from xorshift64*, so every simulator draws the same values
  longint unsigned random_state;
  real spare_normal;
  bit have_spare;

  function automatic real uniform_open();
    longint unsigned x;
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    x = random_state * 64'h2545_f491_4f6c_dd1d;
    return ($itor(x >> 11) + 0.5) / 9007199254740992.0;
  endfunction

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

  function automatic data_t to_data(real value);
    real rounded;
    rounded = (value < 0.0) ? -$floor(-value + 0.5) : $floor(value + 0.5);
    if (rounded > DATA_MAX) rounded = DATA_MAX;
    if (rounded < -DATA_MAX - 1.0) rounded = -DATA_MAX - 1.0;
    return data_t'($rtoi(rounded));
  endfunction

  function automatic real phase_cycles(longint unsigned phase);
    longint signed_phase;
    signed_phase = phase;
    return $itor(signed_phase) / TWO_POW_64;
  endfunction

  task automatic advance_one_sample();
    longint unsigned ramp_steps;
    ramp_steps = ratio * (ratio - 1) / 2;
    carrier_phase += longint'(ratio) * carrier_freq + carrier_rate * longint'(ramp_steps);
    hump_phase    += longint'(ratio) * (carrier_freq + hump_offset)
                     + carrier_rate * longint'(ramp_steps);
    carrier_freq += longint'(ratio) * carrier_rate;
    nco_phase += longint'(ratio) * nco_freq + nco_rate * longint'(ramp_steps);
    nco_freq += longint'(ratio) * nco_rate;
  endtask

  always_comb begin
    nco_status = '0;
    nco_status.freq = freq_t'(nco_freq);
    nco_status.rate = rate_t'(nco_rate);
  end

  // NCO writes take effect at the falling edge after the clock that carries them
  nco_cmd_t write_q;
  always @(posedge clk) begin
    write_q <= '0;
    if (rst_n && nco_cmd.valid) begin
      $fdisplay(write_log, "%0d %0d %0d %0d %0d %0d %0d %0d", trial, set_count, nco_cmd.mode,
                nco_cmd.freq_en, nco_cmd.rate_en, longint'(nco_cmd.freq), longint'(nco_cmd.rate),
                nco_freq);
      if (cycle < quiet_until) begin
        $error("cycle %0d: NCO write after cancel", cycle);
        errors++;
      end
      write_q <= nco_cmd;
      block_origin <= set_count + 1 + longint'(cfg.settle);
    end
  end

  always @(negedge clk) begin
    if (write_q.valid) begin
      if (write_q.mode == NCO_LOAD) begin
        if (write_q.freq_en) nco_freq = write_q.freq;
        if (write_q.rate_en) nco_rate = longint'(write_q.rate);
      end else begin
        if (write_q.freq_en) nco_freq += write_q.freq;
        if (write_q.rate_en) nco_rate += longint'(write_q.rate);
      end
    end
  end

  // Events and status rules
  logic verifying_q;
  always @(posedge clk) begin
    if (rst_n) begin
      if (status.event_kind != ACQ_EV_NONE) begin
        $fdisplay(event_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", trial,
                  set_count, status.event_kind, longint'(status.freq), longint'(status.frac_bin),
                  status.peak_bin, status.peak_log2, longint'(status.line_offset),
                  status.sweep_count, nco_freq, carrier_freq, status.busy, status.verifying);
        if (cycle < quiet_until) begin
          $error("cycle %0d: event after cancel", cycle);
          errors++;
        end
        if (status.event_kind == ACQ_EV_VERIFIED) verified = 1'b1;
      end
      if (status.event_kind == ACQ_EV_CANDIDATE && !status.verifying) begin
        $error("cycle %0d: CANDIDATE without verifying", cycle);
        errors++;
      end
      if (verifying_q && !status.verifying && !cancelled
          && status.event_kind != ACQ_EV_VERIFIED && status.event_kind != ACQ_EV_REJECTED) begin
        $error("cycle %0d: verifying fell without a result", cycle);
        errors++;
      end
      verifying_q <= status.verifying;
    end
  end

  // Passband of the chain ahead of the unit: flat over the in-band bins, falling
  // linearly to zero at the Nyquist bins, so lines outside cannot alias in
  real bin_units;
  real band_low;
  real band_high;

  function automatic real passband(longint offset);
    real distance;
    real limit;
    distance = $itor(offset) / bin_units;
    if (distance < 0.0) begin
      distance = -distance;
      limit = band_low;
    end else begin
      limit = band_high;
    end
    if (distance <= limit) return 1.0;
    if (distance >= 512.0) return 0.0;
    return (512.0 - distance) / (512.0 - limit);
  endfunction

  // Block sample of this set, turned by the NCO offset from the frame in bins, so
  // that a line keeps its frame frequency. At offset zero the file values pass
  // unchanged, which keeps the spectrum of step 0 exactly as the model built it.
  task automatic play_block(output real z_re, output real z_im);
    longint offset;
    longint unsigned index;
    real turn;
    real angle;
    index = (set_count - block_origin) % FFT_POINTS;
    offset = nco_freq - longint'(centre);
    turn = $itor(offset) / bin_units;
    if (offset == 0) begin
      z_re = block_re[index];
      z_im = block_im[index];
    end else begin
      angle = -TWO_PI * turn * $itor(index) / $itor(FFT_POINTS);
      z_re = block_re[index] * $cos(angle) - block_im[index] * $sin(angle);
      z_im = block_re[index] * $sin(angle) + block_im[index] * $cos(angle);
    end
  endtask

  task automatic drive_set();
    real carrier_angle;
    real carrier_gain;
    real hump_angle;
    real z_re;
    real z_im;
    real h_re;
    real h_im;
    int unsigned slot;
    carrier_angle = TWO_PI * phase_cycles(carrier_phase - nco_phase);
    carrier_gain = amplitude * passband(carrier_freq - nco_freq);
    z_re = carrier_gain * $cos(carrier_angle) + sigma * normal();
    z_im = carrier_gain * $sin(carrier_angle) + sigma * normal();
    if (hump_re.size() > 0) begin
      slot = set_count % hump_re.size();
      hump_angle = TWO_PI * phase_cycles(hump_phase - nco_phase);
      h_re = hump_gain * passband(carrier_freq + hump_offset - nco_freq) * hump_re[slot];
      h_im = hump_gain * passband(carrier_freq + hump_offset - nco_freq) * hump_im[slot];
      z_re += h_re * $cos(hump_angle) - h_im * $sin(hump_angle);
      z_im += h_re * $sin(hump_angle) + h_im * $cos(hump_angle);
    end
    if (block_re.size() > 0) play_block(z_re, z_im);
    set_in = '0;
    set_in.valid = 1'b1;
    set_in.index = SET_INDEX_W'(set_count);
    set_in.ch[0].re = to_data(z_re);
    set_in.ch[0].im = to_data(z_im);
    set_in.ch[1].re = to_data(-z_im);
    set_in.ch[1].im = to_data(z_re);
    if (trace_sets || trial < trace_trials)
      $fdisplay(
          set_log, "%0d %0d %0d", set_count, longint'(set_in.ch[0].re), longint'(set_in.ch[0].im)
      );
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  // Trial schedule: per trial, start kind and carrier; cancel points by set count
  task automatic read_trial(output bit ok, output bit narrow, output longint cancel_at,
                            output longint restart_at);
    int count;
    longint seed;
    longint freq;
    longint rate;
    longint phase;
    longint offset;
    real gain;
    count = $fscanf(
        schedule_file,
        "%d %d %d %d %d %d %d %d %f %f %f\n",
        seed,
        freq,
        rate,
        phase,
        offset,
        cancel_at,
        restart_at,
        narrow,
        amplitude,
        sigma,
        gain
    );
    ok = count == 11;
    if (count > 0 && count != 11) $fatal(1, "trials.txt: malformed line for trial %0d", trial);
    if (!ok) return;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) * 64'h0000_0001_0000_01b3;
    have_spare = 1'b0;
    carrier_freq = freq;
    carrier_rate = rate;
    carrier_phase = phase;
    hump_offset = offset;
    hump_phase = phase * 3;
    hump_gain = gain;
  endtask

  task automatic load_block();
    int  file;
    real re;
    real im;
    file = $fopen(path("block.txt"), "r");
    if (file == 0) return;
    while ($fscanf(
        file, "%f %f\n", re, im
    ) == 2) begin
      block_re.push_back(re);
      block_im.push_back(im);
    end
    $fclose(file);
    if (block_re.size() != FFT_POINTS) $fatal(1, "block.txt: %0d samples", block_re.size());
  endtask

  task automatic load_hump();
    int  file;
    real re;
    real im;
    file = $fopen(path("hump.txt"), "r");
    if (file == 0) return;
    while ($fscanf(
        file, "%f %f\n", re, im
    ) == 2) begin
      hump_re.push_back(re);
      hump_im.push_back(im);
    end
    $fclose(file);
  endtask

  // Load, transform and read back every vector of fft_in.txt
  task automatic run_fft_vectors(int unsigned vectors);
    int in_file;
    int out_file;
    int latency;
    int count;
    int re;
    int im;
    int unsigned waited;
    in_file  = $fopen(path("fft_in.txt"), "r");
    out_file = $fopen(path("fft_out.txt"), "w");
    if (in_file == 0) $fatal(1, "missing fft_in.txt");
    latency = int'(setting_int("fft_read_latency", 0));
    for (int v = 0; v < vectors; v++) begin
      for (int n = 0; n < FFT_POINTS; n++) begin
        count = $fscanf(in_file, "%d %d\n", re, im);
        if (count != 2) $fatal(1, "fft_in.txt: short vector %0d", v);
        fft_load_valid = 1'b1;
        fft_load_addr = BIN_W'(n);
        fft_load_re = 18'(re);
        fft_load_im = 18'(im);
        tick();
      end
      fft_load_valid = 1'b0;
      fft_start = 1'b1;
      tick();
      fft_start = 1'b0;
      waited = 0;
      while (!fft_done) begin
        tick();
        waited++;
        if (waited > 20_000) $fatal(1, "transform %0d: no done after %0d clocks", v, waited);
      end
      $fdisplay(out_file, "exponent %0d clocks %0d", fft_exponent, waited);
      for (int b = 0; b < FFT_POINTS + latency; b++) begin
        fft_read_en  = b < FFT_POINTS;
        fft_read_bin = BIN_W'(b);
        tick();
        if (b >= latency) begin
          int value_re;
          int value_im;
          value_re = 32'(fft_read_re[17:0]) - (fft_read_re[17] ? 32'h0004_0000 : 32'h0);
          value_im = 32'(fft_read_im[17:0]) - (fft_read_im[17] ? 32'h0004_0000 : 32'h0);
          $fdisplay(out_file, "%0d %0d", value_re, value_im);
        end
      end
      fft_read_en = 1'b0;
      checks++;
    end
    $fclose(in_file);
    $fclose(out_file);
  endtask

  initial begin
    fft_abort = 1'b0;
    fft_load_valid = 1'b0;
    fft_load_addr = '0;
    fft_load_re = '0;
    fft_load_im = '0;
    fft_start = 1'b0;
    fft_read_en = 1'b0;
    fft_read_bin = '0;
    cfg = '0;
    centre = '0;
    ctrl = '0;
    set_in = '0;
    errors = 0;
    checks = 0;
    cycle = 0;
    set_count = 0;
    trial = 0;
    cancelled = 1'b0;
    quiet_until = 0;
    nco_phase = 0;
    verifying_q = 1'b0;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    read_settings("settings.txt");
    apply_settings();
    ratio = setting_int("ratio", 4800);
    nco_freq = setting_int("nco_freq", 0);
    nco_rate = setting_int("nco_rate", 0);
    trial_sets = setting_int("trial_sets", 400_000);
    trace_sets = setting_int("trace_sets", 0) != 0;
    trace_trials = int'(setting_int("trace_trials", 0));
    trials = setting_int("trials", 0);
    max_cycles = trials * (trial_sets + 2000) + setting_int("fft_vectors", 0) * 20_000 + 100_000;
    load_hump();
    load_block();
    block_origin = 0;
    bin_units = $itor(cfg.bin_freq) * 65536.0;
    band_low = 512.0 - $itor(setting_int("inband_lo", 112));
    band_high = $itor(setting_int("inband_hi", 911)) - 512.0;

    schedule_file = $fopen(path("trials.txt"), "r");
    if (schedule_file == 0) $fatal(1, "missing trials.txt in %s", out_dir);
    set_log   = $fopen(path("sets.txt"), "w");
    write_log = $fopen(path("writes.txt"), "w");
    event_log = $fopen(path("events.txt"), "w");
    trial_log = $fopen(path("trial_results.txt"), "w");

    repeat (8) tick();
    rst_n = 1'b1;
    repeat (4) tick();

    if (setting_int("fft_vectors", 0) > 0) run_fft_vectors(int'(setting_int("fft_vectors", 0)));

    for (trial = 0; trial < trials; trial++) begin
      bit ok;
      bit narrow;
      longint cancel_at;
      longint restart_at;
      longint unsigned trial_start;
      read_trial(ok, narrow, cancel_at, restart_at);
      if (!ok) $fatal(1, "trials.txt ends before trial %0d", trial);
      verified = 1'b0;
      cancelled = 1'b0;
      trial_start = set_count;

      // Start on a clock without a set
      ctrl.start = 1'b1;
      ctrl.narrow = narrow;
      tick();
      ctrl = '0;
      checks++;
      if (!status.busy) begin
        $error("trial %0d: busy low on the clock after start", trial);
        errors++;
      end

      // One set per clock until the line verifies
      while (!verified && set_count - trial_start < trial_sets) begin
        if (cancel_at >= 0 && set_count - trial_start == cancel_at) begin
          ctrl.cancel = 1'b1;
          cancelled   = 1'b1;
          quiet_until = cycle + 2000;
        end
        if (restart_at >= 0 && set_count - trial_start == restart_at) begin
          ctrl.start  = 1'b1;
          cancelled   = 1'b0;
          quiet_until = cycle;
        end
        drive_set();
        tick();
        set_in.valid = 1'b0;
        if (ctrl.cancel) begin
          checks++;
          if (status.busy) begin
            $error("cycle %0d: busy still high on the clock after cancel", cycle);
            errors++;
          end
        end
        ctrl = '0;
        advance_one_sample();
        set_count++;
      end
      repeat (80) tick();
      $fdisplay(trial_log, "%0d %0d %0d %0d %0d", trial, verified, set_count - trial_start,
                carrier_freq, nco_freq);
      if (!verified) $display("trial %0d: no line verified in %0d sets", trial, trial_sets);
      checks++;
    end

    $fclose(set_log);
    $fclose(write_log);
    $fclose(event_log);
    $fclose(trial_log);
    $display("%s: %0d trials, %0d sets, %0d cycles, %0d checks, %0d errors", test_name, trials,
             set_count, cycle, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
