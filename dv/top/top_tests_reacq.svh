// Rare sequencer moves: loss in PLL, the recovery budget, FLL timeout and a
// rejected narrow candidate

localparam logic [1:0] OWNER_ACQUISITION = 2'd1;
localparam logic [1:0] OWNER_HOLDOVER = 2'd3;
localparam int unsigned FLAG_HOLDOVER_SAT = 17;

// Acquisition starts, counted while on
bit acq_start_count_on = 1'b0;
int unsigned acq_starts = 0;
int unsigned acq_narrow_starts = 0;
always @(posedge clk) begin
  if (acq_start_count_on && u_dut.u_acq.ctrl_i.start) begin
    acq_starts++;
    if (u_dut.u_acq.ctrl_i.narrow) acq_narrow_starts++;
  end
end

task automatic check_status_fields(input string where, input logic [2:0] state,
                                   input logic [1:0] owner, input int unsigned recovery_count);
  read_status(last_state);
  check(last_status[2:0] == state && last_status[5:4] == owner, $sformatf(
        "%s: STATUS %08h, expected state %s and owner %0d", where, last_status,
        state_name(state), owner));
  check(last_status[31:24] == 8'(recovery_count), $sformatf(
        "%s: RECOVERY_COUNT %0d, expected %0d", where, last_status[31:24], recovery_count));
  check(last_status[11], $sformatf("%s: AGC not frozen", where));
endtask

// A new search loads the nominal frequency and the search rate
task automatic check_wide_start(input string where);
  logic signed [63:0] freq;
  logic signed [31:0] rate;

  repeat (200) @(posedge clk);
  read_nco(freq, rate);
  observe($sformatf("nco %s %0d %0d", where, freq, rate));
  check(freq == expected("nominal") && rate == expected("search_rate"), $sformatf(
        "%s: NCO %0d rate %0d, expected the nominal %0d rate %0d", where, freq, rate,
        expected("nominal"), expected("search_rate")));
endtask

task automatic stop_to_idle();
  reg_write("CONTROL", 32'h0);
  repeat (20) @(posedge clk);
  #(DRIVE_DELAY);
  check(visit_state == 3'd0, $sformatf("in %s after ENABLE cleared", state_name(visit_state)));
endtask

// Lock declared through the fade, so the first faded C/N0 result moves PLL
// straight to HOLDOVER. Then FMAX drops below the held estimate, which the
// next interval limits, and a restart commit ends HOLDOVER in SEARCH.
task automatic test_seq_pll_holdover();
  bit reached;
  logic [31:0] data;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] rate;
  logic signed [63:0] freq;
  logic signed [31:0] nco_rate;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  wait_state_entry(3'd5, "hold_clocks", reached);
  if (!reached) return;
  check(moves[4][5] == 1 && moves[4][3] == 0, "HOLDOVER not entered straight from PLL");
  check_status_fields("HOLDOVER entry", 3'd5, OWNER_HOLDOVER, 1);

  // holdover load
  while (cycle - visit_start < longint'(expected("hold_load_clocks"))) @(posedge clk);
  #(DRIVE_DELAY);
  reg_read("HOLD_STATUS", data);
  observe($sformatf("hold_status %08h", data));
  check(data[4] && data[1], $sformatf("HOLD_STATUS %08h after the load time", data));
  log_nco_port("held");
  read_nco(freq, nco_rate);
  reg_read("HOLD_FREQ_LO", low);
  reg_read("HOLD_RATE", rate);
  check(nco_rate == $signed(rate), $sformatf("NCO rate %0d after the load, HOLD_RATE %0d",
                                             nco_rate, $signed(rate)));

  // FMAX below the estimate
  reg_write("FLAGS", 32'h1 << FLAG_HOLDOVER_SAT);
  reg_expect("FLAGS", 32'h0, 32'h1 << FLAG_HOLDOVER_SAT);
  reg_write("FE_FMAX_LO", 32'(expected("limit_lo")));
  reg_write("FE_FMAX_HI", 32'(expected("limit_hi")));
  reg_write("COMMIT", 32'h1);
  observe("limit");
  repeat (2 * expected("interval_clocks")) @(posedge clk);
  #(DRIVE_DELAY);
  check(visit_state == 3'd5, $sformatf("left HOLDOVER for %s before the limit check",
                                       state_name(visit_state)));
  reg_expect("FLAGS", 32'h1 << FLAG_HOLDOVER_SAT, 32'h1 << FLAG_HOLDOVER_SAT);
  reg_read("HOLD_FREQ_LO", low);
  reg_read("HOLD_FREQ_HI", high);
  reg_read("HOLD_RATE", rate);
  observe($sformatf("hold_limited %0d %0d", $signed({high, low}), $signed(rate)));
  check({high, low} == 64'(expected("limit_freq")) && rate == 32'h0, $sformatf(
        "held estimate %0d rate %0d past FMAX, expected FMAX %0d and rate 0",
        $signed({high, low}), $signed(rate), expected("limit_freq")));

  // restart commit
  reg_write("COMMIT", 32'h3);
  observe("restart");
  wait_leave(3'd5, 20, reached);
  check(reached && visit_state == 3'd1, $sformatf("restart commit in HOLDOVER led to %s",
                                                  state_name(visit_state)));
  check_status_fields("SEARCH after HOLDOVER", 3'd1, OWNER_ACQUISITION, 0);
  reg_read("HOLD_STATUS", data);
  check(!data[4], $sformatf("HOLD_STATUS %08h shows the load after HOLDOVER", data));
  check_wide_start("restart");
  stop_to_idle();
endtask

// Recovery budget of 0. The fade drops the lock detector first, and the
// return to FLL passes the budget, so FLL goes to REACQUIRE in its next
// clock. The carrier comes back for the narrow search's first spectrum and
// fades again at the candidate, so verification rejects the line and the
// sweep goes on without a new start.
task automatic test_seq_reacq_budget();
  bit reached;
  logic [31:0] data;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  lock_or_fail("first");
  if (errors != 0) return;
  fade_after_lock();
  acq_start_count_on = 1'b1;
  wait_state_entry(3'd6, "hold_clocks", reached);
  if (!reached) return;
  set_carrier_levels(1.0);
  observe("return");
  check(moves[3][6] == 1 && last_visit_clocks[3] <= 2, $sformatf(
        "REACQUIRE not entered from FLL in its next clock (FLL visit of %0d clocks)",
        last_visit_clocks[3]));
  check_status_fields("REACQUIRE entry", 3'd6, OWNER_ACQUISITION, 0);
  reg_read("HOLD_STATUS", data);
  check(data[15:8] == 8'd0, $sformatf("REACQ_FAILED %0d at the narrow start", data[15:8]));

  // candidate, faded before its verification spectra
  wait_state_entry(3'd2, "reacq_clocks", reached);
  if (!reached) return;
  set_carrier_levels(0.0);
  observe("fade again");
  wait_leave(3'd2, expected("verify_clocks"), reached);
  check(reached && visit_state == 3'd6, $sformatf("rejected narrow candidate led to %s",
                                                  state_name(visit_state)));
  if (visit_state != 3'd6) return;
  repeat (100) @(posedge clk);
  read_status(last_state);
  check(last_state == 3'd6 && last_status[5:4] == OWNER_ACQUISITION && last_status[12],
        $sformatf("STATUS %08h after the rejection, expected a busy narrow search", last_status));
  check(acq_starts == 1 && acq_narrow_starts == 1, $sformatf(
        "%0d acquisition starts (%0d narrow) from the fade to the rejection, expected the narrow one",
        acq_starts, acq_narrow_starts));
  stop_to_idle();
endtask

// FLL_TIMEOUT of 2 updates, below the convergence dwell, so the verified line
// ends in a new search
task automatic test_seq_fll_timeout();
  bit reached;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  wait_entries(3'd3, 1, expected("lock_clocks"), reached);
  check(reached, $sformatf("no FLL, in %s", state_name(visit_state)));
  if (!reached) return;
  wait_leave(3'd3, expected("fll_clocks"), reached);
  check(reached && visit_state == 3'd1, $sformatf("FLL timeout led to %s",
                                                  state_name(visit_state)));
  if (visit_state != 3'd1) return;
  check_status_fields("SEARCH after FLL", 3'd1, OWNER_ACQUISITION, 0);
  check_wide_start("fll_timeout");
  stop_to_idle();
endtask

`MBT_TEST("seq_pll_holdover", test_seq_pll_holdover())
`MBT_TEST("seq_reacq_budget", test_seq_reacq_budget())
`MBT_TEST("seq_fll_timeout", test_seq_fll_timeout())
