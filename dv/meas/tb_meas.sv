// Measurement unit testbench: sets from a file, results logged for the model
module tb_meas;
  import mbt_pkg::*;

  localparam int unsigned RESULT_LATENCY = 49;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  meas_cfg_t cfg;
  logic restart;
  loop_set_t set_in;
  logic signed [LOG2_W-1:0] set_gain;
  meas_result_t result;

  mbt_meas u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .restart_i (restart),
      .set_i     (set_in),
      .set_gain_i(set_gain),
      .result_o  (result)
  );

  always #1 clk = ~clk;

  string out_dir;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned results = 0;
  int result_log;
  int set_log;
  longint unsigned set_cycles[$];

  // Monitor
  always @(posedge clk) begin
    if (rst_n && result.valid) begin
      results++;
      $fdisplay(result_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, result.active,
                result.last_index, int'($signed(result.power_db)), int'($signed(result.rel_db[1])),
                int'($signed(result.rel_db[2])), int'($signed(result.rel_db[3])), int'($signed
                (result.rel_phase[1])), int'($signed(result.rel_phase[2])), int'($signed
                (result.rel_phase[3])), result.flags, result.sat);
      if ($isunknown(result)) begin
        errors++;
        $display("ERROR: result has unknown bits (cycle %0d)", cycle);
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    int file;
    int gap;
    int restart_mode;
    int active;
    int dump;
    int gain;
    int flags;
    int index;
    int lanes[8];
    int sets;

    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out");
    file = $fopen({out_dir, "/sets.txt"}, "r");
    if (file == 0) $fatal(1, "missing sets.txt");
    result_log = $fopen({out_dir, "/results.txt"}, "w");
    set_log = $fopen({out_dir, "/set_cycles.txt"}, "w");

    cfg = '0;
    restart = 1'b0;
    set_in = '0;
    set_gain = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fork
      begin
        repeat (20_000_000) @(negedge clk);
        $fatal(1, "watchdog");
      end
    join_none

    sets = 0;
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
        gap,
        restart_mode,
        active,
        dump,
        gain,
        flags,
        index,
        lanes[0],
        lanes[1],
        lanes[2],
        lanes[3],
        lanes[4],
        lanes[5],
        lanes[6],
        lanes[7]
    ) == 15) begin
      // restart in the gap, 10 clocks after the previous set, or with the set
      for (int k = 1; k < gap; k++) begin
        @(negedge clk);
        restart <= (restart_mode == 2) && (k == 9);
      end
      @(negedge clk);
      restart <= (restart_mode == 1);
      cfg.active <= 4'(active);
      cfg.dump_length <= DUMP_W'(dump);
      set_gain <= 16'(gain);
      set_in.valid <= 1'b1;
      set_in.index <= SET_INDEX_W'(index);
      set_in.flags <= sat_flags_t'(flags);
      for (int c = 0; c < CHANNELS; c++) begin
        set_in.ch[c].re <= data_t'(lanes[2*c]);
        set_in.ch[c].im <= data_t'(lanes[2*c+1]);
      end
      $fdisplay(set_log, "%0d", cycle);
      sets++;
      @(negedge clk);
      set_in.valid <= 1'b0;
      restart <= 1'b0;
      set_in.ch <= '0;
    end
    $fclose(file);
    repeat (200) @(negedge clk);
    $fclose(result_log);
    $fclose(set_log);
    $display("tb_meas: %0d sets, %0d results", sets, results);
    if (errors == 0 && results > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d results", errors, results);
    $finish;
  end

endmodule
