// Front-end testbench: plays ADC samples and NCO writes from files
module tb_frontend;
  import mbt_pkg::*;

  localparam int unsigned EVENT_CFG = 0;
  localparam int unsigned EVENT_NCO = 1;
  localparam int unsigned EVENT_FLUSH = 2;
  localparam int unsigned EVENT_RESET = 3;
  localparam int unsigned ADC_LINE_W = 4 + CHANNELS * ADC_WORD_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic flush;
  frontend_cfg_t cfg;
  logic adc_valid;
  adc_word_t [CHANNELS-1:0] adc_data;
  nco_cmd_t nco_cmd;
  nco_status_t nco_status;
  logic [PHASE_W-1:0] nco_phase;
  lane_sample_t lane;
  sat_flags_t sat;

  mbt_frontend u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .cfg_i       (cfg),
      .adc_valid_i (adc_valid),
      .adc_data_i  (adc_data),
      .nco_cmd_i   (nco_cmd),
      .nco_status_o(nco_status),
      .nco_phase_o (nco_phase),
      .lane_o      (lane),
      .sat_o       (sat)
  );

  // Second sine unit on nco_phase_o, so the spur tests see the NCO itself
  logic probe_valid;
  logic probe_valid_out;
  logic signed [SINE_W-1:0] probe_cos;
  logic signed [SINE_W-1:0] probe_nsin;

  mbt_sincos u_probe_sincos (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(probe_valid),
      .phase_i(nco_phase[PHASE_W-1-:2+SINE_ADDR_W+13]),
      .valid_o(probe_valid_out),
      .cos_o  (probe_cos),
      .nsin_o (probe_nsin)
  );

  always #1 clk = ~clk;

  // Run state
  string out_dir;
  string test_name;
  int adc_file;
  int event_file;
  int expect_file;
  int lane_log;
  int phase_log;
  int status_log;
  int sat_log;
  int probe_log;
  bit dump_phase;
  bit dump_probe;
  bit running;
  bit dump_status;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned drain_cycles;
  int unsigned errors;
  int unsigned lanes_seen;
  int unsigned lanes_checked;
  int unsigned lanes_expected;
  int unsigned max_errors_shown;
  int unsigned timing_errors;
  longint unsigned reset_left;

  // Next event
  bit event_pending;
  longint unsigned event_cycle;
  int unsigned event_kind;
  logic [63:0] event_field[6];

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  task automatic read_event();
    int count;
    count = $fscanf(
        event_file,
        "%d %d %h %h %h %h %h %h\n",
        event_cycle,
        event_kind,
        event_field[0],
        event_field[1],
        event_field[2],
        event_field[3],
        event_field[4],
        event_field[5]
    );
    event_pending = (count == 8);
    if (count > 0 && count != 8) begin
      $display("ERROR: events.txt: malformed line after cycle %0d", cycle);
      errors++;
    end
  endtask

  task automatic set_cfg();
    cfg.cic_ratio  = event_field[0][CIC_RATIO_W-1:0];
    cfg.cic_shift  = event_field[1][CIC_SHIFT_W-1:0];
    cfg.cic_gain   = event_field[2][GAIN_W-1:0];
    cfg.phase_word = event_field[3][PHASE_WORD_W-1:0];
    cfg.limit_lo   = event_field[4];
    cfg.limit_hi   = event_field[5];
  endtask

  // Apply every event due this cycle
  task automatic apply_events();
    nco_cmd = '0;
    flush   = 1'b0;
    while (event_pending && event_cycle == cycle) begin
      case (event_kind)
        EVENT_CFG:   set_cfg();
        EVENT_NCO: begin
          nco_cmd.valid   = 1'b1;
          nco_cmd.mode    = nco_mode_e'(event_field[0][0]);
          nco_cmd.freq_en = event_field[1][0];
          nco_cmd.rate_en = event_field[2][0];
          nco_cmd.freq    = event_field[3];
          nco_cmd.rate    = event_field[4][RATE_W-1:0];
        end
        EVENT_FLUSH: flush = 1'b1;
        EVENT_RESET: begin
          rst_n = 1'b0;
          reset_left = event_field[0];
        end
        default: begin
          $display("ERROR: events.txt: unknown kind %0d at cycle %0d", event_kind, cycle);
          errors++;
        end
      endcase
      read_event();
    end
    if (event_pending && event_cycle < cycle) begin
      $display("ERROR: events.txt: cycle %0d out of order", event_cycle);
      errors++;
      event_pending = 1'b0;
    end
  endtask

  // Next ADC line, or idle input once the file ends
  bit adc_done;
  task automatic apply_adc();
    logic [ADC_LINE_W-1:0] line;
    int count;
    adc_valid = 1'b0;
    adc_data  = '0;
    if (adc_done) return;
    count = $fscanf(adc_file, "%h\n", line);
    if (count != 1) begin
      adc_done = 1'b1;
      return;
    end
    adc_valid = line[ADC_LINE_W-4];
    adc_data  = line[CHANNELS*ADC_WORD_W-1:0];
  endtask

  // Lane comparison against the model
  logic [LANE_W-1:0] next_lane;
  always @(posedge clk) begin
    if (rst_n && lane.valid) begin
      longint unsigned expect_cycle;
      logic [31:0] expect_lane;
      logic [31:0] expect_data;
      logic [LANE_W-1:0] seen_lane;
      logic [DATA_W-1:0] seen_data;
      int count;
      lanes_seen++;
      seen_lane = lane.lane;
      seen_data = lane.data;
      $fdisplay(lane_log, "%0d %0d %06h", cycle, seen_lane, seen_data);
      if (lane.lane !== next_lane) begin
        $display("ERROR: cycle %0d: lane %0d out of order, expected %0d", cycle, lane.lane,
                 next_lane);
        errors++;
      end
      next_lane <= lane.lane + 1'b1;
      if (expect_file != 0) begin
        count = $fscanf(expect_file, "%d %h %h\n", expect_cycle, expect_lane, expect_data);
        if (count == 3) begin
          lanes_checked++;
          if (expect_lane[LANE_W-1:0] !== lane.lane || expect_data[DATA_W-1:0] !== seen_data) begin
            if (errors < max_errors_shown)
              $display(
                  "ERROR: cycle %0d: lane sample %0d is lane %0d data %06h, expected lane %0d data %06h",
                  cycle,
                  lanes_checked - 1,
                  seen_lane,
                  seen_data,
                  expect_lane[LANE_W-1:0],
                  expect_data[DATA_W-1:0]
              );
            errors++;
          end else if (expect_cycle != cycle) begin
            if (timing_errors < max_errors_shown)
              $display(
                  "ERROR: lane sample %0d came in cycle %0d, expected in cycle %0d",
                  lanes_checked - 1,
                  cycle,
                  expect_cycle
              );
            timing_errors++;
          end
        end
      end
    end else if (!rst_n) begin
      next_lane <= '0;
    end
  end

  // Capture
  always @(posedge clk) begin
    if (rst_n && running) begin
      if (dump_phase) $fdisplay(phase_log, "%0d %012h", cycle, nco_phase);
      if (dump_status || nco_status.clamp_hit || nco_status.valid_gap)
        $fdisplay(
            status_log,
            "%0d %016h %08h %0d %0d",
            cycle,
            nco_status.freq,
            nco_status.rate,
            nco_status.clamp_hit,
            nco_status.valid_gap
        );
      if (sat != '0) $fdisplay(sat_log, "%0d %02h", cycle, sat);
      if (probe_valid_out) $fdisplay(probe_log, "%06h %06h", probe_cos, probe_nsin);
    end
  end

  assign probe_valid = rst_n && running && dump_probe;

  initial begin
    cfg = '0;
    nco_cmd = '0;
    flush = 1'b0;
    adc_valid = 1'b0;
    adc_data = '0;
    errors = 0;
    lanes_seen = 0;
    lanes_checked = 0;
    lanes_expected = 0;
    max_errors_shown = 20;
    timing_errors = 0;
    reset_left = 0;
    adc_done = 1'b0;
    cycle = 0;
    running = 1'b0;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd2_000_000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 64'd20_000;
    dump_phase = $test$plusargs("dump_phase");
    dump_status = $test$plusargs("dump_status");
    dump_probe = $test$plusargs("dump_probe");

    adc_file = $fopen(path("adc.hex"), "r");
    event_file = $fopen(path("events.txt"), "r");
    expect_file = $fopen(path("expect_lane.hex"), "r");
    lane_log = $fopen(path("lane_out.txt"), "w");
    phase_log = $fopen(path("phase_out.txt"), "w");
    status_log = $fopen(path("status_out.txt"), "w");
    sat_log = $fopen(path("sat_out.txt"), "w");
    probe_log = $fopen(path("probe_out.txt"), "w");
    if (adc_file == 0 || event_file == 0) $fatal(1, "missing adc.hex or events.txt in %s", out_dir);
    begin
      int count_file;
      count_file = $fopen(path("expect_count.txt"), "r");
      if (count_file != 0) begin
        void'($fscanf(count_file, "%d", lanes_expected));
        $fclose(count_file);
      end
    end
    read_event();

    // Configuration of clock 0 is in place before reset ends, so no clamp trips on zero limits
    while (event_pending && event_cycle == 0 && event_kind == EVENT_CFG) begin
      set_cfg();
      read_event();
    end

    // Reset, then play one line of each file per clock
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    running = 1'b1;
    while (!adc_done || event_pending) begin
      // Reset in traffic: held for the given number of clocks, released at a negedge
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end
      apply_events();
      apply_adc();
      @(negedge clk);
      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
    adc_valid = 1'b0;
    nco_cmd = '0;
    flush = 1'b0;
    while (lanes_checked < lanes_expected && drain_cycles > 0) begin
      @(negedge clk);
      cycle++;
      drain_cycles--;
    end
    repeat (64) begin
      @(negedge clk);
      cycle++;
    end

    $fclose(lane_log);
    $fclose(phase_log);
    $fclose(status_log);
    $fclose(sat_log);
    $fclose(probe_log);
    $display(
        "%s: %0d cycles, %0d lane samples, %0d checked of %0d expected, %0d data errors, %0d timing errors",
        test_name, cycle, lanes_seen, lanes_checked, lanes_expected, errors, timing_errors);
    errors += timing_errors;
    if (lanes_checked != lanes_expected) begin
      $display("ERROR: %0d lane samples checked, %0d expected", lanes_checked, lanes_expected);
      errors++;
    end
    if (errors == 0 && lanes_checked > 0) $display("TEST PASSED");
    else if (errors == 0) $display("no lane sample checked, see check.py for this test");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
