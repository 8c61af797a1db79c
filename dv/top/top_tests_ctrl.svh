// Sequencer timeout boundaries

// VERIFY timeout boundary
//
// Each visit must end in a new search after exactly VERIFY_TIMEOUT x 1,024
// loop samples, and a timeout of 0 after one clock. The visit monitor of
// top_tests_seq.svh counts a loop sample in the first clock of a visit as
// well, and the wait does not, so that sample is added to the expectation.
task automatic verify_bound_visit(input int unsigned index);
  bit reached;
  int unsigned timeout;
  longint unsigned wanted;

  timeout = int'(expected($sformatf("verify_timeout_%0d", index)));
  wait_entries(3'd2, 1, expected("search_clocks"), reached);
  check(reached, $sformatf("no VERIFY visit with timeout %0d, in %s", timeout,
                           state_name(visit_state)));
  if (!reached) return;

  wait_leave(3'd2, expected($sformatf("verify_leave_clocks_%0d", index)), reached);
  check(reached && visit_state == 3'd1, $sformatf(
        "VERIFY with timeout %0d left for %s", timeout, state_name(visit_state)));
  if (!reached) return;

  wanted = expected($sformatf("verify_samples_%0d", index)) + longint'(last_visit_first_sample[2]);
  check(last_visit_samples[2] == wanted, $sformatf(
        "VERIFY with timeout %0d lasted %0d loop samples (%0d clocks), expected %0d", timeout,
        last_visit_samples[2], last_visit_clocks[2], wanted));
  if (expect_value.exists($sformatf("verify_clocks_%0d", index)))
    check(last_visit_clocks[2] == expected($sformatf("verify_clocks_%0d", index)), $sformatf(
          "VERIFY with timeout %0d lasted %0d clocks, expected %0d", timeout,
          last_visit_clocks[2], expected($sformatf("verify_clocks_%0d", index))));
  observe($sformatf("verify_bound %0d %0d %0d %0d", timeout, last_visit_samples[2],
                    last_visit_clocks[2], last_visit_first_sample[2]));
endtask

// The next timeout is a live commit made while SEARCH runs its spectrum
task automatic test_seq_verify_bound();
  start_carrier();
  reg_write("CONTROL", 32'h1);
  for (int i = 0; i < expected("visits"); i++) begin
    if (i > 0) begin
      reg_write("SEQ_TIMEOUT", 32'(expected($sformatf("seq_timeout_%0d", i))));
      reg_write("COMMIT", 32'h1);
    end
    verify_bound_visit(i);
    if (errors != 0) return;
  end

  reg_write("CONTROL", 32'h0);
  repeat (200) @(posedge clk);
  check(visit_state == 3'd0, "no IDLE after ENABLE cleared");
endtask

`MBT_TEST("seq_verify_bound", test_seq_verify_bound())
