// Register tests and the script runner

localparam int unsigned FLAG_VALID_GAP = 8;
localparam int unsigned FLAG_COMMIT_REFUSED = 10;
localparam int unsigned FLAG_PPS = 18;
localparam int unsigned FLAG_PPS_REJECT = 19;
localparam int unsigned FLAG_PPS_MISSING = 20;
localparam logic [31:0] FLAGS_DEFINED = 32'h007F_FFFF;

// Script of register accesses and waits written by stim.py. One command a line:
//   W addr data strb        write, no error expected
//   WE addr data strb       write, PSLVERR expected
//   R addr expected mask    read, no error expected
//   RE addr                 read, PSLVERR expected
//   RD addr                 read and log the value
//   WAIT clocks
//   IDLE max                random idle clocks between transfers
//   EVENT to timeout        wait for an event packet into state `to`
//   PACKETS type n timeout  wait for n more packets of a type
//   SYMBOLS n               wait for n more on-time symbols
//   READY mode value        sink ready: 1, 0, random per-mille, or a script
//   POLL count gap          read STATUS count times, gap clocks apart
//   PPS period width first  start the PPS source
//   GLITCH clocks           an extra PPS pulse of 2 ns that many clocks from now
//   RESET clocks            reset the block for a number of clocks
//   MARK text               log a marker for check.py
//   NOTE text
task automatic run_script(input string file);
  int fd;
  int count;
  string line;
  string command;
  string text;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] rdata;
  logic slverr;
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
        apb(1'b1, a[11:0], b, c[3:0], rdata, slverr);
        check(slverr === 1'b0, $sformatf("line %0d: write %03h got pslverr", line_number, a));
      end
      "WE": begin
        if ($sscanf(line, "%s %h %h %h", command, a, b, c) != 4) bad_line(file, line_number);
        apb(1'b1, a[11:0], b, c[3:0], rdata, slverr);
        check(slverr === 1'b1, $sformatf("line %0d: write %03h expected pslverr", line_number, a));
      end
      "R": begin
        if ($sscanf(line, "%s %h %h %h", command, a, b, c) != 4) bad_line(file, line_number);
        apb(1'b0, a[11:0], '0, '0, rdata, slverr);
        check(slverr === 1'b0 && (rdata & c) == (b & c), $sformatf(
              "line %0d: read %03h got %08h err %0b, expected %08h mask %08h",
              line_number,
              a,
              rdata,
              slverr,
              b,
              c
              ));
      end
      "RE": begin
        if ($sscanf(line, "%s %h", command, a) != 2) bad_line(file, line_number);
        apb(1'b0, a[11:0], '0, '0, rdata, slverr);
        check(slverr === 1'b1, $sformatf("line %0d: read %03h expected pslverr", line_number, a));
      end
      "RD": begin
        if ($sscanf(line, "%s %h", command, a) != 2) bad_line(file, line_number);
        apb(1'b0, a[11:0], '0, '0, rdata, slverr);
        check(slverr === 1'b0, $sformatf("line %0d: read %03h got pslverr", line_number, a));
      end
      "WAIT": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        repeat (a) @(posedge clk);
        #(DRIVE_DELAY);
      end
      "IDLE": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        u_apb.idle_max = a;
      end
      "EVENT": begin
        if ($sscanf(line, "%s %d %d", command, a, b) != 3) bad_line(file, line_number);
        wait_event(a, b);
      end
      "PACKETS": begin
        if ($sscanf(line, "%s %d %d %d", command, a, b, c) != 4) bad_line(file, line_number);
        wait_packets(a, b, c);
      end
      "SYMBOLS": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        wait_symbols(a);
      end
      "READY": begin
        if ($sscanf(line, "%s %s", command, text) != 2) bad_line(file, line_number);
        set_ready(line);
      end
      "POLL": begin
        if ($sscanf(line, "%s %d %d", command, a, b) != 3) bad_line(file, line_number);
        for (int i = 0; i < a; i++) begin
          apb(1'b0, addr_of("STATUS"), '0, '0, rdata, slverr);
          check(slverr === 1'b0, "STATUS read got pslverr");
          repeat (b) @(posedge clk);
          #(DRIVE_DELAY);
        end
      end
      "PPS": begin
        if ($sscanf(line, "%s %d %d %d", command, a, b, c) != 4) bad_line(file, line_number);
        u_pps.start(a, b, c);
      end
      "GLITCH": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        u_pps.glitch(a, 2000);
        observe($sformatf("glitch %0d", cycle + a));
      end
      "RESET": begin
        if ($sscanf(line, "%s %d", command, a) != 2) bad_line(file, line_number);
        reset_block(a);
      end
      "MARK": observe({"mark ", line.substr(5, line.len() - 2)});
      "NOTE": observe({"note ", line.substr(5, line.len() - 2)});
      default: bad_line(file, line_number);
    endcase
  end
  $fclose(fd);
  if (commands == 0) fail($sformatf("empty script %s", file));
endtask

function automatic void bad_line(input string file, input int number);
  fail($sformatf("%s:%0d does not parse", file, number));
endfunction

// Waits on the stream and the taps

int unsigned events_used = 0;

task automatic wait_event(input int unsigned to_state, input longint unsigned timeout);
  longint unsigned deadline = cycle + timeout;
  forever begin
    while (events_used < events_seen.size()) begin
      events_used++;
      if (events_seen[events_used-1].to_state == to_state) begin
        observe($sformatf("mark event %0d seen", to_state));
        #(DRIVE_DELAY);
        return;
      end
    end
    if (cycle >= deadline) begin
      fail($sformatf("no event into state %0d within %0d clocks", to_state, timeout));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic wait_packets(input int unsigned kind, input longint unsigned count,
                            input longint unsigned timeout);
  longint unsigned target = packets_of_type(kind) + count;
  longint unsigned deadline = cycle + timeout;
  while (packets_of_type(kind) < target) begin
    if (cycle >= deadline) begin
      fail($sformatf("%0d packets of type %0d within %0d clocks, expected %0d",
                     packets_of_type(kind) + count - target, kind, timeout, count));
      return;
    end
    @(posedge clk);
  end
  #(DRIVE_DELAY);
endtask

task automatic wait_symbols(input longint unsigned count);
  longint unsigned target = symbols_seen + count;
  while (symbols_seen < target) @(posedge clk);
  #(DRIVE_DELAY);
endtask

task automatic set_ready(input string line);
  string command;
  string mode;
  int unsigned value;
  string pattern;
  void'($sscanf(line, "%s %s", command, mode));
  case (mode)
    "1": u_sink.ready_mode = u_sink.READY_ALWAYS;
    "0": u_sink.set_script("0");
    "random": begin
      void'($sscanf(line, "%s %s %d", command, mode, value));
      u_sink.set_random_ready(value);
    end
    "script": begin
      void'($sscanf(line, "%s %s %s", command, mode, pattern));
      u_sink.set_script(pattern);
    end
    default: fail($sformatf("ready mode %s", mode));
  endcase
  observe($sformatf("ready %s", mode));
endtask

// Tests

task automatic test_script_after_reset();
  start_after_reset();
  run_script(path("script.txt"));
endtask

// Reset values after the first reset, and again after a second reset that
// follows a rewrite of every writable register.
task automatic test_reg_reset();
  start_after_reset();
  run_script(path("script.txt"));
  run_script(path("dirty.txt"));
  reset_block(12);
  run_script(path("script.txt"));
endtask

task automatic test_reg_w1c();
  logic [31:0] expected;

  start_after_reset();
  reg_expect("FLAGS", '0);

  // one event of each kind that the bench can cause at will
  u_adc.pause(3);
  u_pps.start(3000, 20, 5);
  reg_write("PPS_PERIOD", 3000);
  reg_write("PPS_WINDOW", 30);
  reg_write("FE_CIC", 32'h0015_000F);
  u_apb.expect_slverr(1'b1, addr_of("COMMIT"), 32'h1);
  repeat (60) @(posedge clk);
  #(DRIVE_DELAY);
  expected = (1 << FLAG_VALID_GAP) | (1 << FLAG_COMMIT_REFUSED) | (1 << FLAG_PPS);
  reg_expect("FLAGS", expected);

  // the second edge is removed, so the flywheel ends that second
  u_pps.remove();
  repeat (3200) @(posedge clk);
  #(DRIVE_DELAY);
  expected |= 1 << FLAG_PPS_MISSING;
  reg_expect("FLAGS", expected);

  // only bytes with a strobe clear, and only where a one is written
  reg_write("FLAGS", 32'hFFFF_FFFF, 4'b1000);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h0000_0000, 4'b1111);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h1 << FLAG_VALID_GAP, 4'b0000);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h1 << FLAG_VALID_GAP, 4'b0010);
  expected &= ~(32'h1 << FLAG_VALID_GAP);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", (32'h1 << FLAG_PPS) | (32'h1 << FLAG_COMMIT_REFUSED), 4'b1101);
  expected &= ~(32'h1 << FLAG_PPS);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", FLAGS_DEFINED, 4'b0110);
  reg_expect("FLAGS", '0);

  // a refused commit sets the flag again, a legal one does not
  u_apb.expect_slverr(1'b1, addr_of("COMMIT"), 32'h1);
  reg_expect("FLAGS", 32'h1 << FLAG_COMMIT_REFUSED);
  reg_write("FE_CIC", reg_reset["FE_CIC"]);
  reg_write("FLAGS", FLAGS_DEFINED);
  reg_write("COMMIT", 32'h1);
  reg_expect("FLAGS", '0);

  // reads do not clear
  u_adc.pause(1);
  repeat (40) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FLAGS", 32'h1 << FLAG_VALID_GAP);
  reg_expect("FLAGS", 32'h1 << FLAG_VALID_GAP);
endtask

// A one-clock valid gap placed at clock offset x from the access clock of a
// FLAGS access. For a read, the flag shows when the gap's event lands before
// the access clock. For a clear, the flag survives when the event lands in
// or after the access clock. So for every x exactly one of the two holds,
// and an offset where neither holds is a clear that beat its own event.
localparam int RACE_LEAD = 24;
localparam int RACE_LAST = 6;

task automatic gap_probe(input int offset, input bit clear, output bit flag);
  logic [31:0] data;
  logic slverr;

  reg_write("FLAGS", FLAGS_DEFINED);
  @(posedge clk);
  #(DRIVE_DELAY);
  fork
    begin
      repeat (RACE_LEAD) @(posedge clk);
      #(DRIVE_DELAY);
      u_apb.transfer(clear, addr_of("FLAGS"), 32'h1 << FLAG_VALID_GAP, 4'b0010, data, slverr);
      check(slverr == 1'b0, "FLAGS access returned an error");
    end
    begin
      repeat (RACE_LEAD + 1 + offset) @(posedge clk);
      #(DRIVE_DELAY);
      u_adc.pause(1);
    end
  join
  repeat (64) @(posedge clk);
  #(DRIVE_DELAY);
  if (clear) reg_read("FLAGS", data);
  flag = data[FLAG_VALID_GAP];
endtask

task automatic test_reg_flag_clear_race();
  bit seen[int];
  bit kept[int];
  int changes_seen = 0;
  int changes_kept = 0;
  int boundary = 0;

  start_after_reset();
  for (int x = -RACE_LEAD + 1; x <= RACE_LAST; x++) begin
    gap_probe(x, 1'b0, seen[x]);
    gap_probe(x, 1'b1, kept[x]);
    observe($sformatf("race offset %0d read %0d clear %0d", x, seen[x], kept[x]));
  end
  for (int x = -RACE_LEAD + 1; x <= RACE_LAST; x++) begin
    check(seen[x] != kept[x], $sformatf(
          "offset %0d: read sees flag %0d, flag after clear %0d", x, seen[x], kept[x]));
    if (x > -RACE_LEAD + 1) begin
      if (seen[x] != seen[x-1]) changes_seen++;
      if (kept[x] != kept[x-1]) begin
        changes_kept++;
        boundary = x;
      end
    end
  end
  check(changes_seen == 1 && changes_kept == 1 && seen[-RACE_LEAD+1] && kept[RACE_LAST], $sformatf(
        "flag probes not monotonic over the sweep (%0d, %0d changes)", changes_seen, changes_kept));
  $display("valid gap reaches FLAGS %0d clocks after the gap clock", -boundary);
endtask
