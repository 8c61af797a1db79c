// Symbol-synchronization bench: AGC, matched filter, band-edge detector and
// timing loop chained as in the demodulator, fed from files that stim.py
// writes. Every output is logged and check.py compares it with the model.
module tb_tlm_sync;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam int unsigned SETTINGS = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Settings
  string       out_dir;
  string       test_name;
  longint      settings[SETTINGS];
  int unsigned spacing;
  int unsigned samples;
  longint      max_cycles;

  tlm_agc_cfg_t      agc_cfg;
  tlm_filter_cfg_t   filter_cfg;
  tlm_timing_cfg_t   timing_cfg;
  logic              run;
  logic              hold;
  logic              clear;
  tlm_chain_sample_t chain;

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  // Units
  tlm_sample_t                     agc_out;
  tlm_sample_t                     mf_out;
  tlm_be_error_t                   be_error;
  tlm_interp_t                     interp;
  logic signed [LOG2_W-1:0]        gain;
  logic                            agc_limit;
  logic                            agc_sat;
  logic                            mf_sat;
  logic                            timing_flag;
  logic                            timing_sat;
  logic signed [31:0]              rate_offset;
  logic                            slip;

  mbt_tlm_agc u_agc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (agc_cfg),
      .run_i   (run),
      .hold_i  (hold),
      .clear_i (clear),
      .sample_i(chain),
      .mf_i    (mf_out),
      .sample_o(agc_out),
      .gain_o  (gain),
      .limit_o (agc_limit),
      .sat_o   (agc_sat)
  );

  mbt_tlm_mf u_mf (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .coef_i  (filter_cfg.mf_coef),
      .clear_i (clear),
      .sample_i(agc_out),
      .sample_o(mf_out),
      .sat_o   (mf_sat)
  );

  mbt_tlm_band_edge u_band_edge (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (filter_cfg),
      .clear_i (clear),
      .sample_i(agc_out),
      .error_o (be_error)
  );

  mbt_tlm_timing u_timing (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (timing_cfg),
      .run_i        (run),
      .hold_i       (hold),
      .clear_i      (clear),
      .sample_i     (mf_out),
      .interp_o     (interp),
      .flag_o       (timing_flag),
      .sat_o        (timing_sat),
      .rate_offset_o(rate_offset),
      .slip_o       (slip)
  );

  // Gardner detector on its own, driven from a file in gardner_exact
  logic               gardner_clear;
  tlm_interp_t        gardner_in;
  logic               gardner_valid;
  logic signed [23:0] gardner_error;
  int                 gardner_log = 0;

  mbt_tlm_gardner u_gardner (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (gardner_clear),
      .interp_i(gardner_in),
      .valid_o (gardner_valid),
      .error_o (gardner_error)
  );

  always @(posedge clk) begin
    if (rst_n && gardner_valid && gardner_log != 0) $fdisplay(gardner_log, "%0d", int'(gardner_error));
  end

  // Lines "kind re im": kind 1 on-time, 0 mid-symbol, 2 a clear. Interpolants
  // are 8 clocks apart, closer than the timing unit sends them.
  task automatic run_gardner();
    int file;
    int kind;
    int re;
    int im;

    file = $fopen(path("gardner_in.txt"), "r");
    if (file == 0) $fatal(1, "no gardner_in.txt");
    gardner_log = $fopen(path("gardner_out.txt"), "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    while ($fscanf(file, "%d %d %d", kind, re, im) == 3) begin
      if (kind == 2) begin
        gardner_clear <= 1'b1;
      end else begin
        gardner_in.valid   <= 1'b1;
        gardner_in.on_time <= kind == 1;
        gardner_in.data.re <= 16'(re);
        gardner_in.data.im <= 16'(im);
      end
      @(posedge clk);
      gardner_clear    <= 1'b0;
      gardner_in.valid <= 1'b0;
      repeat (7) @(posedge clk);
    end
    $fclose(file);
    repeat (20) @(posedge clk);
    $fclose(gardner_log);
    gardner_log = 0;
  endtask

  // Logs
  // The components are printed as 32-bit integers, because the simulator
  // printed a 16-bit signed member with the bit above it.
  tlm_data_t          agc_re;
  tlm_data_t          agc_im;
  tlm_data_t          mf_re;
  tlm_data_t          mf_im;
  tlm_data_t          interp_re;
  tlm_data_t          interp_im;
  logic signed [23:0] be_value;

  assign agc_re    = agc_out.data.re;
  assign agc_im    = agc_out.data.im;
  assign mf_re     = mf_out.data.re;
  assign mf_im     = mf_out.data.im;
  assign interp_re = interp.data.re;
  assign interp_im = interp.data.im;
  assign be_value  = be_error.error;

  int     agc_log;
  int     mf_log;
  int     be_log;
  int     interp_log;
  longint cycle = 0;
  int     slips = 0;
  int     timing_sats = 0;
  int     agc_limits = 0;

  // Latencies, from the last input of each kind
  longint chain_cycle = 0;
  longint mf_cycle = 0;
  longint agc_cycles[$];
  int     be_count = 0;
  int     agc_base = 0;
  longint agc_latency = -1;
  longint mf_latency = -1;
  longint be_latency = -1;
  longint timing_latency = -1;
  longint gain_latency = -1;
  logic signed [LOG2_W-1:0] gain_before = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (chain.valid) chain_cycle <= cycle;
      if (agc_out.valid) begin
        agc_latency = cycle - chain_cycle;
        agc_cycles.push_back(cycle);
      end
      if (mf_out.valid) begin
        mf_latency = cycle - agc_cycles[agc_cycles.size()-1];
        mf_cycle <= cycle;
      end
      if (interp.valid) timing_latency = cycle - mf_cycle;
      if (clear) begin
        agc_base = agc_cycles.size();
        be_count = 0;
      end
      if (be_error.valid) begin
        be_latency = cycle - agc_cycles[agc_base + (4 << filter_cfg.be_block_log2) * (be_count + 1)
            - 1];
        be_count++;
      end
      if (gain != gain_before && !clear) gain_latency = cycle - mf_cycle;
      gain_before <= gain;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (agc_out.valid) begin
        $fdisplay(agc_log, "%0d %0d %0d %0d", int'(agc_re), int'(agc_im), agc_sat,
                  int'(gain));
      end
      if (mf_out.valid) begin
        $fdisplay(mf_log, "%0d %0d %0d", int'(mf_re), int'(mf_im), mf_sat);
      end
      if (be_error.valid) begin
        $fdisplay(be_log, "%0d", int'(be_value));
      end
      if (interp.valid) begin
        $fdisplay(interp_log, "%0d %0d %0d %0d %0d", interp.on_time, int'(interp_re),
                  int'(interp_im),
                  int'(rate_offset), int'(gain));
      end
      if (slip) slips <= slips + 1;
      if (timing_sat) timing_sats <= timing_sats + 1;
      if (agc_limit) agc_limits <= agc_limits + 1;
      if (cycle > max_cycles) begin
        $error("watchdog: %0d cycles", cycle);
        $finish;
      end
    end
  end

  // Chain stimulus
  task automatic run_chain();
    int     file;
    int     count;
    longint value;
    longint re;
    longint im;
    longint clear_after[$];

    file = $fopen(path("settings.txt"), "r");
    if (file == 0) $fatal(1, "no settings.txt");
    for (int i = 0; i < SETTINGS; i++) begin
      count = $fscanf(file, "%d", settings[i]);
      if (count != 1) $fatal(1, "settings.txt: field %0d missing", i);
    end
    $fclose(file);

    spacing = int'(settings[0]);
    samples = int'(settings[1]);
    run     = settings[2][0];
    hold    = settings[3][0];
    agc_cfg.gain_init  = 16'(settings[4]);
    agc_cfg.gain_max   = 16'(settings[5]);
    agc_cfg.target     = 16'(settings[6]);
    agc_cfg.block_log2 = 4'(settings[7]);
    agc_cfg.loop_shift = 4'(settings[8]);
    filter_cfg.be_block_log2 = 4'(settings[9]);
    timing_cfg.step       = 32'(settings[10]);
    timing_cfg.step_recip = 24'(settings[11]);
    timing_cfg.kp         = 32'(settings[12]);
    timing_cfg.ki         = 32'(settings[13]);
    timing_cfg.int_limit  = 24'(settings[14]);
    timing_cfg.int_flag   = 24'(settings[15]);
    timing_cfg.prop_limit = 24'(settings[16]);

    file = $fopen(path("coefs.txt"), "r");
    if (file == 0) $fatal(1, "no coefs.txt");
    for (int k = 0; k < MF_UNIQUE; k++) begin
      count = $fscanf(file, "%d", value);
      if (count != 1) $fatal(1, "coefs.txt: matched-filter tap %0d missing", k);
      filter_cfg.mf_coef[k] = 18'(value);
    end
    for (int k = 0; k < BE_TAPS; k++) begin
      count = $fscanf(file, "%d %d", re, im);
      if (count != 2) $fatal(1, "coefs.txt: band-edge tap %0d missing", k);
      filter_cfg.be_re[k] = 18'(re);
      filter_cfg.be_im[k] = 18'(im);
    end
    $fclose(file);

    agc_log    = $fopen(path("agc_out.txt"), "w");
    mf_log     = $fopen(path("mf_out.txt"), "w");
    be_log     = $fopen(path("be_out.txt"), "w");
    interp_log = $fopen(path("interp_out.txt"), "w");

    chain = '0;
    clear = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    // Without the clear the units start from their reset state
    if (!$test$plusargs("no_clear")) begin
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
    end
    repeat (3) @(posedge clk);

    // Clears between samples, each after the sample named in clears.txt
    file = $fopen(path("clears.txt"), "r");
    if (file != 0) begin
      while ($fscanf(file, "%d", value) == 1) clear_after.push_back(value);
      $fclose(file);
    end

    file = $fopen(path("input.txt"), "r");
    if (file == 0) $fatal(1, "no input.txt");
    for (int n = 0; n < samples; n++) begin
      count = $fscanf(file, "%d %d", re, im);
      if (count != 2) $fatal(1, "input.txt: sample %0d missing", n);
      chain.valid   <= 1'b1;
      chain.data.re <= 24'(re);
      chain.data.im <= 24'(im);
      @(posedge clk);
      chain.valid <= 1'b0;
      if (clear_after.size() != 0 && clear_after[0] == n) begin
        void'(clear_after.pop_front());
        repeat (spacing / 2 - 1) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        repeat (spacing - spacing / 2 - 1) @(posedge clk);
      end else begin
        repeat (spacing - 1) @(posedge clk);
      end
    end
    $fclose(file);
    repeat (400) @(posedge clk);

    file = $fopen(path("summary.txt"), "w");
    $fdisplay(file, "slips %0d", slips);
    $fdisplay(file, "timing_sats %0d", timing_sats);
    $fdisplay(file, "agc_limits %0d", agc_limits);
    $fdisplay(file, "gain %0d", int'(gain));
    $fdisplay(file, "rate_offset %0d", $signed(rate_offset));
    $fdisplay(file, "flag %0d", timing_flag);
    $fdisplay(file, "agc_latency %0d", agc_latency);
    $fdisplay(file, "mf_latency %0d", mf_latency);
    $fdisplay(file, "be_latency %0d", be_latency);
    $fdisplay(file, "timing_latency %0d", timing_latency);
    $fdisplay(file, "gain_latency %0d", gain_latency);
    $fclose(file);
    $fclose(agc_log);
    $fclose(mf_log);
    $fclose(be_log);
    $fclose(interp_log);
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd50_000_000;

    gardner_clear = 1'b0;
    gardner_in    = '0;
    if (test_name == "gardner_exact") begin
      agc_cfg    = '0;
      filter_cfg = '0;
      timing_cfg = '0;
      run        = 1'b0;
      hold       = 1'b1;
      clear      = 1'b0;
      chain      = '0;
      run_gardner();
    end else begin
      run_chain();
    end
    $display("TEST PASSED (%s, checked by check.py)", test_name);
    $finish;
  end

endmodule
