// Random stimulus for the symbol FIFO harness
module mbt_tlm_symbol_fifo_props_tb;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned EPISODES = 400;
  localparam int unsigned EPISODE_CLOCKS = 300;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        reserve_req = 1'b0;
  logic [ 3:0] reserve_beats = '0;
  logic        wr_valid = 1'b0;
  logic [ 2:0] wr_offset = '0;
  logic [63:0] wr_data = '0;
  logic        wr_commit = 1'b0;
  logic [ 3:0] wr_beats = '0;
  logic        rd_req = 1'b0;
  logic        watch = 1'b0;

  always #5 clk = !clk;

  mbt_tlm_symbol_fifo_props #(
      .DEPTH(DEPTH)
  ) u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reserve_req_i  (reserve_req),
      .reserve_beats_i(reserve_beats),
      .wr_valid_i     (wr_valid),
      .wr_offset_i    (wr_offset),
      .wr_data_i      (wr_data),
      .wr_commit_i    (wr_commit),
      .wr_beats_i     (wr_beats),
      .rd_req_i       (rd_req),
      .watch_i        (watch)
  );

  // Cover points of the harness, counted
  int unsigned full_hits;
  int unsigned refused_hits;
  int unsigned short_hits;
  int unsigned both_ask_hits;
  int unsigned watched_reads;
  int unsigned clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (rst_n) begin
      if (u_props.held_q == DEPTH) full_hits <= full_hits + 1;
      if (reserve_req && !u_props.reserve_ok) refused_hits <= refused_hits + 1;
      if (u_props.wr_ready && wr_commit && wr_beats < u_props.reserved_q && u_props.held_q != 0)
        short_hits <= short_hits + 1;
      if (u_props.write_wants && u_props.read_wants && u_props.both_asked_q)
        both_ask_hits <= both_ask_hits + 1;
      if (u_props.expect_q) watched_reads <= watched_reads + 1;
    end
  end

  // Writer plan of the open packet: body beats in random order, header last
  int unsigned plan[$];
  int unsigned plan_length;
  bit          planned = 1'b0;
  int unsigned admit_percent;
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned watch_percent;

  task automatic drive();
    @(negedge clk);
    if (wr_valid && !u_props.stalled_q && plan.size() != 0) void'(plan.pop_front());
    if (!u_props.open_q) planned = 1'b0;
    if (u_props.open_q && !planned) begin
      plan_length = $urandom_range(u_props.reserved_q, 1);
      plan.delete();
      for (int unsigned beat = 1; beat < plan_length; beat++) plan.push_back(beat);
      plan.shuffle();
      plan.push_back(0);
      planned = 1'b1;
    end
    reserve_req = !u_props.open_q && $urandom_range(99) < admit_percent;
    reserve_beats = reserve_req ? 4'($urandom_range(DEPTH, 1)) : 4'($urandom_range(15));
    if (u_props.stalled_q) begin
      wr_valid = 1'b1;
    end else begin
      wr_valid = planned && plan.size() != 0 && $urandom_range(99) < write_percent;
      wr_data = {$urandom, $urandom};
      if (wr_valid) begin
        wr_offset = 3'(plan[0]);
        wr_commit = plan[0] == 0;
        wr_beats  = 4'(plan_length);
      end
    end
    rd_req = $urandom_range(99) < read_percent;
    watch  = $urandom_range(99) < watch_percent;
  endtask

  // The reset falls before the first clock, so the asynchronous reset acts
  initial begin
    #1 rst_n = 1'b0;
    for (int episode = 0; episode < EPISODES; episode++) begin
      @(negedge clk);
      rst_n       = 1'b0;
      reserve_req = 1'b0;
      wr_valid    = 1'b0;
      rd_req      = 1'b0;
      watch       = 1'b0;
      planned     = 1'b0;
      plan.delete();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n         = 1'b1;
      admit_percent = $urandom_range(100, 20);
      write_percent = $urandom_range(100, 30);
      read_percent  = episode % 3 == 0 ? $urandom_range(15, 2) : $urandom_range(100, 20);
      watch_percent = $urandom_range(10, 1);
      repeat (EPISODE_CLOCKS) drive();
    end

    $display("clocks %0d, watched reads %0d", clocks, watched_reads);
    $display("covers: full %0d, refused %0d, short %0d, both_ask %0d, watched %0d", full_hits,
             refused_hits, short_hits, both_ask_hits, watched_reads);
    if (full_hits == 0 || refused_hits == 0 || short_hits == 0 || both_ask_hits == 0 ||
        watched_reads == 0) begin
      $error("a cover point of the harness was not reached");
    end
    $finish;
  end

endmodule
