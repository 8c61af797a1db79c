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
