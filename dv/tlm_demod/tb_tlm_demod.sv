// Demodulator testbench: model samples through a behavioural NCO, with the bench as sequencer
module tb_tlm_demod;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_64 = 18446744073709551616.0;
  localparam real DATA_MAX = 8388607.0;
  localparam int unsigned HISTORY = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tlm_demod_cfg_t cfg;
  tlm_loop_ctrl_t ctrl;
  tlm_chain_sample_t sample;
  nco_status_t nco_status;
  nco_cmd_t nco_cmd;
  tlm_interp_t symbol;
  tlm_demod_status_t status;
  logic settled;

  mbt_tlm_demod u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .ctrl_i      (ctrl),
      .settled_i   (settled),
      .sample_i    (sample),
      .nco_status_i(nco_status),
      .nco_cmd_o   (nco_cmd),
      .symbol_o    (symbol),
      .status_o    (status)
  );

  always #1 clk = ~clk;

  // Settings
  string out_dir;
  string test_name;
  string settings[string];
  longint unsigned samples;
  longint unsigned max_cycles;
  longint clocks_per_sample;
  int unsigned gap;
  int unsigned delay;
  int unsigned phase_every;

  // Counters
  longint unsigned cycle;
  longint unsigned sample_index;
  longint unsigned symbol_count;
  int unsigned errors;
  int unsigned checks;

  // Carrier and NCO, phases in 2^-64 turn, frequencies in the NCO's 48.16 word
  longint unsigned carrier_phase;
  longint carrier_freq;
  longint carrier_rate;
  longint unsigned nco_history[HISTORY];
  longint nco_freq;
  longint nco_rate;

  // Files
  int sample_file;
  int event_file;
  int symbol_log;
  int write_log;
  int status_log;
  int esn0_log;
  int phase_log;
  int state_log;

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

  function automatic longint setting_required(string name);
    if (!settings.exists(name)) $fatal(1, "settings.txt: no %s", name);
    return setting_int(name, 0);
  endfunction

  task automatic apply_settings();
    cfg = '0;
    cfg.agc.target = log2_t'(setting_required("agc_target"));
    cfg.agc.block_log2 = 4'(setting_required("agc_block_log2"));
    cfg.agc.loop_shift = 4'(setting_required("agc_loop_shift"));
    cfg.agc.gain_init = 16'(setting_required("agc_gain_init"));
    cfg.agc.gain_max = 16'(setting_required("agc_gain_max"));
    for (int k = 0; k < MF_UNIQUE; k++)
      cfg.filter.mf_coef[k] = COEF_W'(setting_required($sformatf("mf_coef_%0d", k)));
    for (int k = 0; k < BE_TAPS; k++) begin
      cfg.filter.be_re[k] = COEF_W'(setting_required($sformatf("be_re_%0d", k)));
      cfg.filter.be_im[k] = COEF_W'(setting_required($sformatf("be_im_%0d", k)));
    end
    cfg.filter.be_block_log2 = 4'(setting_required("be_block_log2"));
    cfg.timing.step = 32'(setting_required("step"));
    cfg.timing.step_recip = 24'(setting_required("step_recip"));
    cfg.timing.kp = loop_coef_t'(setting_required("kp"));
    cfg.timing.ki = loop_coef_t'(setting_required("ki"));
    cfg.timing.int_limit = 24'(setting_required("int_limit"));
    cfg.timing.int_flag = 24'(setting_required("int_flag"));
    cfg.timing.prop_limit = 24'(setting_required("prop_limit"));
    cfg.carrier.modulation = tlm_mod_e'(setting_required("modulation"));
    cfg.carrier.fll_c1 = loop_coef_t'(setting_required("fll_c1"));
    cfg.carrier.fll_c2 = loop_coef_t'(setting_required("fll_c2"));
    cfg.carrier.costas_c1 = loop_coef_t'(setting_required("costas_c1"));
    cfg.carrier.costas_c2 = loop_coef_t'(setting_required("costas_c2"));
    cfg.carrier.costas_c3 = loop_coef_t'(setting_required("costas_c3"));
    cfg.carrier.third_order = setting_required("third_order") != 0;
    cfg.carrier.handover_updates = 16'(setting_required("handover_updates"));
    cfg.carrier.conv_thresh = 16'(setting_required("conv_thresh"));
    cfg.carrier.conv_dwell = 16'(setting_required("conv_dwell"));
    cfg.carrier.fll_avg_shift = 4'(setting_required("fll_avg_shift"));
    cfg.carrier.alarm_thresh = 16'(setting_required("alarm_thresh"));
    cfg.carrier.alarm_dwell = 16'(setting_required("alarm_dwell"));
    cfg.carrier.symbol_clocks = 20'(setting_required("symbol_clocks"));
    cfg.carrier.be_clocks = 20'(setting_required("be_clocks"));
    cfg.lock.lock_thresh = 16'(setting_required("lock_thresh"));
    cfg.lock.unlock_thresh = 16'(setting_required("unlock_thresh"));
    cfg.lock.lock_dwell = 16'(setting_required("lock_dwell"));
    cfg.lock.unlock_dwell = 16'(setting_required("unlock_dwell"));
    cfg.lock.avg_shift = 4'(setting_required("lock_avg_shift"));
    cfg.lock.esn0_block_log2 = 4'(setting_required("esn0_block_log2"));
  endtask

  // ---------------------------------------------------------------------------
  // Behavioural NCO and chain delay
  // ---------------------------------------------------------------------------
  // Writes change the frequency and rate at once, as the status shows them,
  // and the phase from the next sample on. Sample n is turned by the NCO phase
  // of `delay` samples earlier, the chain's delay in whole samples.
  always_comb begin
    nco_status = '0;
    nco_status.freq = freq_t'(nco_freq);
    nco_status.rate = rate_t'(nco_rate);
  end

  function automatic longint unsigned ramp_phase(longint freq, longint rate);
    return longint'(clocks_per_sample) * freq
        + rate * (clocks_per_sample * (clocks_per_sample - 1) / 2);
  endfunction

  task automatic advance_nco();
    longint unsigned newest;
    newest = nco_history[(sample_index + delay) % HISTORY];
    carrier_phase += ramp_phase(carrier_freq, carrier_rate);
    carrier_freq += clocks_per_sample * carrier_rate;
    nco_history[(sample_index + 1 + delay) % HISTORY] = newest + ramp_phase(nco_freq, nco_rate);
    nco_freq += clocks_per_sample * nco_rate;
  endtask

  function automatic longint phase_now();
    return longint'(carrier_phase - nco_history[sample_index % HISTORY]);
  endfunction

  task automatic start_nco(longint freq, longint rate);
    nco_freq = freq;
    nco_rate = rate;
    nco_history[0] = 0;
    for (int unsigned slot = 1; slot <= delay; slot++) begin
      nco_history[slot] = nco_history[slot-1] + ramp_phase(nco_freq, nco_rate);
      nco_freq += clocks_per_sample * nco_rate;
    end
  endtask

  task automatic apply_write(nco_cmd_t command, string source);
    if (command.mode == NCO_LOAD) begin
      if (command.freq_en) nco_freq = command.freq;
      if (command.rate_en) nco_rate = longint'(command.rate);
    end else begin
      if (command.freq_en) nco_freq += command.freq;
      if (command.rate_en) nco_rate += longint'(command.rate);
    end
    $fdisplay(write_log, "%0d %0d %s %0d %0d %0d %0d %0d", sample_index, cycle, source, command.mode,
              command.freq_en, command.rate_en, longint'(command.freq), longint'(command.rate));
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // The bench plays the control unit's sequencer and steering. Waits count
  // clocks from the entry of a state, in symbols of symbol_clocks and FLL
  // updates of be_clocks.
  localparam int unsigned NCO_SETTLE = 16;
  localparam int unsigned SWEEP_CLOCKS = 32;
  localparam int unsigned SWEEP_WRITE = 8;

  tlm_state_e state;
  longint unsigned entry_cycle;
  longint unsigned enable_cycle;
  longint symbol_clocks;
  longint be_clocks;
  longint sweep_step;
  int unsigned sweep_steps;
  int unsigned sweep_index;
  longint frame_freq;
  longint frame_rate;
  longint unsigned frame_cycle;
  int unsigned fll_timeout;
  int unsigned timing_settle;
  int unsigned lock_timeout;
  int unsigned hold_timeout;
  bit enabled;
  bit force_lock;
  bit run_only;
  bit clear_due;
  bit load_due;
  bit handover_due;
  int unsigned writes_dropped;

  // Prescalers restart at every state entry, and the settle count at every clear
  longint unsigned symbol_prescale;
  longint unsigned update_prescale;
  longint unsigned symbols_waited;
  longint unsigned updates_waited;
  longint unsigned settle_prescale;
  longint unsigned settle_symbols;

  task automatic enter(tlm_state_e next, string cause);
    $fdisplay(state_log, "%0d %0d %0d %s %s", sample_index, cycle, symbol_count, next.name(), cause);
    state = next;
    entry_cycle = cycle;
    symbol_prescale = 0;
    update_prescale = 0;
    symbols_waited = 0;
    updates_waited = 0;
    ctrl.run = state != TLM_IDLE;
    ctrl.fll = state == TLM_LOCK || (state == TLM_PULL_IN && !run_only);
    ctrl.costas = state inside {TLM_LOCK, TLM_TRACK};
    ctrl.hold = state == TLM_HOLD;
  endtask

  task automatic enter_pull_in(string cause, bit clear);
    enter(TLM_PULL_IN, cause);
    load_due = 1'b1;
    if (clear) begin
      clear_due = 1'b1;
      settle_prescale = 0;
      settle_symbols = 0;
    end
  endtask

  // Step i sits k steps from the frame: 0, +1, -1, +2, -2, ...
  task automatic sweep_write();
    nco_cmd_t step;
    longint offset;
    longint frame;
    offset = (sweep_index % 2 == 1) ? longint'((sweep_index + 1) / 2) : -longint'(sweep_index / 2);
    frame = frame_freq + frame_rate * longint'(cycle - frame_cycle);
    step = '0;
    step.valid = 1'b1;
    step.mode = NCO_ADD;
    step.freq_en = 1'b1;
    step.rate_en = 1'b1;
    step.freq = freq_t'(frame + offset * sweep_step * 64'sd4294967296 - nco_freq);
    step.rate = rate_t'(frame_rate - nco_rate);
    apply_write(step, "sweep");
  endtask

  task automatic sequencer_clock();
    longint unsigned waited;
    waited = cycle - entry_cycle;
    if (++symbol_prescale == symbol_clocks) begin
      symbol_prescale = 0;
      symbols_waited++;
    end
    if (++update_prescale == be_clocks) begin
      update_prescale = 0;
      updates_waited++;
    end
    if (++settle_prescale == symbol_clocks) begin
      settle_prescale = 0;
      if (settle_symbols < 65535) settle_symbols++;
    end
    settled = settle_symbols >= timing_settle;

    // Pulses last one clock, in the first clock of the new state
    if (ctrl.clear != clear_due) ctrl.clear = clear_due;
    if (ctrl.load != load_due) ctrl.load = load_due;
    if (ctrl.handover != handover_due) ctrl.handover = handover_due;
    clear_due = 1'b0;
    load_due = 1'b0;
    handover_due = 1'b0;

    if (state != TLM_IDLE && !enabled) enter(TLM_IDLE, "disable");
    else
      case (state)
        TLM_IDLE: begin
          if (enabled && cycle - enable_cycle >= NCO_SETTLE) begin
            frame_freq = nco_freq;
            frame_rate = nco_rate;
            frame_cycle = cycle;
            sweep_index = 0;
            enter_pull_in("enable", 1'b1);
          end
        end
        TLM_PULL_IN: begin
          if (force_lock) begin
            force_lock = 1'b0;
            handover_due = 1'b1;
            enter(TLM_LOCK, "forced");
          end else if (status.fll_converged && settled && updates_waited >= 1) begin
            handover_due = 1'b1;
            enter(TLM_LOCK, "converged");
          end else if (fll_timeout != 0 && updates_waited >= fll_timeout) begin
            sweep_index = (sweep_index + 1) % (2 * sweep_steps + 1);
            enter(TLM_SWEEP, "fll_timeout");
          end
        end
        TLM_SWEEP: begin
          if (waited == SWEEP_WRITE) sweep_write();
          if (waited >= SWEEP_CLOCKS) enter_pull_in("step_done", 1'b0);
        end
        TLM_LOCK: begin
          if (status.be_alarm) enter_pull_in("band_edge", 1'b0);
          else if (status.carrier_locked && status.lock_confirmed && status.handover_done)
            enter(TLM_TRACK, "locked");
          else if (symbols_waited >= lock_timeout) enter_pull_in("lock_timeout", 1'b0);
        end
        TLM_TRACK: begin
          if (status.be_alarm) enter_pull_in("band_edge", 1'b0);
          else if (!status.carrier_locked) enter(TLM_HOLD, "lock_lost");
        end
        TLM_HOLD: begin
          if (status.carrier_locked) enter(TLM_LOCK, "locked");
          else if (symbols_waited >= hold_timeout) begin
            frame_freq = nco_freq;
            frame_rate = nco_rate;
            frame_cycle = cycle;
            sweep_index = 0;
            enter_pull_in("hold_timeout", 1'b0);
          end
        end
        default: enter(TLM_IDLE, "restart");
      endcase
  endtask

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  tlm_demod_status_t status_q;
  always @(posedge clk) begin
    if (rst_n) begin
      if (nco_cmd.valid) begin
        checks++;
        if (ctrl.hold || !(ctrl.fll || ctrl.costas) || nco_cmd.mode != NCO_LOAD
            || !nco_cmd.freq_en || !nco_cmd.rate_en) begin
          if (errors < 20)
            $error("sample %0d: NCO write mode %0d, freq_en %0d, rate_en %0d with hold %0d, fll %0d, costas %0d",
                   sample_index, nco_cmd.mode, nco_cmd.freq_en, nco_cmd.rate_en, ctrl.hold, ctrl.fll,
                   ctrl.costas);
          errors++;
        end
        if (state inside {TLM_PULL_IN, TLM_LOCK, TLM_TRACK}) apply_write(nco_cmd, "loop");
        else writes_dropped++;
      end
      if (symbol.valid) begin
        checks++;
        if (!symbol.on_time) begin
          if (errors < 20) $error("sample %0d: mid-symbol interpolant on symbol_o", sample_index);
          errors++;
        end
        $fdisplay(symbol_log, "%0d %0d %0d %0d", sample_index, state, longint'(symbol.data.re),
                  longint'(symbol.data.im));
        symbol_count++;
      end
      checks++;
      if (status.timing_settled !== settled) begin
        if (errors < 20)
          $error("sample %0d: timing_settled %0d with settled_i %0d", sample_index,
                 status.timing_settled, settled);
        errors++;
      end
      if (status.esn0_valid)
        $fdisplay(esn0_log, "%0d %0d %0d", sample_index, symbol_count, longint'(status.esn0_db));
      if (status.fll_converged != status_q.fll_converged
          || status.handover_done != status_q.handover_done
          || status.timing_settled != status_q.timing_settled
          || status.timing_flag != status_q.timing_flag
          || status.carrier_locked != status_q.carrier_locked
          || status.lock_confirmed != status_q.lock_confirmed
          || status.be_alarm != status_q.be_alarm || status.symbol_slip || status.timing_sat
          || status.loop_sat || status.agc_limit || status.be_error != status_q.be_error)
        $fdisplay(status_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  sample_index, symbol_count, status.fll_converged, status.handover_done,
                  status.timing_settled, status.timing_flag, status.carrier_locked, status.be_alarm,
                  status.symbol_slip, status.timing_sat, status.loop_sat, status.agc_limit,
                  longint'(status.be_error), longint'(status.lock_metric),
                  longint'(status.rate_offset), longint'(status.agc_gain), status.sat,
                  status.lock_confirmed);
      status_q <= status;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  bit event_pending;
  longint unsigned event_sample;
  string event_kind;
  string event_value;

  task automatic read_event();
    int count;
    count = $fscanf(event_file, "%d %s %s\n", event_sample, event_kind, event_value);
    event_pending = (count == 3);
    if (count > 0 && count != 3) $fatal(1, "events.txt: malformed line near sample %0d", sample_index);
  endtask

  // Host and channel events at a sample
  task automatic apply_events();
    longint value;
    nco_cmd_t host;
    while (event_pending && event_sample == sample_index) begin
      void'($sscanf(event_value, "%d", value));
      host = '0;
      host.valid = 1'b1;
      host.mode = NCO_LOAD;
      case (event_kind)
        "enable": begin
          enabled = value != 0;
          enable_cycle = cycle;
          if (!enabled && state != TLM_IDLE) enter(TLM_IDLE, "disable");
        end
        "nco_freq": begin
          host.freq_en = 1'b1;
          host.freq = freq_t'(value);
          apply_write(host, "host");
        end
        "nco_rate": begin
          host.rate_en = 1'b1;
          host.rate = rate_t'(value);
          apply_write(host, "host");
        end
        "force_lock": force_lock = 1'b1;
        "run_only": begin
          run_only = value != 0;
          ctrl.fll = state == TLM_LOCK || (state == TLM_PULL_IN && !run_only);
        end
        "carrier_freq": carrier_freq = value;
        "carrier_rate": carrier_rate = value;
        "carrier_phase": carrier_phase += value;
        default: $fatal(1, "events.txt: unknown event %s", event_kind);
      endcase
      read_event();
    end
    if (event_pending && event_sample < sample_index)
      $fatal(1, "events.txt: sample %0d out of order", event_sample);
  endtask

  function automatic data_t to_data(real value);
    real rounded;
    rounded = (value < 0.0) ? -$floor(-value + 0.5) : $floor(value + 0.5);
    if (rounded > DATA_MAX) rounded = DATA_MAX;
    if (rounded < -DATA_MAX - 1.0) rounded = -DATA_MAX - 1.0;
    return data_t'($rtoi(rounded));
  endfunction

  task automatic drive_sample();
    longint re;
    longint im;
    real angle;
    longint phase;
    if ($fscanf(sample_file, "%d %d\n", re, im) != 2)
      $fatal(1, "samples.txt: no sample %0d", sample_index);
    phase = phase_now();
    angle = TWO_PI * $itor(phase) / TWO_POW_64;
    if (phase_every != 0 && sample_index % phase_every == 0)
      $fdisplay(phase_log, "%0d %0d %0d %0d", sample_index, phase, nco_freq, nco_rate);
    sample = '0;
    sample.valid = 1'b1;
    sample.data.re = to_data($itor(re) * $cos(angle) - $itor(im) * $sin(angle));
    sample.data.im = to_data($itor(re) * $sin(angle) + $itor(im) * $cos(angle));
  endtask

  // One clock of the bench: sequencer, then a sample every `gap` clocks
  bit running;
  int unsigned slot;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
      // Host writes land ahead of the sample's phase, sweep and loop writes after it
      if (slot == 0) begin
        apply_events();
        drive_sample();
      end else sample.valid = 1'b0;
      sequencer_clock();
      slot++;
      if (slot == gap) begin
        advance_nco();
        sample_index++;
        slot = 0;
        if (sample_index == samples) running = 1'b0;
      end
    end
  end

  initial begin
    longint seed;
    cycle = 0;
    sample_index = 0;
    symbol_count = 0;
    running = 1'b0;
    errors = 0;
    checks = 0;
    ctrl = '0;
    settled = 1'b0;
    sample = '0;
    state = TLM_IDLE;
    entry_cycle = 0;
    symbol_prescale = 0;
    update_prescale = 0;
    symbols_waited = 0;
    updates_waited = 0;
    settle_prescale = 0;
    settle_symbols = 0;
    enable_cycle = 0;
    enabled = 1'b0;
    force_lock = 1'b0;
    run_only = 1'b0;
    clear_due = 1'b0;
    load_due = 1'b0;
    handover_due = 1'b0;
    sweep_index = 0;
    writes_dropped = 0;
    status_q = '0;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    read_settings();
    apply_settings();
    samples = setting_required("samples");
    clocks_per_sample = setting_required("clocks_per_sample");
    gap = clocks_per_sample;
    if (gap < 76) $fatal(1, "%0d clocks a sample is below the least legal sample spacing", gap);
    delay = setting_required("delay");
    if (delay >= HISTORY - 1) $fatal(1, "delay %0d beyond the NCO history", delay);
    phase_every = setting_int("phase_every", 64);
    carrier_phase = setting_int("carrier_phase", 0);
    carrier_freq = setting_int("carrier_freq", 0);
    carrier_rate = setting_int("carrier_rate", 0);
    symbol_clocks = setting_required("symbol_clocks");
    be_clocks = setting_required("be_clocks");
    sweep_step = setting_int("sweep_step", 0);
    sweep_steps = setting_int("sweep_steps", 0);
    fll_timeout = setting_int("fll_timeout", 0);
    timing_settle = setting_int("timing_settle", 0);
    lock_timeout = setting_int("lock_timeout", 0);
    hold_timeout = setting_int("hold_timeout", 0);
    start_nco(setting_int("nco_freq", 0), setting_int("nco_rate", 0));
    max_cycles = samples * gap + 100_000;
    if ($value$plusargs("max_cycles=%d", max_cycles)) max_cycles = max_cycles;

    sample_file = $fopen(path("samples.txt"), "r");
    if (sample_file == 0) $fatal(1, "missing samples.txt in %s", out_dir);
    event_file = $fopen(path("events.txt"), "r");
    if (event_file == 0) $fatal(1, "missing events.txt in %s", out_dir);
    symbol_log = $fopen(path("symbols.txt"), "w");
    write_log = $fopen(path("writes.txt"), "w");
    status_log = $fopen(path("status.txt"), "w");
    esn0_log = $fopen(path("esn0.txt"), "w");
    phase_log = $fopen(path("phase.txt"), "w");
    state_log = $fopen(path("states.txt"), "w");
    read_event();

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    slot = 0;
    running = 1'b1;
    wait (!running);
    repeat (4 * gap) @(negedge clk);

    $fclose(symbol_log);
    $fclose(write_log);
    $fclose(status_log);
    $fclose(esn0_log);
    $fclose(phase_log);
    $fclose(state_log);
    begin
      int file;
      file = $fopen(path("bench.txt"), "w");
      $fdisplay(file, "samples %0d", sample_index);
      $fdisplay(file, "symbols %0d", symbol_count);
      $fdisplay(file, "cycles %0d", cycle);
      $fdisplay(file, "nco_freq %0d", nco_freq);
      $fdisplay(file, "nco_rate %0d", nco_rate);
      $fdisplay(file, "carrier_freq %0d", carrier_freq);
      $fdisplay(file, "state %0d", state);
      $fdisplay(file, "writes_dropped %0d", writes_dropped);
      $fclose(file);
    end
    $display("%s: %0d samples, %0d symbols, %0d cycles, %0d checks, %0d errors", test_name,
             sample_index, symbol_count, cycle, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
