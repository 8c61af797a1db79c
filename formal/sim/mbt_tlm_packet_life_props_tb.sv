// Random stimulus for the packet life harness
module mbt_tlm_packet_life_props_tb;

  localparam int unsigned EPISODES = 300;
  localparam int unsigned EPISODE_CLOCKS = 400;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        symbol = 1'b0;
  logic [ 7:0] soft_re = '0;
  logic [ 7:0] soft_im = '0;
  logic        sat_re = 1'b0;
  logic        sat_im = 1'b0;
  logic        disabled = 1'b0;
  logic        symbols_off = 1'b0;
  logic        left_track = 1'b0;
  logic        close_req = 1'b0;
  logic        modulation = 1'b0;
  logic [10:0] packet_symbols = '0;
  logic [ 7:0] flags = '0;
  logic        reserve_ok = 1'b0;
  logic [ 3:0] base = '0;
  logic        wr_ready = 1'b0;

  always #5 clk = !clk;

  mbt_tlm_packet_life_props u_props (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .symbol_i        (symbol),
      .soft_re_i       (soft_re),
      .soft_im_i       (soft_im),
      .sat_re_i        (sat_re),
      .sat_im_i        (sat_im),
      .disabled_i      (disabled),
      .symbols_off_i   (symbols_off),
      .left_track_i    (left_track),
      .close_req_i     (close_req),
      .modulation_i    (modulation),
      .packet_symbols_i(packet_symbols),
      .flags_i         (flags),
      .reserve_ok_i    (reserve_ok),
      .base_i          (base),
      .wr_ready_i      (wr_ready)
  );

  // Cover points of the harness, counted
  int unsigned long_life_hits;
  int unsigned gap_close_hits;
  int unsigned long_closing_hits;
  int unsigned data_write_hits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.life_q == 31) long_life_hits <= long_life_hits + 1;
      if (u_props.u_packer.gap_hit && u_props.u_packer.admitted_q)
        gap_close_hits <= gap_close_hits + 1;
      if (u_props.closing_q == 9) long_closing_hits <= long_closing_hits + 1;
      if (u_props.u_packer.data_write) data_write_hits <= data_write_hits + 1;
    end
  end

  // Inputs change on the falling edge, within the assumptions
  int unsigned symbol_percent;
  int unsigned end_per_mille;
  int unsigned ready_percent;

  int unsigned pattern_clock;
  bit          steady;

  task automatic drive();
    @(negedge clk);
    pattern_clock++;
    disabled    = $urandom_range(999) < end_per_mille;
    symbols_off = $urandom_range(999) < end_per_mille;
    left_track  = $urandom_range(999) < end_per_mille;
    close_req   = $urandom_range(999) < end_per_mille;
    symbol      = !disabled && !symbols_off && !left_track && $urandom_range(99) < symbol_percent;
    soft_re     = 8'($urandom);
    soft_im     = 8'($urandom);
    sat_re      = $urandom_range(9) == 0;
    sat_im      = $urandom_range(9) == 0;
    modulation  = 1'($urandom);
    packet_symbols = 11'($urandom_range(12));
    // Longest packet with the longest gaps, for the life bound
    if (steady) begin
      disabled = 1'b0;
      symbols_off = 1'b0;
      left_track = 1'b0;
      close_req = 1'b0;
      symbol = pattern_clock % 4 == 0;
      packet_symbols = 11'd9;
    end
    flags       = 8'($urandom) & 8'h03;
    base        = 4'($urandom);
    reserve_ok  = u_props.reserve_req && $urandom_range(99) < 70;
    wr_ready    = u_props.wr_valid && (u_props.waiting_q || $urandom_range(99) < ready_percent);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n      = 1'b0;
      symbol     = 1'b0;
      reserve_ok = 1'b0;
      wr_ready   = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n          = 1'b1;
      symbol_percent = episode % 4 == 0 ? $urandom_range(30, 5) : $urandom_range(100, 40);
      end_per_mille  = episode % 3 == 0 ? 0 : $urandom_range(30, 1);
      ready_percent  = $urandom_range(100, 0);
      steady         = episode % 5 == 1;
      pattern_clock  = 0;
      repeat (EPISODE_CLOCKS) begin
        drive();
        // reserve_ok and wr_ready follow the packer's requests of this clock
        #1;
        reserve_ok = u_props.reserve_req && reserve_ok;
        wr_ready   = u_props.wr_valid && (u_props.waiting_q || wr_ready);
      end
    end

    $display("covers: long_life %0d, gap_close %0d, long_closing %0d, data_write %0d",
             long_life_hits, gap_close_hits, long_closing_hits, data_write_hits);
    if (long_life_hits == 0 || gap_close_hits == 0 || long_closing_hits == 0 ||
        data_write_hits == 0) begin
      $error("a cover point of the harness was not reached");
    end
    $finish;
  end

endmodule
