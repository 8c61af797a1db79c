// Record FIFO in a single-port RAM. A record is admitted only when all of its
// beats fit, and its beats become readable only once the last one is written,
// so the reader never sees part of a record. Writes and reads share the one
// RAM port and take turns when both ask in the same clock.
module mbt_record_fifo #(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = ADDR_W + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               admit_req_i,
    input  logic [        3:0] admit_beats_i,
    output logic               admit_ok_o,
    input  logic               wr_valid_i,
    input  logic [       63:0] wr_data_i,
    input  logic               wr_last_i,
    output logic               wr_ready_o,
    input  logic               rd_req_i,
    output logic               rd_grant_o,
    output logic               rd_valid_o,
    output logic [       63:0] rd_data_o,
    output logic [LEVEL_W-1:0] level_o
);

  `include "mbt_assert.svh"

  logic [ ADDR_W-1:0] wr_addr_q;
  logic [ ADDR_W-1:0] rd_addr_q;
  logic [LEVEL_W-1:0] reserved_q;
  logic [LEVEL_W-1:0] free_q;
  logic [LEVEL_W-1:0] committed_q;
  logic               open_q;
  logic [        3:0] remaining_q;
  logic [        3:0] record_beats_q;
  logic               write_won_q;
  logic               rd_valid_q;
  logic               want_write;
  logic               want_read;
  logic               grant_write;
  logic               grant_read;
  logic               commit;
  logic [LEVEL_W+3:0] reserved_after;
  logic               fits;

  // Admission against a registered count of free beats, so the builder's
  // queue head and the admission meet in a compare, not an add and a compare
  assign reserved_after = (LEVEL_W + 4)'(reserved_q) + (LEVEL_W + 4)'(admit_beats_i);
  assign fits = (LEVEL_W + 4)'(admit_beats_i) <= (LEVEL_W + 4)'(free_q);
  assign admit_ok_o = admit_req_i && !open_q && fits;

  // Both outcomes of the admission are counted ahead, and the admission only
  // picks one, to keep the room check off the count adders
  logic [LEVEL_W-1:0] reserved_admit;
  logic [LEVEL_W-1:0] reserved_keep;
  logic [LEVEL_W-1:0] free_admit;
  logic [LEVEL_W-1:0] free_keep;

  assign reserved_admit = LEVEL_W'(reserved_after) - LEVEL_W'(grant_read);
  assign reserved_keep  = reserved_q - LEVEL_W'(grant_read);
  assign free_admit     = free_q - LEVEL_W'(admit_beats_i) + LEVEL_W'(grant_read);
  assign free_keep      = free_q + LEVEL_W'(grant_read);

  // Port arbitration
  assign want_write = wr_valid_i && open_q;
  assign want_read = rd_req_i && (committed_q != '0);
  assign grant_write = want_write && (!want_read || !write_won_q);
  assign grant_read = want_read && (!want_write || write_won_q);
  assign commit = grant_write && wr_last_i;

  assign wr_ready_o = grant_write;
  assign rd_grant_o = grant_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      reserved_q     <= '0;
      free_q         <= LEVEL_W'(DEPTH);
      committed_q    <= '0;
      open_q         <= 1'b0;
      remaining_q    <= '0;
      record_beats_q <= '0;
      write_won_q    <= 1'b0;
      rd_valid_q     <= 1'b0;
    end else begin
      if (admit_ok_o) begin
        open_q         <= 1'b1;
        remaining_q    <= admit_beats_i;
        record_beats_q <= admit_beats_i;
      end else if (grant_write) begin
        open_q      <= !wr_last_i;
        remaining_q <= remaining_q - 1'b1;
      end

      if (grant_write) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (grant_read) begin
        rd_addr_q <= rd_addr_q + 1'b1;
      end

      reserved_q  <= admit_ok_o ? reserved_admit : reserved_keep;
      free_q      <= admit_ok_o ? free_admit : free_keep;
      committed_q <= committed_q + (commit ? LEVEL_W'(record_beats_q) : '0) - LEVEL_W'(grant_read);

      if (want_write && want_read) begin
        write_won_q <= grant_write;
      end
      rd_valid_q <= grant_read;
    end
  end

  mbt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(64)
  ) u_ram (
      .clk_i,
      .ce_i   (grant_write || grant_read),
      .we_i   (grant_write),
      .addr_i (grant_write ? wr_addr_q : rd_addr_q),
      .wdata_i(wr_data_i),
      .rdata_o(rd_data_o)
  );

  assign rd_valid_o = rd_valid_q;
  assign level_o = reserved_q;

  // Checks
  `MBT_ASSERT(level_bound_a, reserved_q <= LEVEL_W'(DEPTH) && committed_q <= reserved_q, clk_i,
              rst_ni)
  `MBT_ASSERT(no_underflow_a, grant_read |-> committed_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(no_overflow_a, grant_write |-> open_q && remaining_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(admit_fits_a, admit_ok_o |-> reserved_after <= (LEVEL_W + 4)'(DEPTH), clk_i, rst_ni)
  `MBT_ASSERT(free_count_a, free_q == LEVEL_W'(DEPTH) - reserved_q, clk_i, rst_ni)
  `MBT_ASSERT(admit_closed_a, admit_req_i |-> !open_q, clk_i, rst_ni)
  `MBT_ASSERT(write_in_record_a, wr_valid_i |-> open_q, clk_i, rst_ni)
  `MBT_ASSERT(record_length_a, grant_write |-> wr_last_i == (remaining_q == 4'd1), clk_i, rst_ni)
  `MBT_ASSERT(commit_balance_a,
              reserved_q == committed_q + (open_q ? LEVEL_W'(record_beats_q) : '0), clk_i, rst_ni)
  `MBT_ASSERT(address_balance_a,
              ADDR_W'(wr_addr_q - rd_addr_q) == ADDR_W'(reserved_q - LEVEL_W'(remaining_q)), clk_i,
              rst_ni)
  `MBT_ASSERT(write_hold_a, wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(wr_data_i), clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(read_known_a, rd_valid_q ? rd_data_o : '0, clk_i, rst_ni)
  `MBT_COVER(both_ask_c, want_write && want_read, clk_i, rst_ni)
  `MBT_COVER(refused_c, admit_req_i && !admit_ok_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Beat balance over the whole run
  logic [31:0] written_count_q;
  logic [31:0] read_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_count_q <= '0;
      read_count_q    <= '0;
    end else begin
      written_count_q <= written_count_q + 32'(grant_write);
      read_count_q    <= read_count_q + 32'(grant_read);
    end
  end

  `MBT_ASSERT(beat_balance_a, written_count_q - read_count_q == 32'(reserved_q) - 32'(remaining_q),
              clk_i, rst_ni)

  // The same count rules, one expression each, for a formal proof
  always @(posedge clk_i) begin
    if (rst_ni) begin
      level_bound_f : assert (reserved_q <= LEVEL_W'(DEPTH));
      committed_bound_f : assert (committed_q <= reserved_q);
      underflow_f : assert (!(grant_read && committed_q == '0));
      overflow_f : assert (!(grant_write && remaining_q == '0));
      commit_balance_f :
      assert (reserved_q == committed_q + (open_q ? LEVEL_W'(record_beats_q) : '0));
      address_balance_f :
      assert (ADDR_W'(wr_addr_q - rd_addr_q) == ADDR_W'(reserved_q - LEVEL_W'(remaining_q)));
      admit_fits_f : assert (!admit_ok_o || reserved_after <= (LEVEL_W + 4)'(DEPTH));
    end
  end
`endif

endmodule
