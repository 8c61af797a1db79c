// Output unit testbench: random triggers, PPS source and a checking stream sink
module tb_output;
  import mbt_pkg::*;

  localparam time HALF_PERIOD = 833ps;
  localparam int unsigned SECOND = 20_000;
  localparam int unsigned WINDOW = 50;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic pps;
  logic [TICKS_W-1:0] period;
  logic [TICKS_W-1:0] window;
  logic rearm;
  logic seconds_load;
  logic [SECONDS_W-1:0] seconds;
  logic [2:0] enable;
  logic set_valid;
  logic [SET_INDEX_W-1:0] set_index;
  meas_result_t meas;
  seq_state_e seq_state;
  acq_status_t acq_status;
  logic status_req;
  nco_status_t nco_status;
  agc_status_t agc_status;
  track_status_t track_status;
  cn0_db_t cn0;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tlast;
  timestamp_t time_now;
  logic pps_accept;
  logic pps_reject;
  logic pps_missing;
  logic record_drop;
  logic [7:0] fifo_level;

  mbt_output u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pps_i          (pps),
      .period_i       (period),
      .window_i       (window),
      .rearm_i        (rearm),
      .seconds_load_i (seconds_load),
      .seconds_i      (seconds),
      .enable_i       (enable),
      .set_valid_i    (set_valid),
      .set_index_i    (set_index),
      .meas_i         (meas),
      .seq_state_i    (seq_state),
      .acq_status_i   (acq_status),
      .status_req_i   (status_req),
      .nco_status_i   (nco_status),
      .agc_status_i   (agc_status),
      .track_status_i (track_status),
      .cn0_i          (cn0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .time_o         (time_now),
      .pps_accept_o   (pps_accept),
      .pps_reject_o   (pps_reject),
      .pps_missing_o  (pps_missing),
      .record_drop_o  (record_drop),
      .fifo_level_o   (fifo_level)
  );

  mbt_stream_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(tvalid),
      .tready_o(tready),
      .tdata_i (tdata),
      .tlast_i (tlast)
  );

  mbt_pps_source u_pps (
      .clk_i(clk),
      .pps_o(pps)
  );

  always #(HALF_PERIOD) clk = ~clk;

  string out_dir;
  string test_name;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int input_log;
  int output_log;
  logic pps_q = 1'b0;
  logic rst_q = 1'b0;
  logic tready_q = 1'bx;
  logic [2:0] enable_q = '0;
  logic [TICKS_W-1:0] period_q = '0;
  logic [TICKS_W-1:0] window_q = '0;
  int unsigned records_triggered = 0;

  function automatic int s16(input logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int s32(input logic [31:0] value);
    return int'($signed(value));
  endfunction

  function automatic longint s64(input logic [63:0] value);
    return longint'($signed(value));
  endfunction

  // Input and output log, sampled at the rising edge as the unit sees them
  always @(posedge clk) begin
    if (rst_n !== rst_q) $fdisplay(input_log, "%0d reset %0d", cycle, rst_n);
    if (rst_n) begin
      if (!rst_q || enable !== enable_q || period !== period_q || window !== window_q)
        $fdisplay(input_log, "%0d config %0d %0d %0d", cycle, enable, period, window);
      if (pps && !pps_q) $fdisplay(input_log, "%0d edge", cycle);
      if (rearm) $fdisplay(input_log, "%0d rearm", cycle);
      if (seconds_load) $fdisplay(input_log, "%0d load %0d", cycle, seconds);
      if (set_valid) $fdisplay(input_log, "%0d set %0d", cycle, set_index);
      $fdisplay(input_log, "%0d state %0d", cycle, seq_state);
      if (acq_status.event_kind != ACQ_EV_NONE)
        $fdisplay(
            input_log,
            "%0d acq %0d %0d %0d %0d %0d %0d",
            cycle,
            acq_status.event_kind,
            acq_status.sweep_count,
            acq_status.peak_bin,
            s16(
                acq_status.frac_bin
            ),
            acq_status.peak_log2,
            s64(
                acq_status.freq
            )
        );
      if (meas.valid)
        $fdisplay(
            input_log,
            "%0d meas %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            meas.active,
            meas.last_index,
            s16(
                meas.power_db
            ),
            s16(
                meas.rel_db[1]
            ),
            s16(
                meas.rel_db[2]
            ),
            s16(
                meas.rel_db[3]
            ),
            s16(
                meas.rel_phase[1]
            ),
            s16(
                meas.rel_phase[2]
            ),
            s16(
                meas.rel_phase[3]
            ),
            meas.flags,
            meas.sat
        );
      if (status_req)
        $fdisplay(
            input_log,
            "%0d status %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            s64(
                nco_status.freq
            ),
            s32(
                nco_status.rate
            ),
            s16(
                agc_status.gain_log2
            ),
            s16(
                cn0
            ),
            s16(
                track_status.lock_metric
            ),
            s16(
                track_status.phase_error
            ),
            agc_status.frozen,
            track_status.pll_locked,
            track_status.handover_done,
            track_status.fll_converged
        );
      if (pps_accept || pps_reject || pps_missing || record_drop)
        $fdisplay(
            output_log,
            "%0d pulses %0d %0d %0d %0d",
            cycle,
            pps_accept,
            pps_reject,
            pps_missing,
            record_drop
        );
      if (tready !== tready_q) $fdisplay(output_log, "%0d ready %0d", cycle, tready);
      if (cycle % 1000 == 0 || pps_accept || pps_missing)
        $fdisplay(
            output_log,
            "%0d time %0d %0d %0d",
            cycle,
            time_now.seconds,
            time_now.ticks,
            time_now.free_running
        );
    end else if (tvalid !== 1'b0) begin
      errors++;
      $display("ERROR: tvalid high in reset (cycle %0d)", cycle);
    end
    pps_q <= rst_n ? pps : 1'b0;
    rst_q <= rst_n;
    tready_q <= rst_n ? tready : 1'bx;
    enable_q <= enable;
    period_q <= period;
    window_q <= window;
    cycle <= cycle + 1;
  end

  // Trigger drivers, all at the falling edge
  int unsigned set_count = 0;
  logic [SET_INDEX_W-1:0] next_index = '0;
  seq_state_e states[7] = '{
      SEQ_IDLE,
      SEQ_SEARCH,
      SEQ_VERIFY,
      SEQ_FLL,
      SEQ_PLL,
      SEQ_HOLDOVER,
      SEQ_REACQUIRE
  };

  task automatic clear_pulses();
    set_valid = 1'b0;
    meas.valid = 1'b0;
    acq_status.event_kind = ACQ_EV_NONE;
    status_req = 1'b0;
    rearm = 1'b0;
    seconds_load = 1'b0;
  endtask

  task automatic randomize_fields();
    meas.active = 4'($urandom);
    meas.active[0] = 1'b1;
    meas.power_db = db_t'($urandom);
    foreach (meas.rel_db[k]) begin
      meas.rel_db[k] = db_t'($urandom);
      meas.rel_phase[k] = angle_t'($urandom);
    end
    meas.flags = sat_flags_t'($urandom);
    meas.sat = 1'($urandom);
    acq_status.sweep_count = 16'($urandom);
    acq_status.peak_bin = BIN_W'($urandom);
    acq_status.frac_bin = 16'($urandom);
    acq_status.peak_log2 = 16'($urandom);
    acq_status.freq = {$urandom, $urandom};
    nco_status.freq = {$urandom, $urandom};
    nco_status.rate = $urandom;
    agc_status.gain_log2 = 16'($urandom);
    agc_status.frozen = 1'($urandom);
    track_status = track_status_t'({$urandom, $urandom});
    cn0 = cn0_db_t'($urandom);
  endtask

  // One clock of random traffic; rate is the chance of a trigger in per mille
  task automatic traffic_clock(input int unsigned rate, input bit sets_on);
    @(negedge clk);
    clear_pulses();
    randomize_fields();
    if (sets_on && set_count == 0) begin
      set_valid = 1'b1;
      set_index = next_index;
      next_index++;
      set_count = 64 + $urandom_range(40, 0);
    end else if (set_count != 0) set_count--;
    if ($urandom_range(999, 0) < rate) begin
      case ($urandom_range(
          5, 0
      ))
        0: seq_state = states[$urandom_range(6, 0)];
        1: acq_status.event_kind = acq_event_e'($urandom_range(7, 1));
        2, 3:
        if (!set_valid) begin
          // a result more than three sets late carries its trigger time
          meas.valid = 1'b1;
          meas.last_index = next_index - SET_INDEX_W'($urandom_range(6, 1));
        end
        default: status_req = 1'b1;
      endcase
      if ($urandom_range(29, 0) == 0) begin
        seq_state = states[$urandom_range(6, 0)];
        acq_status.event_kind = acq_event_e'($urandom_range(7, 1));
        status_req = 1'b1;
      end
    end
  endtask

  task automatic traffic(input int unsigned clocks, input int unsigned rate);
    repeat (clocks) traffic_clock(rate, 1'b1);
    @(negedge clk);
    clear_pulses();
  endtask

  task automatic drain();
    u_sink.ready_mode = u_sink.READY_ALWAYS;
    repeat (4000) begin
      @(negedge clk);
      clear_pulses();
    end
    if (fifo_level != 0 || tvalid) begin
      errors++;
      $display("ERROR: stream not empty after draining");
    end
  endtask

  task automatic do_reset(input int unsigned clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    u_sink.beat_in_record = 0;
    u_sink.seq_seen = 1'b0;
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_records_exact();
    u_pps.start(SECOND, 20, 700);
    traffic(200_000, 6);
    drain();
  endtask

  task automatic test_backpressure();
    string pattern;
    pattern = "";
    for (int k = 1; k <= 48; k++) begin
      repeat (k) pattern = {pattern, "0"};
      pattern = {pattern, "1"};
      if (k % 3 == 0) pattern = {pattern, "11"};
    end
    pattern = {
      pattern,
      "0000000000000000000000000000000000000000000000000000000000000000000000000000000000000000000000000000"
    };
    u_sink.set_script(pattern);
    u_pps.start(SECOND, 20, 700);
    traffic(60_000, 20);
    u_sink.set_random_ready(300);
    traffic(60_000, 20);
    u_sink.set_random_ready(950);
    traffic(40_000, 60);
    drain();
  endtask

  task automatic test_fifo_full();
    u_sink.set_script("0");
    u_pps.start(SECOND, 20, 700);
    traffic(30_000, 40);
    u_sink.set_random_ready(100);
    traffic(30_000, 40);
    u_sink.set_script("0");
    traffic(10_000, 40);
    drain();
    traffic(20_000, 20);
    drain();
  endtask

  task automatic test_pps_missing();
    u_pps.start(SECOND, 20, 700);
    traffic(3 * SECOND, 10);
    u_pps.remove();
    traffic(5 * SECOND + SECOND / 2, 10);
    u_pps.start(SECOND, 20, SECOND / 3);
    traffic(4 * SECOND, 10);
    drain();
  endtask

  task automatic test_pps_glitch();
    u_pps.start(SECOND, 20, 700);
    traffic(2 * SECOND + 3000, 10);
    u_pps.glitch(10, 1900);
    traffic(SECOND / 2, 10);
    u_pps.glitch(SECOND - 1000 - 10 - WINDOW - 30, 1900);
    traffic(2 * SECOND, 10);
    drain();
  endtask

  task automatic test_pps_late();
    u_pps.start(SECOND, 20, 700);
    traffic(2 * SECOND + 500, 10);
    u_pps.late_edge();
    traffic(2 * SECOND, 10);
    window = 0;
    traffic(SECOND, 10);
    u_pps.late_edge();
    traffic(3 * SECOND, 10);
    drain();
  endtask

  task automatic test_rearm();
    u_pps.start(SECOND, 20, 700);
    traffic(2 * SECOND + 100, 10);
    @(negedge clk);
    seconds = 32'd1_000_000;
    seconds_load = 1'b1;
    @(negedge clk);
    seconds_load = 1'b0;
    traffic(SECOND, 10);
    period = SECOND + 600;
    rearm  = 1'b1;
    @(negedge clk);
    rearm = 1'b0;
    u_pps.remove();
    traffic(SECOND / 4, 10);
    u_pps.start(SECOND + 600, 20, 1);
    traffic(4 * SECOND, 10);
    drain();
  endtask

  // Ready runs of random length, from short flicker to stalls longer than a record
  task automatic random_ready_script(input int unsigned clocks);
    int unsigned length;
    bit level;
    u_sink.ready_script.delete();
    level = 1'b0;
    while (u_sink.ready_script.size() < clocks) begin
      case ($urandom_range(3, 0))
        0: length = $urandom_range(3, 1);
        1: length = $urandom_range(12, 1);
        2: length = $urandom_range(60, 4);
        default: length = $urandom_range(300, 20);
      endcase
      repeat (length) u_sink.ready_script.push_back(level);
      level = !level;
    end
    u_sink.script_position = 0;
    u_sink.ready_mode = u_sink.READY_SCRIPT;
  endtask

  task automatic mark(input string name);
    $fdisplay(output_log, "%0d mark %s", cycle, name);
  endtask

  // Records queued behind a stalled sink, then drained with TREADY held high
  task automatic test_stream_rate();
    u_pps.start(SECOND, 20, 700);
    repeat (3) begin
      u_sink.set_script("0");
      traffic(100, 0);
      for (int k = 0; k < 22; k++) begin
        @(negedge clk);
        clear_pulses();
        randomize_fields();
        case (k % 3)
          0: status_req = 1'b1;
          1: acq_status.event_kind = acq_event_e'($urandom_range(7, 1));
          default: begin
            seq_state_e previous = seq_state;
            while (seq_state == previous) seq_state = states[$urandom_range(6, 0)];
          end
        endcase
        traffic(40, 0);
      end
      traffic(200, 0);
      mark("drain");
      u_sink.ready_mode = u_sink.READY_ALWAYS;
      traffic(400, 0);
      mark("end");
    end

    // Single records into an empty FIFO and an idle builder, for the latency
    u_sink.ready_mode = u_sink.READY_ALWAYS;
    mark("single");
    for (int k = 0; k < 24; k++) begin
      traffic(300, 0);
      @(negedge clk);
      clear_pulses();
      randomize_fields();
      case (k % 4)
        0: status_req = 1'b1;
        1: acq_status.event_kind = acq_event_e'($urandom_range(7, 1));
        2: begin
          meas.valid = 1'b1;
          meas.last_index = next_index - 1;
        end
        default: begin
          seq_state_e previous = seq_state;
          while (seq_state == previous) seq_state = states[$urandom_range(6, 0)];
        end
      endcase
    end
    traffic(300, 0);
    mark("end");

    // Triggers while the sink takes every beat
    mark("live");
    traffic(20_000, 20);
    mark("end");
    drain();
  endtask

  // Triggers at least 60 clocks apart, so that the queue never overflows
  task automatic spaced_traffic(input int unsigned clocks, input int unsigned rate);
    seq_state_e previous;
    for (int unsigned k = 0; k < clocks; k++) begin
      previous = seq_state;
      traffic_clock(rate, 1'b1);
      if (meas.valid || status_req || acq_status.event_kind != ACQ_EV_NONE || seq_state != previous)
        for (int unsigned hold = 0; hold < 60; hold++) begin
          traffic_clock(0, 1'b1);
          k++;
        end
    end
    @(negedge clk);
    clear_pulses();
  endtask

  task automatic test_random_ready();
    u_pps.start(SECOND, 20, 700);
    random_ready_script(200_000);
    spaced_traffic(200_000, 30);
    drain();
  endtask

  // Directed triggers for the drop tests, one clock each
  localparam bit [3:0] TRANSITION = 4'b0001;
  localparam bit [3:0] EVENT = 4'b0010;
  localparam bit [3:0] MEASUREMENT = 4'b0100;
  localparam bit [3:0] STATUS = 4'b1000;
  localparam bit [3:0] EVERY = 4'b1111;

  task automatic quiet(input int unsigned clocks);
    repeat (clocks) begin
      @(negedge clk);
      clear_pulses();
    end
  endtask

  task automatic fire(input bit [3:0] sources);
    seq_state_e previous;
    @(negedge clk);
    clear_pulses();
    randomize_fields();
    if (sources[0]) begin
      previous = seq_state;
      while (seq_state == previous) seq_state = states[$urandom_range(6, 0)];
    end
    if (sources[1]) acq_status.event_kind = acq_event_e'($urandom_range(7, 1));
    if (sources[2]) begin
      meas.valid = 1'b1;
      meas.last_index = SET_INDEX_W'($urandom);
    end
    status_req = sources[3];
  endtask

  // Sink held off after one record, which the transmitter takes, so that later records are
  // written one beat a clock with no read competing for the RAM
  task automatic stall();
    quiet(400);
    u_sink.set_script("0");
    quiet(20);
    fire(TRANSITION);
    quiet(100);
  endtask

  task automatic resume();
    quiet(100);
    u_sink.ready_mode = u_sink.READY_ALWAYS;
    quiet(600);
  endtask

  // Behind the first record of stall(), 42 records of three beats leave two free beats
  task automatic fill(input int unsigned records);
    repeat (records) begin
      fire(TRANSITION);
      quiet(19);
    end
  endtask

  // Exactly this many enabled triggers, four a clock
  task automatic flood(input int unsigned triggers);
    int unsigned left = triggers;
    while (left >= 4) begin
      fire(EVERY);
      left -= 4;
    end
    if (left != 0) fire(4'((1 << left) - 1));
    quiet(1);
  endtask

  task automatic test_drop_same_clock();
    bit [3:0] second[8] = '{
        EVERY,
        EVENT | STATUS,
        TRANSITION,
        MEASUREMENT,
        TRANSITION | EVENT | MEASUREMENT,
        STATUS,
        MEASUREMENT | STATUS,
        TRANSITION | EVENT
    };
    u_pps.start(SECOND, 20, 700);
    quiet(400);

    // sink ready, so the head is admitted in the clock the second clock's triggers reach the queue
    foreach (second[k]) begin
      fire(EVERY);
      fire(second[k]);
      quiet(300);
    end
    repeat (3) begin
      fire(EVERY);
      fire(EVERY);
      fire(EVERY);
      quiet(300);
      fire(EVERY);
      quiet(1);
      fire(EVERY);
      quiet(300);
    end

    // full FIFO, so the head is refused in that clock instead
    stall();
    fill(42);
    foreach (second[k]) begin
      fire(EVERY);
      fire(second[k]);
      quiet(60);
    end
    for (int k = 0; k < 4; k++) begin
      fire(4'(1 << k));
      quiet(40);
    end
    fire(EVERY);
    fire(EVERY);
    fire(EVERY);
    quiet(60);

    // status records off: their triggers are not counted
    enable = 3'b011;
    quiet(5);
    fire(EVERY);
    fire(EVERY);
    quiet(60);
    enable = 3'b111;
    quiet(5);

    resume();
    fire(EVERY);
    fire(EVERY);
    quiet(300);
    drain();
  endtask

  task automatic test_drop_saturate();
    int unsigned counts[4] = '{65534, 65535, 65536, 80001};
    u_pps.start(SECOND, 20, 700);
    foreach (counts[k]) begin
      stall();
      fill(42);
      flood(counts[k]);
      resume();
      fire(EVERY);
      fire(EVERY);
      quiet(300);
    end
    stall();
    fill(42);
    flood(5);
    resume();
    fire(STATUS);
    quiet(300);
    drain();
  endtask

  // Random bursts into a stalled sink: records are admitted one after the other while later
  // triggers are dropped at the queue, and later still refused by the filling FIFO
  task automatic test_drop_back_to_back();
    int unsigned rate;
    u_pps.start(SECOND, 20, 700);
    repeat (6) begin
      rate = $urandom_range(900, 150);
      stall();
      repeat (6) begin
        repeat ($urandom_range(60, 10)) begin
          if ($urandom_range(999, 0) < rate) fire(4'($urandom_range(15, 1)));
          else quiet(1);
        end
        quiet($urandom_range(40, 0));
      end
      resume();
      fire(STATUS);
      quiet(300);
    end
    drain();
  endtask

  task automatic test_reset_traffic();
    u_pps.start(SECOND, 20, 700);
    u_sink.set_random_ready(200);
    traffic(30_000, 60);
    do_reset(7);
    // triggers in the first clock after reset
    clear_pulses();
    status_req = 1'b1;
    meas.valid = 1'b1;
    meas.last_index = next_index;
    seq_state = SEQ_PLL;
    acq_status.event_kind = ACQ_EV_VERIFIED;
    @(negedge clk);
    clear_pulses();
    if (tvalid) begin
      errors++;
      $display("ERROR: tvalid high in the first clock after reset");
    end
    traffic(20_000, 40);
    do_reset(1);
    traffic(20_000, 40);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "missing +test");
    input_log  = $fopen({out_dir, "/inputs.txt"}, "w");
    output_log = $fopen({out_dir, "/outputs.txt"}, "w");
    u_sink.open_log({out_dir, "/beats.txt"});
    u_sink.expect_mode = u_sink.EXPECT_ANY;
    u_sink.seq_lsb = 40;
    u_sink.seq_w = 16;
    u_sink.record_beats_max = 6;

    period = TICKS_W'(SECOND);
    window = TICKS_W'(WINDOW);
    seconds = '0;
    enable = 3'b111;
    set_index = '0;
    meas = '0;
    acq_status = '0;
    nco_status = '0;
    agc_status = '0;
    track_status = '0;
    cn0 = '0;
    seq_state = SEQ_IDLE;
    clear_pulses();
    // The reset must fall after time 0 so that the asynchronous reset is seen before the first edge
    #100ps rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        repeat (3_000_000) @(negedge clk);
        $fatal(1, "watchdog");
      end
    join_none

    case (test_name)
      "records_exact": test_records_exact();
      "backpressure": test_backpressure();
      "fifo_full": test_fifo_full();
      "pps_missing": test_pps_missing();
      "pps_glitch": test_pps_glitch();
      "pps_late": test_pps_late();
      "rearm": test_rearm();
      "reset_traffic": test_reset_traffic();
      "stream_rate": test_stream_rate();
      "random_ready_1", "random_ready_2", "random_ready_3": test_random_ready();
      "drop_same_clock": test_drop_same_clock();
      "drop_saturate": test_drop_saturate();
      "drop_back_to_back_1", "drop_back_to_back_2": test_drop_back_to_back();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    u_sink.final_check();
    $fclose(input_log);
    $fclose(output_log);
    $fclose(u_sink.log_fd);
    $display("tb_output: %0d records, %0d beats, %0d stall cycles, %0d sink errors",
             u_sink.records, u_sink.beats, u_sink.stall_cycles, u_sink.errors);
    if (errors == 0 && u_sink.errors == 0 && u_sink.records > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors + u_sink.errors);
    $finish;
  end

endmodule
