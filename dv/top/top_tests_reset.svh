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
