// Formal harness of the record FIFO and the transmitter together
module mbt_record_stream_props #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1,
    localparam int unsigned COUNT_W = LEVEL_W + 2
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        admit_req_i,
    input logic [ 3:0] admit_beats_i,
    input logic        wr_valid_i,
    input logic [63:0] wr_data_i,
    input logic        m_axis_tready_i,
    input logic        watch_i
);

  `include "mbt_assert.svh"

  localparam int unsigned BeatsLsb = 56;

  logic               admit_ok;
  logic               wr_last;
  logic               wr_ready;
  logic               rd_req;
  logic               rd_grant;
  logic               rd_valid;
  logic [       63:0] rd_data;
  logic [LEVEL_W-1:0] level;
  logic               tvalid;
  logic [       63:0] tdata;
  logic               tlast;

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
      .wr_last_i (wr_last),
      .wr_ready_o(wr_ready),
      .rd_req_i  (rd_req),
      .rd_grant_o(rd_grant),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .level_o   (level)
  );

  mbt_axis_tx u_tx (
      .clk_i,
      .rst_ni,
      .rd_req_o       (rd_req),
      .rd_grant_i     (rd_grant),
      .rd_valid_i     (rd_valid),
      .rd_data_i      (rd_data),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i,
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast)
  );

  logic unused_level;

  assign unused_level = ^level;

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // Builder protocol
  logic        open_q;
  logic [ 3:0] beats_q;
  logic [ 3:0] remaining_q;
  logic        stalled_q;
  logic [63:0] stalled_data_q;

  assign wr_last = wr_valid_i && remaining_q == 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      beats_q        <= '0;
      remaining_q    <= '0;
      stalled_q      <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      if (admit_ok) begin
        open_q      <= 1'b1;
        beats_q     <= admit_beats_i;
        remaining_q <= admit_beats_i;
      end else if (wr_ready) begin
        open_q      <= !wr_last;
        remaining_q <= remaining_q - 1'b1;
      end
      stalled_q      <= wr_valid_i && !wr_ready;
      stalled_data_q <= wr_data_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!(admit_req_i && open_q));
      assume (!admit_req_i || (admit_beats_i >= 4'd3 && admit_beats_i <= 4'd6));
      assume (!wr_valid_i || open_q);
      assume (!(wr_valid_i && remaining_q == beats_q) || wr_data_i[BeatsLsb+3:BeatsLsb] == beats_q);
      assume (!stalled_q || (wr_valid_i && wr_data_i == stalled_data_q));
    end
  end

  // Beats written and not yet on the stream
  logic [COUNT_W-1:0] stored_q;
  logic               pop;

  assign pop = tvalid && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else begin
      stored_q <= stored_q + COUNT_W'(wr_ready) - COUNT_W'(pop);
    end
  end

  // Watched beat
  logic               armed_q;
  logic               done_q;
  logic [       63:0] watched_data_q;
  logic               watched_last_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               watch_now;
  logic               watched_pop;

  assign watch_now   = watch_i && !armed_q && wr_ready;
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
        watched_data_q <= wr_data_i;
        watched_last_q <= wr_last;
        ahead_q        <= stored_q - COUNT_W'(pop);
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
    if (rst_ni) begin
      stored_bound_f : assert (stored_q <= COUNT_W'(DEPTH + 3));
      watched_data_f : assert (!watched_pop || tdata == watched_data_q);
      watched_last_f : assert (!watched_pop || tlast == watched_last_q);
    end
  end

  // Reachability
  always @(posedge clk_i) begin
    if (rst_ni) begin
      watched_behind_c : cover (watched_pop && watched_last_q && u_fifo.rd_addr_q == '0);
    end
  end

  // Concurrent forms for simulation
  `MBT_ASSERT(stored_bound_a, stored_q <= COUNT_W'(DEPTH + 3), clk_i, rst_ni)
  `MBT_ASSERT(watched_data_a, watched_pop |-> tdata == watched_data_q, clk_i, rst_ni)
  `MBT_ASSERT(watched_last_a, watched_pop |-> tlast == watched_last_q, clk_i, rst_ni)

endmodule
