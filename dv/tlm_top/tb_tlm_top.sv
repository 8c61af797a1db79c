// Top-level testbench of mbt_tlm_top
module tb_tlm_top;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam time HALF_PERIOD = 833ps;
  localparam time DRIVE_DELAY = 100ps;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HALF_PERIOD) clk = ~clk;

  // Reset falls just after time zero, so the asynchronous resets see an edge
  initial #(10ps) rst_n = 1'b0;

  // Assertions start after the first clock edge, since a flop whose reset
  // starts low in the random start state holds its value until that edge.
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

  mbt_tlm_top u_dut (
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
    if (obs_fd != 0) $fdisplay(obs_fd, "%0d %s", cycle, text);
  endfunction

  function automatic string path(input string name);
    return {out_dir, "/", name};
  endfunction

  bit ready = 1'b0;
  bit claimed = 1'b0;

  // One process per test, so that each becomes its own function in the
  // simulator's C++
  `define MBT_TEST(NAME, BODY) \
    initial begin \
      wait (ready); \
      if (test_name == NAME) begin \
        claimed = 1'b1; \
        BODY; \
        finish_test(); \
      end \
    end

  `include "tlm_top_lib.svh"
  `include "tlm_top_monitor.svh"
  `include "tlm_top_tests_regs.svh"
  `include "tlm_top_tests_reset.svh"
  `include "tlm_top_tests_plan.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($urandom(seed));
    obs_fd = $fopen(path("observed.txt"), "w");
    if (obs_fd == 0) fail($sformatf("cannot write %s", path("observed.txt")));
    $display("test %s seed %0d", test_name, seed);
    u_sink.open_log(path("stream.txt"));
    open_taps();

    // The receiver's header layout and single sequence do not apply here;
    // the monitor checks the telemetry packets.
    u_sink.check_headers = 1'b0;
    u_sink.seq_w = 0;
    u_sink.record_beats_max = 1 << 12;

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
  `MBT_TEST("reg_unmapped", test_script_after_reset())
  `MBT_TEST("reg_commit", test_script_after_reset())
  `MBT_TEST("reg_w1c", test_reg_w1c())
  `MBT_TEST("reg_flag_clear_race", test_reg_flag_clear_race())
  `MBT_TEST("commit_limits_load", test_script_after_reset())
  `MBT_TEST("reset_first_access", test_reset_first_access())
  `MBT_TEST("reset_mid_traffic", test_reset_mid_traffic())
  `MBT_TEST("reset_pps_high", test_reset_pps_high())
  `MBT_TEST("lock_bpsk", test_plan())
  `MBT_TEST("lock_qpsk", test_plan())
  `MBT_TEST("lock_r38_qpsk", test_plan())
  `MBT_TEST("fade_close", test_plan())
  `MBT_TEST("fade_hold", test_plan())
  `MBT_TEST("enable_clear", test_plan())
  `MBT_TEST("restart_commit", test_plan())
  `MBT_TEST("restart_commit_settled", test_plan())
  `MBT_TEST("backpressure", test_plan())
  `MBT_TEST("sweep_steps", test_plan())
  `MBT_TEST("sweep_between", test_plan())
  `MBT_TEST("sweep_centre", test_plan())
  `MBT_TEST("status_events", test_plan())
  `MBT_TEST("symbol_drops", test_plan())
  `MBT_TEST("lock_load_handover", test_plan())
  `MBT_TEST("status_settled", test_plan())
  `MBT_TEST("reenable_qpsk", test_plan())
  `MBT_TEST("reenable_offset_1", test_plan())
  `MBT_TEST("reenable_offset_2", test_plan())
  `MBT_TEST("fll_bias_bpsk", test_plan())

endmodule
