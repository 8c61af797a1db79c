// Demodulator tests driven by a plan that stim.py writes from the model.
// The run ends before the stimulus file does, so that every clock of the
// test sees a modulated carrier; check.py compares the logs with the model.

task automatic test_plan();
  start_after_reset();
  run_script(path("plan.txt"));
  check(!u_adc.finished, "the stimulus file ran out before the plan ended");
endtask
