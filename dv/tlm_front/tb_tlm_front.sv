// Telemetry front-end testbench: IF tones through the front end and the chain
module tb_tlm_front;
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  localparam int unsigned CFG_WORDS = 8;
  localparam freq_t LIMIT = freq_t'((64'sd1 <<< 62) - (64'sd1 <<< 40));

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tlm_front_cfg_t cfg;
  logic flush;
  logic adc_valid;
  adc_word_t [CHANNELS-1:0] adc_data;
  nco_cmd_t nco_cmd;
  nco_status_t nco_status;
  logic [PHASE_W-1:0] nco_phase;
  lane_sample_t lane;
  tlm_chain_flags_t front_sat;
  tlm_chain_sample_t sample;

  mbt_tlm_frontend u_frontend (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .flush_i     (flush),
      .adc_valid_i (adc_valid),
      .adc_data_i  (adc_data),
      .nco_cmd_i   (nco_cmd),
      .nco_status_o(nco_status),
      .nco_phase_o (nco_phase),
      .lane_o      (lane),
      .sat_o       (front_sat)
  );

  mbt_tlm_decim u_decim (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .flush_i (flush),
      .lane_i  (lane),
      .sat_i   (front_sat),
      .sample_o(sample)
  );

  mbt_adc_player #(
      .CHANNELS(CHANNELS),
      .WORD_W  (ADC_WORD_W)
  ) u_adc (
      .clk_i      (clk),
      .adc_valid_o(adc_valid),
      .adc_data_o (adc_data)
  );

  always #1 clk = ~clk;

  string out_dir;
  string test_name;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint first_sample_cycle = -1;
  longint nco_write_cycle = -1;
  int unsigned errors;
  int unsigned samples_seen;
  int unsigned lanes_seen;
  int sample_log;
  logic [31:0] cfg_words[CFG_WORDS];

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  // Channel, R, shift, gain, H, NCO frequency (upper and lower word), cycles
  task automatic read_cfg();
    int file;
    int count;
    file = $fopen(path("cfg.hex"), "r");
    if (file == 0) $fatal(1, "missing cfg.hex in %s", out_dir);
    count = 0;
    for (int i = 0; i < CFG_WORDS; i++) count += $fscanf(file, "%h\n", cfg_words[i]);
    if (count != CFG_WORDS) $fatal(1, "cfg.hex: %0d values read", count);
    $fclose(file);
    cfg            = '0;
    cfg.channel    = cfg_words[0][CHANNEL_W-1:0];
    cfg.cic_ratio  = cfg_words[1][CIC_RATIO_W-1:0];
    cfg.cic_shift  = cfg_words[2][CIC_SHIFT_W-1:0];
    cfg.cic_gain   = cfg_words[3][GAIN_W-1:0];
    cfg.hb_count   = cfg_words[4][HB_COUNT_W-1:0];
    cfg.phase_word = '0;
    cfg.limit_lo   = -LIMIT;
    cfg.limit_hi   = LIMIT;
    max_cycles     = longint'(cfg_words[7]);
  endtask

  // Clock count and the events the checker needs: the clock of the first ADC
  // sample, of the NCO write and of every chain output
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && adc_valid && first_sample_cycle < 0) first_sample_cycle = longint'(cycle);
    if (rst_n && nco_cmd.valid) nco_write_cycle = longint'(cycle);
    if (rst_n && lane.valid) lanes_seen++;
    if (rst_n && nco_status.clamp_hit) begin
      $display("ERROR: cycle %0d: the NCO clamp acted", cycle);
      errors++;
    end
    if (rst_n && sample.valid) begin
      samples_seen++;
      $fwrite(sample_log, "%0d %02h %06h %06h\n", cycle, sample.flags, sample.data.re,
              sample.data.im);
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    samples_seen = 0;
    lanes_seen = 0;
    cfg = '0;
    flush = 1'b0;
    nco_cmd = '0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out");
    read_cfg();
    sample_log = $fopen(path("samples.txt"), "w");
    u_adc.load(path("adc.hex"));
    u_adc.plain();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // NCO frequency, rate zero
    nco_cmd.valid   <= 1'b1;
    nco_cmd.mode    <= NCO_LOAD;
    nco_cmd.freq_en <= 1'b1;
    nco_cmd.rate_en <= 1'b1;
    nco_cmd.freq    <= freq_t'({cfg_words[5], cfg_words[6]});
    nco_cmd.rate    <= '0;
    @(posedge clk);
    nco_cmd <= '0;
    repeat (4) @(posedge clk);

    // Restart with the settings, then the tones
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (3) @(posedge clk);
    u_adc.start(1'b1);

    while (cycle < max_cycles) @(posedge clk);
    u_adc.stop();
    repeat (4) @(posedge clk);

    errors += u_adc.errors;
    if (samples_seen == 0) begin
      $display("ERROR: no chain output in %0d clocks", max_cycles);
      errors++;
    end
    begin
      int file;
      file = $fopen(path("events.txt"), "w");
      $fwrite(file, "first_sample %0d\nnco_write %0d\nsamples %0d\nlanes %0d\n",
              first_sample_cycle, nco_write_cycle, samples_seen, lanes_seen);
      $fclose(file);
    end
    $fclose(sample_log);
    $display("%s: %0d chain samples, %0d lane samples", test_name, samples_seen, lanes_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", errors);
    $finish;
  end

endmodule
