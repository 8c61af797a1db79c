// Shared tasks of the top-level tests, included in tb_top

// Register map, written by stim.py from the model
int unsigned reg_addr[string];
int unsigned reg_reset[string];
int unsigned reg_mask[string];
string reg_access[string];
string reg_names[$];

task automatic load_registers(input string file);
  int fd;
  string name;
  string access;
  int unsigned offset;
  int unsigned reset;
  int unsigned mask;

  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  while ($fscanf(
      fd, "%s %h %s %h %h", name, offset, access, reset, mask
  ) == 5) begin
    reg_addr[name]   = offset;
    reg_access[name] = access;
    reg_reset[name]  = reset;
    reg_mask[name]   = mask;
    reg_names.push_back(name);
  end
  $fclose(fd);
  if (reg_names.size() == 0) fail($sformatf("no registers in %s", file));
endtask

function automatic logic [11:0] addr_of(input string name);
  if (!reg_addr.exists(name)) begin
    fail($sformatf("no register %s", name));
    return '0;
  end
  return 12'(reg_addr[name]);
endfunction

task automatic reg_write(input string name, input logic [31:0] data, input logic [3:0] strb = '1);
  u_apb.write(addr_of(name), data, strb);
endtask

task automatic reg_read(input string name, output logic [31:0] data);
  u_apb.read(addr_of(name), data);
endtask

task automatic reg_expect(input string name, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  u_apb.read(addr_of(name), data);
  check((data & mask) == (expected & mask), $sformatf(
        "%s read %08h, expected %08h under mask %08h", name, data, expected, mask));
endtask

// Reset

time release_time = 0;

// Asserts rst_ni between clock edges, since it is asynchronous.
task automatic assert_reset();
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  observe("reset asserted");
endtask

// Raises rst_ni between edges and returns just after the edge at which the
// synchronizer releases, the second rising edge after the rise.
task automatic release_reset();
  @(posedge clk);
  #(HALF_PERIOD / 2);
  rst_n = 1'b1;
  @(posedge clk);
  @(posedge clk);
  release_time = $time;
  #(DRIVE_DELAY);
  observe("reset released");
endtask

task automatic reset_block(input int unsigned clocks = 20);
  assert_reset();
  repeat (clocks) @(posedge clk);
  release_reset();
endtask

// Plays the quiet sample file with valid always high, so no flag is set.
task automatic start_quiet_samples();
  u_adc.load(path("adc.txt"));
  u_adc.start(1'b1);
endtask

task automatic start_after_reset();
  start_quiet_samples();
  repeat (10) @(posedge clk);
  release_reset();
endtask

// Port rules of the interface page checked every clock

always @(posedge clk) begin
  if (cycle > 2) begin
    if (pready === 1'b0 && prdata !== '0) fail($sformatf("prdata %08h while pready low", prdata));
    if (pready === 1'b1 && psel && penable && (pwrite || pslverr) && prdata !== '0)
      fail($sformatf("prdata %08h in a write or error transfer", prdata));
    if (pready === 1'b1 && psel && !penable) fail("pready high in a setup phase");
    if (rst_n !== 1'b1 && pready !== 1'b0) fail("pready high in reset");
  end
end

// Active unit settings, for the commit checks

function automatic logic [63:0] active_field(input string key, input int index);
  case (key)
    "cic_ratio": return 64'(u_dut.u_frontend.cfg_i.cic_ratio);
    "cic_shift": return 64'(u_dut.u_frontend.cfg_i.cic_shift);
    "cic_gain": return 64'(u_dut.u_frontend.cfg_i.cic_gain);
    "phase_word": return 64'(u_dut.u_frontend.cfg_i.phase_word);
    "limit_lo": return unsigned'(u_dut.u_frontend.cfg_i.limit_lo);
    "limit_hi": return unsigned'(u_dut.u_frontend.cfg_i.limit_hi);
    "hb_count": return 64'(u_dut.u_decim.cfg_i.hb_count);
    "fir_decim": return 64'(u_dut.u_decim.cfg_i.fir_decim);
    "fir_coef": return 64'(u_dut.u_decim.cfg_i.fir_coef[index]);
    "step_bins": return 64'(u_dut.u_acq.cfg_i.step_bins);
    "bin_freq": return 64'(u_dut.u_acq.cfg_i.bin_freq);
    "span_steps": return 64'(u_dut.u_acq.cfg_i.span_steps);
    "narrow_steps": return 64'(u_dut.u_acq.cfg_i.narrow_steps);
    "n_spectra_m1": return 64'(u_dut.u_acq.cfg_i.n_spectra_m1);
    "n_verify_m1": return 64'(u_dut.u_acq.cfg_i.n_verify_m1);
    "search_rate": return 64'(unsigned'(u_dut.u_acq.cfg_i.search_rate));
    "window_half": return 64'(u_dut.u_acq.cfg_i.window_half);
    "inband_lo": return 64'(u_dut.u_acq.cfg_i.inband_lo);
    "inband_hi": return 64'(u_dut.u_acq.cfg_i.inband_hi);
    "settle": return 64'(u_dut.u_acq.cfg_i.settle);
    "verify_window": return 64'(u_dut.u_acq.cfg_i.verify_window);
    "cand_thresh": return 64'(u_dut.u_acq.cfg_i.cand_thresh);
    "verify_thresh": return 64'(u_dut.u_acq.cfg_i.verify_thresh);
    "excl_bins": return 64'(u_dut.u_acq.cfg_i.excl_bins);
    "excl_sweeps": return 64'(u_dut.u_acq.cfg_i.excl_sweeps);
    "sideband_steps": return 64'(u_dut.u_acq.cfg_i.sideband_steps);
    "line_ratio": return 64'(u_dut.u_acq.cfg_i.line_ratio);
    "guard_gap": return 64'(u_dut.u_acq.cfg_i.guard_gap);
    "guard_bins": return 64'(u_dut.u_acq.cfg_i.guard_bins);
    "meas_active": return 64'(u_dut.u_meas.cfg_i.active | 4'b0001);
    "dump_length": return 64'(u_dut.u_meas.cfg_i.dump_length);
    "lock_thresh": return 64'(u_dut.u_track.cfg_i.lock_thresh);
    "pll_c2": return 64'(unsigned'(u_dut.u_track.cfg_i.pll_c2));
    "pll_c3": return 64'(unsigned'(u_dut.u_track.cfg_i.pll_c3));
    "fll_conv_thresh": return 64'(u_dut.u_track.cfg_i.fll_conv_thresh);
    "fll_conv_dwell": return 64'(u_dut.u_track.cfg_i.fll_conv_dwell);
    "fll_avg_shift": return 64'(u_dut.u_track.cfg_i.fll_avg_shift);
    "lock_dwell": return 64'(u_dut.u_sequencer.cfg_i.lock_dwell);
    default: begin
      fail($sformatf("no active field %s", key));
      return '0;
    end
  endcase
endfunction

// Access clocks of the last transfers, and the active settings in the access
// clock of the last COMMIT write with GO set and in the two clocks after it

localparam longint unsigned BACK_TO_BACK = 3;
localparam int unsigned ACCESS_HISTORY = 64;

longint unsigned access_clocks[$];
longint unsigned commit_access = 0;
int unsigned commit_stage = 0;
logic [63:0] commit_samples[string][3];
string commit_keys[] = '{"cic_ratio", "cic_shift", "hb_count", "fir_decim", "dump_length"};

always @(posedge clk) begin
  if (commit_stage != 0) begin
    foreach (commit_keys[i])
      commit_samples[commit_keys[i]][commit_stage] = active_field(commit_keys[i], 0);
    commit_stage = (commit_stage + 1) % 3;
  end
  if (psel === 1'b1 && penable === 1'b1 && pready === 1'b0) begin
    access_clocks.push_back(cycle);
    if (access_clocks.size() > ACCESS_HISTORY) void'(access_clocks.pop_front());
    if (pwrite && pstrb[0] && pwdata[0] && reg_addr.exists("COMMIT") &&
        paddr == 12'(reg_addr["COMMIT"])) begin
      foreach (commit_keys[i]) commit_samples[commit_keys[i]][0] = active_field(commit_keys[i], 0);
      commit_access = cycle;
      commit_stage  = 1;
    end
  end
end

// Script of register accesses written by stim.py. One command a line:
//   W addr data strb       write, no error expected
//   WE addr data strb      write, PSLVERR expected
//   R addr expected mask   read, no error expected
//   RE addr                read, PSLVERR expected
//   WAIT clocks
//   ACT key index value    active unit setting
//   ACTC key v0 v1 v2      active setting in the access clock of the last
//                          transfer, a COMMIT, and in the two clocks after it
//   B2B count              the last count transfers ran back to back
//   IDLE max               random idle clocks between transfers
//   NOTE text
task automatic run_script(input string file);
  int fd;
  int count;
  string line;
  string command;
  logic [31:0] a;
  logic [31:0] b;
  logic [63:0] c;
  logic [63:0] d;
  logic [63:0] e;
  string key;
  int line_number = 0;
  int commands = 0;

  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  while (!$feof(
      fd
  )) begin
    count = $fgets(line, fd);
    line_number++;
    if (count == 0 || line.len() < 2) continue;
    count = $sscanf(line, "%s", command);
    if (count != 1) continue;
    commands++;
    case (command)
      "W": begin
        if ($sscanf(line, "%s %h %h %h", command, a, b, c) != 4) bad_line(file, line_number);
        u_apb.write(a[11:0], b, c[3:0]);
        checks++;
      end
      "WE": begin
        if ($sscanf(line, "%s %h %h %h", command, a, b, c) != 4) bad_line(file, line_number);
        u_apb.expect_slverr(1'b1, a[11:0], b, c[3:0]);
        checks++;
      end
      "R": begin
        if ($sscanf(line, "%s %h %h %h", command, a, b, c) != 4) bad_line(file, line_number);
        u_apb.read_check(a[11:0], b, c[31:0], $sformatf("line %0d", line_number));
        checks++;
      end
      "RE": begin
        if ($sscanf(line, "%s %h", command, a) != 2) bad_line(file, line_number);
        u_apb.expect_slverr(1'b0, a[11:0]);
        checks++;
      end
      "WAIT": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        repeat (a) @(posedge clk);
        #(DRIVE_DELAY);
      end
      "ACT": begin
        if ($sscanf(line, "%s %s %d %h", command, key, a, c) != 4) bad_line(file, line_number);
        check(active_field(key, int'(a)) == c, $sformatf(
              "line %0d: active %s[%0d] is %h, expected %h",
              line_number,
              key,
              a,
              active_field(
                  key, int'(a)
              ),
              c
              ));
      end
      "ACTC": begin
        if ($sscanf(line, "%s %s %h %h %h", command, key, c, d, e) != 5) bad_line(file, line_number);
        while (commit_stage != 0) @(posedge clk);
        if (access_clocks.size() == 0 || commit_access != access_clocks[$] ||
            !commit_samples.exists(key))
          fail($sformatf("line %0d: the last transfer was no COMMIT with GO", line_number));
        else
          check(commit_samples[key][0] == c && commit_samples[key][1] == d &&
                commit_samples[key][2] == e, $sformatf(
                "line %0d: active %s is %h in the COMMIT access clock, then %h and %h, expected %h, %h and %h",
                line_number, key, commit_samples[key][0], commit_samples[key][1],
                commit_samples[key][2], c, d, e));
      end
      "B2B": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        if (a < 2 || access_clocks.size() < a) begin
          fail($sformatf("line %0d: %0d access clocks recorded, %0d asked for", line_number,
                         access_clocks.size(), a));
        end else begin
          for (int i = access_clocks.size() - a + 1; i < access_clocks.size(); i++)
            check(access_clocks[i] - access_clocks[i-1] == BACK_TO_BACK, $sformatf(
                  "line %0d: access clocks %0d and %0d are not back to back", line_number,
                  access_clocks[i-1], access_clocks[i]));
        end
      end
      "IDLE": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        u_apb.idle_max = a;
      end
      "NOTE":  observe(line.substr(5, line.len() - 2));
      default: bad_line(file, line_number);
    endcase
  end
  $fclose(fd);
  if (commands == 0) fail($sformatf("empty script %s", file));
endtask

function automatic void bad_line(input string file, input int number);
  fail($sformatf("%s:%0d does not parse", file, number));
endfunction

// Sequencer state over APB

function automatic string state_name(input logic [2:0] state);
  case (state)
    3'd0: return "IDLE";
    3'd1: return "SEARCH";
    3'd2: return "VERIFY";
    3'd3: return "FLL";
    3'd4: return "PLL";
    3'd5: return "HOLDOVER";
    3'd6: return "REACQUIRE";
    default: return "UNKNOWN";
  endcase
endfunction

logic [ 2:0] last_state = 3'd0;
logic [31:0] last_status = '0;

task automatic read_status(output logic [2:0] state);
  logic [31:0] data;
  reg_read("STATUS", data);
  state = data[2:0];
  last_status = data;
  if (state != last_state) begin
    observe($sformatf("state %s status %08h", state_name(state), data));
    $display("cycle %0d: state %s status %08h", cycle, state_name(state), data);
  end
  last_state = state;
endtask

// Polls STATUS until STATE equals the wanted state or leaves the allowed
// set, every poll_gap clocks. Returns the state it stopped in.
task automatic wait_state(input logic [2:0] wanted, input longint unsigned max_clocks,
                          input int unsigned poll_gap, output logic [2:0] state);
  longint unsigned start = cycle;
  forever begin
    read_status(state);
    if (state == wanted) return;
    if (cycle - start > max_clocks) return;
    repeat (poll_gap) @(posedge clk);
  end
endtask

task automatic read_nco(output logic signed [63:0] freq, output logic signed [31:0] rate);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] r;
  reg_read("NCO_FREQ_LO", low);
  reg_read("NCO_FREQ_HI", high);
  reg_read("NCO_RATE", r);
  freq = {high, low};
  rate = r;
endtask

// End of test

task automatic finish_test();
  int unsigned total;
  u_sink.final_check();
  total = errors + u_apb.errors + u_adc.errors + u_sink.errors;
  if (obs_fd != 0) $fclose(obs_fd);
  $display("checks %0d, apb transfers %0d, stream cycles checked %0d, errors %0d", checks,
           u_apb.transfers, u_sink.checked_cycles, total);
  if (total == 0 && checks > 0) begin
    $display("TEST PASSED");
    $finish;
    // The simulator finishes at the end of the time step, not here
    return;
  end
  if (checks == 0) $display("ERROR: the test checked nothing");
  $fatal(1, "FATAL: test %s failed with %0d errors", test_name, total);
endtask
