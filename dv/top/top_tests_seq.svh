// Sequencer waits, reacquisition and holdover exits

// Visit monitor
//
// The state is taken at the output unit's seq_state_i, the input that the
// transition records are built from. Every visit is logged with its length
// in clocks, loop samples and tracking updates, and a loop sample in the
// first clock of a visit is flagged, since it falls on the counter boundary.
localparam int unsigned STATE_COUNT = 7;

logic [2:0] visit_state = 3'd0;
longint unsigned visit_start = 0;
longint unsigned visit_samples = 0;
longint unsigned visit_updates = 0;
bit visit_first_sample = 1'b0;
int unsigned visits[STATE_COUNT];
int unsigned moves[STATE_COUNT][STATE_COUNT];

// Last finished visit of each state
longint unsigned last_visit_clocks[STATE_COUNT];
longint unsigned last_visit_samples[STATE_COUNT];
bit last_visit_first_sample[STATE_COUNT];

initial begin
  foreach (visits[i]) visits[i] = 0;
  foreach (moves[i, j]) moves[i][j] = 0;
end

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    visit_state <= 3'd0;
    visit_start <= cycle;
    visit_samples <= 0;
    visit_updates <= 0;
  end else if (cycle > 2) begin
    logic [2:0] now;
    now = u_dut.u_output.seq_state_i;
    if (now != visit_state) begin
      observe($sformatf("visit %0d %0d %0d %0d %0d %0d", visit_state, now, cycle - visit_start,
                        visit_samples, visit_updates, visit_first_sample));
      last_visit_clocks[visit_state] = cycle - visit_start;
      last_visit_samples[visit_state] = visit_samples;
      last_visit_first_sample[visit_state] = visit_first_sample;
      if (now < STATE_COUNT) begin
        visits[now]++;
        moves[visit_state][now]++;
      end
      visit_state <= now;
      visit_start <= cycle;
      visit_samples <= longint'(u_dut.u_decim.set_o.valid);
      visit_updates <= longint'(u_dut.u_track.sum_o.valid);
      visit_first_sample <= u_dut.u_decim.set_o.valid;
    end else begin
      visit_samples <= visit_samples + longint'(u_dut.u_decim.set_o.valid);
      visit_updates <= visit_updates + longint'(u_dut.u_track.sum_o.valid);
    end
  end
end

// Waits until the state has been entered count more times, or max_clocks
task automatic wait_entries(input logic [2:0] state, input int unsigned count,
                            input longint unsigned max_clocks, output bit reached);
  int unsigned target = visits[state] + count;
  longint unsigned deadline = cycle + max_clocks;
  while (visits[state] < target && cycle < deadline) @(posedge clk);
  reached = visits[state] >= target;
  #(DRIVE_DELAY);
endtask

// Waits until the state has been left, or max_clocks
task automatic wait_leave(input logic [2:0] state, input longint unsigned max_clocks,
                          output bit left);
  longint unsigned deadline = cycle + max_clocks;
  @(posedge clk);
  while (visit_state == state && cycle < deadline) @(posedge clk);
  left = visit_state != state;
  #(DRIVE_DELAY);
endtask

task automatic write_field_register(input string name, input string key);
  reg_write(name, 32'(expected(key)));
endtask

// VERIFY wait
//
// Verification averages four spectra, more than 4,096 loop samples, so a
// VERIFY_TIMEOUT of 0 or 1 ends every visit first. A timeout of 0 leaves on
// the first clock and one of 1 after exactly 1,024 loop samples, both to a
// new search. The reset timeout of 16 lets the line verify.
task automatic check_verify_visits(input int unsigned timeout, input int unsigned count);
  bit reached;
  longint unsigned wanted;

  for (int i = 0; i < count; i++) begin
    wait_entries(3'd2, 1, expected("lock_clocks"), reached);
    check(reached, $sformatf("no VERIFY visit %0d with timeout %0d", i, timeout));
    if (!reached) return;
    wait_leave(3'd2, 2 * 1024 * 600 * (timeout + 1) + 100_000, reached);
    check(reached && visit_state == 3'd1, $sformatf(
          "VERIFY with timeout %0d left for %s", timeout, state_name(visit_state)));
    wanted = 1024 * timeout + longint'(last_visit_first_sample[2]);
    check(last_visit_samples[2] == wanted, $sformatf(
          "VERIFY with timeout %0d lasted %0d loop samples (%0d clocks), expected %0d",
          timeout, last_visit_samples[2], last_visit_clocks[2], wanted));
    if (timeout == 0)
      check(last_visit_clocks[2] <= 3, $sformatf(
            "VERIFY with timeout 0 lasted %0d clocks", last_visit_clocks[2]));
  end
endtask

// A failed wait makes the rest of a test meaningless, so it ends there
task automatic test_seq_verify_timeout();
  bit reached;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  check_verify_visits(0, 1);
  if (errors != 0) return;

  // live commit while SEARCH runs its next spectrum
  write_field_register("SEQ_TIMEOUT", "seq_timeout_1");
  reg_write("COMMIT", 32'h1);
  observe("timeout 1");
  check_verify_visits(1, 1);
  if (errors != 0) return;

  write_field_register("SEQ_TIMEOUT", "seq_timeout_reset");
  reg_write("COMMIT", 32'h1);
  observe("timeout 16");
  wait_entries(3'd3, 1, expected("lock_clocks"), reached);
  check(reached, $sformatf("no FLL with the reset VERIFY timeout, in %s", state_name(visit_state)));
  check(last_visit_samples[2] > 1024 * (expected("verify_spectra") - 1), $sformatf(
        "verification took %0d loop samples, fewer than its spectra", last_visit_samples[2]));
  reg_write("CONTROL", 32'h0);
  repeat (200) @(posedge clk);
  check(visit_state == 3'd0, "no IDLE after ENABLE cleared");
endtask

// First accesses after reset
//
// The reset set passes every commit check, so a COMMIT or a SHADOW_CHECK
// read as the first access after the release sees a legal set. The checks
// take two clocks after a write, so a COMMIT straight after a shadow write is
// judged on the new value.
task automatic first_commit_case(input int unsigned kind);
  logic [31:0] data;
  logic slverr;

  u_apb.at_edge();
  case (kind)
    0: begin
      u_apb.transfer(1'b1, addr_of("COMMIT"), 32'h1, 4'hF, data, slverr);
      check_first_end();
      check(slverr == 1'b0, "COMMIT of the reset set as the first access was refused");
    end
    1: begin
      u_apb.transfer(1'b0, addr_of("SHADOW_CHECK"), '0, '0, data, slverr);
      check_first_end();
      check(slverr == 1'b0 && data == 32'h0, $sformatf(
            "SHADOW_CHECK %08h err %0b as the first access", data, slverr));
    end
    default: begin
      u_apb.transfer(1'b1, addr_of("DEC_CFG"), 32'(expected("dec_cfg_legal")), 4'hF, data, slverr);
      check_first_end();
      u_apb.transfer(1'b1, addr_of("COMMIT"), 32'h3, 4'hF, data, slverr);
      check(slverr == 1'b0, "COMMIT straight after a legal DEC_CFG write was refused");
      repeat (4) @(posedge clk);
      #(DRIVE_DELAY);
      check(active_field("hb_count", 0) == 64'(expected("hb_legal")), $sformatf(
            "active HB_COUNT %0d after the commit", active_field("hb_count", 0)));
    end
  endcase
  reg_expect("FLAGS", 32'h0, 32'h1 << 10);
  reg_expect("SHADOW_CHECK", 32'h0);
endtask

task automatic test_reset_first_commit();
  load_expectations(path("expect.txt"));
  start_quiet_samples();
  repeat (10) @(posedge clk);
  release_reset();
  first_commit_case(0);
  reset_block(3);
  first_commit_case(1);
  reset_block(1);
  first_commit_case(2);
  reset_block(7);
  first_commit_case(0);
endtask

// ENABLE as the first access after reset, with a carrier at the ADC and the
// reset set. Its candidate threshold of zero makes the first spectrum end in
// an acquisition event.
task automatic test_reset_first_enable();
  logic [31:0] data;
  logic slverr;
  bit reached;

  load_expectations(path("expect.txt"));
  u_adc.load(path("adc.txt"));
  player_carrier();
  u_adc.start(1'b1);
  repeat (10) @(posedge clk);
  release_reset();
  u_apb.at_edge();
  u_apb.transfer(1'b1, addr_of("CONTROL"), 32'h1, 4'hF, data, slverr);
  check_first_end();
  check(slverr == 1'b0, "ENABLE as the first access returned an error");
  reg_expect("STATUS", 32'h0000_0011, 32'h0000_0037);
  wait_leave(3'd1, expected("first_event_clocks"), reached);
  check(reached, "SEARCH made no candidate on the first spectra after an ENABLE at reset");
  reg_read("ACQ_PEAK", data);
  observe($sformatf("acq_peak %08h", data));
  check(data[14:12] != 3'd0, "no acquisition event after an ENABLE at reset");
  reg_write("CONTROL", 32'h0);
  repeat (200) @(posedge clk);
endtask

task automatic log_nco_port(input string label);
  observe($sformatf("ncoport %s %0d %0d %0.6f", label, $signed(u_dut.u_frontend.nco_status_o.freq),
                    $signed(u_dut.u_frontend.nco_status_o.rate), u_adc.current_freq()));
endtask

task automatic lock_or_fail(input string when);
  bit locked;
  wait_lock(expected("lock_clocks"), locked);
  check(locked, $sformatf("no steady PLL lock %s, last state %s", when, state_name(last_state)));
  log_nco_port({"lock_", when});
endtask

// Waits for C/N0 intervals after the lock dwell, so that the holdover
// tracker has qualified intervals, then fades right after a C/N0 result.
task automatic log_estimate(input string label);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] rate;
  reg_read("HOLD_FREQ_LO", low);
  reg_read("HOLD_FREQ_HI", high);
  reg_read("HOLD_RATE", rate);
  observe($sformatf("estimate %s %0d %0d %0.6f", label, $signed({high, low}), $signed(rate),
                    u_adc.current_freq()));
endtask

task automatic fade_after_lock();
  repeat (expected("qualify_clocks")) @(posedge clk);
  log_estimate("fade");
  @(posedge u_dut.u_cn0.cn0_o.valid);
  #(DRIVE_DELAY);
  set_carrier_levels(0.0);
  observe("fade");
  log_nco_port("fade");
endtask

task automatic wait_state_entry(input logic [2:0] state, input string key, output bit reached);
  wait_entries(state, 1, expected(key), reached);
  check(reached, $sformatf("no %s within %0d clocks, in %s", state_name(state), expected(key),
                           state_name(visit_state)));
endtask

// Fade past the holdover timeout. The narrow search starts from the held
// frequency and finds the carrier, which comes back as REACQUIRE begins.
task automatic test_seq_reacquire();
  bit reached;
  logic [31:0] data;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  wait_state_entry(3'd5, "hold_clocks", reached);
  if (!reached) return;
  wait_state_entry(3'd6, "hold_clocks", reached);
  if (!reached) return;
  log_nco_port("narrow");
  set_carrier_levels(1.0);
  observe("return");
  reg_read("HOLD_STATUS", data);
  check(data[15:8] == 8'd0, $sformatf("REACQ_FAILED %0d at the narrow start", data[15:8]));
  wait_state_entry(3'd2, "reacq_clocks", reached);
  lock_or_fail("again");
endtask

// Fade past the holdover timeout with the carrier still absent through
// REACQ_LIMIT narrow sweeps, then SEARCH, where the carrier comes back.
task automatic test_seq_reacq_search();
  bit reached;
  logic [31:0] data;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  wait_state_entry(3'd6, "hold_clocks", reached);
  if (!reached) return;
  log_nco_port("narrow");
  wait_state_entry(3'd1, "reacq_clocks", reached);
  if (!reached) return;
  reg_read("HOLD_STATUS", data);
  observe($sformatf("hold_status %08h", data));
  set_carrier_levels(1.0);
  observe("return");
  lock_or_fail("again");
endtask

// ENABLE cleared in HOLDOVER before its NCO load, and in REACQUIRE
task automatic check_stop(input string where);
  logic signed [63:0] freq;
  logic signed [63:0] later;
  logic signed [31:0] rate;
  int unsigned writes = 0;
  logic [63:0] held;

  reg_write("CONTROL", 32'h0);
  observe($sformatf("stop %s", where));
  repeat (2) @(posedge clk);
  #(DRIVE_DELAY);
  check(visit_state == 3'd0 && cycle - visit_start <= 4, $sformatf(
        "ENABLE cleared in %s: state %s after 2 clocks", where, state_name(visit_state)));
  repeat (10) @(posedge clk);
  held = u_dut.u_frontend.nco_status_o.freq;
  check(u_dut.u_frontend.nco_status_o.rate == '0, $sformatf(
        "NCO rate %0d after ENABLE cleared in %s", $signed(u_dut.u_frontend.nco_status_o.rate), where));
  // no write of any unit reaches the NCO from here on
  for (int i = 0; i < expected("stop_watch_clocks"); i++) begin
    @(posedge clk);
    if (u_dut.u_frontend.nco_status_o.freq != held) writes++;
  end
  check(writes == 0, $sformatf("NCO moved in %0d clocks after ENABLE cleared in %s", writes, where));
  read_nco(freq, rate);
  check(rate == 0 && freq == $signed(held), $sformatf(
        "NCO %0d rate %0d after ENABLE cleared in %s, held %0d", freq, rate, where, $signed(held)));
  reg_expect("STATUS", 32'h0, 32'h0000_3037);
endtask

task automatic test_seq_enable_holdover();
  bit reached;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  wait_state_entry(3'd5, "hold_clocks", reached);
  if (!reached) return;
  check(!u_dut.u_holdover.status_o.loaded, "holdover load already written at the HOLDOVER entry");
  check_stop("HOLDOVER");
endtask

task automatic test_seq_enable_reacquire();
  bit reached;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  wait_state_entry(3'd6, "hold_clocks", reached);
  if (!reached) return;
  repeat (expected("reacq_stop_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  check(visit_state == 3'd6, $sformatf("left REACQUIRE for %s before the stop", state_name(visit_state)));
  check_stop("REACQUIRE");
endtask

// The carrier drifts during the fade and comes back away from the held
// frequency, inside the C/N0 estimator's reach. Recovery is declared, the
// FLL pulls in from the held frequency and the PLL locks on the new one.
task automatic test_seq_drift_beyond();
  bit reached;
  real drift_rate;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  drift_rate = real'(expected("drift_rate_hz_s"));
  u_adc.carrier(u_adc.current_freq(), drift_rate);
  wait_state_entry(3'd5, "hold_clocks", reached);
  if (!reached) return;
  while (cycle - visit_start < longint'(expected("drift_clocks"))) @(posedge clk);
  u_adc.carrier(u_adc.current_freq(), 0.0);
  log_nco_port("drifted");
  set_carrier_levels(1.0);
  observe("return");
  wait_state_entry(3'd3, "hold_clocks", reached);
  lock_or_fail("again");
endtask

// A long search with no carrier, whose C/N0 intervals are all below the loss
// threshold, then the carrier. Loss counts only with a loop or the holdover
// unit on the NCO, so the verified line goes through FLL to PLL.
task automatic test_seq_low_search();
  start_carrier();
  reg_write("CONTROL", 32'h1);
  repeat (expected("dark_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  check(visit_state == 3'd1, $sformatf("in %s during the search without a carrier",
                                       state_name(visit_state)));
  set_carrier_levels(1.0);
  observe("return");
  lock_or_fail("after_search");
  repeat (expected("qualify_clocks")) @(posedge clk);
  log_estimate("locked");
endtask

// Every ADC word zero after ENABLE. Each sweep must end with a SWEEP_END of
// metric 0 and no candidate, and SEARCH must hold. Then the carrier and the
// noise come on together, and the line is found, verified and locked.
task automatic test_acq_silent();
  logic [31:0] peak;
  logic [31:0] metric;
  logic [31:0] status;
  longint unsigned deadline;
  int unsigned sweeps = 0;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  deadline = cycle + expected("silent_clocks");
  while (sweeps < expected("silent_sweeps") && cycle < deadline) begin
    repeat (20_000) @(posedge clk);
    reg_read("ACQ_PEAK", peak);
    reg_read("ACQ_METRIC", metric);
    reg_read("STATUS", status);
    check(status[2:0] == 3'd1 && status[12] && !status[13], $sformatf(
          "STATUS %08h in silence, expected SEARCH, ACQ_BUSY and not ACQ_VERIFYING", status));
    check(peak[14:12] == 3'd0 || peak[14:12] == 3'(expected("sweep_end_event")), $sformatf(
          "acquisition event %0d in silence", peak[14:12]));
    if (peak[14:12] != 3'd0) begin
      check(peak[9:0] == '0 && peak[31:16] == '0 && metric[15:0] == '0, $sformatf(
            "sweep end in silence with ACQ_PEAK %08h ACQ_METRIC %08h", peak, metric));
      sweeps = metric[31:16];
    end
  end
  observe($sformatf("silent sweeps %0d", sweeps));
  check(sweeps >= expected("silent_sweeps"), $sformatf(
        "%0d sweep ends within %0d clocks of silence", sweeps, expected("silent_clocks")));
  if (errors != 0) return;

  u_adc.load(path("noise.txt"));
  set_carrier_levels(1.0);
  observe("return");
  lock_or_fail("after_search");
endtask

`MBT_TEST("acq_silent", test_acq_silent())
