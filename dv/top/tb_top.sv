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

  bit ready = 1'b0;
  bit claimed = 1'b0;

  // One process per test, so that each becomes its own function in the
  // simulator's C++ and the build does not compile every test in one function
  `define MBT_TEST(NAME, BODY) \
    initial begin \
      wait (ready); \
      if (test_name == NAME) begin \
        claimed = 1'b1; \
        BODY; \
        finish_test(); \
      end \
    end

  `include "top_lib.svh"
  `include "top_tests_regs.svh"
  `include "top_tests_reset.svh"
  `include "top_tests_main.svh"
  `include "top_tests_records.svh"
  `include "top_tests_seq.svh"
  `include "top_tests_ctrl.svh"
  `include "top_tests_commit.svh"
  `include "top_tests_track.svh"
  `include "top_tests_agc.svh"
  `include "top_tests_flags.svh"
  `include "top_tests_reacq.svh"
  `include "top_cover.svh"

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
    u_adc.open_log(path("adc_passes.txt"));
    u_adc.scramble(seed);

    u_apb.expected_waits = 1;
    load_registers(path("regs.txt"));

    ready = 1'b1;
  end

  // A name that no test process claims by the first clock is refused
  initial begin
    wait (ready);
    @(posedge clk);
    if (!claimed) begin
      fail($sformatf("unknown test '%s'", test_name));
      finish_test();
    end
  end

  `MBT_TEST("reg_reset", test_reg_reset())
  `MBT_TEST("reg_readback", test_script_after_reset())
  `MBT_TEST("reg_strobe", test_script_after_reset())
  `MBT_TEST("reg_slverr", test_script_after_reset())
  `MBT_TEST("reg_commit", test_script_after_reset())
  `MBT_TEST("commit_cic_shift", test_script_after_reset())
  `MBT_TEST("commit_lock_dwell", test_script_after_reset())
  `MBT_TEST("commit_loop_rate", test_script_after_reset())
  `MBT_TEST("commit_output_rate", test_script_after_reset())
  `MBT_TEST("commit_holdover_rate", test_script_after_reset())
  `MBT_TEST("commit_dwell_rate", test_script_after_reset())
  `MBT_TEST("reg_w1c", test_reg_w1c())
  `MBT_TEST("reg_flag_clear_race", test_reg_flag_clear_race())
  `MBT_TEST("pps_flag", test_pps_flag())
  `MBT_TEST("reset_alone", test_reset_alone())
  `MBT_TEST("reset_mid_traffic", test_reset_mid_traffic())
  `MBT_TEST("reset_first_access", test_reset_first_access())
  `MBT_TEST("stream_records", test_stream_records())
  `MBT_TEST("main_lock_centre", test_main_lock())
  `MBT_TEST("main_lock_sweep", test_main_lock())
  `MBT_TEST("main_enable_abort", test_main_enable_abort())
  `MBT_TEST("main_line_test", test_main_lock())
  `MBT_TEST("rec_backpressure", test_rec_backpressure())
  `MBT_TEST("rec_pps_time", test_rec_pps_time())
  `MBT_TEST("rec_reset_flight", test_rec_reset_flight())
  `MBT_TEST("rec_lock_meas", test_rec_lock_meas())
  `MBT_TEST("rec_crosspolar", test_rec_lock_meas())
  `MBT_TEST("seq_enable_states", test_seq_enable_states())
  `MBT_TEST("seq_commit_pll", test_seq_commit_pll())
  `MBT_TEST("seq_holdover", test_seq_holdover())
  `MBT_TEST("seq_verify_timeout", test_seq_verify_timeout())
  `MBT_TEST("reset_first_commit", test_reset_first_commit())
  `MBT_TEST("reset_first_enable", test_reset_first_enable())
  `MBT_TEST("seq_reacquire", test_seq_reacquire())
  `MBT_TEST("seq_reacq_search", test_seq_reacq_search())
  `MBT_TEST("seq_enable_holdover", test_seq_enable_holdover())
  `MBT_TEST("seq_enable_reacquire", test_seq_enable_reacquire())
  `MBT_TEST("seq_drift_beyond", test_seq_drift_beyond())
  `MBT_TEST("seq_low_search", test_seq_low_search())
  `MBT_TEST("seq_third_order", test_seq_third_order())
  `MBT_TEST("seq_ramp_limit", test_seq_ramp_limit())
  `MBT_TEST("seq_commit_update", test_seq_commit_update())
  `MBT_TEST("seq_commit_restart_update", test_seq_commit_restart_update())
  `MBT_TEST("seq_commit_dump", test_seq_commit_dump())

endmodule
