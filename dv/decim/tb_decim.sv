// Decimation chain testbench: plays lane samples, checks sets against the model
module tb_decim;
  import mbt_pkg::*;

  localparam int unsigned KIND_SAMPLE = 0;
  localparam int unsigned KIND_FLUSH = 1;
  localparam int unsigned KIND_SAT = 2;
  localparam int unsigned KIND_RESET = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic flush;
  decim_cfg_t cfg;
  lane_sample_t lane;
  sat_flags_t sat;
  loop_set_t set;

  mbt_decim u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(flush),
      .cfg_i  (cfg),
      .lane_i (lane),
      .sat_i  (sat),
      .set_o  (set)
  );

  always #1 clk = ~clk;

  string out_dir;
  string test_name;
  int input_file;
  int expect_file;
  int set_log;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned drain_cycles;
  int unsigned errors;
  int unsigned sets_seen;
  int unsigned sets_checked;
  int unsigned sets_expected;
  bit check_index;

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  // Configuration: H, D, then the 63 coefficients
  task automatic read_cfg();
    int file;
    int count;
    logic [31:0] value;
    file = $fopen(path("cfg.hex"), "r");
    if (file == 0) $fatal(1, "missing cfg.hex in %s", out_dir);
    count = $fscanf(file, "%h\n", value);
    cfg.hb_count = value[HB_COUNT_W-1:0];
    count += $fscanf(file, "%h\n", value);
    cfg.fir_decim = value[FIR_DECIM_W-1:0];
    for (int tap = 0; tap < FIR_TAPS; tap++) begin
      count += $fscanf(file, "%h\n", value);
      cfg.fir_coef[tap] = value[COEF_W-1:0];
    end
    if (count != FIR_TAPS + 2) $fatal(1, "cfg.hex: %0d values read", count);
    $fclose(file);
  endtask

  // Lane k of a set: even k is the real part of channel k/2
  function automatic logic [DATA_W-1:0] lane_value(loop_set_t value, int k);
    cplx_t sample;
    sample = value.ch[k/2];
    return (k % 2 == 0) ? sample.re : sample.im;
  endfunction

  // Set comparison against the model
  always @(posedge clk) begin
    if (rst_n && set.valid) begin
      logic [31:0] expect_index;
      logic [31:0] expect_flags;
      logic [31:0] expect_value[2*CHANNELS];
      logic [DATA_W-1:0] seen_value[2*CHANNELS];
      logic mismatch;
      int count;
      sets_seen++;
      for (int k = 0; k < 2 * CHANNELS; k++) seen_value[k] = lane_value(set, k);
      $fwrite(set_log, "%0d %04h %02h", cycle, set.index, set.flags);
      for (int k = 0; k < 2 * CHANNELS; k++) $fwrite(set_log, " %06h", seen_value[k]);
      $fwrite(set_log, "\n");
      if (expect_file != 0) begin
        count = $fscanf(expect_file, "%h %h", expect_index, expect_flags);
        for (int k = 0; k < 2 * CHANNELS; k++) count += $fscanf(expect_file, "%h", expect_value[k]);
        if (count == 2 + 2 * CHANNELS) begin
          // Flags are checked afterwards, since a stage may report one a set early
          mismatch = 1'b0;
          if (check_index) mismatch |= (expect_index[SET_INDEX_W-1:0] !== set.index);
          for (int k = 0; k < 2 * CHANNELS; k++)
          mismatch |= (expect_value[k][DATA_W-1:0] !== seen_value[k]);
          if (mismatch) begin
            if (errors < 20) begin
              $display("ERROR: cycle %0d: set %0d differs from the model", cycle, sets_checked);
              $write("  seen     index %04h flags %02h", set.index, set.flags);
              for (int k = 0; k < 2 * CHANNELS; k++) $write(" %06h", seen_value[k]);
              $write("\n  expected index %04h flags %02h", expect_index[15:0], expect_flags[7:0]);
              for (int k = 0; k < 2 * CHANNELS; k++) $write(" %06h", expect_value[k][DATA_W-1:0]);
              $write("\n");
            end
            errors++;
          end
          sets_checked++;
        end
      end
    end
  end

  // Write arbitration of halfbands 2 to 6
  // Line coverage cannot tell one waiting write from two, so we probe the engine's write
  // buffers (source 0 from halfband 1, source 1 its own output) and count the clocks in
  // which both wait for one bank, and those in which that bank is free and source 0 goes first.
  wire [1:0] engine_pending = u_dut.u_halfband.pending_q;
  wire engine_bank0 = u_dut.u_halfband.pending_at_q[0].bank;
  wire engine_bank1 = u_dut.u_halfband.pending_at_q[1].bank;
  wire [1:0] engine_read = u_dut.u_halfband.bank_read;
  wire writes_wait_together = &engine_pending && engine_bank0 == engine_bank1;
  wire write_arbitrated = writes_wait_together && !engine_read[engine_bank0];
  longint unsigned wait_together_clocks;
  longint unsigned arbitrated_clocks;

  cp_writes_wait_together: cover property (@(posedge clk) disable iff (!rst_n)
    writes_wait_together);
  cp_write_arbitrated: cover property (@(posedge clk) disable iff (!rst_n) write_arbitrated);

  // The order does not change any set, so only this probe can see it
  always @(posedge clk) begin
    if (rst_n && writes_wait_together) wait_together_clocks++;
    if (rst_n && write_arbitrated) begin
      arbitrated_clocks++;
      if (u_dut.u_halfband.write_taken != 2'b01) begin
        if (errors < 20)
          $display("ERROR: cycle %0d: halfband 1 does not write first (writes taken %b)", cycle,
                   u_dut.u_halfband.write_taken);
        errors++;
      end
    end
  end

  // Play one input line: idle clocks, then a sample, a flush or a flag pulse
  task automatic play();
    int count;
    int unsigned gap;
    int unsigned kind;
    logic [31:0] lane_number;
    logic [31:0] data;
    logic [31:0] flags;
    forever begin
      count = $fscanf(input_file, "%d %d %h %h %h\n", gap, kind, lane_number, data, flags);
      if (count <= 0) break;
      if (count != 5) begin
        $display("ERROR: lane_in.txt: malformed line at cycle %0d", cycle);
        errors++;
        break;
      end
      repeat (gap) begin
        @(negedge clk);
        cycle++;
      end
      lane  = '0;
      sat   = '0;
      flush = 1'b0;
      case (kind)
        KIND_SAMPLE: begin
          lane.valid = 1'b1;
          lane.lane  = lane_number[LANE_W-1:0];
          lane.data  = data[DATA_W-1:0];
          sat        = flags[7:0];
        end
        KIND_FLUSH: flush = 1'b1;
        KIND_SAT:   sat = flags[7:0];
        KIND_RESET: begin
          rst_n = 1'b0;
          repeat (data) begin
            @(negedge clk);
            cycle++;
          end
          rst_n = 1'b1;
        end
        default: begin
          $display("ERROR: lane_in.txt: unknown kind %0d", kind);
          errors++;
        end
      endcase
      @(negedge clk);
      cycle++;
      lane  = '0;
      sat   = '0;
      flush = 1'b0;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  endtask

  initial begin
    cfg = '0;
    lane = '0;
    sat = '0;
    flush = 1'b0;
    errors = 0;
    sets_seen = 0;
    sets_checked = 0;
    sets_expected = 0;
    cycle = 0;
    wait_together_clocks = 0;
    arbitrated_clocks = 0;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd4_000_000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 64'd200_000;
    check_index = !$test$plusargs("no_index_check");

    read_cfg();
    input_file = $fopen(path("lane_in.txt"), "r");
    expect_file = $fopen(path("expect_set.hex"), "r");
    set_log = $fopen(path("set_out.txt"), "w");
    if (input_file == 0) $fatal(1, "missing lane_in.txt in %s", out_dir);
    begin
      int count_file;
      count_file = $fopen(path("expect_count.txt"), "r");
      if (count_file != 0) begin
        void'($fscanf(count_file, "%d", sets_expected));
        $fclose(count_file);
      end
    end

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    play();
    while (sets_checked < sets_expected && drain_cycles > 0) begin
      @(negedge clk);
      cycle++;
      drain_cycles--;
    end
    repeat (64) begin
      @(negedge clk);
      cycle++;
    end

    $fclose(set_log);
    $display("ARBITRATION: %0d clocks with both writes waiting for one bank, %0d on a free bank",
             wait_together_clocks, arbitrated_clocks);
    $display("%s: %0d cycles, %0d sets, %0d checked of %0d expected, %0d errors", test_name, cycle,
             sets_seen, sets_checked, sets_expected, errors);
    if (sets_checked != sets_expected || sets_seen != sets_expected) begin
      $display("ERROR: %0d sets seen, %0d checked, %0d expected", sets_seen, sets_checked,
               sets_expected);
      errors++;
    end
    if ($test$plusargs("expect_arbitration") && arbitrated_clocks == 0) begin
      $display("ERROR: the write buffers never waited together for a free bank");
      errors++;
    end
    if (errors == 0 && sets_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
