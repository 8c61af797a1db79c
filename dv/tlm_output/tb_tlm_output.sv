// Telemetry output unit testbench: random symbols, state changes, close
// requests, status requests and demodulator status, with a stream sink
module tb_tlm_output;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam time HALF_PERIOD = 833ps;
  localparam int unsigned SECOND = 20_000;
  localparam int unsigned WINDOW = 50;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;

  tlm_out_cfg_t          cfg;
  tlm_mod_e              modulation;
  tlm_state_e            state;
  logic                  enable;
  logic                  close;
  logic                  packet_open;
  tlm_interp_t           symbol;
  tlm_event_t            event_in;
  tlm_demod_status_t     demod_status;
  nco_status_t           nco_status;
  logic                  status_req;
  logic                  pps;
  logic [   TICKS_W-1:0] period;
  logic [   TICKS_W-1:0] window;
  timestamp_t            time_now;
  logic                  pps_accept;
  logic                  pps_reject;
  logic                  pps_missing;
  logic                  symbol_drop;
  logic                  record_drop;
  logic                  soft_sat;
  logic [          15:0] symbol_level;
  logic [          15:0] record_level;
  logic                  tvalid;
  logic                  tready;
  logic [          63:0] tdata;
  logic                  tlast;

  mbt_tlm_output u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .modulation_i   (modulation),
      .state_i        (state),
      .enable_i       (enable),
      .close_i        (close),
      .packet_open_o  (packet_open),
      .symbol_i       (symbol),
      .event_i        (event_in),
      .demod_status_i (demod_status),
      .nco_status_i   (nco_status),
      .status_req_i   (status_req),
      .pps_i          (pps),
      .pps_period_i   (period),
      .pps_window_i   (window),
      .pps_rearm_i    (1'b0),
      .seconds_load_i (1'b0),
      .seconds_i      ('0),
      .time_o         (time_now),
      .pps_accept_o   (pps_accept),
      .pps_reject_o   (pps_reject),
      .pps_missing_o  (pps_missing),
      .symbol_drop_o  (symbol_drop),
      .record_drop_o  (record_drop),
      .soft_sat_o     (soft_sat),
      .symbol_level_o (symbol_level),
      .record_level_o (record_level),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast)
  );

  mbt_stream_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tdata_i (tdata),
      .tlast_i (tlast)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Settings from the test line
  int unsigned       clocks = 200_000;
  int unsigned       ready_per_mille = 1000;
  int unsigned       stall_every = 0;
  int unsigned       stall_clocks = 0;
  int unsigned       packet_symbols = 64;
  int unsigned       status_interval = 0;
  int unsigned       request_every = 3000;
  int unsigned       state_every = 6000;
  int unsigned       close_every = 0;
  int unsigned       enable_every = 0;
  int unsigned       mod_every = 5000;
  int unsigned       length_every = 0;
  int unsigned       symbol_gap_min = 16;
  int unsigned       symbol_gap_max = 40;
  int unsigned       silence_at = 0;
  int unsigned       silence_clocks = 0;
  int unsigned       resets = 0;
  int unsigned       sat_per_mille = 20;
  int unsigned       expect_drops = 0;
  int unsigned       symbols_off_every = 0;
  int unsigned       start_qpsk = 0;

  string             out_dir;
  longint unsigned   cycle = 0;
  int unsigned       errors = 0;
  int                input_log;

  // Input log, sampled at the rising edge as the unit sees it
  logic              pps_q = 1'b0;
  logic              rst_q = 1'b0;
  tlm_out_cfg_t      cfg_q = '0;
  logic [7:0]        control_q = '1;
  tlm_demod_status_t demod_q = '0;
  nco_status_t       nco_q = '0;
  logic              first_q = 1'b1;

  function automatic int s16(input logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int s32(input logic [31:0] value);
    return int'($signed(value));
  endfunction

  function automatic longint s64(input logic [63:0] value);
    return longint'($signed(value));
  endfunction

  function automatic logic [7:0] control_word();
    return {2'b00, close, enable, modulation, state};
  endfunction

  always @(posedge clk) begin
    if (rst_n !== rst_q) $fdisplay(input_log, "%0d reset %0d", cycle, rst_n);
    if (rst_n) begin
      if (first_q || cfg !== cfg_q)
        $fdisplay(input_log, "%0d cfg %0d %0d %0d %0d %0d %0d", cycle, cfg.packet_symbols,
                  cfg.soft_shift, cfg.status_interval, cfg.symbol_enable, cfg.status_enable,
                  cfg.event_enable);
      if (first_q) $fdisplay(input_log, "%0d period %0d %0d", cycle, period, window);
      if (first_q || control_word() !== control_q)
        $fdisplay(input_log, "%0d ctl %0d %0d %0d %0d", cycle, state, enable, close, modulation);
      if (pps && !pps_q) $fdisplay(input_log, "%0d edge", cycle);
      if (symbol.valid && symbol.on_time)
        $fdisplay(input_log, "%0d sym %0d %0d", cycle, s16(symbol.data.re), s16(symbol.data.im));
      if (status_req) $fdisplay(input_log, "%0d req", cycle);
      if (event_in.valid)
        $fdisplay(input_log, "%0d event %0d %0d %0d", cycle, event_in.from, event_in.to,
                  event_in.cause);
      if (first_q || demod_status !== demod_q)
        $fdisplay(input_log,
                  "%0d demod %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  cycle, s16(demod_status.agc_gain), demod_status.sat,
                  s16(demod_status.be_error), demod_status.fll_converged,
                  demod_status.be_alarm, demod_status.handover_done,
                  demod_status.timing_settled, demod_status.timing_flag,
                  demod_status.timing_sat, s32(demod_status.rate_offset),
                  demod_status.carrier_locked, s16(demod_status.lock_metric),
                  demod_status.loop_sat, s16(demod_status.esn0_db),
                  demod_status.symbol_slip, 0);
      if (first_q || nco_status !== nco_q)
        $fdisplay(input_log, "%0d nco %0d %0d", cycle, s64(nco_status.freq), s32(nco_status.rate));
      first_q <= 1'b0;
    end else begin
      first_q <= 1'b1;
    end
    pps_q     <= rst_n ? pps : 1'b0;
    rst_q     <= rst_n;
    cfg_q     <= cfg;
    control_q <= control_word();
    demod_q   <= demod_status;
    nco_q     <= nco_status;
    cycle     <= cycle + 1;
  end

  // PPS every SECOND clocks, synchronous
  always @(negedge clk) begin
    pps <= (cycle % SECOND) < 4 && cycle > 100;
  end

  // Symbols, at random spacing, with mid-symbol interpolants between them
  int unsigned symbol_wait = 20;
  bit          silent = 1'b0;

  task automatic drive_symbol();
    symbol.valid = 1'b0;
    symbol.on_time = 1'b0;
    if (silent) return;
    if (symbol_wait == 0) begin
      symbol.valid = 1'b1;
      symbol.on_time = 1'b1;
      if ($urandom_range(999) < sat_per_mille) begin
        symbol.data.re = tlm_data_t'($urandom);
        symbol.data.im = tlm_data_t'($urandom);
      end else begin
        symbol.data.re = tlm_data_t'($signed(13'($urandom)));
        symbol.data.im = tlm_data_t'($signed(13'($urandom)));
      end
      symbol_wait = $urandom_range(symbol_gap_max, symbol_gap_min) - 1;
    end else begin
      symbol_wait--;
      if (symbol_wait == 8) begin
        symbol.valid = 1'b1;
        symbol.data  = tlm_cplx_t'($urandom);
      end
    end
  endtask

  // State changes come with an event
  tlm_state_e states[6] = '{TLM_IDLE, TLM_PULL_IN, TLM_SWEEP, TLM_LOCK, TLM_TRACK, TLM_HOLD};

  task automatic move_to(input tlm_state_e target, input tlm_cause_e cause);
    event_in.valid = 1'b1;
    event_in.from = state;
    event_in.to = target;
    event_in.cause = cause;
    state = target;
  endtask

  // Close request as the control unit would make it: wait for the packet to
  // close, then restart the sequencer
  int unsigned close_left = 0;

  task automatic drive_close();
    if (close_left != 0) begin
      close_left--;
      if (close_left == 0) begin
        close = 1'b0;
        if (state != TLM_IDLE) move_to(TLM_PULL_IN, TLM_CAUSE_RESTART);
      end
    end else if (close && !packet_open) begin
      close_left = $urandom_range(6, 1);
    end else if (!close && close_every != 0 && $urandom_range(close_every - 1) == 0) begin
      close = 1'b1;
    end
  endtask

  task automatic randomize_status();
    demod_status.agc_gain = 16'($urandom);
    demod_status.be_error = 16'($urandom);
    demod_status.fll_converged = 1'($urandom);
    demod_status.be_alarm = ($urandom_range(9) == 0);
    demod_status.handover_done = 1'($urandom);
    demod_status.timing_settled = 1'($urandom);
    demod_status.timing_flag = ($urandom_range(9) == 0);
    demod_status.rate_offset = $urandom;
    demod_status.carrier_locked = ($urandom_range(9) != 0);
    demod_status.lock_metric = 16'($urandom);
    demod_status.esn0_db = 16'($urandom);
    nco_status.freq = {$urandom, $urandom};
    nco_status.rate = $urandom;
  endtask

  // One clock of stimulus, at the falling edge
  longint unsigned clock_count = 0;
  longint unsigned last_request = 0;
  longint unsigned last_event = 0;

  task automatic stimulus_clock();
    @(negedge clk);
    clock_count++;
    status_req = 1'b0;
    event_in.valid = 1'b0;
    demod_status.sat = ($urandom_range(4999) == 0);
    demod_status.timing_sat = ($urandom_range(4999) == 0);
    demod_status.loop_sat = ($urandom_range(4999) == 0);
    demod_status.symbol_slip = ($urandom_range(4999) == 0);
    if ($urandom_range(999) == 0) randomize_status();

    if (silence_clocks != 0) silent = clock_count >= silence_at &&
        clock_count < silence_at + silence_clocks;
    drive_symbol();

    // Triggers of one kind stay 64 clocks apart, so that none finds its place taken
    if (request_every != 0 && clock_count > last_request + 64 &&
        $urandom_range(request_every - 1) == 0) begin
      status_req   = 1'b1;
      last_request = clock_count;
    end
    if (mod_every != 0 && $urandom_range(mod_every - 1) == 0) modulation = tlm_mod_e'(!modulation);
    if (length_every != 0 && $urandom_range(length_every - 1) == 0)
      cfg.packet_symbols = PACKET_COUNT_W'($urandom_range(1100, 40));
    if ($urandom_range(19999) == 0) cfg.soft_shift = 4'($urandom_range(8, 4));
    if (symbols_off_every != 0 && $urandom_range(symbols_off_every - 1) == 0)
      cfg.symbol_enable = 1'b0;
    else if (!cfg.symbol_enable && $urandom_range(299) == 0) cfg.symbol_enable = 1'b1;

    drive_close();
    if (event_in.valid) last_event = clock_count;
    if (!close && close_left == 0 && !event_in.valid && clock_count > last_event + 64) begin
      if (state != TLM_TRACK && enable && $urandom_range(999) == 0) begin
        move_to(TLM_TRACK, TLM_CAUSE_LOCKED);
      end else if (state == TLM_TRACK && state_every != 0 &&
                   $urandom_range(state_every - 1) == 0) begin
        move_to(states[$urandom_range(5)], TLM_CAUSE_LOCK_LOST);
      end else if (enable_every != 0 && $urandom_range(enable_every - 1) == 0) begin
        enable = !enable;
        move_to(enable ? TLM_PULL_IN : TLM_IDLE, enable ? TLM_CAUSE_ENABLE : TLM_CAUSE_DISABLE);
      end
    end

    if (stall_every != 0 && clock_count % stall_every == 0) u_sink.set_random_ready(0);
    if (stall_every != 0 && clock_count % stall_every == stall_clocks)
      u_sink.set_random_ready(ready_per_mille);
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("ready=%d", ready_per_mille));
    void'($value$plusargs("stall_every=%d", stall_every));
    void'($value$plusargs("stall_clocks=%d", stall_clocks));
    void'($value$plusargs("packet=%d", packet_symbols));
    void'($value$plusargs("interval=%d", status_interval));
    void'($value$plusargs("request_every=%d", request_every));
    void'($value$plusargs("state_every=%d", state_every));
    void'($value$plusargs("close_every=%d", close_every));
    void'($value$plusargs("enable_every=%d", enable_every));
    void'($value$plusargs("mod_every=%d", mod_every));
    void'($value$plusargs("length_every=%d", length_every));
    void'($value$plusargs("gap_min=%d", symbol_gap_min));
    void'($value$plusargs("gap_max=%d", symbol_gap_max));
    void'($value$plusargs("silence_at=%d", silence_at));
    void'($value$plusargs("silence=%d", silence_clocks));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("sat=%d", sat_per_mille));
    void'($value$plusargs("expect_drops=%d", expect_drops));
    void'($value$plusargs("symbols_off_every=%d", symbols_off_every));
    void'($value$plusargs("qpsk=%d", start_qpsk));

    $display("settings ready %0d stall %0d expect_drops %0d", ready_per_mille, stall_every,
             expect_drops);
    input_log = $fopen({out_dir, "/inputs.txt"}, "w");
    u_sink.open_log({out_dir, "/beats.txt"});
    u_sink.check_headers = 1'b0;
    u_sink.seq_w = 0;
    u_sink.record_beats_max = 300;
    u_sink.set_random_ready(ready_per_mille);

    cfg = '0;
    cfg.packet_symbols = PACKET_COUNT_W'(packet_symbols);
    cfg.soft_shift = 4'd5;
    cfg.status_interval = status_interval;
    cfg.symbol_enable = 1'b1;
    cfg.status_enable = 1'b1;
    cfg.event_enable = 1'b1;
    modulation = start_qpsk != 0 ? TLM_QPSK : TLM_BPSK;
    state = TLM_IDLE;
    enable = 1'b1;
    close = 1'b0;
    symbol = '0;
    event_in = '0;
    demod_status = '0;
    nco_status = '0;
    status_req = 1'b0;
    period = TICKS_W'(SECOND);
    window = TICKS_W'(WINDOW);
    randomize_status();

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned part = 0; part <= resets; part++) begin
      repeat (clocks / (resets + 1)) stimulus_clock();
      if (part < resets) begin
        do_reset($urandom_range(4, 1));
        state = TLM_IDLE;
        close = 1'b0;
        close_left = 0;
      end
    end

    // Let the queues drain
    silent = 1'b1;
    @(negedge clk);
    symbol = '0;
    event_in = '0;
    status_req = 1'b0;
    state_every = 0;
    close_every = 0;
    enable_every = 0;
    request_every = 0;
    stall_every = 0;
    u_sink.set_random_ready(1000);
    @(negedge clk);
    state = TLM_IDLE;
    repeat (SECOND) @(negedge clk);
    if (tvalid || symbol_level != 0 || record_level != 0) begin
      errors++;
      $display("ERROR: queues not empty at the end (symbol %0d, record %0d)", symbol_level,
               record_level);
    end
    u_sink.final_check();
    errors += u_sink.errors;
    $fclose(input_log);
    $fclose(u_sink.log_fd);
    $display("beats %0d, packets %0d, stall cycles %0d", u_sink.beats, u_sink.records,
             u_sink.stall_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint unsigned limit = 5_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle > limit);
    $display("ERROR: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
