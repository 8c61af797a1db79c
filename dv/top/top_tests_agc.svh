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

// Gain limits at the load of GAIN_INIT
//
// SEARCH loads GAIN_INIT in its first clock and holds it, since the AGC is
// frozen there, so every set of a SEARCH visit uses the loaded gain.
// check.py compares the logged sets with the model's gain application.
// The chain's delay lines start empty, so the cases wait for them to fill.
localparam int unsigned AGC_FILL_CLOCKS = 40_000;
localparam int unsigned AGC_SETTLE_CLOCKS = 4000;

bit agc_log_on = 1'b0;
loop_set_t agc_in_q;

always @(posedge clk) begin
  if (rst_n === 1'b1 && agc_log_on) begin
    if (u_dut.u_agc.set_i.valid) agc_in_q <= u_dut.u_agc.set_i;
    if (u_dut.u_agc.set_o.valid) begin
      string text;
      text = $sformatf("agc_set %0d", u_dut.u_agc.set_o.flags.agc);
      for (int c = 0; c < CHANNELS; c++)
        text = {text, $sformatf(" %0d %0d %0d %0d", longint'(agc_in_q.ch[c].re),
                                 longint'(agc_in_q.ch[c].im), longint'(u_dut.u_agc.set_o.ch[c].re),
                                 longint'(u_dut.u_agc.set_o.ch[c].im))};
      observe(text);
    end
  end
end

task automatic agc_load_case(input int index);
  logic [31:0] data;
  logic [2:0] state;
  string label;

  label = $sformatf("case %0d, AGC_GAIN_CFG %08h", index, 32'(expected($sformatf("cfg%0d", index))));
  reg_write("CONTROL", 32'h0);
  reg_write("AGC_GAIN_CFG", 32'(expected($sformatf("cfg%0d", index))));
  reg_expect("SHADOW_CHECK", 32'h0);
  reg_write("COMMIT", 32'h1);
  reg_write("FLAGS", 32'hFFFF_FFFF);
  reg_expect("FLAGS", 32'h0, 32'h1 << FLAG_COMMIT_REFUSED);

  reg_write("CONTROL", 32'h1);
  observe($sformatf("agc_enable %0d", index));
  agc_log_on = 1'b1;
  repeat (AGC_SETTLE_CLOCKS) @(posedge clk);
  #(DRIVE_DELAY);
  read_status(state);
  check(state == 3'd1, $sformatf("%s: in %s, expected SEARCH", label, state_name(state)));
  reg_read("AGC_STATUS", data);
  check(data[15:0] == 16'(expected($sformatf("gain%0d", index))), $sformatf(
        "%s: AGC_STATUS gain %04h, expected %04h", label, data[15:0],
        16'(expected($sformatf("gain%0d", index)))));
  reg_read("FLAGS", data);
  observe($sformatf("agc_flags %0d %08h", index, data));
  check((data & 32'(expected("flag_mask"))) == 32'(expected($sformatf("flags%0d", index))),
        $sformatf("%s: FLAGS %08h, expected %08h under mask %08h", label, data,
                  32'(expected($sformatf("flags%0d", index))), 32'(expected("flag_mask"))));

  // the gain in a status record
  observe($sformatf("agc_request %0d", index));
  request_status();
  repeat (200) @(posedge clk);
  observe($sformatf("agc_disable %0d", index));
  agc_log_on = 1'b0;
  reg_write("CONTROL", 32'h0);
endtask

task automatic test_agc_gain_limits();
  load_expectations(path("expect.txt"));
  start_after_reset();
  reg_write("RECORD_ENABLE", RECORD_STATUS_ONLY);
  repeat (AGC_FILL_CLOCKS) @(posedge clk);
  for (int i = 0; i < expected("cases"); i++) agc_load_case(i);
endtask

`MBT_TEST("agc_gain_floor", test_agc_gain_limits())
`MBT_TEST("agc_gain_ceiling", test_agc_gain_limits())
