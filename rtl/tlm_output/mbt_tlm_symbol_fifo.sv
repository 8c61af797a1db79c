// Symbol packet FIFO with a reservation for the open packet. A packet reserves
// its longest length at open, its beats are written anywhere inside the slot,
// and the header write, which comes last, commits the packet with its true
// length and returns the rest of the slot. The read side only sees committed
// beats. Writes and reads share the one RAM port and take turns when both ask.
module mbt_tlm_symbol_fifo #(
    parameter  int unsigned DEPTH   = 2048,
    parameter  int unsigned BEATS_W = 10,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               reserve_req_i,
    input  logic [BEATS_W-1:0] reserve_beats_i,
    output logic               reserve_ok_o,
    output logic [ ADDR_W-1:0] base_o,
    input  logic               wr_valid_i,
    input  logic [ ADDR_W-1:0] wr_addr_i,
    input  logic [       63:0] wr_data_i,
    input  logic               wr_commit_i,
    input  logic [BEATS_W-1:0] wr_beats_i,
    output logic               wr_ready_o,
    input  logic               rd_req_i,
    output logic               rd_grant_o,
    output logic               rd_valid_o,
    output logic [       63:0] rd_data_o,
    output logic [LEVEL_W-1:0] level_o
);

  `include "mbt_assert.svh"

  localparam int unsigned HalfW = 32;
  localparam int unsigned SumW = LEVEL_W + BEATS_W;

  logic [ ADDR_W-1:0] base_q;
  logic [ ADDR_W-1:0] rd_addr_q;
  logic [LEVEL_W-1:0] held_q;
  logic [LEVEL_W-1:0] free_q;
  logic [BEATS_W-1:0] reserved_q;
  logic               open_q;
  logic               write_won_q;
  logic               rd_valid_q;
  logic               want_write;
  logic               want_read;
  logic               grant_write;
  logic               grant_read;
  logic               commit;
  logic [ ADDR_W-1:0] ram_addr;

  // Admission against the registered free count
  assign reserve_ok_o = reserve_req_i && !open_q && (SumW'(reserve_beats_i) <= SumW'(free_q));
  assign base_o = base_q;

  // Port arbitration
  assign want_write = wr_valid_i && open_q;
  assign want_read = rd_req_i && (held_q != '0);
  assign grant_write = want_write && (!want_read || !write_won_q);
  assign grant_read = want_read && (!want_write || write_won_q);
  assign commit = grant_write && wr_commit_i;

  assign wr_ready_o = grant_write;
  assign rd_grant_o = grant_read;

  // Free beats after this clock. Admission and commit never meet, because
  // one needs the slot closed and the other open.
  logic [LEVEL_W-1:0] free_change;

  always_comb begin
    free_change = '0;
    if (reserve_ok_o) begin
      free_change = -LEVEL_W'(reserve_beats_i);
    end else if (commit) begin
      free_change = LEVEL_W'(reserved_q - wr_beats_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= '0;
      rd_addr_q   <= '0;
      held_q      <= '0;
      free_q      <= LEVEL_W'(DEPTH);
      reserved_q  <= '0;
      open_q      <= 1'b0;
      write_won_q <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      if (reserve_ok_o) begin
        open_q     <= 1'b1;
        reserved_q <= reserve_beats_i;
      end else if (commit) begin
        open_q     <= 1'b0;
        reserved_q <= '0;
        base_q     <= base_q + ADDR_W'(wr_beats_i);
      end

      if (grant_read) begin
        rd_addr_q <= rd_addr_q + 1'b1;
      end

      held_q <= held_q + (commit ? LEVEL_W'(wr_beats_i) : '0) - LEVEL_W'(grant_read);
      free_q <= free_q + free_change + LEVEL_W'(grant_read);

      if (want_write && want_read) begin
        write_won_q <= grant_write;
      end
      rd_valid_q <= grant_read;
    end
  end

  // RAM as two 32-bit halves, the width of the available macro
  assign ram_addr = grant_write ? wr_addr_i : rd_addr_q;

  for (genvar half = 0; half < 2; half++) begin : g_half
    mbt_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(HalfW)
    ) u_ram (
        .clk_i,
        .ce_i   (grant_write || grant_read),
        .we_i   (grant_write),
        .addr_i (ram_addr),
        .wdata_i(wr_data_i[half*HalfW+:HalfW]),
        .rdata_o(rd_data_o[half*HalfW+:HalfW])
    );
  end

  assign rd_valid_o = rd_valid_q;
  assign level_o = LEVEL_W'(DEPTH) - free_q;

  // Checks
  logic [ADDR_W-1:0] write_offset;

  assign write_offset = wr_addr_i - base_q;

  `MBT_ASSERT(level_bound_a, SumW'(held_q) + SumW'(reserved_q) <= SumW'(DEPTH), clk_i, rst_ni)
  `MBT_ASSERT(free_count_a, SumW'(free_q) == SumW'(DEPTH) - SumW'(held_q) - SumW'(reserved_q),
              clk_i, rst_ni)
  `MBT_ASSERT(no_underflow_a, grant_read |-> held_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(write_in_slot_a, wr_valid_i |-> open_q && SumW'(write_offset) < SumW'(reserved_q),
              clk_i, rst_ni)
  `MBT_ASSERT(
      commit_fits_a,
      wr_valid_i && wr_commit_i |-> wr_beats_i <= reserved_q && wr_beats_i != '0 && write_offset == '0,
      clk_i, rst_ni)
  `MBT_ASSERT(reserve_closed_a, reserve_req_i |-> !open_q, clk_i, rst_ni)
  `MBT_ASSERT(reserve_fits_a,
              reserve_ok_o |-> SumW'(held_q) + SumW'(reserve_beats_i) <= SumW'(DEPTH), clk_i,
              rst_ni)
  `MBT_ASSERT(address_balance_a, ADDR_W'(base_q - rd_addr_q) == ADDR_W'(held_q), clk_i, rst_ni)
  `MBT_ASSERT(open_reserved_a, open_q == (reserved_q != '0), clk_i, rst_ni)
  `MBT_ASSERT(write_hold_a, wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(wr_data_i)
                            && $stable(wr_addr_i) && $stable(wr_commit_i), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(read_known_a, rd_valid_q ? rd_data_o : '0, clk_i, rst_ni)
  `MBT_COVER(both_ask_c, want_write && want_read, clk_i, rst_ni)
  `MBT_COVER(refused_c, reserve_req_i && !reserve_ok_o, clk_i, rst_ni)
  `MBT_COVER(short_commit_c, commit && wr_beats_i < reserved_q, clk_i, rst_ni)

endmodule
