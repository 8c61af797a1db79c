// Random stimulus for the stream transmitter harness
module mbt_axis_tx_props_tb;

  localparam int unsigned EPISODES = 400;
  localparam int unsigned EPISODE_CLOCKS = 300;
  localparam int unsigned BeatsLsb = 56;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        rd_grant = 1'b0;
  logic [63:0] rd_data = '0;
  logic        tready = 1'b0;
  logic        watch = 1'b0;

  always #5 clk = !clk;

  mbt_axis_tx_props u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_grant_i     (rd_grant),
      .rd_data_i      (rd_data),
      .m_axis_tready_i(tready),
      .watch_i        (watch)
  );

  // Cover points of the harness, counted
  int unsigned stall_full_hits;
  int unsigned watched_late_hits;
  int unsigned back_to_back_hits;
  int unsigned watched_pops;
  int unsigned clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (rst_n) begin
      if (u_props.out_stall_q && u_props.held_q == 3'd3) stall_full_hits <= stall_full_hits + 1;
      if (u_props.watched_pop && u_props.watched_last_q && u_props.u_tx.head_q) begin
        watched_late_hits <= watched_late_hits + 1;
      end
      if (u_props.pop && u_props.out_pop_q && u_props.out_pop2_q) begin
        back_to_back_hits <= back_to_back_hits + 1;
      end
      if (u_props.watched_pop) watched_pops <= watched_pops + 1;
    end
  end

  // Inputs change on the falling edge. The grant follows the request, and a
  // beat that starts a record carries a count of 3 to 6 beats and the next
  // sequence number, which the transmitter's own check reads.
  int unsigned grant_percent;
  int unsigned ready_percent;
  int unsigned watch_percent;
  logic [15:0] sequence_number;

  task automatic drive();
    @(negedge clk);
    tready = $urandom_range(99) < ready_percent;
    watch = $urandom_range(99) < watch_percent;
    rd_data = {$urandom, $urandom};
    if (u_props.rd_valid && u_props.in_left_q == '0) begin
      rd_data[BeatsLsb+:4] = 4'($urandom_range(6, 3));
      rd_data[55:40] = sequence_number;
      sequence_number = sequence_number + 1'b1;
    end
    #1;
    rd_grant = u_props.rd_req && $urandom_range(99) < grant_percent;
  endtask

  // The reset falls before the first clock, so the asynchronous reset acts
  initial begin
    #1 rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n    = 1'b0;
      rd_grant = 1'b0;
      sequence_number = 16'($urandom);
      tready   = 1'b0;
      watch    = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n         = 1'b1;
      grant_percent = episode % 4 == 0 ? 100 : $urandom_range(100, 20);
      ready_percent = episode % 4 == 1 ? 100 : $urandom_range(100, 10);
      watch_percent = $urandom_range(20, 1);
      repeat (EPISODE_CLOCKS) drive();
    end

    $display("clocks %0d, watched beats out %0d", clocks, watched_pops);
    $display("covers: stall_full %0d, watched_late %0d, back_to_back %0d", stall_full_hits,
             watched_late_hits, back_to_back_hits);
    if (stall_full_hits == 0 || watched_late_hits == 0 || back_to_back_hits == 0) begin
      $error("a cover point of the harness was not reached");
    end
    $finish;
  end

endmodule
