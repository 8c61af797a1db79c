// Shared tasks of the demodulator's top-level tests, included in tb_tlm_top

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

// Every transfer is logged with its access clock, the clock before the edge
// that ends it.
task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                   input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
  u_apb.transfer(write, addr, data, strb, rdata, slverr);
  observe($sformatf("apb %s %03h %08h %h %0b %0d", write ? "W" : "R", addr, write ? data : rdata,
                    strb, slverr, cycle - 1));
endtask

task automatic reg_write(input string name, input logic [31:0] data, input logic [3:0] strb = '1);
  logic [31:0] rdata;
  logic slverr;
  apb(1'b1, addr_of(name), data, strb, rdata, slverr);
  check(slverr === 1'b0, $sformatf("write %s = %08h got pslverr", name, data));
endtask

task automatic reg_read(input string name, output logic [31:0] data);
  logic slverr;
  apb(1'b0, addr_of(name), '0, '0, data, slverr);
  check(slverr === 1'b0, $sformatf("read %s got pslverr", name));
endtask

task automatic reg_expect(input string name, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(name, data);
  check((data & mask) == (expected & mask), $sformatf(
        "%s read %08h, expected %08h under mask %08h", name, data, expected, mask));
endtask

// Reset

time release_time = 0;
longint unsigned release_cycle = 0;

// Asserts rst_ni between clock edges, since it is asynchronous
task automatic assert_reset();
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  release_cycle = '1;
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
  release_cycle = cycle;
  observe($sformatf("release %0d", cycle));
  u_apb.at_edge();
endtask

task automatic reset_block(input int unsigned clocks = 20);
  assert_reset();
  repeat (clocks) @(posedge clk);
  release_reset();
endtask

// Samples from the stimulus file, played once
task automatic start_samples();
  u_adc.plain();
  u_adc.load(path("adc.txt"));
  u_adc.start(1'b0);
endtask

task automatic start_after_reset();
  start_samples();
  repeat (10) @(posedge clk);
  release_reset();
endtask

// Port rules of the interface page, every clock

always @(posedge clk) begin
  if (cycle > 2) begin
    if (pready === 1'b0 && prdata !== '0) fail($sformatf("prdata %08h while pready low", prdata));
    if (pready === 1'b1 && psel && penable && (pwrite || pslverr) && prdata !== '0)
      fail($sformatf("prdata %08h in a write or error transfer", prdata));
    if (pready === 1'b1 && psel && !penable) fail("pready high in a setup phase");
    if (rst_n !== 1'b1 && pready !== 1'b0) fail("pready high in reset");
    if ((rst_n !== 1'b1 || cycle <= release_cycle + 1) && tvalid !== 1'b0)
      fail("m_axis_tvalid_o high in reset or before the release");
  end
end

// Taps on the demodulator wrapper's ports: the on-time symbols that the
// interface page names as symbol boundaries, and the sequencer's loop control.

int sym_fd = 0;
int ctrl_fd = 0;
int adc_fd = 0;
longint unsigned symbols_seen = 0;
tlm_loop_ctrl_t ctrl_q = '0;
bit adc_started = 1'b0;

task automatic open_taps();
  sym_fd = $fopen(path("symbols.txt"), "w");
  ctrl_fd = $fopen(path("ctrl.txt"), "w");
  if (sym_fd == 0 || ctrl_fd == 0) fail("cannot write the tap logs");
endtask

always @(posedge clk) begin
  if (rst_n === 1'b1 && sym_fd != 0) begin
    if (u_dut.u_demod.symbol_o.valid === 1'b1 && u_dut.u_demod.symbol_o.on_time === 1'b1) begin
      $fdisplay(sym_fd, "%0d %h", cycle, u_dut.u_demod.symbol_o.data);
      symbols_seen++;
    end
    // The loop's frequency and the NCO's go along, so that a check can see
    // what a state change left in the NCO.
    if (u_dut.u_demod.ctrl_i !== ctrl_q) begin
      $fdisplay(ctrl_fd, "%0d %b %h %h", cycle, u_dut.u_demod.ctrl_i,
                u_dut.u_demod.status_o.loop_freq, u_dut.u_demod.nco_status_i.freq);
      ctrl_q <= u_dut.u_demod.ctrl_i;
    end
  end
  if (adc_valid === 1'b1 && !adc_started) begin
    adc_started <= 1'b1;
    observe($sformatf("adc_start %0d", cycle));
  end
end

// Sequencer state over APB

localparam int unsigned STATE_IDLE = 0;
localparam int unsigned STATE_PULL_IN = 1;
localparam int unsigned STATE_SWEEP = 2;
localparam int unsigned STATE_LOCK = 3;
localparam int unsigned STATE_TRACK = 4;
localparam int unsigned STATE_HOLD = 5;

task automatic read_status(output logic [31:0] data);
  reg_read("STATUS", data);
endtask

// End of test

task automatic finish_test();
  int unsigned total;
  u_sink.final_check();
  monitor_final();
  total = errors + u_apb.errors + u_adc.errors + u_sink.errors;
  foreach (u_pps.edges[i]) observe($sformatf("pps_edge %0d", u_pps.edges[i]));
  observe($sformatf("end %0d", cycle));
  if (obs_fd != 0) $fclose(obs_fd);
  if (sym_fd != 0) $fclose(sym_fd);
  if (ctrl_fd != 0) $fclose(ctrl_fd);
  if (u_sink.log_fd != 0) $fclose(u_sink.log_fd);
  $display("checks %0d, apb transfers %0d, packets %0d, symbols %0d, errors %0d", checks,
           u_apb.transfers, packets_seen, symbols_seen, total);
  if (total == 0 && checks > 0) begin
    $display("TEST PASSED");
    $finish;
    return;
  end
  if (checks == 0) $display("ERROR: the test checked nothing");
  $fatal(1, "FATAL: test %s failed with %0d errors", test_name, total);
endtask
