// Formal harness of the symbol packer: the life of an open packet and of its
// closing writes, at a short packet length and gap limit
module mbt_tlm_packet_life_props
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter  int unsigned PACKET_MAX = 9,
    parameter  int unsigned GAP_W      = 2,
    localparam int unsigned DEPTH      = 16,
    localparam int unsigned ADDR_W     = $clog2(DEPTH),
    localparam int unsigned BEATS_W    = 10,
    localparam int unsigned LIFE_W     = 16
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      symbol_i,
    input logic [        SOFT_W-1:0] soft_re_i,
    input logic [        SOFT_W-1:0] soft_im_i,
    input logic                      sat_re_i,
    input logic                      sat_im_i,
    input logic                      disabled_i,
    input logic                      symbols_off_i,
    input logic                      left_track_i,
    input logic                      close_req_i,
    input logic                      modulation_i,
    input logic [PACKET_COUNT_W-1:0] packet_symbols_i,
    input logic [                7:0] flags_i,
    input logic                      reserve_ok_i,
    input logic [        ADDR_W-1:0] base_i,
    input logic                      wr_ready_i
);

  `include "mbt_assert.svh"

  localparam int unsigned Gap = 1 << GAP_W;
  localparam int unsigned LifeMax = PACKET_MAX * Gap;
  localparam int unsigned ClosingMax = 12;

  logic               busy;
  logic               drop;
  logic [       15:0] drop_total;
  logic               reserve_req;
  logic [BEATS_W-1:0] reserve_beats;
  logic               wr_valid;
  logic [ ADDR_W-1:0] wr_addr;
  logic [       63:0] wr_data;
  logic               wr_commit;
  logic [BEATS_W-1:0] wr_beats;

  mbt_tlm_symbol_packer #(
      .DEPTH     (DEPTH),
      .PACKET_MIN(1),
      .PACKET_MAX(PACKET_MAX),
      .GAP_W     (GAP_W)
  ) u_packer (
      .clk_i,
      .rst_ni,
      .symbol_i,
      .soft_re_i,
      .soft_im_i,
      .sat_re_i,
      .sat_im_i,
      .disabled_i,
      .symbols_off_i,
      .left_track_i,
      .close_req_i,
      .modulation_i    (tlm_mod_e'(modulation_i)),
      .packet_symbols_i,
      .time_i          ('0),
      .flags_i,
      .busy_o          (busy),
      .drop_o          (drop),
      .drop_total_o    (drop_total),
      .reserve_req_o   (reserve_req),
      .reserve_beats_o (reserve_beats),
      .reserve_ok_i,
      .base_i,
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_commit_o     (wr_commit),
      .wr_beats_o      (wr_beats),
      .wr_ready_i
  );

  // Reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always @(posedge clk_i) begin
    if (!started_q) assume (!rst_ni);
  end

  // The FIFO grants a waiting write within two clocks, and admits only a request
  logic waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= wr_valid && !wr_ready_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!wr_ready_i || wr_valid);
      assume (!waiting_q || wr_ready_i);
      assume (!reserve_ok_i || reserve_req);
      // The unit's symbols take no part in a packet unless taken
      assume (!symbol_i || (!disabled_i && !symbols_off_i && !left_track_i));
    end
  end

  // Clocks a packet has been open, and clocks of closing writes
  logic [LIFE_W-1:0] life_q;
  logic [LIFE_W-1:0] closing_q;
  logic              open;
  logic              closing;

  assign open = u_packer.open_q;
  assign closing = u_packer.closing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q    <= '0;
      closing_q <= '0;
    end else begin
      life_q    <= (open && !u_packer.close) ? life_q + 1'b1 : '0;
      closing_q <= closing ? closing_q + 1'b1 : '0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      life_bound_f : assert (32'(life_q) < LifeMax);
      closing_bound_f : assert (32'(closing_q) <= ClosingMax);
      count_bound_f : assert (!open || (u_packer.count_q != '0 &&
                                        u_packer.count_q < u_packer.length_q));
    end
  end

  // Reachability
  always @(posedge clk_i) begin
    if (rst_ni) begin
      long_life_c : cover (32'(life_q) == (PACKET_MAX - 1) * Gap - 1);
      gap_close_c : cover (u_packer.gap_hit && u_packer.admitted_q);
      long_closing_c : cover (32'(closing_q) == 9);
      data_write_c : cover (u_packer.data_write);
    end
  end

  // Induction lemmas
  always @(posedge clk_i) begin
    if (rst_ni) begin
      life_lemma_f :
      assert (!open || 32'(life_q) <= (32'(u_packer.count_q) - 1) * Gap + 32'(u_packer.gap_q));
      length_lemma_f : assert (!open || 32'(u_packer.length_q) <= PACKET_MAX);
      idle_life_f : assert (open || life_q == '0);
    end
  end

  // Concurrent forms for simulation
  `MBT_ASSERT(life_bound_a, 32'(life_q) < LifeMax, clk_i, rst_ni)
  `MBT_ASSERT(closing_bound_a, 32'(closing_q) <= ClosingMax, clk_i, rst_ni)
  `MBT_ASSERT(count_bound_a,
              open |-> u_packer.count_q != '0 && u_packer.count_q < u_packer.length_q, clk_i,
              rst_ni)

endmodule
