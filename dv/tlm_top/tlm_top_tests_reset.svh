// Reset tests

localparam time PERIOD = 2 * HALF_PERIOD;

// A read of ID started in reset waits through it and completes with one
// wait state after the release.
task automatic read_through_reset(input int unsigned clocks);
  logic [31:0] data;
  logic slverr;

  u_apb.expected_waits = -1;
  u_apb.max_wait = clocks + 16;
  fork
    begin
      repeat (3) @(posedge clk);
      #(DRIVE_DELAY);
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

function automatic void check_first_end();
  check(u_apb.end_time == release_time + 3 * PERIOD + DRIVE_DELAY, $sformatf(
        "first access after reset ended %0t after release",
        u_apb.end_time - DRIVE_DELAY - release_time
        ));
endfunction

// Setup phase in the first clock after the release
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

// pready_o and m_axis_tvalid_o are checked low in reset in every clock by the
// port rules in tlm_top_lib.svh.
task automatic test_reset_first_access();
  start_samples();
  repeat (10) @(posedge clk);
  release_reset();
  first_access(1'b0);
  reset_block(5);
  first_access(1'b1);
  reset_block(1);
  first_access(1'b0);
  assert_reset();
  read_through_reset(24);
  assert_reset();
  read_through_reset(7);
  run_script(path("script.txt"));
endtask

// Reset while packets flow and a write is in flight. The plan brings the
// demodulator to TRACK and into a symbol packet. The write caught by the reset
// waits through it and lands after the release, so it is the only register
// that differs from its reset value.
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  logic slverr;
  logic [31:0] value;

  start_after_reset();
  run_script(path("plan.txt"));

  value = ($urandom() & reg_mask["FE_PHASE"]) | 32'h1;
  u_apb.expected_waits = -1;
  u_apb.max_wait = 64;
  fork
    begin
      u_apb.transfer(1'b1, addr_of("FE_PHASE"), value, 4'hF, data, slverr);
      check(slverr === 1'b0, "write caught by the reset returned an error");
    end
    begin
      @(posedge clk);
      assert_reset();
      observe("mark reset in traffic");
      repeat (30) @(posedge clk);
      release_reset();
    end
  join
  check(u_apb.end_time == release_time + 2 * PERIOD + DRIVE_DELAY, $sformatf(
        "write caught by the reset ended %0t after release",
        u_apb.end_time - release_time - DRIVE_DELAY
        ));
  u_apb.expected_waits = 1;
  u_apb.max_wait = 16;
  reg_expect("FE_PHASE", value);
  reg_write("FE_PHASE", 32'h0);
  run_script(path("after.txt"));
endtask

// PPS held high across a reset

localparam logic [31:0] PPS_FLAGS = (32'h1 << FLAG_PPS) | (32'h1 << FLAG_PPS_REJECT);
localparam int unsigned FREE_RUNNING_BIT = 30;

// TIME_SECONDS first, so that TIME_TICKS returns the capture of this read.
// check.py compares both with the model's time line.
task automatic read_time(output logic [31:0] ticks);
  logic [31:0] seconds;
  reg_read("TIME_SECONDS", seconds);
  reg_read("TIME_TICKS", ticks);
endtask

task automatic expect_no_edge(input string where);
  logic [31:0] ticks;
  reg_expect("FLAGS", '0, PPS_FLAGS);
  read_time(ticks);
  check(ticks[FREE_RUNNING_BIT] === 1'b1, $sformatf("FREE_RUNNING 0 %s", where));
endtask

task automatic expect_edge(input string where);
  logic [31:0] ticks;
  reg_expect("FLAGS", 32'h1 << FLAG_PPS, PPS_FLAGS);
  read_time(ticks);
  check(ticks[FREE_RUNNING_BIT] === 1'b0, $sformatf("FREE_RUNNING 1 %s", where));
endtask

// From the release, pps_i stays high for high_clocks and then low until a
// real rise. The first access starts in the first clock after the release.
task automatic pps_after_release(input int unsigned high_clocks);
  longint unsigned fall_cycle = release_cycle + high_clocks;
  logic [31:0] data;
  logic slverr;

  u_apb.at_edge();
  u_apb.transfer(1'b0, addr_of("FLAGS"), '0, '0, data, slverr);
  observe($sformatf("apb R %03h %08h 0 %0b %0d", addr_of("FLAGS"), data, slverr, cycle - 1));
  check_first_end();
  check(slverr == 1'b0 && (data & PPS_FLAGS) == '0, $sformatf(
        "first FLAGS read after reset returned %08h err %0b", data, slverr));

  while (cycle + 400 < fall_cycle) begin
    expect_no_edge("with pps_i high since the reset");
    repeat (300) @(posedge clk);
    #(DRIVE_DELAY);
  end
  while (cycle < fall_cycle) @(posedge clk);
  #(DRIVE_DELAY);
  u_pps.hold(1'b0);
  observe("mark pps low");

  repeat (500) @(posedge clk);
  #(DRIVE_DELAY);
  expect_no_edge("after pps_i fell");
  repeat (200) @(posedge clk);
  #(DRIVE_DELAY);
  u_pps.hold(1'b1);
  observe("mark pps rise");
  repeat (50) @(posedge clk);
  #(DRIVE_DELAY);
  expect_edge("after the first real rise");
endtask

// The PPS source is not reset with the block. pps_i is high from before the
// power-on reset, and later from an accepted edge through a second reset.
task automatic test_reset_pps_high();
  #(5ps);
  u_pps.hold(1'b1);
  start_samples();
  repeat (10) @(posedge clk);
  release_reset();
  pps_after_release($urandom_range(4500, 1500));

  repeat (100) @(posedge clk);
  assert_reset();
  observe("mark reset with pps high");
  repeat (20) @(posedge clk);
  release_reset();
  pps_after_release($urandom_range(4500, 1500));
  repeat (100) @(posedge clk);
  #(DRIVE_DELAY);
endtask
