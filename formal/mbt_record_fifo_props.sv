// Formal harness of the record FIFO at a small depth
module mbt_record_fifo_props #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1,
    localparam int unsigned COUNT_W = LEVEL_W + 1,
    localparam int unsigned SUM_W   = LEVEL_W + 5
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        admit_req_i,
    input logic [ 3:0] admit_beats_i,
    input logic        wr_valid_i,
    input logic [63:0] wr_data_i,
    input logic        wr_last_i,
    input logic        rd_req_i,
    input logic        watch_i
);

  `include "mbt_assert.svh"

  logic               admit_ok;
  logic               wr_ready;
  logic               rd_grant;
  logic               rd_valid;
  logic [       63:0] rd_data;
  logic [LEVEL_W-1:0] level;

  mbt_record_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .admit_req_i,
      .admit_beats_i,
      .admit_ok_o(admit_ok),
      .wr_valid_i,
      .wr_data_i,
      .wr_last_i,
      .wr_ready_o(wr_ready),
      .rd_req_i,
      .rd_grant_o(rd_grant),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .level_o   (level)
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // Writer protocol
  logic        open_q;
  logic [ 3:0] remaining_q;
  logic        stalled_q;
  logic [63:0] stalled_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      remaining_q    <= '0;
      stalled_q      <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      if (admit_ok) begin
        open_q      <= 1'b1;
        remaining_q <= admit_beats_i;
      end else if (wr_ready) begin
        open_q      <= !wr_last_i;
        remaining_q <= remaining_q - 1'b1;
      end
      stalled_q      <= wr_valid_i && !wr_ready;
      stalled_data_q <= wr_data_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!(admit_req_i && open_q));
      assume (!admit_req_i || admit_beats_i != '0);
      assume (!wr_valid_i || open_q);
      assume (!wr_valid_i || wr_last_i == (remaining_q == 4'd1));
      assume (!stalled_q || (wr_valid_i && wr_data_i == stalled_data_q));
    end
  end

  // Reference counts
  logic [COUNT_W-1:0] reserved_q;
  logic [COUNT_W-1:0] committed_q;
  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] record_beats_q;
  logic [  SUM_W-1:0] reserved_after;
  logic               fits;
  logic               read_won_q;
  logic               both_asked_q;
  logic               granted_q;
  logic               write_wants;
  logic               read_wants;

  assign reserved_after = SUM_W'(reserved_q) + SUM_W'(admit_beats_i);
  assign fits = reserved_after <= SUM_W'(DEPTH);
  assign write_wants = wr_valid_i && open_q;
  assign read_wants = rd_req_i && committed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q     <= '0;
      committed_q    <= '0;
      written_q      <= '0;
      record_beats_q <= '0;
      read_won_q     <= 1'b0;
      both_asked_q   <= 1'b0;
      granted_q      <= 1'b0;
    end else begin
      granted_q  <= rd_grant;
      reserved_q <= (admit_ok ? COUNT_W'(reserved_after) : reserved_q) - COUNT_W'(rd_grant);
      if (admit_ok) begin
        record_beats_q <= COUNT_W'(admit_beats_i);
      end
      committed_q <= committed_q - COUNT_W'(rd_grant) +
          ((wr_ready && wr_last_i) ? record_beats_q : '0);
      written_q <= written_q + COUNT_W'(wr_ready) - COUNT_W'(rd_grant);
      if (write_wants && read_wants) begin
        read_won_q   <= rd_grant;
        both_asked_q <= 1'b1;
      end
    end
  end

  // Watched beat
  logic               armed_q;
  logic               done_q;
  logic               expect_q;
  logic [       63:0] watched_data_q;
  logic               watched_committed_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               watch_now;
  logic               watched_read;
  logic [ ADDR_W-1:0] watched_addr;

  assign watch_now = watch_i && !armed_q && wr_ready;
  assign watched_read = armed_q && !done_q && rd_grant && ahead_q == '0;
  assign watched_addr = ADDR_W'(u_fifo.rd_addr_q + ADDR_W'(ahead_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q             <= 1'b0;
      done_q              <= 1'b0;
      expect_q            <= 1'b0;
      watched_data_q      <= '0;
      watched_committed_q <= 1'b0;
      ahead_q             <= '0;
    end else begin
      expect_q <= watched_read;
      if (watch_now) begin
        armed_q             <= 1'b1;
        watched_data_q      <= wr_data_i;
        watched_committed_q <= wr_last_i;
        ahead_q             <= written_q;
      end else if (armed_q && !done_q) begin
        if (wr_ready && wr_last_i) begin
          watched_committed_q <= 1'b1;
        end
        if (watched_read) begin
          done_q <= 1'b1;
        end else if (rd_grant) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      level_matches_f : assert (level == LEVEL_W'(reserved_q));
      level_bound_f : assert (reserved_q <= COUNT_W'(DEPTH));
      admit_rule_f : assert (admit_ok == (admit_req_i && !open_q && fits));
      read_committed_f : assert (!rd_grant || committed_q != '0);
      write_in_record_f : assert (!wr_ready || write_wants);
      one_access_f : assert (!(wr_ready && rd_grant));
      valid_after_grant_f : assert (rd_valid == granted_q);
      grant_needs_request_f : assert (!rd_grant || rd_req_i);
      read_progress_f : assert (!read_wants || write_wants || rd_grant);
      write_progress_f : assert (!write_wants || read_wants || wr_ready);
      take_turns_f :
      assert (!(write_wants && read_wants && both_asked_q) || rd_grant == !read_won_q);
      watched_committed_f : assert (!watched_read || watched_committed_q);
      watched_data_f : assert (!expect_q || (rd_valid && rd_data == watched_data_q));
    end
  end

  // Reachability
  always @(posedge clk_i) begin
    if (rst_ni) begin
      full_c : cover (reserved_q == COUNT_W'(DEPTH) && committed_q == COUNT_W'(DEPTH));
      refused_c : cover (admit_req_i && !admit_ok && !open_q);
      both_ask_c : cover (write_wants && read_wants && both_asked_q);
      watched_last_c : cover (armed_q && !done_q && ahead_q == COUNT_W'(DEPTH - 1));
      watched_read_c : cover (expect_q && u_fifo.rd_addr_q == '0);
    end
  end

  // Induction lemmas on the FIFO state
  always @(posedge clk_i) begin
    if (rst_ni) begin
      open_lemma_f : assert (u_fifo.open_q == open_q);
      committed_lemma_f : assert (COUNT_W'(u_fifo.committed_q) == committed_q);
      remaining_lemma_f : assert (!open_q || u_fifo.remaining_q == remaining_q);
      record_lemma_f : assert (!open_q || COUNT_W'(u_fifo.record_beats_q) == record_beats_q);
      remaining_range_f :
      assert (!open_q || (remaining_q != '0 && COUNT_W'(remaining_q) <= record_beats_q));
      reserved_lemma_f : assert (reserved_q == committed_q + (open_q ? record_beats_q : '0));
      free_lemma_f : assert (COUNT_W'(u_fifo.free_q) == COUNT_W'(DEPTH) - reserved_q);
      written_lemma_f :
      assert (written_q == committed_q + (open_q ? record_beats_q - COUNT_W'(remaining_q) : '0));
      address_lemma_f : assert (ADDR_W'(u_fifo.wr_addr_q - u_fifo.rd_addr_q) == ADDR_W'(written_q));
      turn_lemma_f : assert (u_fifo.write_won_q == (both_asked_q && !read_won_q));
      done_lemma_f : assert (!done_q || armed_q);
      ahead_lemma_f : assert (!armed_q || done_q || ahead_q < written_q);
      watched_ram_f :
      assert (!armed_q || done_q || u_fifo.u_ram.g_flops.mem_q[watched_addr] == watched_data_q);
      watched_place_f :
      assert (!armed_q || done_q || watched_committed_q == (ahead_q < committed_q));
    end
  end

  // Concurrent forms for simulation
  `MBT_ASSERT(level_matches_a, level == LEVEL_W'(reserved_q), clk_i, rst_ni)
  `MBT_ASSERT(level_bound_a, reserved_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `MBT_ASSERT(admit_rule_a, admit_req_i && !open_q && fits |-> admit_ok, clk_i, rst_ni)
  `MBT_ASSERT(admit_only_fit_a, admit_ok |-> admit_req_i && !open_q && fits, clk_i, rst_ni)
  `MBT_ASSERT(read_committed_a, rd_grant |-> committed_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(write_in_record_a, wr_ready |-> write_wants, clk_i, rst_ni)
  `MBT_ASSERT(one_access_a, !(wr_ready && rd_grant), clk_i, rst_ni)
  `MBT_ASSERT(valid_after_grant_a, rd_valid == $past(rd_grant), clk_i, rst_ni)
  `MBT_ASSERT(grant_needs_request_a, rd_grant |-> rd_req_i, clk_i, rst_ni)
  `MBT_ASSERT(read_progress_a, read_wants && !write_wants |-> rd_grant, clk_i, rst_ni)
  `MBT_ASSERT(write_progress_a, write_wants && !read_wants |-> wr_ready, clk_i, rst_ni)
  `MBT_ASSERT(take_turns_a, write_wants && read_wants && both_asked_q |-> rd_grant == !read_won_q,
              clk_i, rst_ni)
  `MBT_ASSERT(watched_committed_a, watched_read |-> watched_committed_q, clk_i, rst_ni)
  `MBT_ASSERT(watched_data_a, watched_read |=> rd_valid && rd_data == watched_data_q, clk_i, rst_ni)

endmodule
