// Random stimulus for the record FIFO harness
module mbt_record_fifo_props_tb;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned EPISODES = 400;
  localparam int unsigned EPISODE_CLOCKS = 300;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        admit_req = 1'b0;
  logic [ 3:0] admit_beats = '0;
  logic        wr_valid = 1'b0;
  logic [63:0] wr_data = '0;
  logic        wr_last = 1'b0;
  logic        rd_req = 1'b0;
  logic        watch = 1'b0;

  always #5 clk = !clk;

  mbt_record_fifo_props #(
      .DEPTH(DEPTH)
  ) u_props (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .admit_req_i  (admit_req),
      .admit_beats_i(admit_beats),
      .wr_valid_i   (wr_valid),
      .wr_data_i    (wr_data),
      .wr_last_i    (wr_last),
      .rd_req_i     (rd_req),
      .watch_i      (watch)
  );

  // Cover points of the harness, counted
  int unsigned full_hits;
  int unsigned refused_hits;
  int unsigned both_ask_hits;
  int unsigned watched_last_hits;
  int unsigned watched_read_hits;
  int unsigned watched_reads;
  int unsigned clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (rst_n) begin
      if (u_props.reserved_q == DEPTH && u_props.committed_q == DEPTH) full_hits <= full_hits + 1;
      if (admit_req && !u_props.admit_ok && !u_props.open_q) refused_hits <= refused_hits + 1;
      if (u_props.write_wants && u_props.read_wants && u_props.both_asked_q) begin
        both_ask_hits <= both_ask_hits + 1;
      end
      if (u_props.armed_q && !u_props.done_q && u_props.ahead_q == DEPTH - 1) begin
        watched_last_hits <= watched_last_hits + 1;
      end
      if (u_props.expect_q) watched_reads <= watched_reads + 1;
      if (u_props.expect_q && u_props.u_fifo.rd_addr_q == '0) begin
        watched_read_hits <= watched_read_hits + 1;
      end
    end
  end

  // Inputs change on the falling edge, within the writer protocol
  int unsigned admit_percent;
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned watch_percent;

  task automatic drive();
    @(negedge clk);
    admit_req = !u_props.open_q && $urandom_range(99) < admit_percent;
    admit_beats = admit_req ? 4'($urandom_range(15, 1)) : 4'($urandom_range(15));
    if (u_props.stalled_q) begin
      wr_valid = 1'b1;
      wr_data  = u_props.stalled_data_q;
    end else begin
      wr_valid = u_props.open_q && $urandom_range(99) < write_percent;
      wr_data  = {$urandom, $urandom};
    end
    wr_last = wr_valid ? u_props.remaining_q == 4'd1 : 1'($urandom_range(1));
    rd_req  = $urandom_range(99) < read_percent;
    watch   = $urandom_range(99) < watch_percent;
  endtask

  // The reset falls before the first clock, so the asynchronous reset acts
  initial begin
    #1 rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n     = 1'b0;
      admit_req = 1'b0;
      wr_valid  = 1'b0;
      rd_req    = 1'b0;
      watch     = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n         = 1'b1;
      admit_percent = $urandom_range(100, 20);
      write_percent = $urandom_range(100, 30);
      read_percent  = episode % 3 == 0 ? $urandom_range(15, 2) : $urandom_range(100, 20);
      watch_percent = $urandom_range(10, 1);
      repeat (EPISODE_CLOCKS) drive();
    end

    $display("clocks %0d, watched reads %0d", clocks, watched_reads);
    $display("covers: full %0d, refused %0d, both_ask %0d, watched_last %0d, watched_read %0d",
             full_hits, refused_hits, both_ask_hits, watched_last_hits, watched_read_hits);
    if (full_hits == 0 || refused_hits == 0 || both_ask_hits == 0 || watched_last_hits == 0 ||
        watched_read_hits == 0) begin
      $error("a cover point of the harness was not reached");
    end
    $finish;
  end

endmodule
