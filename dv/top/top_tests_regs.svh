// Register tests

localparam int unsigned FLAG_VALID_GAP = 8;
localparam int unsigned FLAG_COMMIT_REFUSED = 10;
localparam int unsigned FLAG_PPS = 12;
localparam logic [31:0] FLAGS_DEFINED = 32'h0000_1FFF;

task automatic test_script_after_reset();
  start_after_reset();
  run_script(path("script.txt"));
endtask

// Reset values, read twice: after the first reset and after a second one
// that follows a full rewrite of the configuration.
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

  // one event of each reachable kind
  u_adc.pause(3);
  u_pps.start(1_000_000, 20, 5);
  reg_write("FE_CIC", 32'h0012_0008);
  u_apb.expect_slverr(1'b1, addr_of("COMMIT"), 32'h1);
  repeat (60) @(posedge clk);
  u_pps.remove();
  #(DRIVE_DELAY);
  expected = (1 << FLAG_VALID_GAP) | (1 << FLAG_COMMIT_REFUSED) | (1 << FLAG_PPS);
  reg_expect("FLAGS", expected);

  // only bytes with a strobe clear, and only where a one is written
  reg_write("FLAGS", 32'hFFFF_FFFF, 4'b1101);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h0000_0000, 4'b1111);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h1 << FLAG_VALID_GAP, 4'b0000);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", 32'h1 << FLAG_VALID_GAP, 4'b0010);
  expected &= ~(32'h1 << FLAG_VALID_GAP);
  reg_expect("FLAGS", expected);
  reg_write("FLAGS", (32'h1 << FLAG_PPS) | (32'h1 << FLAG_COMMIT_REFUSED), 4'b0010);
  reg_expect("FLAGS", '0);

  // a refused commit sets the flag again, a legal one does not
  u_apb.expect_slverr(1'b1, addr_of("COMMIT"), 32'h1);
  reg_expect("FLAGS", 32'h1 << FLAG_COMMIT_REFUSED);
  reg_write("FE_CIC", reg_reset["FE_CIC"]);
  reg_write("FLAGS", FLAGS_DEFINED);
  reg_write("COMMIT", 32'h1);
  reg_expect("FLAGS", '0);

  // read-only view of FLAGS is not disturbed by reads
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

// FLAGS.PPS follows the rising edges of pps_i, including a late edge and
// jittered ones, and stays clear once the source is removed.
task automatic test_pps_flag();
  localparam int unsigned PPS_PERIOD = 3000;
  localparam int unsigned PPS_LATENCY = 16;
  logic [31:0] data;
  int unsigned edges_before;
  longint unsigned edge_cycle;

  start_after_reset();
  u_pps.jitter = 5;
  u_pps.start(PPS_PERIOD, 40, 500);
  for (int i = 0; i < 6; i++) begin
    if (i == 3) u_pps.late_edge();
    edges_before = u_pps.edges.size();
    reg_write("FLAGS", 32'h1 << FLAG_PPS);
    reg_expect("FLAGS", 32'h0, 32'h1 << FLAG_PPS);
    while (u_pps.edges.size() == edges_before) @(posedge clk);
    edge_cycle = cycle;
    repeat (PPS_LATENCY) @(posedge clk);
    #(DRIVE_DELAY);
    reg_read("FLAGS", data);
    check(data[FLAG_PPS], $sformatf("no FLAGS.PPS %0d clocks after edge %0d", cycle - edge_cycle, i
          ));
  end

  u_pps.remove();
  repeat (PPS_PERIOD) @(posedge clk);
  #(DRIVE_DELAY);
  reg_write("FLAGS", 32'h1 << FLAG_PPS);
  repeat (2 * PPS_PERIOD) @(posedge clk);
  #(DRIVE_DELAY);
  reg_expect("FLAGS", 32'h0, 32'h1 << FLAG_PPS);
endtask
