// Reset tests

localparam time PERIOD = 2 * HALF_PERIOD;

// The NCO phase accumulator holds zero while the block is in reset.
int unsigned reset_clocks = 0;
always @(posedge clk) begin
  if (rst_n === 1'b0) begin
    reset_clocks <= reset_clocks + 1;
    if (reset_clocks > 1) begin
      checks++;
      if (u_dut.u_frontend.nco_phase_o !== '0)
        fail($sformatf("NCO phase %h in reset", u_dut.u_frontend.nco_phase_o));
    end
  end else begin
    reset_clocks <= 0;
  end
end

// A read of ID started while in reset waits through the reset and completes
// with one wait state after the release.
task automatic read_through_reset(input int unsigned clocks);
  logic [31:0] data;
  logic slverr;
  time started;

  u_apb.expected_waits = -1;
  u_apb.max_wait = clocks + 16;
  fork
    begin
      repeat (3) @(posedge clk);
      #(DRIVE_DELAY);
      started = $time;
      u_apb.transfer(1'b0, addr_of("ID"), '0, '0, data, slverr);
    end
    begin
      repeat (clocks) @(posedge clk);
      release_reset();
    end
  join
  check(slverr == 1'b0 && data == reg_reset["ID"], $sformatf(
        "read through reset returned %08h err %0b", data, slverr));
  check(u_apb.end_time == release_time + 2 * PERIOD + DRIVE_DELAY, $sformatf(
        "read through reset ended %0t after release, expected %0t",
        u_apb.end_time - release_time - DRIVE_DELAY,
        2 * PERIOD
        ));
  u_apb.expected_waits = 1;
  u_apb.max_wait = 16;
endtask

task automatic test_reset_alone();
  start_quiet_samples();
  read_through_reset(24);
  run_script(path("script.txt"));

  // a second reset of the idle block
  assert_reset();
  read_through_reset(7);
  run_script(path("script.txt"));
endtask

function automatic void check_first_end();
  check(u_apb.end_time == release_time + 3 * PERIOD + DRIVE_DELAY, $sformatf(
        "first access after reset ended %0t after release",
        u_apb.end_time - DRIVE_DELAY - release_time
        ));
endfunction

// Setup phase in the first clock after the release, then a write and a
// read-back there too.
task automatic first_access(input bit write);
  logic [31:0] data;
  logic slverr;
  logic [31:0] value;

  value = $urandom() & reg_mask["FE_PHASE"];
  u_apb.at_edge();
  if (write) begin
    u_apb.transfer(1'b1, addr_of("FE_PHASE"), value, 4'hF, data, slverr);
    check_first_end();
    check(slverr == 1'b0, "first write after reset returned an error");
    reg_expect("FE_PHASE", value);
  end else begin
    u_apb.transfer(1'b0, addr_of("ID"), '0, '0, data, slverr);
    check_first_end();
    check(slverr == 1'b0 && data == reg_reset["ID"], $sformatf(
          "first read after reset returned %08h err %0b", data, slverr));
  end
endtask

task automatic test_reset_first_access();
  start_quiet_samples();
  repeat (10) @(posedge clk);
  release_reset();
  first_access(1'b0);
  reset_block(5);
  first_access(1'b1);
  reset_block(1);
  first_access(1'b0);
  run_script(path("script.txt"));
endtask

// Reset asserted while samples flow, the sequencer runs and APB transfers
// are in flight. The transfer caught by the reset completes after the
// release, so its write, if it was one, is the only value that differs
// from the reset values.
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  logic slverr;
  logic [2:0] state;
  int unsigned transfers;
  bit caught_write = 1'b0;
  bit reset_seen = 1'b0;
  time reset_time;
  logic [31:0] caught_value;

  u_adc.load(path("adc.txt"));
  u_adc.start(1'b1);
  repeat (10) @(posedge clk);
  release_reset();
  run_script(path("setup.txt"));
  reg_write("CONTROL", 32'h1);
  wait_state(3'd1, 2000, 20, state);
  check(state == 3'd1, $sformatf("sequencer in %s after ENABLE", state_name(state)));
  repeat (20_000) @(posedge clk);
  observe("traffic");

  transfers = 40 + $urandom_range(40, 0);
  u_apb.idle_max = 2;
  fork
    begin
      for (int i = 0; i < transfers; i++) begin
        if ($urandom_range(1, 0) == 0) begin
          caught_value = $urandom() & reg_mask["FE_PHASE"];
          caught_write = 1'b1;
          u_apb.transfer(1'b1, addr_of("FE_PHASE"), caught_value, 4'hF, data, slverr);
        end else begin
          caught_write = 1'b0;
          u_apb.transfer(1'b0, addr_of("STATUS"), '0, '0, data, slverr);
        end
        if (reset_seen) break;
      end
    end
    begin
      u_apb.expected_waits = -1;
      u_apb.max_wait = 64;
      repeat (transfers * 2) @(posedge clk);
      #($urandom_range(1000, 1) * 1ps);
      rst_n = 1'b0;
      reset_time = $time;
      reset_seen = 1'b1;
      repeat (12) @(posedge clk);
      release_reset();
    end
  join
  u_apb.idle_max = 0;
  u_apb.expected_waits = 1;
  u_apb.max_wait = 16;

  // Everything is back at reset, except what a caught write stored. A
  // transfer whose last edge came before the reset was undone by it.
  if (u_apb.end_time - DRIVE_DELAY < reset_time) caught_write = 1'b0;
  observe($sformatf("reset caught a %s", caught_write ? "write" : "read or nothing"));
  run_script(path("script.txt"));
  if (caught_write) reg_expect("FE_PHASE", caught_value);
  else reg_expect("FE_PHASE", reg_reset["FE_PHASE"]);
  reg_expect("NCO_FREQ_LO", '0);
  reg_expect("NCO_FREQ_HI", '0);

  // and the block runs again
  reg_write("CONTROL", 32'h1);
  wait_state(3'd1, 2000, 20, state);
  check(state == 3'd1, $sformatf("sequencer in %s after ENABLE", state_name(state)));
endtask

// Records under random and scripted tready with the sequencer searching on
// noise, then a reset. The sink checks the stream rules and the headers, and
// check.py checks the transition record and the measurement spacing.
task automatic test_stream_records();
  logic [2:0] state;

  u_sink.set_random_ready(500);
  start_after_reset();
  run_script(path("setup.txt"));
  reg_write("CONTROL", 32'h1);
  wait_state(3'd1, 2000, 20, state);
  check(state == 3'd1, $sformatf("sequencer in %s after ENABLE", state_name(state)));
  repeat (20_000) @(posedge clk);
  u_sink.set_script("1100101110000111");
  repeat (20_000) @(posedge clk);
  u_sink.set_random_ready(50);
  repeat (1_250_000) @(posedge clk);
  assert_reset();
  repeat (50) @(posedge clk);
  release_reset();
  repeat (10_000) @(posedge clk);
  check(u_sink.records >= 3, $sformatf("only %0d records on the stream", u_sink.records));
  check(u_sink.stall_cycles > 0, "the stream never stalled");
endtask

// PPS held high across a reset
//
// The PPS source is not reset with the block, so pps_i can be high when the
// reset ends. A level that was never seen low is no edge: FLAGS.PPS stays
// clear and the time runs free from the release until the first real rising
// edge, which is accepted wherever it falls.
localparam int unsigned PPS_HELD_LATENCY = 16;
localparam int unsigned PPS_HELD_PERIOD = 20_000;

longint unsigned release_cycle = 0;
logic pps_logged = 1'b0;

// pps_i as sampled, for the time model in check.py
always @(posedge clk) begin
  if (test_name.len() >= 14 && test_name.substr(0, 13) == "reset_pps_held" && pps !== pps_logged)
  begin
    observe($sformatf("pps_level %0d", pps));
    pps_logged = pps;
  end
end

longint unsigned held_capture = 0;
logic [31:0] held_ticks = '0;

// TIME_SECONDS and TIME_TICKS, with the clock of the capture counted from the
// end of the TIME_SECONDS read, which sits at a fixed offset from its access
// clock
task automatic held_read_time(output logic [31:0] seconds, output logic [31:0] ticks,
                              output longint unsigned when);
  reg_read("TIME_SECONDS", seconds);
  when = cycle;
  reg_read("TIME_TICKS", ticks);
  observe($sformatf("time %0d %0d %0d %0d", when, seconds, ticks[29:0], ticks[30]));
endtask

// Free-running time since the release, and ticks that moved exactly as the
// clocks did since the capture before
task automatic held_expect_free(input string label);
  logic [31:0] seconds;
  logic [31:0] ticks;
  logic [31:0] flags;
  longint unsigned when;

  reg_read("FLAGS", flags);
  check(!flags[FLAG_PPS], $sformatf("FLAGS.PPS set %s, %0d clocks after the release", label,
                                    cycle - release_cycle));
  held_read_time(seconds, ticks, when);
  check(seconds == 0 && ticks[30], $sformatf(
        "TIME_SECONDS %0d FREE_RUNNING %0d %s, expected 0 and 1", seconds, ticks[30], label));
  check(longint'(ticks[29:0]) - longint'(held_ticks[29:0]) == longint'(when - held_capture),
        $sformatf("ticks %0d %s, %0d clocks after ticks %0d, so the second restarted",
                  ticks[29:0], label, when - held_capture, held_ticks[29:0]));
  held_ticks = ticks;
  held_capture = when;
endtask

// From the release: pps_i high for hold_clocks, then low, then one real edge
task automatic pps_held_after_release(input int unsigned hold_clocks);
  logic [31:0] data;
  logic [31:0] seconds;
  logic [31:0] ticks;
  logic slverr;
  longint unsigned edge_cycle;
  longint unsigned planned;
  longint unsigned when;

  release_cycle = cycle;
  observe($sformatf("pps held %0d", hold_clocks));

  // TIME_SECONDS in the first clock after the release
  u_apb.at_edge();
  u_apb.transfer(1'b0, addr_of("TIME_SECONDS"), '0, '0, seconds, slverr);
  check_first_end();
  held_capture = cycle;
  check(slverr == 1'b0 && seconds == 0, $sformatf(
        "first TIME_SECONDS after reset returned %0d err %0b", seconds, slverr));
  reg_read("TIME_TICKS", held_ticks);
  observe($sformatf("time %0d %0d %0d %0d", held_capture, seconds, held_ticks[29:0],
                    held_ticks[30]));
  check(held_ticks[30] && held_ticks[29:0] < 16, $sformatf(
        "TIME_TICKS %08h in the first clock after reset", held_ticks));
  held_expect_free("just after the release");

  // still high
  while (cycle + 400 < release_cycle + hold_clocks) begin
    repeat ($urandom_range(300, 100)) @(posedge clk);
    #(DRIVE_DELAY);
    held_expect_free("with pps_i held high");
  end
  while (cycle < release_cycle + hold_clocks) @(posedge clk);
  #(DRIVE_DELAY);

  // low, which is no edge either
  u_pps.drop();
  observe("pps low");
  repeat (200) @(posedge clk);
  #(DRIVE_DELAY);
  held_expect_free("after pps_i fell");

  // the first real edge is accepted
  planned = cycle + $urandom_range(900, 300);
  u_pps.start(PPS_HELD_PERIOD, 20, int'(planned - cycle));
  while (cycle + 60 < planned) begin
    repeat (40) @(posedge clk);
    #(DRIVE_DELAY);
    held_expect_free("before the first real edge");
  end
  while (u_pps.edges.size() == 0 || u_pps.edges[$] < release_cycle) @(posedge clk);
  edge_cycle = u_pps.edges[$];
  repeat (PPS_HELD_LATENCY) @(posedge clk);
  #(DRIVE_DELAY);
  reg_read("FLAGS", data);
  check(data[FLAG_PPS], $sformatf("no FLAGS.PPS %0d clocks after the first real edge",
                                  cycle - edge_cycle));
  held_read_time(seconds, ticks, when);
  check(seconds == 1 && !ticks[30] && longint'(ticks[29:0]) < longint'(when - edge_cycle),
        $sformatf("TIME_SECONDS %0d TIME_TICKS %08h %0d clocks after the first real edge",
                  seconds, ticks, when - edge_cycle));
  u_pps.remove();
endtask

task automatic test_reset_pps_held();
  // high before rst_ni falls at 10 ps
  #(1ps);
  u_pps.hold(1'b1);
  start_quiet_samples();
  repeat (10) @(posedge clk);
  release_reset();
  pps_held_after_release($urandom_range(4500, 1500));
endtask

// The same in a reset while samples flow, the sequencer searches and the
// time follows a running PPS
task automatic test_reset_pps_held_traffic();
  logic [31:0] data;
  logic [31:0] seconds;
  logic [31:0] ticks;
  logic [2:0] state;
  longint unsigned when;

  u_adc.load(path("adc.txt"));
  u_adc.start(1'b1);
  repeat (10) @(posedge clk);
  release_reset();
  run_script(path("setup.txt"));
  reg_write("CONTROL", 32'h1);
  wait_state(3'd1, 2000, 20, state);
  check(state == 3'd1, $sformatf("sequencer in %s after ENABLE", state_name(state)));
  reg_write("PPS_PERIOD", PPS_HELD_PERIOD);
  u_pps.start(PPS_HELD_PERIOD, 20, 500);
  repeat (2 * PPS_HELD_PERIOD) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FLAGS", 32'h1 << FLAG_PPS, 32'h1 << FLAG_PPS);
  held_read_time(seconds, ticks, when);
  check(seconds == 2 && !ticks[30], $sformatf(
        "TIME_SECONDS %0d TIME_TICKS %08h before the reset, expected 2 seconds on PPS", seconds,
        ticks));
  observe("traffic");

  // pps_i rises between pulses and stays high through the reset
  repeat ($urandom_range(5000, 1000)) @(posedge clk);
  u_pps.hold(1'b1);
  repeat ($urandom_range(200, 20)) @(posedge clk);
  assert_reset();
  repeat (12) @(posedge clk);
  release_reset();
  pps_held_after_release($urandom_range(4500, 1500));
  read_status(state);
  check(state == 3'd0, $sformatf("sequencer in %s after the reset", state_name(state)));
endtask

`MBT_TEST("reset_pps_held", test_reset_pps_held())
`MBT_TEST("reset_pps_held_traffic", test_reset_pps_held_traffic())
