// COMMIT races with loop samples, loop updates and measurement results

// The APB master starts a setup phase in the clock after the call, so a call
// two edges before a clock makes that clock the access clock. Loop samples,
// loop updates and measurement results come at fixed spacings while the ADC
// valid stays high, so the clock of the next one is known from the last one.
// Clocks are counted as the value of cycle after their closing edge.
typedef enum int {
  RACE_BOUNDARY,
  RACE_UPDATE,
  RACE_LOOP_WRITE,
  RACE_MEAS_SET,
  RACE_RESULT
} race_event_e;

function automatic bit race_event(input race_event_e kind);
  case (kind)
    RACE_BOUNDARY: return u_dut.u_decim.set_o.valid;
    RACE_UPDATE: return u_dut.u_track.sum_o.valid;
    RACE_LOOP_WRITE: return u_dut.u_track.nco_cmd_o.valid;
    RACE_MEAS_SET: return u_dut.u_meas.set_i.valid;
    RACE_RESULT: return u_dut.u_meas.result_o.valid;
    default: return 1'b0;
  endcase
endfunction

task automatic commit_at(input longint unsigned target, input logic [31:0] value,
                         input string label);
  logic [31:0] data;
  logic slverr;

  if (cycle + 2 > target) begin
    fail($sformatf("%s: planned access clock %0d already passed at %0d", label, target, cycle));
    return;
  end
  while (cycle + 2 < target) begin
    @(posedge clk);
    #(DRIVE_DELAY);
  end
  u_apb.at_edge();
  fork
    u_apb.transfer(1'b1, addr_of("COMMIT"), value, 4'hF, data, slverr);
    begin
      do @(posedge clk); while (cycle + 1 != target);
      check(psel && penable && !pready, $sformatf("%s: no access clock at %0d", label, target));
      observe($sformatf("commit %s", label));
    end
  join
  check(slverr == 1'b0, $sformatf("%s: COMMIT refused", label));
endtask

// Returns at the closing edge of the first clock after the one numbered
// after that has the event, with that clock's number
task automatic wait_event(input race_event_e kind, input longint unsigned after,
                          output longint unsigned when);
  do @(posedge clk); while (!(race_event(kind) && cycle + 1 > after));
  when = cycle + 1;
endtask

task automatic wait_clock(input longint unsigned target);
  do @(posedge clk); while (cycle + 1 != target);
endtask

// Event and NCO frequency in the clock numbered target, sampled at its
// closing edge
task automatic event_at(input longint unsigned target, input race_event_e kind, output bit seen,
                        output logic [63:0] nco);
  wait_clock(target);
  seen = race_event(kind);
  nco  = u_dut.u_frontend.nco_status_o.freq;
endtask

task automatic nco_at(input longint unsigned target, output logic [63:0] freq);
  wait_clock(target);
  freq = u_dut.u_frontend.nco_status_o.freq;
endtask

task automatic state_at(input longint unsigned target, output logic [2:0] state);
  wait_clock(target);
  state = u_dut.u_output.seq_state_i;
endtask

// PLL locked with the handover over, so that only the PLL terms move the loop
task automatic wait_pll_settled(output bit locked);
  logic [2:0] state;
  longint unsigned deadline = cycle + expected("lock_clocks");

  locked = 1'b0;
  while (cycle < deadline) begin
    read_status(state);
    if (state == 3'd4 && last_status[9] && last_status[10]) begin
      locked = 1'b1;
      observe("locked");
      return;
    end
    repeat (expected("poll_gap")) @(posedge clk);
  end
endtask

// Live COMMITs in PLL, first on a loop-sample boundary, which applies the new
// lock threshold only at the next boundary, then on a loop update with both
// PLL gains set to zero. The update of the access clock keeps the old gains
// and its write reaches the NCO on time. The next update is the first with
// the new set and writes the frequency state alone, and every later one
// writes the same value again.
task automatic test_seq_commit_update();
  logic [63:0] previous;
  logic [63:0] early;
  logic [63:0] freq[4];
  logic [31:0] data;
  longint unsigned boundary;
  longint unsigned update;
  longint unsigned set_clocks;
  bit seen;
  bit locked;

  start_carrier();
  set_clocks = expected("set_clocks");
  reg_write("CONTROL", 32'h1);
  wait_pll_settled(locked);
  check(locked, $sformatf("no PLL lock after the handover, last state %s", state_name(last_state)));
  if (errors != 0) return;

  // live set on a loop-sample boundary
  reg_write("TRK_LOCK", 32'(expected("lock_word_boundary")));
  wait_event(RACE_BOUNDARY, cycle, boundary);
  boundary += set_clocks;
  fork
    commit_at(boundary, 32'h1, "live_boundary");
    event_at(boundary, RACE_BOUNDARY, seen, previous);
  join
  check(seen, "no loop sample in the live COMMIT access clock");
  reg_read("STATUS", data);
  check(data[16], "LIVE_PENDING low before the boundary after the COMMIT");
  wait_clock(boundary + set_clocks / 2);
  check(active_field("lock_thresh", 0) == 64'(expected("lock_thresh_old")), $sformatf(
        "lock threshold %h applied by the boundary in the COMMIT access clock",
        active_field("lock_thresh", 0)));
  wait_clock(boundary + set_clocks + set_clocks / 2);
  check(active_field("lock_thresh", 0) == 64'(expected("lock_thresh_boundary")), $sformatf(
        "lock threshold %h after the next boundary, expected %h", active_field("lock_thresh", 0),
        expected("lock_thresh_boundary")));
  reg_read("STATUS", data);
  check(!data[16], "LIVE_PENDING still high after the boundary that applied the set");

  // live set on a loop update. COMMIT refuses zero gains while the FLL's
  // convergence test is on, so it goes off too, which PLL does not use.
  reg_write("TRK_PLL_C1", 32'h0);
  reg_write("TRK_PLL_C2", 32'h0);
  reg_write("TRK_FLL_CONV", 32'(expected("conv_off_word")));
  reg_expect("SHADOW_CHECK", 32'h0);
  wait_event(RACE_UPDATE, cycle, update);
  update += expected("update_clocks");
  fork
    commit_at(update, 32'h1, "live_update");
    event_at(update, RACE_UPDATE, seen, previous);
  join
  check(seen, "no loop update in the live COMMIT access clock");
  nco_at(update + expected("write_clocks") - 1, early);
  nco_at(update + expected("write_clocks"), freq[0]);
  for (int i = 1; i < 4; i++) begin
    wait_event(RACE_UPDATE, cycle, update);
    nco_at(update + expected("write_clocks"), freq[i]);
  end
  observe($sformatf("update_writes %0d %0d %0d %0d %0d", previous, freq[0], freq[1], freq[2],
                    freq[3]));
  check(early == previous, "the NCO moved before the write of the update was due");
  check(freq[0] != previous, "the update in the COMMIT access clock did not write the NCO");
  check(freq[1] != freq[0], "the update in the COMMIT access clock already used the new gains");
  check(freq[2] == freq[1] && freq[3] == freq[1], $sformatf(
        "updates after the boundary still move the NCO: %0d %0d %0d", freq[1], freq[2], freq[3]));
  reg_write("CONTROL", 32'h0);
  repeat (200) @(posedge clk);
endtask

// The new search's first write, which loads the nominal frequency
task automatic check_search_load(input logic [63:0] from);
  longint unsigned deadline = cycle + expected("update_clocks");

  do @(posedge clk);
  while (u_dut.u_frontend.nco_status_o.freq == from && cycle < deadline);
  observe($sformatf("search_load %0d %0d", $signed(u_dut.u_frontend.nco_status_o.freq),
                    $signed(u_dut.u_frontend.nco_status_o.rate)));
  check($signed(u_dut.u_frontend.nco_status_o.freq) == expected("nominal") &&
        $signed(u_dut.u_frontend.nco_status_o.rate) == expected("search_rate"), $sformatf(
        "NCO %0d rate %0d after the restart, expected the nominal %0d",
        $signed(u_dut.u_frontend.nco_status_o.freq), $signed(u_dut.u_frontend.nco_status_o.rate),
        expected("nominal")));
endtask

// Restart COMMITs a few updates into FLL, before the loop can have converged.
// The first comes in the clock of a loop write, while tracking still owns
// the NCO, so the write passes. The second comes in the clock of a loop
// update, whose write would reach the steering 54 clocks later in SEARCH, so
// it is dropped. Both go to SEARCH, and the new search loads the nominal
// frequency.
task automatic test_seq_commit_restart_update();
  logic [63:0] previous;
  logic [63:0] early;
  logic [63:0] written;
  logic [63:0] freq;
  logic [2:0] state_before;
  logic [2:0] state_after;
  longint unsigned update;
  longint unsigned write;
  longint unsigned write_delay;
  bit moved;
  bit seen;
  bit reached;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_entries(3'd3, 1, expected("lock_clocks"), reached);
  check(reached, $sformatf("no FLL, in %s", state_name(visit_state)));
  if (!reached) return;

  // restart in the clock of a loop write
  repeat (3) wait_event(RACE_UPDATE, cycle, update);
  write = update + expected("update_clocks") + expected("loop_write_clocks");
  write_delay = expected("write_clocks") - expected("loop_write_clocks");
  fork
    commit_at(write, 32'h3, "restart_write");
    event_at(write, RACE_LOOP_WRITE, seen, previous);
    begin
      state_at(write + expected("restart_state_clocks") - 1, state_before);
      state_at(write + expected("restart_state_clocks"), state_after);
    end
    begin
      nco_at(write + write_delay - 1, early);
      nco_at(write + write_delay, written);
    end
  join
  observe($sformatf("restart_writes %0d %0d %0d", previous, early, written));
  check(seen, "no loop write in the restart COMMIT access clock");
  check(state_before == 3'd3 && state_after == 3'd1, $sformatf(
        "%s then %s after the restart COMMIT on the write, expected FLL then SEARCH",
        state_name(state_before), state_name(state_after)));
  check(early == previous && written != previous,
        "the loop write in the restart COMMIT access clock did not reach the NCO on time");
  check_search_load(written);

  // restart in the clock of a loop update
  wait_entries(3'd3, 1, expected("lock_clocks"), reached);
  check(reached, $sformatf("no FLL after the restart, in %s", state_name(visit_state)));
  if (!reached) return;
  repeat (3) wait_event(RACE_UPDATE, cycle, update);
  update += expected("update_clocks");
  fork
    commit_at(update, 32'h3, "restart_update");
    event_at(update, RACE_UPDATE, seen, previous);
    begin
      state_at(update + expected("restart_state_clocks") - 1, state_before);
      state_at(update + expected("restart_state_clocks"), state_after);
    end
  join
  check(seen, "no loop update in the restart COMMIT access clock");
  check(state_before == 3'd3 && state_after == 3'd1, $sformatf(
        "%s then %s after the restart COMMIT on the update, expected FLL then SEARCH",
        state_name(state_before), state_name(state_after)));
  check_search_load(previous);

  // the loop's write would land here
  moved = 1'b0;
  while (cycle + 1 < update + 2 * expected("write_clocks")) begin
    @(posedge clk);
    if ($signed(u_dut.u_frontend.nco_status_o.freq) != expected("nominal")) moved = 1'b1;
  end
  freq = u_dut.u_frontend.nco_status_o.freq;
  observe($sformatf("restart_update_nco %0d %0d", previous, freq));
  check(!moved, "the write of the update in the restart COMMIT access clock reached the NCO");
  reg_write("CONTROL", 32'h0);
  repeat (200) @(posedge clk);
endtask

// COMMIT in the clock of a measurement result, live and restart, then
// restarts whose flush comes in the clock after, and in the clock of, the
// last set of an interval. check.py reads the masks and set indices of the
// records after each.
task automatic test_seq_commit_dump();
  longint unsigned set_clocks;
  longint unsigned dump_clocks;
  longint unsigned result;
  longint unsigned target;
  longint unsigned first;
  bit seen;
  logic [63:0] unused_nco;

  start_after_reset();
  load_expectations(path("expect.txt"));
  set_clocks  = expected("set_clocks");
  dump_clocks = set_clocks * expected("dump_length");

  // live DUMP_LENGTH change in the clock of the first result
  reg_write("MEAS_DUMP", 32'(expected("live_dump_length")));
  wait_event(RACE_MEAS_SET, cycle, first);
  check(u_dut.u_meas.set_i.index == '0, $sformatf(
        "first set after reset has index %0d", u_dut.u_meas.set_i.index));
  target = first + dump_clocks - set_clocks + expected("result_latency");
  fork
    commit_at(target, 32'h1, "live_dump");
    event_at(target, RACE_RESULT, seen, unused_nco);
  join
  check(seen, "no result in the live COMMIT access clock");

  // restart with a new mask and the old length
  reg_write("MEAS_ACTIVE", 32'h3);
  reg_write("MEAS_DUMP", 32'(expected("dump_length")));
  target += set_clocks * expected("live_dump_length");
  fork
    commit_at(target, 32'h1, "restart_dump");
    event_at(target, RACE_RESULT, seen, unused_nco);
  join
  check(seen, "no result in the restart COMMIT access clock");

  // The flush restarts the chain, so the sets after it are timed from the
  // first one to reach the measurement unit.
  reg_write("MEAS_ACTIVE", 32'hF);
  wait_event(RACE_MEAS_SET, target + 1, first);
  target = first + dump_clocks - set_clocks;
  fork
    commit_at(target, 32'h1, "restart_last");
    event_at(target, RACE_MEAS_SET, seen, unused_nco);
  join
  check(seen, "no set in the access clock of the restart after the last set");
  wait_event(RACE_RESULT, target, result);
  check(result == target + expected("result_latency"), $sformatf(
        "result at %0d, %0d clocks after the last set", result, result - target));

  // The interval after the flush gives its record. The next restart flushes
  // in the clock of the last set of the interval after it, which is then not
  // used.
  reg_write("MEAS_ACTIVE", 32'h5);
  wait_event(RACE_MEAS_SET, target + 1, first);
  target = first + 2 * dump_clocks - set_clocks - 1;
  fork
    commit_at(target, 32'h1, "restart_early");
    event_at(target + 1, RACE_MEAS_SET, seen, unused_nco);
  join
  check(seen, "no set in the clock of the flush");
  wait_event(RACE_MEAS_SET, target + 1, first);
  wait_event(RACE_RESULT, target, result);
  check(result == first + dump_clocks - set_clocks + expected("result_latency"), $sformatf(
        "first result %0d clocks after the first set after the flush, expected %0d",
        result - first, dump_clocks - set_clocks + expected("result_latency")));
  wait_event(RACE_RESULT, result, result);
  repeat (set_clocks) @(posedge clk);
  observe("end");
endtask

`MBT_TEST("commit_idle_limits", test_script_after_reset())
