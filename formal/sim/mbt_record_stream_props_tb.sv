// Random stimulus for the harness of the FIFO and transmitter together
module mbt_record_stream_props_tb;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned EPISODES = 400;
  localparam int unsigned EPISODE_CLOCKS = 300;
  localparam int unsigned BeatsLsb = 56;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        admit_req = 1'b0;
  logic [ 3:0] admit_beats = '0;
  logic        wr_valid = 1'b0;
  logic [63:0] wr_data = '0;
  logic        tready = 1'b0;
  logic        watch = 1'b0;

  always #5 clk = !clk;

  mbt_record_stream_props #(
      .DEPTH(DEPTH)
  ) u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .admit_req_i    (admit_req),
      .admit_beats_i  (admit_beats),
      .wr_valid_i     (wr_valid),
      .wr_data_i      (wr_data),
      .m_axis_tready_i(tready),
      .watch_i        (watch)
  );

  // Cover point of the harness and the checks that fired, counted
  int unsigned watched_behind_hits;
  int unsigned watched_pops;
  int unsigned max_stored;
  int unsigned clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (rst_n) begin
      if (u_props.watched_pop && u_props.watched_last_q && u_props.u_fifo.rd_addr_q == '0) begin
        watched_behind_hits <= watched_behind_hits + 1;
      end
      if (u_props.watched_pop) watched_pops <= watched_pops + 1;
      if (u_props.stored_q > max_stored) max_stored <= u_props.stored_q;
    end
  end

  // Inputs change on the falling edge, within the builder protocol. The
  // header carries the record's beat count and the next sequence number.
  int unsigned admit_percent;
  int unsigned write_percent;
  int unsigned ready_percent;
  int unsigned watch_percent;
  logic [15:0] sequence_number;

  task automatic drive();
    @(negedge clk);
    admit_req = !u_props.open_q && $urandom_range(99) < admit_percent;
    admit_beats = admit_req ? 4'($urandom_range(6, 3)) : 4'($urandom_range(15));
    if (u_props.stalled_q) begin
      wr_valid = 1'b1;
      wr_data  = u_props.stalled_data_q;
    end else begin
      wr_valid = u_props.open_q && $urandom_range(99) < write_percent;
      wr_data  = {$urandom, $urandom};
      if (wr_valid && u_props.remaining_q == u_props.beats_q) begin
        wr_data[BeatsLsb+:4] = u_props.beats_q;
        wr_data[55:40] = sequence_number;
        sequence_number = sequence_number + 1'b1;
      end
    end
    tready = $urandom_range(99) < ready_percent;
    watch  = $urandom_range(99) < watch_percent;
  endtask

  // The reset falls before the first clock, so the asynchronous reset acts
  initial begin
    #1 rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n     = 1'b0;
      admit_req = 1'b0;
      wr_valid  = 1'b0;
      tready    = 1'b0;
      watch     = 1'b0;
      sequence_number = 16'($urandom);
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n         = 1'b1;
      admit_percent = $urandom_range(100, 20);
      write_percent = $urandom_range(100, 30);
      ready_percent = episode % 3 == 0 ? $urandom_range(15, 2) : $urandom_range(100, 20);
      watch_percent = $urandom_range(10, 1);
      repeat (EPISODE_CLOCKS) drive();
    end

    $display("clocks %0d, watched beats out %0d, most beats held %0d", clocks, watched_pops,
             max_stored);
    $display("covers: watched_behind %0d", watched_behind_hits);
    if (watched_behind_hits == 0) $error("a cover point of the harness was not reached");
    $finish;
  end

endmodule
