// C/N0 and holdover testbench with a behavioural NCO and a reduced sequencer
module tb_holdover_ind;
  import mbt_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam real DATA_MAX = 8388607.0;
  localparam int unsigned HOLD_LATENCY = 29;
  localparam int unsigned CN0_LATENCY = 34;
  localparam longint LOAD_LEAD = 36;

  typedef enum int {
    SEQ_MODEL_ACQ,
    SEQ_MODEL_FLL,
    SEQ_MODEL_PLL,
    SEQ_MODEL_HOLD,
    SEQ_MODEL_REACQ,
    SEQ_MODEL_IDLE
  } model_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cn0_cfg_t cn0_cfg;
  holdover_cfg_t hold_cfg;
  loop_set_t set_in;
  cn0_status_t cn0;
  nco_status_t nco_status;
  logic locked;
  logic seed;
  logic hold;
  freq_t limit_lo;
  freq_t limit_hi;
  logic third_order;
  rate_t loop_rate;
  logic loop_rate_valid;
  nco_owner_e owner;
  nco_cmd_t nco_cmd;
  holdover_status_t status;

  mbt_cn0_est u_cn0 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg_i (cn0_cfg),
      .set_i (set_in),
      .cn0_o (cn0)
  );

  mbt_holdover u_holdover (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (hold_cfg),
      .limit_lo_i       (limit_lo),
      .limit_hi_i       (limit_hi),
      .third_order_i    (third_order),
      .cn0_i            (cn0),
      .nco_status_i     (nco_status),
      .loop_rate_i      (loop_rate),
      .loop_rate_valid_i(loop_rate_valid),
      .owner_i          (owner),
      .locked_i         (locked),
      .seed_i           (seed),
      .hold_i           (hold),
      .nco_cmd_o        (nco_cmd),
      .status_o         (status)
  );

  always #1 clk = ~clk;

  // Settings and stimulus
  string out_dir;
  string settings[string];
  real amplitude[$];
  longint noise_re[$];
  longint noise_im[$];
  longint carrier_freq[$];
  longint lock_rate[$];
  longint freq_noise[$];
  bit pll_ok[$];
  int event_code[$];
  longint loop_rate_value[$];

  // C/N0 settings written between loop samples, each before the sample it names
  longint cfg_sample[$];
  int cfg_sub[$];
  int cfg_interval[$];
  int cfg_bw[$];
  int unsigned cfg_next = 0;

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %s (cycle %0d)", text, cycle);
  endfunction

  task automatic read_settings();
    int file;
    string name;
    string value;
    file = $fopen(path("settings.txt"), "r");
    if (file == 0) $fatal(1, "missing settings.txt");
    while ($fscanf(file, "%s %s\n", name, value) == 2) settings[name] = value;
    $fclose(file);
  endtask

  function automatic longint setting(string name);
    longint value;
    if (!settings.exists(name)) $fatal(1, "setting %s missing", name);
    if ($sscanf(settings[name], "%d", value) != 1) $fatal(1, "setting %s unreadable", name);
    return value;
  endfunction

  task automatic read_stimulus();
    int file;
    real amp;
    longint nre;
    longint nim;
    logic [63:0] freq;
    longint rate;
    longint fnoise;
    int ok;
    int code;
    longint filtered;
    file = $fopen(path("stim.txt"), "r");
    if (file == 0) $fatal(1, "missing stim.txt");
    while ($fscanf(
        file, "%f %d %d %h %d %d %d %d %d\n", amp, nre, nim, freq, rate, fnoise, ok, code, filtered
    ) == 9) begin
      amplitude.push_back(amp);
      noise_re.push_back(nre);
      noise_im.push_back(nim);
      carrier_freq.push_back(longint'(freq));
      lock_rate.push_back(rate);
      freq_noise.push_back(fnoise);
      pll_ok.push_back(ok != 0);
      event_code.push_back(code);
      loop_rate_value.push_back(filtered);
    end
    $fclose(file);
  endtask

  task automatic read_cfg_changes();
    int file;
    longint n;
    int sub;
    int interval;
    int bw;
    file = $fopen(path("cfg.txt"), "r");
    if (file == 0) return;
    while ($fscanf(file, "%d %d %d %d\n", n, sub, interval, bw) == 4) begin
      cfg_sample.push_back(n);
      cfg_sub.push_back(sub);
      cfg_interval.push_back(interval);
      cfg_bw.push_back(bw);
    end
    $fclose(file);
  endtask

  function automatic data_t to_data(real value);
    real rounded;
    rounded = (value < 0.0) ? -$floor(-value + 0.5) : $floor(value + 0.5);
    if (rounded > DATA_MAX) rounded = DATA_MAX;
    if (rounded < -DATA_MAX - 1.0) rounded = -DATA_MAX - 1.0;
    return data_t'($rtoi(rounded));
  endfunction

  // Monitor, sampled at the rising edge so every value is the one of the cycle before
  int sample_log;
  int tick_log;
  int cn0_log;
  int update_log;
  int load_log;
  longint unsigned tick_cycle[$];
  longint unsigned last_tick_cycle = 0;
  bit last_tick_seen = 1'b0;
  bit cn0_pending = 1'b0;
  bit load_seen = 1'b0;
  bit load_taken = 1'b0;
  longint load_freq;
  longint load_rate;
  longint load_tick;
  longint unsigned load_cycle;
  longint unsigned hold_fall_cycle = 0;
  int unsigned sat_pulses = 0;
  int unsigned loads_in_visit = 0;
  bit hold_q = 1'b0;
  int cn0_value;
  int rate_value;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cn0.tick) begin
        if (cn0.last) begin
          if (cn0_pending) fail("interval ended before the previous C/N0 result");
          last_tick_cycle = cycle;
          last_tick_seen  = 1'b1;
          cn0_pending     = 1'b1;
        end
        $fdisplay(tick_log, "%0d %0d %0d %0d", tick_cycle.size(), cycle, cn0.last,
                  cn0.interval_log2);
        tick_cycle.push_back(cycle);
      end
      if (cn0.valid) begin
        checks++;
        if (!cn0_pending) fail("C/N0 result without an interval end");
        else if (cycle - last_tick_cycle != CN0_LATENCY)
          fail($sformatf("C/N0 result %0d clocks after the last tick, specified %0d",
                         cycle - last_tick_cycle, CN0_LATENCY));
        cn0_pending = 1'b0;
        cn0_value   = cn0.cn0;
        $fdisplay(cn0_log, "%0d %0d %0d %0d %0d %0d", cycle, cn0_value, cn0.no_signal, cn0.sat,
                  hold, int'(owner));
      end
      if (seed) $fdisplay(sample_log, "# seed %0d", cycle);
      if (loop_rate_valid) $fdisplay(sample_log, "# rate %0d %0d", cycle, longint'(loop_rate));
      if (status.sat) sat_pulses++;
      if (status.updated) begin
        cn0_value  = status.cn0;
        rate_value = status.rate;
        $fdisplay(update_log, "%0d %h %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  status.freq, rate_value, status.qualified, status.fresh, status.seeded,
                  status.low, status.loss, status.recovered, status.timeout, status.loaded,
                  sat_pulses, cn0_value, hold);
        sat_pulses = 0;
      end

      // load checks
      if (hold && !hold_q) loads_in_visit = 0;
      if (!hold && hold_q) hold_fall_cycle = cycle;
      if (nco_cmd.valid) begin
        checks++;
        loads_in_visit++;
        if (!hold) fail("NCO write while hold_i is low");
        if (nco_cmd.freq < limit_lo || nco_cmd.freq > limit_hi)
          fail("NCO load outside the tracking limits");
        if (loads_in_visit > 1) fail("second NCO write in one HOLDOVER visit");
        if (nco_cmd.mode != NCO_LOAD || !nco_cmd.freq_en || !nco_cmd.rate_en)
          fail("NCO write is not a load of frequency and rate");
        load_tick = -1;
        foreach (tick_cycle[i]) if (tick_cycle[i] + HOLD_LATENCY == cycle) load_tick = i;
        if (load_tick < 0) fail("NCO load not HOLD_LATENCY clocks after a tick");
        load_freq  = nco_cmd.freq;
        rate_value = nco_cmd.rate;
        load_rate  = longint'(rate_value);
        load_cycle = cycle;
        load_seen  = 1'b1;
        $fdisplay(load_log, "%0d %0d %h %0d", cycle, load_tick, nco_cmd.freq, rate_value);
      end
      if (!hold && hold_q == 1'b0 && cycle > hold_fall_cycle + 2 && status.loaded)
        fail("loaded set while hold_i is low");
      if (hold && load_seen && cycle > load_cycle + 2 && !status.loaded)
        fail("loaded low after the NCO load");
      hold_q <= hold;
    end
    cycle <= cycle + 1;
  end

  // Behavioural NCO and reduced sequencer
  model_state_e state;
  longint nco_freq;
  longint nco_rate;
  longint open_base_freq;
  longint open_base_rate;
  longint open_base_label;
  bit open_from_load;
  real phase;
  real phase_offset;
  int unsigned state_samples;
  longint unsigned decim;
  int unsigned gap_min;
  int unsigned gap_max;
  int unsigned fll_samples;
  int unsigned hold_entries;
  int unsigned recoveries;
  int unsigned timeouts;
  int unsigned lock_dwell;
  int unsigned lock_run;
  int unsigned handover_samples;
  bit handover_done;
  int unsigned loop_rate_every;
  longint seed_rate_error;
  bit seed_on_result;

  task automatic enter(model_state_e next, longint n);
    $fdisplay(sample_log, "# state %0d %0d %0d", n, int'(state), int'(next));
    state = next;
    state_samples = 0;
  endtask

  task automatic freeze_nco(longint n);
    open_from_load  = 1'b0;
    open_base_freq  = nco_freq;
    open_base_rate  = nco_rate;
    open_base_label = n * longint'(decim);
  endtask

  initial begin
    longint samples;
    longint unsigned max_cycles;
    int unsigned gap;
    bit seed_next;
    data_t re;
    data_t im;
    real difference;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out");
    read_settings();
    read_stimulus();
    read_cfg_changes();
    samples = amplitude.size();
    if (samples == 0) $fatal(1, "empty stimulus");
    void'($urandom(int'(setting("seed"))));

    cn0_cfg.sub_log2 = CN0_SUB_LOG2_W'(setting("sub_log2"));
    cn0_cfg.interval_log2 = CN0_INTERVAL_LOG2_W'(setting("interval_log2"));
    cn0_cfg.bw_db = cn0_db_t'(setting("bw_db"));
    hold_cfg.loss_thresh = cn0_db_t'(setting("loss_thresh"));
    hold_cfg.recovery_thresh = cn0_db_t'(setting("recovery_thresh"));
    hold_cfg.qualify_thresh = cn0_db_t'(setting("qualify_thresh"));
    hold_cfg.loss_count = 8'(setting("loss_count"));
    hold_cfg.recovery_count = 8'(setting("recovery_count"));
    hold_cfg.timeout = 16'(setting("timeout"));
    hold_cfg.alpha_shift = 4'(setting("alpha_shift"));
    hold_cfg.beta_shift = 4'(setting("beta_shift"));
    hold_cfg.loop_decim = 20'(setting("loop_decim"));
    limit_lo = freq_t'(setting("limit_lo"));
    limit_hi = freq_t'(setting("limit_hi"));
    third_order = setting("third_order") != 0;
    lock_dwell = int'(setting("lock_dwell"));
    handover_samples = int'(setting("handover_samples"));
    loop_rate_every = int'(setting("loop_rate_every"));
    seed_rate_error = setting("seed_rate_error");
    loop_rate = rate_t'(setting("stale_loop_rate"));
    loop_rate_valid = 1'b0;
    owner = OWNER_ACQ;
    lock_run = 0;
    seed_on_result = 1'b0;
    decim = longint'(setting("loop_decim"));
    gap_min = int'(setting("gap_min"));
    gap_max = int'(setting("gap_max"));
    fll_samples = int'(setting("fll_samples"));
    phase_offset = $itor(setting("phase_offset_mrad")) / 1000.0;
    max_cycles = longint'(samples) * (gap_max + 2) + 10_000;

    sample_log = $fopen(path("samples.txt"), "w");
    tick_log = $fopen(path("ticks.txt"), "w");
    cn0_log = $fopen(path("cn0.txt"), "w");
    update_log = $fopen(path("updates.txt"), "w");
    load_log = $fopen(path("loads.txt"), "w");

    set_in = '0;
    nco_status = '0;
    locked = 1'b0;
    seed = 1'b0;
    hold = 1'b0;
    state = SEQ_MODEL_ACQ;
    nco_freq = longint'(setting("nco_start"));
    nco_rate = longint'(setting("nco_start_rate"));
    freeze_nco(0);
    phase = phase_offset;
    hold_entries = 0;
    recoveries = 0;
    timeouts = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    fork
      begin
        while (cycle < max_cycles) @(negedge clk);
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    join_none

    for (longint n = 0; n < samples; n++) begin
      // sequencer
      seed_next = 1'b0;
      if (event_code[n] == 1 || event_code[n] == 2) begin
        seed_next = event_code[n] == 1;
        seed_on_result = event_code[n] == 2;
        enter(SEQ_MODEL_FLL, n);
      end else if (event_code[n] == 3) begin
        // HOLDOVER for one loop sample, then a stop before the load can be written
        hold_entries++;
        enter(SEQ_MODEL_HOLD, n);
      end else if (event_code[n] == 4) begin
        enter(SEQ_MODEL_IDLE, n);
      end else begin
        case (state)
          SEQ_MODEL_FLL:
          if (status.loss) begin
            hold_entries++;
            enter(SEQ_MODEL_HOLD, n);
          end else if (state_samples >= fll_samples) enter(SEQ_MODEL_PLL, n);
          SEQ_MODEL_PLL:
          if (status.loss) begin
            hold_entries++;
            enter(SEQ_MODEL_HOLD, n);
          end
          SEQ_MODEL_HOLD:
          if (status.loaded && status.recovered) begin
            recoveries++;
            enter(SEQ_MODEL_FLL, n);
          end else if (status.loaded && status.timeout) begin
            timeouts++;
            enter(SEQ_MODEL_REACQ, n);
          end
          default: ;
        endcase
      end

      // NCO
      handover_done = state == SEQ_MODEL_PLL && state_samples >= handover_samples;
      if (state == SEQ_MODEL_FLL || state == SEQ_MODEL_PLL) begin
        nco_freq = carrier_freq[n] + freq_noise[n];
        nco_rate = lock_rate[n] + (handover_done ? 0 : seed_rate_error);
        phase = phase_offset;
        freeze_nco(n);
      end else begin
        if (load_seen && !load_taken && state == SEQ_MODEL_HOLD) begin
          load_taken = 1'b1;
          open_from_load = 1'b1;
          open_base_freq = load_freq;
          open_base_rate = load_rate;
          open_base_label = load_tick * longint'(decim) + LOAD_LEAD;
        end
        nco_freq = open_base_freq + open_base_rate * (n * longint'(decim) - open_base_label);
        nco_rate = open_base_rate;
        // the NCO clamps its frequency to the tracking limits
        if (nco_freq > limit_hi) nco_freq = limit_hi;
        if (nco_freq < limit_lo) nco_freq = limit_lo;
      end
      if (state != SEQ_MODEL_HOLD) begin
        load_seen  = 1'b0;
        load_taken = 1'b0;
      end

      // sample
      re = to_data(amplitude[n] * $cos(phase) + $itor(noise_re[n]));
      im = to_data(amplitude[n] * $sin(phase) + $itor(noise_im[n]));
      difference = $itor(carrier_freq[n] - nco_freq);
      phase = phase + TWO_PI * $itor(decim) * difference / TWO_POW_64;
      phase = phase - TWO_PI * $floor(phase / TWO_PI);

      set_in.valid <= 1'b1;
      set_in.index <= SET_INDEX_W'(n);
      set_in.ch[0].re <= re;
      set_in.ch[0].im <= im;
      nco_status.freq <= nco_freq;
      nco_status.rate <= rate_t'(nco_rate);
      // lock dwell counted from the later of pll_locked and the handover end
      lock_run = (state == SEQ_MODEL_PLL && pll_ok[n] && handover_done) ? lock_run + 1 : 0;
      locked <= lock_run > lock_dwell;
      hold <= (state == SEQ_MODEL_HOLD);
      case (state)
        SEQ_MODEL_FLL, SEQ_MODEL_PLL: owner <= OWNER_TRACK;
        SEQ_MODEL_HOLD: owner <= OWNER_HOLDOVER;
        SEQ_MODEL_IDLE: owner <= OWNER_HOST;
        default: owner <= OWNER_ACQ;
      endcase
      // the third-order loop's rate state, with every few PLL samples
      loop_rate_valid <= third_order && state == SEQ_MODEL_PLL && n % loop_rate_every == 0;
      if (third_order && state == SEQ_MODEL_PLL && n % loop_rate_every == 0)
        loop_rate <= rate_t'(loop_rate_value[n]);
      $fdisplay(sample_log, "%0d %0d %0d %0d %h %0d %0d %0d %0d %0d", n, cycle, re, im, nco_freq,
                nco_rate, lock_run > lock_dwell, state == SEQ_MODEL_HOLD,
                seed_next, int'(state));
      state_samples++;

      // gap to the next set, with the seed pulse just after this tick
      gap = $urandom_range(gap_max, gap_min);
      @(negedge clk);
      set_in.valid <= 1'b0;
      loop_rate_valid <= 1'b0;
      @(negedge clk);
      if (seed_next) seed <= 1'b1;
      @(negedge clk);
      seed <= 1'b0;

      // settings for the next sample, written while no set is valid
      while (cfg_next < cfg_sample.size() && cfg_sample[cfg_next] == n + 1) begin
        cn0_cfg.sub_log2 = CN0_SUB_LOG2_W'(cfg_sub[cfg_next]);
        cn0_cfg.interval_log2 = CN0_INTERVAL_LOG2_W'(cfg_interval[cfg_next]);
        cn0_cfg.bw_db = cn0_db_t'(cfg_bw[cfg_next]);
        $fdisplay(sample_log, "# cfg %0d %0d %0d %0d %0d", n + 1, cycle, cfg_sub[cfg_next],
                  cfg_interval[cfg_next], cfg_bw[cfg_next]);
        cfg_next++;
      end
      repeat (gap - 3) @(negedge clk);

      // a seed timed onto the clock of the next C/N0 result
      if (seed_on_result) begin
        while (!cn0.valid) @(negedge clk);
        seed <= 1'b1;
        @(negedge clk);
        seed <= 1'b0;
        seed_on_result = 1'b0;
      end
    end

    // let the last interval finish
    repeat (600) @(negedge clk);
    $fclose(sample_log);
    $fclose(tick_log);
    $fclose(cn0_log);
    $fclose(update_log);
    $fclose(load_log);
    $display(
        "holdover_ind: %0d samples, %0d C/N0 results and loads checked, %0d HOLDOVER entries, %0d recoveries, %0d timeouts",
        samples, checks, hold_entries, recoveries, timeouts);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
