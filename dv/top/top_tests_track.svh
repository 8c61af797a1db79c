// Third-order loop on Doppler ramps, and the tracking limits

// NCO against the ADC model's carrier at every tracking update, while on.
// The NCO status trails the write by a few clocks, which at the rates used
// here moves the carrier by far less than a hertz.
bit track_log_on = 1'b0;
always @(posedge clk) begin
  if (track_log_on && u_dut.u_track.sum_o.valid)
    observe($sformatf("track %0d %0d %0.6f %0.3f", $signed(u_dut.u_frontend.nco_status_o.freq),
                      $signed(u_dut.u_frontend.nco_status_o.rate), u_adc.current_freq(),
                      u_adc.carrier_rate));
end

// Clamp monitor on the NCO status
//
// A trip on f[m] loads the value and a zero rate as a write in clock m+4,
// and the status shows f[m] in clock m+4 and the loaded value with the
// clamp_hit pulse in clock m+9. Every pulse must therefore find the trip
// point in the status of the clocks before it.
//
// The steering gives a write that it clamps to a limit a zero rate, so the
// NCO never stands above FMAX, not even in the clocks before a clamp load.
localparam int unsigned CLAMP_HISTORY = 8;

logic signed [63:0] limit_high = '0;
logic signed [63:0] clamp_trip = '0;
logic signed [63:0] clamp_load = '0;
logic signed [63:0] status_history[CLAMP_HISTORY];
bit clamp_watch = 1'b0;
longint unsigned trip_cycle = 0;
int unsigned above_limit = 0;
int unsigned clamp_pulses = 0;
int unsigned clamps_in_pll = 0;

initial foreach (status_history[i]) status_history[i] = '0;

always @(posedge clk) begin
  if (clamp_watch) begin
    logic signed [63:0] freq;
    bit tripped;
    freq = $signed(u_dut.u_frontend.nco_status_o.freq);
    if (freq > limit_high) begin
      above_limit++;
      observe($sformatf("above %0d rate %0d", freq - limit_high,
                        $signed(u_dut.u_frontend.nco_status_o.rate)));
    end
    if (freq >= clamp_trip && trip_cycle == 0) trip_cycle = cycle;
    if (u_dut.u_frontend.nco_status_o.clamp_hit) begin
      tripped = 1'b0;
      foreach (status_history[i]) if (status_history[i] >= clamp_trip) tripped = 1'b1;
      clamp_pulses++;
      if (visit_state == 3'd4) clamps_in_pll++;
      observe($sformatf("clamp %0d %0d %0d", freq, $signed(u_dut.u_frontend.nco_status_o.rate),
                        visit_state));
      check(tripped, $sformatf("clamp_hit without the NCO at the trip point %0d", clamp_trip));
      check(freq == clamp_load && u_dut.u_frontend.nco_status_o.rate == '0, $sformatf(
            "clamp loaded %0d rate %0d, expected %0d rate 0", freq,
            $signed(u_dut.u_frontend.nco_status_o.rate), clamp_load));
    end
    for (int i = CLAMP_HISTORY - 1; i > 0; i--) status_history[i] <= status_history[i-1];
    status_history[0] <= freq;
  end
end

task automatic third_order_lock(input string when);
  bit locked;
  track_log_on = 1'b1;
  wait_lock(expected("lock_clocks"), locked);
  check(locked, $sformatf("no steady PLL lock %s, last state %s", when, state_name(last_state)));
  log_nco_port({"lock_", when});
endtask

task automatic check_still_locked(input string when);
  read_status(last_state);
  check(last_state == 3'd4 && last_status[10], $sformatf(
        "lock lost %s, in %s", when, state_name(last_state)));
endtask

// Third-order loop on a Doppler ramp, with a rate step a few updates into
// the handover. The rate is read once the slowest loop pole has rung out
// the largest rate error the loop takes.
task automatic test_seq_third_order();
  bit reached;
  longint unsigned step_cycle;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_state_entry(3'd4, "lock_clocks", reached);
  if (!reached) return;
  track_log_on = 1'b1;
  repeat (expected("step_updates") * expected("update_clocks")) @(posedge clk);
  u_adc.carrier(u_adc.current_freq(), real'(expected("step_rate_mhz_s")) * 1.0e-3);
  step_cycle = cycle;
  observe("rate step");
  check(visit_state == 3'd4 && !u_dut.u_track.status_o.handover_done,
        "rate step outside the handover");
  third_order_lock("after_step");
  if (errors != 0) return;

  while (cycle < step_cycle + expected("settle_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  observe("rate_window");
  check_still_locked("before the rate window");
  repeat (expected("window_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  observe("window_end");
  log_nco_port("settled");
  check_still_locked("in the rate window");
  reg_expect("FLAGS", 32'h0, 32'h1 << 11);
  track_log_on = 1'b0;
endtask

// A Doppler ramp that carries the tracked carrier past the edge of the wide
// search, which does not limit tracking, and on past FMAX. The NCO stops
// at the clamp value below FMAX, and nothing but the tracking limit clamps.
task automatic test_seq_ramp_limit();
  logic [31:0] data;
  real fmax_hz;
  real edge_hz;
  real margin_hz;

  start_carrier();
  limit_high = expected("fmax");
  clamp_trip = expected("clamp_trip");
  clamp_load = expected("clamp_load");
  fmax_hz = real'(expected("fmax_mhz")) * 1.0e-3;
  edge_hz = real'(expected("edge_mhz")) * 1.0e-3;
  margin_hz = real'(expected("clamp_margin_hz"));
  clamp_watch = 1'b1;
  reg_write("CONTROL", 32'h1);
  third_order_lock("first");
  if (errors != 0) return;
  check(u_adc.current_freq() < edge_hz, "the carrier crossed the search edge before lock");

  // tracked over the edge, with no integrator or clamp at a limit yet
  while (u_adc.current_freq() < fmax_hz - margin_hz && cycle < watchdog - 100) @(posedge clk);
  #(DRIVE_DELAY);
  log_nco_port("before_limit");
  reg_read("FLAGS", data);
  observe($sformatf("flags before_limit %08h trip %0d clamps %0d", data, trip_cycle, clamp_pulses));
  check(data[9] == (clamp_pulses != 0), $sformatf(
        "CLAMP_HIT %0b after %0d NCO clamps, before the carrier reached FMAX", data[9],
        clamp_pulses));
  check(!data[11], "INTEGRATOR_SAT set with the carrier below FMAX");
  check_still_locked("before the limit");

  // past the limit, both the loop frequency and the NCO are held
  while (u_adc.current_freq() < fmax_hz + margin_hz && cycle < watchdog - 100) @(posedge clk);
  #(DRIVE_DELAY);
  log_nco_port("past_limit");
  reg_read("FLAGS", data);
  observe($sformatf("flags past_limit %08h trip %0d clamps %0d in_pll %0d", data, trip_cycle,
                    clamp_pulses, clamps_in_pll));
  check(clamps_in_pll != 0, $sformatf("no NCO clamp while the PLL tracked, %0d in all",
                                      clamp_pulses));
  check(data[9], "no CLAMP_HIT with the carrier past FMAX");
  check(data[11], "no INTEGRATOR_SAT with the carrier past FMAX");
  check(above_limit == 0, $sformatf("NCO above FMAX in %0d clocks", above_limit));
  track_log_on = 1'b0;
  reg_write("CONTROL", 32'h0);
endtask
