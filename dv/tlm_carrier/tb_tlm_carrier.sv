// Carrier unit testbench: symbols at symbol rate through a behavioural NCO
module tb_tlm_carrier;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam int unsigned HISTORY = 4096;
  localparam int unsigned STATUS_DELAY = 4;
  localparam int unsigned WRITE_LAND = 2;
  localparam int unsigned WRITE_DELAY = 28;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tlm_carrier_cfg_t carrier_cfg;
  tlm_lock_cfg_t lock_cfg;
  tlm_loop_ctrl_t ctrl;
  tlm_interp_t symbol;
  tlm_be_error_t be_error;
  nco_status_t nco_status;
  nco_cmd_t nco_cmd;
  logic lock_valid;
  logic signed [15:0] lock_cos;
  logic fll_converged;
  logic be_alarm;
  logic handover_done;
  logic loop_sat;
  freq_t loop_freq;
  rate_t loop_rate;
  logic signed [15:0] lock_metric;
  logic carrier_locked;
  logic lock_confirmed;
  logic esn0_valid;
  logic signed [15:0] esn0_db;

  mbt_tlm_carrier u_carrier (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (carrier_cfg),
      .ctrl_i         (ctrl),
      .symbol_i       (symbol),
      .be_error_i     (be_error),
      .nco_status_i   (nco_status),
      .nco_cmd_o      (nco_cmd),
      .lock_valid_o   (lock_valid),
      .lock_cos_o     (lock_cos),
      .fll_converged_o(fll_converged),
      .be_alarm_o     (be_alarm),
      .handover_done_o(handover_done),
      .loop_sat_o     (loop_sat),
      .loop_freq_o    (loop_freq),
      .loop_rate_o    (loop_rate)
  );

  mbt_tlm_lock u_lock (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (lock_cfg),
      .run_i      (ctrl.run),
      .clear_i    (ctrl.clear),
      .restart_i  (ctrl.load || ctrl.handover),
      .update_i   (lock_valid),
      .cos_i      (lock_cos),
      .metric_o   (lock_metric),
      .locked_o   (carrier_locked),
      .confirmed_o(lock_confirmed)
  );

  mbt_tlm_esn0 u_esn0 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_i       (ctrl.run),
      .clear_i     (ctrl.clear),
      .block_log2_i(lock_cfg.esn0_block_log2),
      .symbol_i    (symbol),
      .valid_o     (esn0_valid),
      .esn0_o      (esn0_db)
  );

  always #1 clk = ~clk;

  // Settings, one "name value" per line
  string out_dir;
  string settings[string];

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

  function automatic logic signed [15:0] to_word(real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 32767.0) return 16'sd32767;
    if (rounded < -32768.0) return -16'sd32768;
    return 16'($rtoi(rounded));
  endfunction

  // Carrier and NCO, phases in 2^-64 turn, frequencies in freq_t
  longint unsigned carrier_phase;
  longint carrier_freq;
  longint carrier_rate;
  longint unsigned nco_phase;
  longint nco_freq;
  longint nco_rate;
  longint unsigned phase_history[HISTORY];
  longint freq_history[HISTORY];
  longint rate_history[HISTORY];
  nco_cmd_t pending_cmd[WRITE_LAND];

  // Stimulus settings
  longint unsigned cycle;
  int unsigned symbol_clocks;
  int unsigned jitter;
  int unsigned delay_clocks;
  int unsigned symbols;
  int unsigned be_every;
  int unsigned be_lead;
  int unsigned be_delay_clocks;
  real amplitude;
  real sigma;
  real be_gain;
  real be_sigma;
  real be_bias;
  real sigma_normal;
  real sigma_burst;
  real amplitude_normal;
  real amplitude_burst;
  int unsigned sigma_from;
  int unsigned sigma_to;
  int unsigned qpsk;
  int file_symbols;
  int file_writes;
  int file_lock;
  int file_be;
  int file_esn0;
  int file_ctrl;
  int file_status;

  // Control schedule: lines "symbol run fll costas handover hold load clear"
  int unsigned ctrl_at[$];
  tlm_loop_ctrl_t ctrl_value[$];

  task automatic read_schedule();
    int file;
    int unsigned at;
    int unsigned bits[7];
    tlm_loop_ctrl_t value;
    file = $fopen(path("ctrl.txt"), "r");
    if (file == 0) $fatal(1, "missing ctrl.txt");
    while ($fscanf(file, "%d %d %d %d %d %d %d %d\n", at, bits[0], bits[1], bits[2], bits[3],
                   bits[4], bits[5], bits[6]) == 8) begin
      value.run      = bits[0] != 0;
      value.fll      = bits[1] != 0;
      value.costas   = bits[2] != 0;
      value.handover = bits[3] != 0;
      value.hold     = bits[4] != 0;
      value.load     = bits[5] != 0;
      value.clear    = bits[6] != 0;
      ctrl_at.push_back(at);
      ctrl_value.push_back(value);
    end
    $fclose(file);
  endtask

  task automatic apply_settings();
    carrier_cfg.modulation       = tlm_mod_e'(setting_int("qpsk", 0) != 0);
    carrier_cfg.fll_c1           = loop_coef_t'(setting_int("fll_c1", 0));
    carrier_cfg.fll_c2           = loop_coef_t'(setting_int("fll_c2", 0));
    carrier_cfg.costas_c1        = loop_coef_t'(setting_int("costas_c1", 0));
    carrier_cfg.costas_c2        = loop_coef_t'(setting_int("costas_c2", 0));
    carrier_cfg.costas_c3        = loop_coef_t'(setting_int("costas_c3", 0));
    carrier_cfg.third_order      = setting_int("third_order", 0) != 0;
    carrier_cfg.handover_updates = 16'(setting_int("handover_updates", 0));
    carrier_cfg.conv_thresh      = 16'(setting_int("conv_thresh", 0));
    carrier_cfg.conv_dwell       = 16'(setting_int("conv_dwell", 0));
    carrier_cfg.fll_avg_shift    = 4'(setting_int("fll_avg_shift", 0));
    carrier_cfg.alarm_thresh     = 16'(setting_int("alarm_thresh", 0));
    carrier_cfg.alarm_dwell      = 16'(setting_int("alarm_dwell", 0));
    carrier_cfg.symbol_clocks    = 20'(setting_int("symbol_clocks", 240));
    carrier_cfg.be_clocks        = 20'(setting_int("be_clocks", 240));
    lock_cfg.lock_thresh         = 16'(setting_int("lock_thresh", 0));
    lock_cfg.unlock_thresh       = 16'(setting_int("unlock_thresh", 0));
    lock_cfg.lock_dwell          = 16'(setting_int("lock_dwell", 0));
    lock_cfg.unlock_dwell        = 16'(setting_int("unlock_dwell", 0));
    lock_cfg.avg_shift           = 4'(setting_int("lock_avg_shift", 0));
    lock_cfg.esn0_block_log2     = 4'(setting_int("esn0_block_log2", 0));
    symbol_clocks                = int'(setting_int("symbol_clocks", 240));
    jitter                       = int'(setting_int("jitter", 0));
    delay_clocks                 = int'(setting_int("delay_clocks", 0));
    symbols                      = int'(setting_int("symbols", 1000));
    be_every                     = int'(setting_int("be_every", 0));
    be_lead                      = int'(setting_int("be_lead", setting_int("symbol_clocks", 240) / 2));
    be_delay_clocks              = int'(setting_int("be_delay_clocks", 0));
    amplitude                    = setting_real("amplitude", 4096.0);
    sigma                        = setting_real("sigma", 0.0);
    be_gain                      = setting_real("be_gain", 0.0);
    be_sigma                     = setting_real("be_sigma", 0.0);
    be_bias                      = setting_real("be_bias", 0.0);
    sigma_normal                 = sigma;
    sigma_burst                  = setting_real("sigma_burst", sigma);
    amplitude_normal             = amplitude;
    amplitude_burst              = setting_real("amplitude_burst", amplitude);
    sigma_from                   = int'(setting_int("sigma_from", -1));
    sigma_to                     = int'(setting_int("sigma_to", -1));
    carrier_freq                 = setting_int("carrier_freq", 0);
    carrier_rate                 = setting_int("carrier_rate", 0);
    carrier_phase                = 64'(setting_int("carrier_phase", 0));
    nco_freq                     = setting_int("nco_freq", 0);
    nco_rate                     = setting_int("nco_rate", 0);
    random_state                 = 64'(setting_int("seed", 1)) * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    qpsk                         = int'(setting_int("qpsk", 0));
  endtask

  // Behavioural NCO: phase steps by the integer frequency, frequency by the
  // rate, and a write lands WRITE_LAND clocks after nco_cmd
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      carrier_phase <= carrier_phase + 64'(carrier_freq);
      carrier_freq  <= carrier_freq + carrier_rate;
      phase_history[cycle%HISTORY] <= nco_phase;
      freq_history[cycle%HISTORY]  <= nco_freq;
      rate_history[cycle%HISTORY]  <= nco_rate;
      nco_phase <= nco_phase + 64'(nco_freq);
      if (pending_cmd[WRITE_LAND-1].valid) begin
        nco_freq <= pending_cmd[WRITE_LAND-1].freq;
        nco_rate <= longint'(pending_cmd[WRITE_LAND-1].rate);
      end else begin
        nco_freq <= nco_freq + longint'(nco_rate);
      end
      for (int i = WRITE_LAND - 1; i > 0; i--) pending_cmd[i] <= pending_cmd[i-1];
      pending_cmd[0] <= nco_cmd;
      if (nco_cmd.valid) begin
        $fdisplay(file_writes, "%0d %0d %0d %0d %0d", cycle, nco_cmd.freq, nco_cmd.rate,
                  freq_history[(cycle-WRITE_DELAY-STATUS_DELAY)%HISTORY],
                  rate_history[(cycle-WRITE_DELAY-STATUS_DELAY)%HISTORY]);
      end
    end
  end

  always_comb begin
    nco_status.freq      = freq_history[(cycle-STATUS_DELAY)%HISTORY];
    nco_status.rate      = rate_t'(rate_history[(cycle-STATUS_DELAY)%HISTORY]);
    nco_status.clamp_hit = 1'b0;
    nco_status.valid_gap = 1'b0;
  end

  // Status trace
  logic previous_converged;
  logic previous_alarm;
  logic previous_locked;
  logic previous_confirmed;
  logic signed [15:0] previous_metric;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lock_metric != previous_metric || carrier_locked != previous_locked
          || lock_confirmed != previous_confirmed) begin
        $fdisplay(file_lock, "%0d %0d %0d %0d", cycle, lock_metric, carrier_locked, lock_confirmed);
      end
      if (fll_converged != previous_converged || be_alarm != previous_alarm) begin
        $fdisplay(file_status, "%0d %0d %0d", cycle, fll_converged, be_alarm);
      end
      if (esn0_valid) $fdisplay(file_esn0, "%0d %0d", cycle, esn0_db);
      previous_metric    <= lock_metric;
      previous_locked    <= carrier_locked;
      previous_confirmed <= lock_confirmed;
      previous_converged <= fll_converged;
      previous_alarm     <= be_alarm;
    end
  end

  // Symbol source
  // The symbol sees the NCO phase delay_clocks before it leaves, which stands
  // for the chain, the matched filter and the interpolator.
  task automatic send_symbol(int unsigned index);
    real psi;
    real data_re;
    real data_im;
    real value_re;
    real value_im;
    longint unsigned difference;
    int unsigned bit_re;
    int unsigned bit_im;
    difference = carrier_phase - phase_history[(cycle-delay_clocks)%HISTORY];
    psi = TWO_PI * $itor(difference >> 11) / 9007199254740992.0;
    bit_re = (uniform_open() < 0.5) ? 1 : 0;
    bit_im = (uniform_open() < 0.5) ? 1 : 0;
    if (qpsk != 0) begin
      data_re = bit_re ? -0.7071067811865476 : 0.7071067811865476;
      data_im = bit_im ? -0.7071067811865476 : 0.7071067811865476;
    end else begin
      data_re = bit_re ? -1.0 : 1.0;
      data_im = 0.0;
    end
    value_re = amplitude * (data_re * $cos(psi) - data_im * $sin(psi)) + sigma * normal();
    value_im = amplitude * (data_re * $sin(psi) + data_im * $cos(psi)) + sigma * normal();
    symbol.valid   <= 1'b1;
    symbol.on_time <= 1'b1;
    symbol.data.re <= to_word(value_re);
    symbol.data.im <= to_word(value_im);
    $fdisplay(file_symbols, "%0d %0d %0d %0d %.9f %0d", index, cycle, to_word(value_re),
              to_word(value_im), $itor(difference >> 11) / 9007199254740992.0,
              (carrier_freq - freq_history[(cycle-delay_clocks)%HISTORY]));
  endtask

  // Band-edge error from the offset the detector saw, with its noise
  task automatic send_be_error();
    real offset;
    real value;
    logic signed [23:0] word;
    offset = $itor(carrier_freq - freq_history[(cycle-be_delay_clocks)%HISTORY])
           * $itor(symbol_clocks) / 281474976710656.0 / 65536.0;
    value = be_gain * offset + be_bias + be_sigma * normal();
    value = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (value > 8388607.0) value = 8388607.0;
    if (value < -8388608.0) value = -8388608.0;
    word = 24'($rtoi(value));
    be_error.valid <= 1'b1;
    be_error.error <= word;
    $fdisplay(file_be, "%0d %0d %.9f", cycle, word, offset);
  endtask

  // Main loop
  int unsigned symbol_index;
  int unsigned next_symbol_cycle;
  int unsigned schedule_index;

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    read_settings();
    read_schedule();
    apply_settings();
    file_symbols = $fopen(path("symbols.log"), "w");
    file_writes  = $fopen(path("writes.log"), "w");
    file_lock    = $fopen(path("lock.log"), "w");
    file_be      = $fopen(path("be.log"), "w");
    file_esn0    = $fopen(path("esn0.log"), "w");
    file_ctrl    = $fopen(path("ctrl.log"), "w");
    file_status  = $fopen(path("status.log"), "w");
    ctrl = '0;
    symbol = '0;
    be_error = '0;
    cycle = 0;
    nco_phase = 0;
    for (int i = 0; i < HISTORY; i++) begin
      phase_history[i] = 0;
      freq_history[i]  = nco_freq;
      rate_history[i]  = nco_rate;
    end
    for (int i = 0; i < WRITE_LAND; i++) pending_cmd[i] = '0;
    previous_metric = '0;
    previous_locked = 1'b0;
    previous_confirmed = 1'b0;
    previous_converged = 1'b0;
    previous_alarm = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (HISTORY) @(posedge clk);

    symbol_index = 0;
    schedule_index = 0;
    next_symbol_cycle = int'(cycle) + symbol_clocks;
    while (symbol_index < symbols) begin
      @(posedge clk);
      symbol.valid   <= 1'b0;
      be_error.valid <= 1'b0;
      ctrl.handover  <= 1'b0;
      ctrl.load      <= 1'b0;
      ctrl.clear     <= 1'b0;
      if (int'(cycle) == next_symbol_cycle - 8 && schedule_index < ctrl_at.size()
          && ctrl_at[schedule_index] == symbol_index) begin
        ctrl <= ctrl_value[schedule_index];
        $fdisplay(file_ctrl, "%0d %0d %b", cycle, symbol_index, ctrl_value[schedule_index]);
        schedule_index++;
      end
      if (int'(cycle) == next_symbol_cycle) begin
        if (symbol_index == sigma_from) begin
          sigma = sigma_burst;
          amplitude = amplitude_burst;
        end
        if (symbol_index == sigma_to) begin
          sigma = sigma_normal;
          amplitude = amplitude_normal;
        end
        send_symbol(symbol_index);
        symbol_index++;
        next_symbol_cycle = int'(cycle) + symbol_clocks
                          + ((jitter != 0) ? int'($urandom_range(2 * jitter, 0)) - int'(jitter) : 0);
      end
      if (be_every != 0 && symbol_index % be_every == 0
          && int'(cycle) == next_symbol_cycle - int'(be_lead)) begin
        send_be_error();
      end
    end
    @(posedge clk);
    symbol.valid   <= 1'b0;
    be_error.valid <= 1'b0;
    repeat (200) @(posedge clk);
    $fclose(file_symbols);
    $fclose(file_writes);
    $fclose(file_lock);
    $fclose(file_be);
    $fclose(file_esn0);
    $fclose(file_ctrl);
    $fclose(file_status);
    $display("TEST PASSED (checked by check.py)");
    $finish;
  end

  initial begin
    longint unsigned watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20_000_000;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: %0d clocks", watchdog);
  end

endmodule
