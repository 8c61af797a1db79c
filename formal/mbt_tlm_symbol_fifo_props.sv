// Formal harness of the symbol FIFO with reservation at a small depth
module mbt_tlm_symbol_fifo_props #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned BEATS_W = 4,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1,
    localparam int unsigned COUNT_W = LEVEL_W + 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               reserve_req_i,
    input logic [BEATS_W-1:0] reserve_beats_i,
    input logic               wr_valid_i,
    input logic [ ADDR_W-1:0] wr_offset_i,
    input logic [       63:0] wr_data_i,
    input logic               wr_commit_i,
    input logic [BEATS_W-1:0] wr_beats_i,
    input logic               rd_req_i,
    input logic               watch_i
);

  `include "mbt_assert.svh"

  logic               reserve_ok;
  logic [ ADDR_W-1:0] base;
  logic               wr_ready;
  logic               rd_grant;
  logic               rd_valid;
  logic [       63:0] rd_data;
  logic [LEVEL_W-1:0] level;
  logic [ ADDR_W-1:0] wr_addr;

  assign wr_addr = base + wr_offset_i;

  mbt_tlm_symbol_fifo #(
      .DEPTH  (DEPTH),
      .BEATS_W(BEATS_W)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .reserve_req_i,
      .reserve_beats_i,
      .reserve_ok_o(reserve_ok),
      .base_o      (base),
      .wr_valid_i,
      .wr_addr_i   (wr_addr),
      .wr_data_i,
      .wr_commit_i,
      .wr_beats_i,
      .wr_ready_o  (wr_ready),
      .rd_req_i,
      .rd_grant_o  (rd_grant),
      .rd_valid_o  (rd_valid),
      .rd_data_o   (rd_data),
      .level_o     (level)
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // Writer protocol: one reservation at a time, every beat of the packet
  // written once inside it, the header at offset 0 last, with the true length
  logic               open_q;
  logic [BEATS_W-1:0] reserved_q;
  logic [  DEPTH-1:0] written_q;
  logic               stalled_q;
  logic [       63:0] stalled_data_q;
  logic [ ADDR_W-1:0] stalled_offset_q;
  logic               stalled_commit_q;
  logic [BEATS_W-1:0] stalled_beats_q;
  logic [  DEPTH-1:0] body_mask;

  always_comb begin
    body_mask = '0;
    for (int beat = 1; beat < DEPTH; beat++) begin
      body_mask[beat] = (beat < int'(wr_beats_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= 1'b0;
      reserved_q       <= '0;
      written_q        <= '0;
      stalled_q        <= 1'b0;
      stalled_data_q   <= '0;
      stalled_offset_q <= '0;
      stalled_commit_q <= 1'b0;
      stalled_beats_q  <= '0;
    end else begin
      if (reserve_ok) begin
        open_q     <= 1'b1;
        reserved_q <= reserve_beats_i;
        written_q  <= '0;
      end else if (wr_ready) begin
        written_q[wr_offset_i] <= 1'b1;
        if (wr_commit_i) begin
          open_q     <= 1'b0;
          reserved_q <= '0;
        end
      end
      stalled_q        <= wr_valid_i && !wr_ready;
      stalled_data_q   <= wr_data_i;
      stalled_offset_q <= wr_offset_i;
      stalled_commit_q <= wr_commit_i;
      stalled_beats_q  <= wr_beats_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!(reserve_req_i && open_q));
      assume (!reserve_req_i || (reserve_beats_i != '0 && 32'(reserve_beats_i) <= DEPTH));
      assume (!wr_valid_i || open_q);
      assume (!wr_valid_i || 32'(wr_offset_i) < 32'(reserved_q));
      assume (!wr_valid_i || !written_q[wr_offset_i]);
      assume (!wr_valid_i || wr_commit_i == (wr_offset_i == '0));
      assume (!(wr_valid_i && wr_commit_i) ||
              (wr_beats_i != '0 && wr_beats_i <= reserved_q && written_q == body_mask));
      assume (!stalled_q || (wr_valid_i && wr_data_i == stalled_data_q &&
                             wr_offset_i == stalled_offset_q && wr_commit_i == stalled_commit_q &&
                             wr_beats_i == stalled_beats_q));
    end
  end

  // Reference counts
  logic [COUNT_W-1:0] held_q;
  logic               granted_q;
  logic               read_won_q;
  logic               both_asked_q;
  logic               write_wants;
  logic               read_wants;
  logic [COUNT_W-1:0] free_now;

  assign write_wants = wr_valid_i && open_q;
  assign read_wants = rd_req_i && held_q != '0;
  assign free_now = COUNT_W'(DEPTH) - held_q - COUNT_W'(reserved_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      granted_q    <= 1'b0;
      read_won_q   <= 1'b0;
      both_asked_q <= 1'b0;
    end else begin
      granted_q <= rd_grant;
      held_q <= held_q - COUNT_W'(rd_grant) +
          ((wr_ready && wr_commit_i) ? COUNT_W'(wr_beats_i) : '0);
      if (write_wants && read_wants) begin
        read_won_q   <= rd_grant;
        both_asked_q <= 1'b1;
      end
    end
  end

  // Watched beat: its data and the beats that leave before it
  logic               armed_q;
  logic               done_q;
  logic               expect_q;
  logic [       63:0] watched_data_q;
  logic [ ADDR_W-1:0] watched_addr_q;
  logic               watched_committed_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               watch_now;
  logic               watched_read;

  assign watch_now = watch_i && !armed_q && wr_ready;
  assign watched_read = armed_q && !done_q && rd_grant && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q             <= 1'b0;
      done_q              <= 1'b0;
      expect_q            <= 1'b0;
      watched_data_q      <= '0;
      watched_addr_q      <= '0;
      watched_committed_q <= 1'b0;
      ahead_q             <= '0;
    end else begin
      expect_q <= watched_read;
      if (watch_now) begin
        armed_q             <= 1'b1;
        watched_data_q      <= wr_data_i;
        watched_addr_q      <= wr_addr;
        watched_committed_q <= wr_commit_i;
        ahead_q             <= held_q + COUNT_W'(wr_offset_i);
      end else if (armed_q && !done_q) begin
        if (wr_ready && wr_commit_i) begin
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
      level_matches_f : assert (COUNT_W'(level) == held_q + COUNT_W'(reserved_q));
      level_bound_f : assert (held_q + COUNT_W'(reserved_q) <= COUNT_W'(DEPTH));
      reserve_rule_f :
      assert (reserve_ok == (reserve_req_i && !open_q && COUNT_W'(reserve_beats_i) <= free_now));
      read_committed_f : assert (!rd_grant || held_q != '0);
      write_in_slot_f : assert (!wr_ready || write_wants);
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
      full_c : cover (held_q == COUNT_W'(DEPTH));
      refused_c : cover (reserve_req_i && !reserve_ok);
      short_commit_c : cover (wr_ready && wr_commit_i && wr_beats_i < reserved_q && held_q != '0);
      both_ask_c : cover (write_wants && read_wants && both_asked_q);
      watched_late_c : cover (expect_q && watched_addr_q == ADDR_W'(DEPTH - 1));
    end
  end

  // Induction lemmas on the FIFO state
  logic [ADDR_W-1:0] watched_place;

  assign watched_place = u_fifo.rd_addr_q + ADDR_W'(ahead_q);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      open_lemma_f : assert (u_fifo.open_q == open_q);
      reserved_lemma_f : assert (u_fifo.reserved_q == reserved_q);
      open_reserved_f : assert (open_q == (reserved_q != '0));
      held_lemma_f : assert (COUNT_W'(u_fifo.held_q) == held_q);
      free_lemma_f : assert (COUNT_W'(u_fifo.free_q) == free_now);
      address_lemma_f : assert (ADDR_W'(u_fifo.base_q - u_fifo.rd_addr_q) == ADDR_W'(held_q));
      turn_lemma_f : assert (u_fifo.write_won_q == (both_asked_q && !read_won_q));
      done_lemma_f : assert (!done_q || armed_q);
      ahead_lemma_f :
      assert (!armed_q || done_q || ahead_q < held_q + (watched_committed_q ? '0 :
                                                                              COUNT_W'(reserved_q)));
      watched_place_f : assert (!armed_q || done_q || watched_place == watched_addr_q);
      watched_commit_f : assert (!armed_q || done_q || watched_committed_q == (ahead_q < held_q));
      watched_open_f : assert (!armed_q || done_q || watched_committed_q || open_q);
      watched_ram_lo_f :
      assert (!armed_q || done_q ||
              u_fifo.g_half[0].u_ram.g_flops.mem_q[watched_addr_q] == watched_data_q[31:0]);
      watched_ram_hi_f :
      assert (!armed_q || done_q ||
              u_fifo.g_half[1].u_ram.g_flops.mem_q[watched_addr_q] == watched_data_q[63:32]);
      watched_written_f :
      assert (!armed_q || done_q || watched_committed_q ||
              written_q[ADDR_W'(watched_addr_q - u_fifo.base_q)]);
    end
  end

  // Concurrent forms for simulation
  `MBT_ASSERT(level_matches_a, COUNT_W'(level) == held_q + COUNT_W'(reserved_q), clk_i, rst_ni)
  `MBT_ASSERT(level_bound_a, held_q + COUNT_W'(reserved_q) <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `MBT_ASSERT(reserve_rule_a,
              reserve_ok == (reserve_req_i && !open_q && COUNT_W'(reserve_beats_i) <= free_now),
              clk_i, rst_ni)
  `MBT_ASSERT(read_committed_a, rd_grant |-> held_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(write_in_slot_a, wr_ready |-> write_wants, clk_i, rst_ni)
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
