// Read port of the stream transmitter shared by the two packet queues. Between
// packets the port is offered to one queue, and a queue that grants the header
// read keeps the port until every beat of that packet is granted, counted from
// the header's beat count as it arrives. The other queue is offered the port
// next, so the two take turns at packet boundaries.
module mbt_tlm_queue_arbiter #(
    parameter int unsigned BEATS_LSB = 50,
    parameter int unsigned BEATS_W   = 10
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rd_req_i,
    output logic              rd_grant_o,
    output logic              rd_valid_o,
    output logic [63:0]       rd_data_o,
    output logic [ 1:0]       queue_req_o,
    input  logic [ 1:0]       queue_grant_i,
    input  logic [ 1:0]       queue_valid_i,
    input  logic [ 1:0][63:0] queue_data_i
);

  `include "mbt_assert.svh"

  typedef enum logic [1:0] {
    ARB_IDLE   = 2'd0,
    ARB_HEADER = 2'd1,
    ARB_BODY   = 2'd2
  } arb_e;

  arb_e               arb_q;
  logic               queue_q;
  logic [BEATS_W-1:0] left_q;
  logic               offered;
  logic               granted;
  logic [BEATS_W-1:0] header_beats;
  logic [BEATS_W-1:0] left_now;

  // Offer the port to one queue
  assign offered = queue_q;
  assign granted = queue_grant_i[offered];

  always_comb begin
    queue_req_o = '0;
    unique case (arb_q)
      ARB_IDLE:   queue_req_o[offered] = rd_req_i;
      ARB_HEADER: queue_req_o[offered] = rd_req_i;
      default:    queue_req_o[offered] = rd_req_i && (left_q != '0);
    endcase
  end

  assign rd_grant_o = granted;
  assign rd_valid_o = |queue_valid_i;
  assign rd_data_o = queue_valid_i[1] ? queue_data_i[1] : queue_data_i[0];

  // Beats of the packet still to be granted, once the header is in
  assign header_beats = rd_data_o[BEATS_LSB+:BEATS_W];
  assign left_now = (arb_q == ARB_HEADER) ? header_beats - 1'b1 : left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_q   <= ARB_IDLE;
      queue_q <= 1'b0;
      left_q  <= '0;
    end else begin
      unique case (arb_q)
        ARB_IDLE: begin
          if (granted) begin
            arb_q <= ARB_HEADER;
          end else if (rd_req_i) begin
            queue_q <= !queue_q;
          end
        end
        ARB_HEADER: begin
          left_q <= left_now - BEATS_W'(granted);
          arb_q  <= ARB_BODY;
        end
        default: begin
          left_q <= left_q - BEATS_W'(granted);
          if (left_q == BEATS_W'(granted)) begin
            arb_q   <= ARB_IDLE;
            queue_q <= !queue_q;
          end
        end
      endcase
    end
  end

  // Checks
  `MBT_ASSERT(one_grant_a, !(queue_grant_i[0] && queue_grant_i[1]), clk_i, rst_ni)
  `MBT_ASSERT(one_valid_a, !(queue_valid_i[0] && queue_valid_i[1]), clk_i, rst_ni)
  `MBT_ASSERT(grant_offered_a, queue_grant_i[!offered] == 1'b0, clk_i, rst_ni)
  `MBT_ASSERT(header_arrives_a, arb_q == ARB_HEADER |-> queue_valid_i[queue_q], clk_i, rst_ni)
  `MBT_ASSERT(header_length_a, arb_q == ARB_HEADER |-> header_beats >= BEATS_W'(3), clk_i, rst_ni)
  `MBT_ASSERT(no_switch_in_packet_a, arb_q != ARB_IDLE |=> $stable(queue_q) || arb_q == ARB_IDLE,
              clk_i, rst_ni)
  `MBT_ASSERT(grant_in_packet_a, arb_q == ARB_BODY && granted |-> left_q != '0, clk_i, rst_ni)
  `MBT_COVER(switch_c, arb_q == ARB_BODY && granted && left_q == BEATS_W'(1), clk_i, rst_ni)

endmodule
