// Formal harness of the stream transmitter
module mbt_axis_tx_props (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        rd_grant_i,
    input logic [63:0] rd_data_i,
    input logic        m_axis_tready_i,
    input logic        watch_i
);

  `include "mbt_assert.svh"

  localparam int unsigned BeatsLsb = 56;

  logic        rd_req;
  logic        rd_valid;
  logic        tvalid;
  logic [63:0] tdata;
  logic        tlast;

  mbt_axis_tx u_tx (
      .clk_i,
      .rst_ni,
      .rd_req_o       (rd_req),
      .rd_grant_i,
      .rd_valid_i     (rd_valid),
      .rd_data_i,
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i,
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast)
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // FIFO read port
  logic       granted_q;
  logic [3:0] in_left_q;
  logic [3:0] header_beats;
  logic       in_last;

  assign rd_valid = granted_q;
  assign header_beats = rd_data_i[BeatsLsb+3:BeatsLsb];
  assign in_last = (in_left_q == 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      in_left_q <= '0;
    end else begin
      granted_q <= rd_grant_i;
      if (rd_valid) begin
        in_left_q <= (in_left_q == '0) ? header_beats - 4'd1 : in_left_q - 4'd1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!rd_grant_i || rd_req);
      assume (!(rd_valid && in_left_q == '0) || (header_beats >= 4'd3 && header_beats <= 4'd6));
    end
  end

  // Stream side
  logic        out_stall_q;
  logic [63:0] out_data_q;
  logic        out_last_q;
  logic        reset_seen_q;
  logic [ 2:0] held_q;
  logic        pop;
  logic [ 2:0] buffered;
  logic        room;

  assign pop = tvalid && m_axis_tready_i;

  // Beats in the prefetch buffer and the rule for a read request
  assign buffered = held_q - 3'(tvalid);
  assign room = (buffered + 3'(granted_q)) < 3'd2;

  logic out_pop_q;
  logic out_pop2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pop_q  <= 1'b0;
      out_pop2_q <= 1'b0;
    end else begin
      out_pop_q  <= pop;
      out_pop2_q <= out_pop_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stall_q  <= 1'b0;
      out_data_q   <= '0;
      out_last_q   <= 1'b0;
      reset_seen_q <= 1'b1;
      held_q       <= '0;
    end else begin
      out_stall_q  <= tvalid && !m_axis_tready_i;
      out_data_q   <= tdata;
      out_last_q   <= tlast;
      reset_seen_q <= 1'b0;
      held_q       <= held_q + 3'(rd_valid) - 3'(pop);
    end
  end

  // Watched beat
  logic        armed_q;
  logic        done_q;
  logic [63:0] watched_data_q;
  logic        watched_last_q;
  logic [ 2:0] ahead_q;
  logic        watch_now;
  logic        watched_pop;

  assign watch_now   = watch_i && !armed_q && rd_valid;
  assign watched_pop = armed_q && !done_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      done_q         <= 1'b0;
      watched_data_q <= '0;
      watched_last_q <= 1'b0;
      ahead_q        <= '0;
    end else begin
      if (watch_now) begin
        armed_q        <= 1'b1;
        watched_data_q <= rd_data_i;
        watched_last_q <= in_last;
        ahead_q        <= held_q - 3'(pop);
      end else if (armed_q && !done_q) begin
        if (watched_pop) begin
          done_q <= 1'b1;
        end else if (pop) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (!rst_ni || reset_seen_q) begin
      reset_quiet_f : assert (!tvalid);
    end
    if (rst_ni) begin
      tvalid_hold_f : assert (!out_stall_q || tvalid);
      tdata_stable_f : assert (!out_stall_q || tdata == out_data_q);
      tlast_stable_f : assert (!out_stall_q || tlast == out_last_q);
      no_overrun_f : assert (held_q <= 3'd3);
      request_rule_f : assert (rd_req == room);
      no_bubble_f : assert (held_q == '0 || tvalid);
      watched_data_f : assert (!watched_pop || tdata == watched_data_q);
      watched_last_f : assert (!watched_pop || tlast == watched_last_q);
    end
  end

  // Reachability
  always @(posedge clk_i) begin
    if (rst_ni) begin
      stall_full_c : cover (out_stall_q && held_q == 3'd3);
      watched_late_c : cover (watched_pop && watched_last_q && u_tx.head_q);
      back_to_back_c : cover (pop && out_pop_q && out_pop2_q);
    end
  end

  // Concurrent forms for simulation
`ifndef SYNTHESIS
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni || $past(!rst_ni) |-> !tvalid)
  else $error("assertion reset_quiet_a failed");
`endif
  `MBT_ASSERT(tvalid_hold_a, tvalid && !m_axis_tready_i |=> tvalid, clk_i, rst_ni)
  `MBT_ASSERT(tdata_stable_a, tvalid && !m_axis_tready_i |=> $stable(tdata), clk_i, rst_ni)
  `MBT_ASSERT(tlast_stable_a, tvalid && !m_axis_tready_i |=> $stable(tlast), clk_i, rst_ni)
  `MBT_ASSERT(no_overrun_a, held_q <= 3'd3, clk_i, rst_ni)
  `MBT_ASSERT(request_rule_a, rd_req == room, clk_i, rst_ni)
  `MBT_ASSERT(no_bubble_a, held_q != '0 |-> tvalid, clk_i, rst_ni)
  `MBT_ASSERT(watched_data_a, watched_pop |-> tdata == watched_data_q, clk_i, rst_ni)
  `MBT_ASSERT(watched_last_a, watched_pop |-> tlast == watched_last_q, clk_i, rst_ni)

endmodule
