// Saturation and AGC flags seen through FLAGS, included in tb_top

task automatic expect_flags(input string label, input longint wanted);
  logic [31:0] data;
  logic [31:0] mask;

  mask = 32'(expected("flag_mask"));
  reg_read("FLAGS", data);
  observe($sformatf("flags %s %08h", label, data));
  check((data & mask) == 32'(wanted), $sformatf(
        "FLAGS %08h %s, expected %08h under mask %08h", data, label, 32'(wanted), mask));
endtask

// One register set on the full-scale DC step: the flags of the step and of
// the steady level after it, with a clear between the two reads
task automatic chain_phase(input string label, input string script);
  if (script != "") run_script(path(script));
  repeat (expected("flag_wait_clocks")) @(posedge clk);
  expect_flags(label, expected({"flags_", label}));
  reg_write("FLAGS", 32'(expected("flag_mask")));
  repeat (expected("flag_wait_clocks")) @(posedge clk);
  expect_flags({label, " steady"}, expected({"flags_", label, "_steady"}));
endtask

// Full-scale DC on channel 0 with the NCO standing still in IDLE. The step
// out of reset overshoots in the compensating FIR and both halfbands, a CIC
// gain above its trim saturates on the level itself, and so does a
// programmable FIR of gain 2.5. Each commit flushes, so each set starts
// with a new step.
task automatic test_flags_chain();
  load_expectations(path("expect.txt"));
  u_adc.plain();
  start_after_reset();
  chain_phase("step", "");
  chain_phase("gain", "gain.txt");
  chain_phase("fir", "fir.txt");
endtask

// A crosspolar channel 55.6 dB above channel 0, with GAIN_INIT and GAIN_MAX
// below the gain that levels channel 0
task automatic test_flags_agc();
  logic [31:0] data;
  logic [ 2:0] state;

  start_carrier();
  repeat (expected("flag_wait_clocks")) @(posedge clk);
  expect_flags("idle", expected("flags_idle"));

  // SEARCH loads GAIN_INIT, and the AGC stays frozen
  reg_write("CONTROL", 32'h1);
  repeat (expected("flag_wait_clocks")) @(posedge clk);
  read_status(state);
  check(state == 3'd1, $sformatf("in %s after ENABLE, expected SEARCH", state_name(state)));
  expect_flags("search", expected("flags_search"));

  lock_or_fail("first");
  if (errors != 0) return;
  expect_flags("locked", expected("flags_locked"));
  reg_read("AGC_STATUS", data);
  check($signed(data[15:0]) == expected("gain_max_q88"), $sformatf(
        "AGC gain %0d (Q8.8) in lock, expected GAIN_MAX %0d", $signed(data[15:0]),
        expected("gain_max_q88")));

  // both causes last, so both flags come back after a clear
  reg_write("FLAGS", 32'(expected("flag_mask")));
  repeat (2 * expected("update_clocks")) @(posedge clk);
  expect_flags("cleared in lock", expected("flags_locked"));
  observe("end");
  reg_write("CONTROL", 32'h0);
endtask

`MBT_TEST("flags_chain", test_flags_chain())
`MBT_TEST("flags_agc", test_flags_agc())
