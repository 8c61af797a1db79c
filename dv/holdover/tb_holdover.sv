// C/N0 and holdover testbench: loop-rate sets, behavioural NCO, sequencer stand-in
module tb_holdover;
  import mbt_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam real F_ADC = 600.0e6;
  localparam int unsigned HOLD_LATENCY = 29;
  localparam int unsigned LOAD_LEAD = 36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cn0_cfg_t cn0_cfg;
  holdover_cfg_t hold_cfg;
  loop_set_t set;
  cn0_status_t cn0;
  nco_status_t nco_status;
  logic locked;
  logic seed;
  logic hold;
  rate_t loop_rate;
  logic loop_rate_valid;
  nco_owner_e owner;
  nco_cmd_t nco_cmd;
  holdover_status_t status;

  mbt_cn0_est u_cn0 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg_i (cn0_cfg),
      .set_i (set),
      .cn0_o (cn0)
  );

  // Full-range tracking limits and a third-order loop whose rate state is the carrier's
  mbt_holdover u_holdover (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (hold_cfg),
      .limit_lo_i       (64'h8000_0000_0000_0000),
      .limit_hi_i       (64'h7fff_ffff_ffff_ffff),
      .third_order_i    (1'b1),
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

  // Settings
  string out_dir;
  string test_name;
  string settings  [string];

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  task automatic read_settings();
    int file;
    string name;
    string value;
    file = $fopen(path("settings.txt"), "r");
    if (file == 0) $fatal(1, "missing settings.txt in %s", out_dir);
    while ($fscanf(file, "%s %s\n", name, value) == 2) settings[name] = value;
    $fclose(file);
  endtask

  function automatic longint setting_int(string name);
    longint value;
    if (!settings.exists(name)) $fatal(1, "setting %s missing", name);
    if ($sscanf(settings[name], "%d", value) != 1) $fatal(1, "setting %s: not an integer", name);
    return value;
  endfunction

  function automatic real setting_real(string name);
    real value;
    if (!settings.exists(name)) $fatal(1, "setting %s missing", name);
    if ($sscanf(settings[name], "%f", value) != 1) $fatal(1, "setting %s: not a number", name);
    return value;
  endfunction

  // Gaussian noise from xorshift64*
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
    if (rounded > 8388607.0) rounded = 8388607.0;
    if (rounded < -8388608.0) rounded = -8388608.0;
    return data_t'($rtoi(rounded));
  endfunction

  // Sequencer stand-in and behavioural NCO
  typedef enum int {
    MODE_IDLE,
    MODE_TRACK,
    MODE_OPEN
  } mode_e;

  mode_e mode;
  int lock_countdown;
  int relock_countdown;
  bit tracking;
  bit timed_out;
  longint unsigned label;
  longint load_freq;
  longint load_rate;
  longint unsigned load_label;
  bit load_seen;
  real phase;
  longint unsigned cycle;
  longint unsigned tick_index;
  longint unsigned tick_cycle[$];
  longint unsigned hold_rise_tick;
  int events;
  int errors;
  int results;
  longint unsigned decim;

  // Logging of every input and output, in clock order. Fields are copied to
  // typed variables first, since a packed-struct member printed directly can
  // show bits of its neighbours.
  cn0_db_t cn0_value;
  freq_t freq_value;
  rate_t rate_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (cn0.tick) begin
        freq_value = nco_status.freq;
        rate_value = nco_status.rate;
        $fdisplay(events, "T %0d %0d %0d %0d %0d %0d", set_re_q, set_im_q, freq_value, rate_value,
                  locked, int'(owner));
        tick_cycle.push_back(cycle);
        tick_index <= tick_index + 1;
      end
      if (cn0.valid) begin
        cn0_value = cn0.cn0;
        results++;
        $fdisplay(events, "R %0d %0d %0d %0d %0d", cn0_value, cn0.no_signal, cn0.sat, hold,
                  int'(owner));
      end
      if (loop_rate_valid) begin
        rate_value = loop_rate;
        $fdisplay(events, "P %0d", rate_value);
      end
      if (status.updated) begin
        freq_value = status.freq;
        rate_value = status.rate;
        $fdisplay(events, "U %0d %0d %0d %0d %0d %0d %0d %0d %0d", freq_value, rate_value,
                  status.fresh, status.qualified, status.sat, status.low, status.loss,
                  status.recovered, status.timeout);
      end
      if (nco_cmd.valid) begin
        longint unsigned wanted;
        int found;
        wanted = cycle - HOLD_LATENCY;
        found  = -1;
        foreach (tick_cycle[i]) if (tick_cycle[i] == wanted) found = i;
        if (found < 0) begin
          $display("ERROR: NCO load at cycle %0d has no tick %0d cycles before", cycle,
                   HOLD_LATENCY);
          errors++;
        end
        freq_value = nco_cmd.freq;
        rate_value = nco_cmd.rate;
        $fdisplay(events, "L %0d %0d %0d %0d %0d %0d", freq_value, rate_value, found, nco_cmd.mode,
                  nco_cmd.freq_en, nco_cmd.rate_en);
        load_freq  <= nco_cmd.freq;
        load_rate  <= nco_cmd.rate;
        load_label <= longint'(found) * decim + LOAD_LEAD;
        load_seen  <= 1'b1;
        if (longint'(found) > longint'(hold_rise_tick) + 60) begin
          $display("ERROR: load taken at tick %0d, hold rose at tick %0d", found, hold_rise_tick);
          errors++;
        end
      end

      // Sequencer stand-in
      if (tracking && !hold && status.loss) begin
        hold <= 1'b1;
        hold_rise_tick <= tick_index;
        load_seen <= 1'b0;
        $fdisplay(events, "H 1");
      end else if (hold && status.loaded && status.recovered) begin
        hold <= 1'b0;
        $fdisplay(events, "H 0");
        relock_countdown <= int'(setting_int("relock_ticks"));
      end else if (hold && status.loaded && status.timeout) begin
        hold <= 1'b0;
        timed_out <= 1'b1;
        tracking <= 1'b0;
        $fdisplay(events, "H 0");
        $fdisplay(events, "X timeout %0d", tick_index);
      end
    end
  end

  logic signed [DATA_W-1:0] set_re_q;
  logic signed [DATA_W-1:0] set_im_q;

  // Watchdog
  longint unsigned max_cycles;

  always @(posedge clk) begin
    if (max_cycles != 0 && cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  initial begin
    int script;
    real amplitude;
    real sigma;
    longint carrier_freq;
    longint carrier_rate;
    int flag;
    int spacing;
    int ticks;
    real nco_noise;
    real amp_lock;
    longint nco_freq;
    real re;
    real im;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    read_settings();
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(setting_int("seed"));
    decim = longint'(setting_int("loop_decim"));
    spacing = int'(setting_int("spacing"));
    ticks = int'(setting_int("ticks"));
    nco_noise = setting_real("nco_noise_hz") * TWO_POW_64 / F_ADC;
    amp_lock = setting_real("amp_lock");
    max_cycles = longint'(ticks) * longint'(spacing) + 10000;

    cn0_cfg.sub_log2 = CN0_SUB_LOG2_W'(setting_int("sub_log2"));
    cn0_cfg.interval_log2 = CN0_INTERVAL_LOG2_W'(setting_int("interval_log2"));
    cn0_cfg.bw_db = cn0_db_t'(setting_int("bw_db"));
    hold_cfg.loss_thresh = cn0_db_t'(setting_int("loss_thresh"));
    hold_cfg.recovery_thresh = cn0_db_t'(setting_int("recovery_thresh"));
    hold_cfg.qualify_thresh = cn0_db_t'(setting_int("qualify_thresh"));
    hold_cfg.loss_count = 8'(setting_int("loss_count"));
    hold_cfg.recovery_count = 8'(setting_int("recovery_count"));
    hold_cfg.timeout = 16'(setting_int("timeout"));
    hold_cfg.alpha_shift = 4'(setting_int("alpha_shift"));
    hold_cfg.beta_shift = 4'(setting_int("beta_shift"));
    hold_cfg.loop_decim = 20'(decim);

    events = $fopen(path("events.txt"), "w");
    if (events == 0) $fatal(1, "cannot write events.txt");
    script = $fopen(path("script.txt"), "r");
    if (script == 0) $fatal(1, "missing script.txt");

    set = '0;
    nco_status = '0;
    locked = 1'b0;
    seed = 1'b0;
    hold = 1'b0;
    loop_rate = '0;
    loop_rate_valid = 1'b0;
    owner = OWNER_ACQ;
    mode = MODE_IDLE;
    tracking = 1'b0;
    timed_out = 1'b0;
    lock_countdown = 0;
    relock_countdown = 0;
    cycle = 0;
    tick_index = 0;
    hold_rise_tick = 0;
    load_seen = 1'b0;
    label = 0;
    phase = 0.0;
    errors = 0;
    results = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int n = 0; n < ticks; n++) begin
      if ($fscanf(
              script, "%f %f %d %d %d\n", amplitude, sigma, carrier_freq, carrier_rate, flag
          ) != 5) begin
        $fatal(1, "script.txt: line %0d unreadable", n + 1);
      end

      // Sequencer stand-in: seed, lock and relock
      if (flag == 1) begin
        mode = MODE_TRACK;
        tracking = 1'b1;
        lock_countdown = int'(setting_int("lock_ticks"));
        seed <= 1'b1;
        $fdisplay(events, "S");
      end
      if (flag == 2) begin
        lock_countdown = 1000000;
      end
      if (hold && load_seen) mode = MODE_OPEN;
      if (!hold && relock_countdown > 0) begin
        relock_countdown--;
        if (relock_countdown == 0) begin
          mode = MODE_TRACK;
          lock_countdown = 0;
        end
      end
      if (hold && mode == MODE_TRACK && !load_seen) begin
        // Before the load the NCO ramps on at the last written rate
        mode = MODE_IDLE;
      end
      if (lock_countdown > 0) lock_countdown--;

      // NCO
      if (mode == MODE_TRACK) begin
        nco_freq = carrier_freq + longint'(nco_noise * normal());
        if (amplitude < amp_lock) nco_freq = carrier_freq + longint'(20.0 * nco_noise * normal());
        nco_status.freq <= nco_freq;
        nco_status.rate <= rate_t'(carrier_rate);
        phase = 0.0;
      end else if (mode == MODE_OPEN) begin
        nco_freq = load_freq + load_rate * (longint'(label) - longint'(load_label));
        nco_status.freq <= nco_freq;
        nco_status.rate <= rate_t'(load_rate);
        phase += TWO_PI * ($itor(carrier_freq - nco_freq) / TWO_POW_64) * $itor(decim);
        if (phase > TWO_PI) phase -= TWO_PI * $floor(phase / TWO_PI);
      end else begin
        nco_freq = nco_status.freq + longint'(nco_status.rate) * longint'(decim);
        nco_status.freq <= nco_freq;
        phase += TWO_PI * ($itor(carrier_freq - nco_freq) / TWO_POW_64) * $itor(decim);
        if (phase > TWO_PI) phase -= TWO_PI * $floor(phase / TWO_PI);
      end
      locked <= mode == MODE_TRACK && tracking && !hold && lock_countdown == 0 &&
          amplitude >= amp_lock;
      owner <= hold ? OWNER_HOLDOVER : tracking ? OWNER_TRACK : OWNER_ACQ;
      loop_rate_valid <= mode == MODE_TRACK && tracking && !hold;
      if (mode == MODE_TRACK && tracking && !hold) loop_rate <= rate_t'(carrier_rate);

      // Loop sample
      re = amplitude * $cos(phase) + sigma * normal();
      im = amplitude * $sin(phase) + sigma * normal();
      set <= '0;
      set.valid <= 1'b1;
      set.index <= SET_INDEX_W'(n);
      set.ch[0].re <= to_data(re);
      set.ch[0].im <= to_data(im);
      set_re_q <= to_data(re);
      set_im_q <= to_data(im);
      $fdisplay(events, "C %0d %0d", carrier_freq, carrier_rate);
      @(posedge clk);
      set.valid <= 1'b0;
      seed <= 1'b0;
      loop_rate_valid <= 1'b0;
      label += decim;
      repeat (spacing - 1) @(posedge clk);
    end
    repeat (600) @(posedge clk);
    $fclose(script);
    $fclose(events);
    if (results == 0) $fatal(1, "no C/N0 result in %0d ticks", tick_index);
    if (tick_index != longint'(ticks)) $fatal(1, "%0d ticks seen, %0d sent", tick_index, ticks);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    // The values are checked by check.py against the model; here only the
    // protocol checks above and the assertions apply.
    $display("TEST PASSED (protocol and assertions, %0d ticks)", tick_index);
    $finish;
  end

endmodule
