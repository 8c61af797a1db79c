// Record, time and sequencer tests

localparam int unsigned FLAG_PPS_REJECT = 14;
localparam int unsigned FLAG_PPS_MISSING = 15;
localparam int unsigned FLAG_RECORD_DROP = 16;
localparam int unsigned RECORD_STATUS_ONLY = 32'h4;

task automatic request_status();
  reg_write("STATUS_REQUEST", 32'h1);
endtask

// Polls STATUS until PLL lock has held for lock_polls polls in a row
task automatic wait_lock(input longint unsigned max_clocks, output bit locked);
  logic [2:0] state;
  longint unsigned deadline = cycle + max_clocks;
  int unsigned polls = 0;

  locked = 1'b0;
  while (cycle < deadline) begin
    read_status(state);
    if (state == 3'd4 && last_status[10]) polls++;
    else polls = 0;
    if (polls >= expected("lock_polls")) begin
      locked = 1'b1;
      observe("locked");
      return;
    end
    repeat (expected("poll_gap")) @(posedge clk);
  end
endtask

// Beats held back by a stalled sink, then counted drops
task automatic test_rec_backpressure();
  logic [31:0] data;
  int unsigned requests = 0;

  start_after_reset();
  reg_write("RECORD_ENABLE", RECORD_STATUS_ONLY);
  u_sink.set_script("0");
  repeat (20) @(posedge clk);
  // Requests 24 clocks apart, so every one reaches the FIFO and none is
  // dropped at the trigger queue.
  for (int i = 0; i < 40; i++) begin
    request_status();
    requests++;
    repeat (20) @(posedge clk);
  end
  repeat (200) @(posedge clk);
  #(DRIVE_DELAY);

  reg_read("FIFO_LEVEL", data);
  observe($sformatf("fifo_level %0d", data));
  check(data <= 128 && data >= 124, $sformatf("FIFO_LEVEL %0d with the sink stalled", data));
  reg_expect("FLAGS", 32'h1 << FLAG_RECORD_DROP, 32'h1 << FLAG_RECORD_DROP);
  check(tvalid === 1'b1 && u_sink.beats == 0, "stream not held while the sink stalls");

  // drain through a stalling sink, then one more record carries the pending drops
  u_sink.set_script("1100101110000111");
  repeat (1500) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FIFO_LEVEL", 32'h0);
  request_status();
  requests++;
  repeat (200) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FIFO_LEVEL", 32'h0);
  observe($sformatf("requests %0d", requests));
  check(u_sink.stall_cycles > 100, $sformatf("only %0d stalled clocks", u_sink.stall_cycles));
endtask

// Time of day with a PPS period scaled down to 30,000 clocks
localparam int unsigned PPS_TEST_PERIOD = 30_000;
localparam int unsigned PPS_TEST_WINDOW = 300;
localparam int unsigned PPS_TEST_FIRST = 5_000;

task automatic read_time();
  logic [31:0] seconds;
  logic [31:0] ticks;
  longint unsigned when;

  reg_read("TIME_SECONDS", seconds);
  when = cycle;
  reg_read("TIME_TICKS", ticks);
  observe($sformatf("time %0d %0d %0d %0d", when, seconds, ticks[29:0], ticks[30]));
endtask

task automatic test_rec_pps_time();
  longint unsigned origin;
  longint unsigned glitch_at;
  longint unsigned remove_at;
  longint unsigned restart_at;
  bit glitched = 1'b0;
  bit removed = 1'b0;
  bit restarted = 1'b0;

  start_after_reset();
  reg_write("RECORD_ENABLE", RECORD_STATUS_ONLY);
  reg_write("PPS_PERIOD", PPS_TEST_PERIOD);
  reg_write("PPS_WINDOW", PPS_TEST_WINDOW);
  reg_write("SECONDS", 32'd1000);
  reg_expect("PPS_PERIOD", PPS_TEST_PERIOD);
  reg_expect("PPS_WINDOW", PPS_TEST_WINDOW);
  read_time();

  origin = cycle + PPS_TEST_FIRST;
  u_pps.start(PPS_TEST_PERIOD, 20, PPS_TEST_FIRST);
  observe($sformatf("pps_origin %0d", origin));

  // An extra edge in the middle of the third second, then the fifth edge
  // missing, then the source back on its old grid.
  glitch_at  = origin + 2 * PPS_TEST_PERIOD + 12_000;
  remove_at  = origin + 4 * PPS_TEST_PERIOD + 15_000;
  restart_at = origin + 5 * PPS_TEST_PERIOD + 15_000;
  while (cycle < origin + 8 * PPS_TEST_PERIOD) begin
    repeat ($urandom_range(6000, 1500)) @(posedge clk);
    #(DRIVE_DELAY);
    read_time();
    request_status();
    if (!glitched && cycle >= glitch_at) begin
      u_pps.glitch(10, 2000);
      glitched = 1'b1;
    end
    if (!removed && cycle >= remove_at) begin
      u_pps.remove();
      removed = 1'b1;
    end
    if (!restarted && cycle >= restart_at) begin
      u_pps.start(PPS_TEST_PERIOD, 20, int'(origin + 6 * PPS_TEST_PERIOD - cycle));
      restarted = 1'b1;
    end
  end
  reg_expect("FLAGS", (32'h1 << FLAG_PPS) | (32'h1 << FLAG_PPS_REJECT) | (32'h1 << FLAG_PPS_MISSING),
             (32'h1 << FLAG_PPS) | (32'h1 << FLAG_PPS_REJECT) | (32'h1 << FLAG_PPS_MISSING));
  foreach (u_pps.edges[i]) observe($sformatf("pps %0d", u_pps.edges[i]));
endtask

// Reset with records queued and one on the stream, then every port used in
// the first clock after the release.
task automatic test_rec_reset_flight();
  logic [31:0] data;
  logic slverr;
  longint unsigned deadline;

  start_after_reset();
  u_sink.set_script("0");
  for (int i = 0; i < 10; i++) request_status();
  repeat (100) @(posedge clk);
  u_sink.set_random_ready(300);
  deadline = cycle + 2000;
  while (u_sink.beat_in_record == 0 && cycle < deadline) @(posedge clk);
  check(u_sink.beat_in_record != 0, "no record in flight before the reset");
  #(HALF_PERIOD / 2);
  observe($sformatf("reset at beat %0d", u_sink.beat_in_record));
  rst_n = 1'b0;
  repeat (8) @(posedge clk);
  u_sink.set_random_ready(1000);
  release_reset();

  fork
    begin
      u_apb.at_edge();
      u_apb.transfer(1'b1, addr_of("STATUS_REQUEST"), 32'h1, 4'hF, data, slverr);
      check_first_end();
      check(slverr == 1'b0, "first STATUS_REQUEST after reset returned an error");
    end
    u_pps.glitch(0, 3000);
    begin
      @(posedge clk);
      check(tvalid === 1'b0, "tvalid in the first clock after reset");
    end
  join

  repeat (200) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FLAGS", 32'h1 << FLAG_PPS);
  reg_expect("TIME_SECONDS", 32'd1);
  reg_expect("TIME_TICKS", 32'h0, 32'h4000_0000);
  reg_expect("FIFO_LEVEL", 32'h0);
  request_status();
  repeat (200) @(posedge clk);
  check(u_sink.records >= 2, $sformatf("%0d records after the reset", u_sink.records));
endtask

// Lock, then measurement records in PLL
task automatic test_rec_lock_meas();
  bit locked;
  logic [2:0] state;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_lock(expected("lock_clocks"), locked);
  check(locked, $sformatf("no steady PLL lock, last state %s", state_name(last_state)));
  repeat (expected("meas_clocks")) @(posedge clk);
  read_status(state);
  check(state == 3'd4 && last_status[10], "lost lock during the measurement");
  observe("end");
endtask

// ENABLE cleared in SEARCH, VERIFY, FLL and PLL
task automatic clear_enable_in(input logic [2:0] wanted);
  logic [2:0] state;
  logic signed [63:0] freq;
  logic signed [63:0] later;
  logic signed [31:0] rate;

  reg_write("CONTROL", 32'h1);
  wait_state(wanted, expected("lock_clocks"), 500, state);
  check(state == wanted, $sformatf("never reached %s, in %s", state_name(wanted), state_name(state)));
  observe($sformatf("clear in %s", state_name(state)));
  reg_write("CONTROL", 32'h0);
  read_status(state);
  check(state == 3'd0, $sformatf("state %s after ENABLE cleared", state_name(state)));
  repeat (20) @(posedge clk);
  reg_expect("STATUS", 32'h0, 32'h0000_3037);
  read_nco(freq, rate);
  check(rate == 0, $sformatf("NCO rate %0d in IDLE", rate));
  repeat (3000) @(posedge clk);
  read_nco(later, rate);
  check(later == freq && rate == 0, $sformatf("NCO moved in IDLE: %0d to %0d", freq, later));
endtask

task automatic test_seq_enable_states();
  start_carrier();
  clear_enable_in(3'd1);
  clear_enable_in(3'd2);
  clear_enable_in(3'd3);
  clear_enable_in(3'd4);
endtask

// Live commit in the handover, restart commit in PLL
task automatic test_seq_commit_pll();
  logic [2:0] state;
  logic [31:0] data;
  bit locked;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_state(3'd4, expected("lock_clocks"), 200, state);
  check(state == 3'd4 && !last_status[9], $sformatf(
        "not in the PLL handover: %s status %08h", state_name(state), last_status));

  reg_write("TRK_LOCK", 32'(expected("lock_word_new")));
  reg_write("COMMIT", 32'h1);
  reg_read("STATUS", data);
  observe($sformatf("live commit status %08h", data));
  check(data[2:0] == 3'd4, $sformatf("state %0d after a live commit", data[2:0]));
  repeat (1300) @(posedge clk);
  #(DRIVE_DELAY);
  check(active_field("lock_thresh", 0) == 64'(expected("lock_thresh_new")), $sformatf(
        "lock threshold %h not applied", active_field("lock_thresh", 0)));
  reg_expect("STATUS", 32'h0000_0004, 32'h0001_0007);
  wait_lock(expected("lock_clocks"), locked);
  check(locked, "no lock after the live commit");

  // one measurement interval in lock, then a restart halfway into the next
  repeat (900_000) @(posedge clk);
  #(DRIVE_DELAY);
  reg_write("COMMIT", 32'h3);
  observe("restart commit");
  read_status(state);
  check(state == 3'd1, $sformatf("state %s after a restart commit in PLL", state_name(state)));
  wait_lock(expected("lock_clocks"), locked);
  check(locked, "no lock after the restart commit");
  repeat (700_000) @(posedge clk);
endtask

// Fade at the ADC after lock: HOLDOVER, then recovery through FLL
task automatic test_seq_holdover();
  logic [2:0] state;
  logic [31:0] data;
  logic signed [63:0] freq;
  logic signed [31:0] rate;
  bit locked;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_lock(expected("lock_clocks"), locked);
  check(locked, "no lock before the fade");
  repeat (expected("qualify_clocks")) @(posedge clk);

  // Fade just after a C/N0 interval ends, so the model's order holds.
  @(posedge u_dut.u_cn0.cn0_o.valid);
  set_carrier_levels(0.0);
  observe("fade");
  wait_state(3'd5, 6 * expected("interval_clocks"), 500, state);
  check(state == 3'd5, $sformatf("no HOLDOVER after the fade, in %s", state_name(state)));
  repeat (2000) @(posedge clk);
  #(DRIVE_DELAY);
  reg_read("HOLD_STATUS", data);
  observe($sformatf("hold_status %08h", data));
  check(data[1] && data[4] && data[5], $sformatf("HOLD_STATUS %08h in HOLDOVER", data));
  reg_expect("STATUS", 32'h0000_0035, 32'h0000_0037);
  read_nco(freq, rate);
  observe($sformatf("nco hold %0d %0d", freq, rate));

  set_carrier_levels(1.0);
  observe("return");
  wait_lock(expected("lock_clocks"), locked);
  check(locked, "no lock after the carrier returned");
endtask
