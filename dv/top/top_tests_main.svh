// Main-path tests: a carrier through the whole chain

// Expectations written by stim.py, one "key value" pair a line
longint expect_value[string];

task automatic load_expectations(input string file);
  int fd;
  string key;
  longint value;

  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  while ($fscanf(fd, "%s %d", key, value) == 2) expect_value[key] = value;
  $fclose(fd);
endtask

function automatic longint expected(input string key);
  if (!expect_value.exists(key)) begin
    fail($sformatf("no expectation %s", key));
    return 0;
  end
  return expect_value[key];
endfunction

// Carrier made by the ADC model on top of a noise file, so that it can fade,
// step and ramp for as long as a test runs
localparam real MICRO = 1.0e-6;
localparam real NANO = 1.0e-9;

real carrier_base_hz = 0.0;

// Channels without their fade flag keep their level
task automatic set_carrier_levels(input real scale);
  for (int c = 0; c < 4; c++)
    u_adc.carrier_level(c, (expected($sformatf("fade%0d", c)) != 0 ? scale : 1.0) *
                        real'(expected($sformatf("amp%0d_ppb", c))) * NANO,
                        real'(expected($sformatf("phase%0d_urad", c))) * MICRO);
endtask

task automatic player_carrier();
  carrier_base_hz = real'(expected("carrier_uhz")) * MICRO;
  set_carrier_levels(real'(expected("start_level_ppm")) * MICRO);
  u_adc.carrier(carrier_base_hz, real'(expected("carrier_rate_mhz_s")) * 1.0e-3);
endtask

task automatic start_carrier();
  load_expectations(path("expect.txt"));
  u_adc.load(path("adc.txt"));
  player_carrier();
  u_adc.start(1'b1);
  repeat (10) @(posedge clk);
  release_reset();
  run_script(path("setup.txt"));
endtask

task automatic log_nco(input string label);
  logic signed [63:0] freq;
  logic signed [31:0] rate;
  read_nco(freq, rate);
  observe($sformatf("nco %s %0d %0d", label, freq, rate));
endtask

task automatic log_acq();
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] peak;
  logic [31:0] metric;
  reg_read("ACQ_FREQ_LO", low);
  reg_read("ACQ_FREQ_HI", high);
  reg_read("ACQ_PEAK", peak);
  reg_read("ACQ_METRIC", metric);
  observe($sformatf("acq %0d %08h %08h", $signed({high, low}), peak, metric));
endtask

// Searched, verified, pulled in by the FLL and locked by the PLL. The test
// follows STATUS over APB, logs every state it sees and the NCO frequency
// in lock, and check.py compares them with the model.
task automatic test_main_lock();
  logic [2:0] state;
  longint unsigned deadline;
  int unsigned locked_polls = 0;
  bit acq_logged = 1'b0;

  start_carrier();
  reg_write("CONTROL", 32'h1);
  deadline = cycle + longint'(expected("lock_clocks"));

  while (cycle < deadline && locked_polls < expected(
      "lock_polls"
  )) begin
    read_status(state);
    if (state >= 3'd3 && !acq_logged) begin
      log_acq();
      log_nco("handover");
      acq_logged = 1'b1;
    end
    if (state == 3'd4 && last_status[10]) locked_polls++;
    else locked_polls = 0;
    repeat (expected("poll_gap")) @(posedge clk);
  end
  check(locked_polls >= expected("lock_polls"), $sformatf(
        "no steady PLL lock within %0d clocks, last state %s status %08h",
        expected(
            "lock_clocks"
        ),
        state_name(
            last_state
        ),
        last_status
        ));
  check(acq_logged, "never left acquisition");

  // NCO in lock, one read per loop update, once the PLL has settled
  repeat (expected("lock_settle_updates") * expected("update_clocks")) @(posedge clk);
  for (int i = 0; i < expected("nco_reads"); i++) begin
    log_nco("lock");
    repeat (expected("update_clocks")) @(posedge clk);
  end
  read_status(state);
  check(state == 3'd4 && last_status[10], "lost lock while the NCO was read");
endtask

// ENABLE cleared while the first spectrum is being transformed. The
// sequencer must go to IDLE, the NCO keep its frequency with a zero rate,
// and the acquisition report no event.
task automatic test_main_enable_abort();
  logic [2:0] state;
  logic signed [63:0] freq;
  logic signed [31:0] rate;
  logic signed [63:0] later;
  logic [31:0] data;
  longint unsigned sets = 0;
  longint unsigned enable_cycle;
  longint unsigned abort_cycle;
  longint unsigned wanted_sets;
  longint low;
  longint high;

  start_carrier();
  enable_cycle = cycle;
  reg_write("CONTROL", 32'h1);
  read_status(state);
  check(state == 3'd1, $sformatf("state %s after ENABLE", state_name(state)));

  // The transform starts once settle plus 1,024 sets are captured. Clear
  // ENABLE a few thousand clocks into it, well inside its 10,000 clocks.
  wanted_sets = longint'(expected("settle")) + 1024 + 1;
  while (sets < wanted_sets) begin
    @(posedge clk);
    if (u_dut.u_decim.set_o.valid) sets++;
  end
  repeat (3000) @(posedge clk);
  #(DRIVE_DELAY);
  abort_cycle = cycle;
  reg_write("CONTROL", 32'h0);
  read_status(state);
  check(state == 3'd0, $sformatf("state %s after ENABLE cleared", state_name(state)));
  check(last_status[5:4] == 2'd0, $sformatf("owner %0d in IDLE", last_status[5:4]));
  repeat (20) @(posedge clk);
  reg_expect("STATUS", 32'h0, 32'h0000_3037);

  // The NCO ramped at the search rate from the start load to the abort.
  read_nco(freq, rate);
  observe($sformatf("nco abort %0d %0d", freq, rate));
  check(rate == 0, $sformatf("NCO rate %0d after ENABLE cleared", rate));
  low  = expected("nominal") + expected("search_rate") * longint'(abort_cycle - enable_cycle - 64);
  high = expected("nominal") + expected("search_rate") * longint'(abort_cycle - enable_cycle + 64);
  if (low > high) begin
    longint swap = low;
    low  = high;
    high = swap;
  end
  check(freq >= low && freq <= high, $sformatf(
        "NCO %0d after abort, expected %0d to %0d", freq, low, high));
  repeat (5000) @(posedge clk);
  read_nco(later, rate);
  check(later == freq && rate == 0, $sformatf("NCO moved in IDLE: %0d to %0d", freq, later));

  // no event for the interrupted spectrum
  reg_read("ACQ_PEAK", data);
  check(data[14:12] == 3'd0, $sformatf("acquisition event %0d reported", data[14:12]));

  // ENABLE again reloads the host values and searches
  reg_write("CONTROL", 32'h1);
  read_status(state);
  check(state == 3'd1, $sformatf("state %s after ENABLE again", state_name(state)));
  repeat (200) @(posedge clk);
  read_nco(freq, rate);
  check(rate == expected("search_rate"), $sformatf("NCO rate %0d after restart", rate));
endtask
