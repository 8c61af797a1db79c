// Top-level testbench of mbt_top
module tb_top;
  import mbt_pkg::*;

  localparam time HALF_PERIOD = 833ps;
  localparam time DRIVE_DELAY = 100ps;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HALF_PERIOD) clk = ~clk;

  // Reset falls just after time zero, so the asynchronous resets see an edge.
  // A flop whose reset input starts low in the random start state still sees
  // no edge and is cleared only at the first clock.
  initial #(10ps) rst_n = 1'b0;

  // Assertions start after the first clock edge. A flop whose asynchronous
  // reset starts low in the random start state sees no reset edge, so it
  // holds its random value until that edge, where a real reset acts on the
  // level at once.
  initial begin
    $assertoff;
    @(posedge clk);
    #(DRIVE_DELAY);
    $asserton;
  end

  // Ports
  logic                     adc_valid;
  adc_word_t [CHANNELS-1:0] adc_data;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic      [        11:0] paddr;
  logic      [        31:0] pwdata;
  logic      [         3:0] pstrb;
  logic      [         2:0] pprot;
  logic                     pready;
  logic      [        31:0] prdata;
  logic                     pslverr;
  logic                     tvalid;
  logic                     tready;
  logic      [        63:0] tdata;
  logic                     tlast;
  logic                     pps;

  mbt_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_data_i     (adc_data),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .pps_i          (pps)
  );

  mbt_adc_player #(
      .CHANNELS(CHANNELS),
      .WORD_W  (ADC_WORD_W)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(adc_valid),
      .adc_data_o (adc_data)
  );

  mbt_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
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

  // Run settings
  string test_name = "";
  string out_dir = ".";
  int unsigned seed = 1;
  longint unsigned watchdog = 2_000_000;

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int obs_fd = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle >= watchdog) $fatal(1, "FATAL: watchdog after %0d clocks in %s", cycle, test_name);
  end

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic void observe(input string text);
    if (obs_fd != 0) begin
      $fdisplay(obs_fd, "%0d %s", cycle, text);
      $fflush(obs_fd);
    end
  endfunction

  function automatic string path(input string name);
    return {out_dir, "/", name};
  endfunction

  `include "top_lib.svh"
  `include "top_tests_regs.svh"
  `include "top_tests_reset.svh"
  `include "top_tests_main.svh"
  `include "top_tests_records.svh"
  `include "top_tests_seq.svh"
  `include "top_cover.svh"

  bit ready = 1'b0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($urandom(seed));
    obs_fd = $fopen(path("observed.txt"), "w");
    if (obs_fd == 0) fail($sformatf("cannot write %s", path("observed.txt")));
    $display("test %s seed %0d", test_name, seed);
    u_sink.open_log(path("records.txt"));

    u_apb.expected_waits = 1;
    load_registers(path("regs.txt"));

    if (!(test_name inside {
        "reg_reset", "reg_readback", "reg_strobe", "reg_slverr", "reg_commit", "reg_w1c",
        "reg_flag_clear_race", "pps_flag", "reset_alone", "reset_mid_traffic",
        "reset_first_access", "stream_records", "main_lock_centre", "main_lock_sweep",
        "main_enable_abort", "rec_backpressure", "rec_pps_time", "rec_reset_flight",
        "rec_lock_meas", "rec_crosspolar", "seq_enable_states", "seq_commit_pll", "seq_holdover",
        "seq_verify_timeout", "reset_first_commit", "reset_first_enable", "seq_reacquire",
        "seq_reacq_search", "seq_enable_holdover", "seq_enable_reacquire", "seq_drift_beyond",
        "seq_low_search", "seq_third_order", "seq_ramp_limit", "agc_headroom",
        "seq_commit_update", "seq_commit_restart_update", "seq_commit_dump"
        })) begin
      fail($sformatf("unknown test '%s'", test_name));
      finish_test();
    end
    ready = 1'b1;
  end

  // One process per test. Each becomes its own function in the simulator's
  // C++, which keeps the build from compiling every test in one function.

  initial begin
    wait (ready);
    if (test_name == "reg_reset") begin
      test_reg_reset();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_readback") begin
      test_script_after_reset();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_strobe") begin
      test_script_after_reset();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_slverr") begin
      test_script_after_reset();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_commit") begin
      test_script_after_reset();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_w1c") begin
      test_reg_w1c();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reg_flag_clear_race") begin
      test_reg_flag_clear_race();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "pps_flag") begin
      test_pps_flag();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reset_alone") begin
      test_reset_alone();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reset_mid_traffic") begin
      test_reset_mid_traffic();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reset_first_access") begin
      test_reset_first_access();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "stream_records") begin
      test_stream_records();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "main_lock_centre") begin
      test_main_lock();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "main_lock_sweep") begin
      test_main_lock();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "main_enable_abort") begin
      test_main_enable_abort();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "rec_backpressure") begin
      test_rec_backpressure();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "rec_pps_time") begin
      test_rec_pps_time();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "rec_reset_flight") begin
      test_rec_reset_flight();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "rec_lock_meas") begin
      test_rec_lock_meas();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "rec_crosspolar") begin
      test_rec_lock_meas();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_enable_states") begin
      test_seq_enable_states();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_commit_pll") begin
      test_seq_commit_pll();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_holdover") begin
      test_seq_holdover();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_verify_timeout") begin
      test_seq_verify_timeout();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reset_first_commit") begin
      test_reset_first_commit();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "reset_first_enable") begin
      test_reset_first_enable();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_reacquire") begin
      test_seq_reacquire();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_reacq_search") begin
      test_seq_reacq_search();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_enable_holdover") begin
      test_seq_enable_holdover();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_enable_reacquire") begin
      test_seq_enable_reacquire();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_drift_beyond") begin
      test_seq_drift_beyond();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_low_search") begin
      test_seq_low_search();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_third_order") begin
      test_seq_third_order();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_ramp_limit") begin
      test_seq_ramp_limit();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "agc_headroom") begin
      test_agc_headroom();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_commit_update") begin
      test_seq_commit_update();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_commit_restart_update") begin
      test_seq_commit_restart_update();
      finish_test();
    end
  end

  initial begin
    wait (ready);
    if (test_name == "seq_commit_dump") begin
      test_seq_commit_dump();
      finish_test();
    end
  end

endmodule
