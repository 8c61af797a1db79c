// AGC tests of the top level, included in tb_top

// A 35 dB-Hz carrier in noise at 1 MSPS with a crosspolar channel 30 dB
// above it. The loop locks at 70 dB-Hz, narrows, and then the copolar
// channels fade by 35 dB, so that the AGC gain climbs with every channel
// in view. Channel 2 is a sample-exact copy of channel 0, so its ratio must
// read 0 dB and 0 degrees whatever the gain does.
task automatic test_agc_headroom();
  logic [31:0] gain_start;
  logic [31:0] gain_end;
  logic [31:0] data;
  int rise;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  run_script(path("narrow.txt"));
  observe("narrow");
  repeat (expected("narrow_clocks")) @(posedge clk);
  reg_read("AGC_STATUS", gain_start);
  check($signed(gain_start[15:0]) >= expected("gain_start_lo") &&
        $signed(gain_start[15:0]) <= expected("gain_start_hi"), $sformatf(
        "AGC gain %0d (Q8.8) at 70 dB-Hz, model %0d to %0d", $signed(gain_start[15:0]),
        expected("gain_start_lo"), expected("gain_start_hi")));

  // fade, then the climb over a fixed number of updates
  set_carrier_levels(real'(expected("fade_level_ppm")) * MICRO);
  observe("fade");
  repeat (expected("agc_settle_clocks")) @(posedge clk);
  reg_read("AGC_STATUS", gain_end);
  rise = $signed(gain_end[15:0]) - $signed(gain_start[15:0]);
  observe($sformatf("agc_gain %0d %0d", $signed(gain_start[15:0]), $signed(gain_end[15:0])));
  check(rise >= expected("gain_rise_lo") && rise <= expected("gain_rise_hi"), $sformatf(
        "AGC gain rise %0d (Q8.8) after %0d updates, model %0d to %0d", rise,
        expected("agc_settle_updates"), expected("gain_rise_lo"), expected("gain_rise_hi")));

  // headroom at the settled gain
  reg_write("FLAGS", 32'hFF);
  observe("settled");
  repeat (expected("meas_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  reg_read("FLAGS", data);
  check(data[7:0] == 8'h0, $sformatf("saturation flags %02h after the AGC settled", data[7:0]));
  read_status(last_state);
  check(last_state == 3'd4, $sformatf("left PLL at 35 dB-Hz, in %s", state_name(last_state)));
  observe("end");
endtask

`MBT_TEST("agc_headroom", test_agc_headroom())
