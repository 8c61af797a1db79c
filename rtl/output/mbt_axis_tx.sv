// AXI4-Stream side of the record FIFO. Two beats are held in registers and
// read ahead from the RAM, and TLAST is found by counting down the beat count
// of each header, since the RAM stores only the 64 data bits.
module mbt_axis_tx (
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
  localparam int unsigned BeatsLsb = 56;

  logic [     63:0] data_q       [Slots];
  logic [Slots-1:0] last_q;
  logic             head_q;
  logic [      1:0] count_q;
  logic             pending_q;
  logic [      3:0] left_q;
  logic             push;
  logic             pop;
  logic             push_last;
  logic [      3:0] header_beats;
  logic             tail;

  assign header_beats = rd_data_i[BeatsLsb+3:BeatsLsb];
  assign push = rd_valid_i;
  assign pop = m_axis_tvalid_o && m_axis_tready_i;
  assign tail = head_q ^ count_q[0];

  // Read ahead while the held beats and the read in flight leave a slot
  assign rd_req_o = (count_q + 2'(pending_q)) < 2'(Slots);

  // Packet boundaries
  always_comb begin
    if (left_q == '0) begin
      push_last = (header_beats == 4'd1);
    end else begin
      push_last = (left_q == 4'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q    <= '0;
      pending_q <= 1'b0;
      head_q    <= 1'b0;
      count_q   <= '0;
      last_q    <= '0;
    end else begin
      pending_q <= rd_grant_i;
      if (push) begin
        left_q <= ((left_q == '0) ? header_beats : left_q) - 1'b1;
        last_q[tail] <= push_last;
      end
      if (pop) begin
        head_q <= !head_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[tail] <= rd_data_i;
    end
  end

  assign m_axis_tvalid_o = (count_q != '0);
  assign m_axis_tdata_o  = data_q[head_q];
  assign m_axis_tlast_o  = last_q[head_q];

  // Checks
  `MBT_ASSERT(slot_bound_a, count_q <= 2'(Slots), clk_i, rst_ni)
  `MBT_ASSERT(no_push_when_full_a, push |-> count_q < 2'(Slots) || pop, clk_i, rst_ni)
  `MBT_ASSERT(read_is_granted_a, push |-> pending_q, clk_i, rst_ni)
  `MBT_ASSERT(header_beats_a, push && left_q == '0 |-> header_beats >= 4'd3, clk_i, rst_ni)
  `MBT_ASSERT(tvalid_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_ASSERT(tdata_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tdata_o),
              clk_i, rst_ni)
  `MBT_ASSERT(tlast_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tlast_o),
              clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tdata_known_a, m_axis_tvalid_o ? {m_axis_tlast_o, m_axis_tdata_o} : '0, clk_i,
                    rst_ni)

`ifndef SYNTHESIS
  // Packet order and length as seen on the stream
  logic        started_q;
  logic [15:0] sequence_q;
  logic [ 3:0] beat_index_q;
  logic [ 3:0] packet_beats_q;
  logic        first_beat;
  logic [ 3:0] beats_now;

  assign first_beat = (beat_index_q == '0);
  assign beats_now  = first_beat ? m_axis_tdata_o[BeatsLsb+3:BeatsLsb] : packet_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      sequence_q     <= '0;
      beat_index_q   <= '0;
      packet_beats_q <= '0;
    end else if (pop) begin
      beat_index_q <= m_axis_tlast_o ? '0 : beat_index_q + 1'b1;
      if (first_beat) begin
        started_q      <= 1'b1;
        sequence_q     <= m_axis_tdata_o[55:40];
        packet_beats_q <= beats_now;
      end
    end
  end

  `MBT_ASSERT(sequence_order_a,
              pop && first_beat && started_q |-> m_axis_tdata_o[55:40] == sequence_q + 1'b1, clk_i,
              rst_ni)
  `MBT_ASSERT(tlast_position_a, pop |-> m_axis_tlast_o == (beat_index_q + 1'b1 == beats_now),
              clk_i, rst_ni)

  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o)
  else $error("assertion reset_quiet_a failed");
`endif

endmodule
