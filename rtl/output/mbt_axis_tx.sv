// AXI4-Stream side of the record FIFO. Beats read from the RAM go into a
// two-beat prefetch buffer, and the stream register loads from the buffer, or
// straight from the RAM when the buffer is empty. Reads are asked for on free
// buffer space alone, so TREADY stays out of the RAM enable and the port still
// moves one beat per clock. TLAST is found by counting down the beat count of
// each header, since the RAM stores only the 64 data bits.
module mbt_axis_tx #(
    parameter int unsigned BEATS_LSB      = 56,
    parameter int unsigned BEATS_W        = 4,
    parameter bit          SEQUENCE_CHECK = 1'b1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        rd_req_o,
    input  logic        rd_grant_i,
    input  logic        rd_valid_i,
    input  logic [63:0] rd_data_i,
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o
);

  `include "mbt_assert.svh"

  localparam int unsigned Slots = 2;

  logic [       63:0] data_q       [Slots];
  logic [  Slots-1:0] last_q;
  logic               head_q;
  logic [        1:0] count_q;
  logic               pending_q;
  logic [BEATS_W-1:0] left_q;
  logic               tvalid_q;
  logic [       63:0] tdata_q;
  logic               tlast_q;
  logic               arrive_last;
  logic [BEATS_W-1:0] header_beats;
  logic               tail;
  logic               buffer_empty;
  logic               out_free;
  logic               load;
  logic               bypass;
  logic               push;
  logic               pop;

  assign header_beats = rd_data_i[BEATS_LSB+BEATS_W-1:BEATS_LSB];
  assign tail         = head_q ^ count_q[0];
  assign buffer_empty = (count_q == '0);

  // Read ahead on free buffer space, counting the read in flight
  assign rd_req_o     = (count_q + 2'(pending_q)) < 2'(Slots);

  // Packet boundaries, counted as the beats arrive
  always_comb begin
    if (left_q == '0) begin
      arrive_last = (header_beats == BEATS_W'(1));
    end else begin
      arrive_last = (left_q == BEATS_W'(1));
    end
  end

  // Stream register loads from the oldest beat
  assign out_free = !tvalid_q || m_axis_tready_i;
  assign load     = out_free && (!buffer_empty || rd_valid_i);
  assign bypass   = load && buffer_empty;
  assign push     = rd_valid_i && !bypass;
  assign pop      = load && !buffer_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q    <= '0;
      pending_q <= 1'b0;
      head_q    <= 1'b0;
      count_q   <= '0;
      last_q    <= '0;
      tvalid_q  <= 1'b0;
      tlast_q   <= 1'b0;
    end else begin
      pending_q <= rd_grant_i;
      if (rd_valid_i) begin
        left_q <= ((left_q == '0) ? header_beats : left_q) - 1'b1;
      end
      if (push) begin
        last_q[tail] <= arrive_last;
      end
      if (pop) begin
        head_q <= !head_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);

      if (load) begin
        tvalid_q <= 1'b1;
        tlast_q  <= bypass ? arrive_last : last_q[head_q];
      end else if (m_axis_tready_i) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[tail] <= rd_data_i;
    end
    if (load) begin
      tdata_q <= bypass ? rd_data_i : data_q[head_q];
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tlast_o  = tlast_q;

  // Buffer and read port
  `MBT_ASSERT(buffer_bound_a, count_q <= 2'(Slots), clk_i, rst_ni)
  `MBT_ASSERT(no_push_when_full_a, push |-> count_q < 2'(Slots) || pop, clk_i, rst_ni)
  `MBT_ASSERT(read_has_room_a, rd_grant_i |-> count_q + 2'(pending_q) < 2'(Slots), clk_i, rst_ni)
  `MBT_ASSERT(read_is_granted_a, rd_valid_i |-> pending_q, clk_i, rst_ni)
  `MBT_ASSERT(header_beats_a, rd_valid_i && left_q == '0 |-> header_beats >= BEATS_W'(3), clk_i,
              rst_ni)

  // Stream handshake
  `MBT_ASSERT(tvalid_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_ASSERT(tdata_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tdata_o),
              clk_i, rst_ni)
  `MBT_ASSERT(tlast_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tlast_o),
              clk_i, rst_ni)
  `MBT_ASSERT(back_to_back_a,
              m_axis_tvalid_o && m_axis_tready_i && !buffer_empty |=> m_axis_tvalid_o, clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tdata_known_a, m_axis_tvalid_o ? {m_axis_tlast_o, m_axis_tdata_o} : '0, clk_i,
                    rst_ni)

`ifndef SYNTHESIS
  // Packet order and length as seen on the stream
  logic [BEATS_W-1:0] beat_index_q;
  logic [BEATS_W-1:0] packet_beats_q;
  logic               first_beat;
  logic [BEATS_W-1:0] beats_now;
  logic               transfer;

  assign transfer   = m_axis_tvalid_o && m_axis_tready_i;
  assign first_beat = (beat_index_q == '0);
  assign beats_now  = first_beat ? m_axis_tdata_o[BEATS_LSB+BEATS_W-1:BEATS_LSB] : packet_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q   <= '0;
      packet_beats_q <= '0;
    end else if (transfer) begin
      beat_index_q <= m_axis_tlast_o ? '0 : beat_index_q + 1'b1;
      if (first_beat) begin
        packet_beats_q <= beats_now;
      end
    end
  end

  // One sequence over all packets, for a single queue
  if (SEQUENCE_CHECK) begin : g_sequence_check
    logic        started_q;
    logic [15:0] sequence_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q  <= 1'b0;
        sequence_q <= '0;
      end else if (transfer && first_beat) begin
        started_q  <= 1'b1;
        sequence_q <= m_axis_tdata_o[55:40];
      end
    end

    `MBT_ASSERT(sequence_order_a,
                transfer && first_beat && started_q |-> m_axis_tdata_o[55:40] == sequence_q + 1'b1,
                clk_i, rst_ni)
  end

  `MBT_ASSERT(tlast_position_a, transfer |-> m_axis_tlast_o == (beat_index_q + 1'b1 == beats_now),
              clk_i, rst_ni)

  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o)
  else $error("assertion reset_quiet_a failed");
`endif

endmodule
