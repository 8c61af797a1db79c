// Exclusion list of rejected candidates. Four entries hold a line offset from
// the frame and a count of sweep ends left, and a fifth range follows the best
// line during a sideband search. Every range is turned into window centres of
// the present spectrum for the peak search.
module mbt_acq_exclusion
  import mbt_pkg::*;
#(
    localparam int unsigned ENTRIES = 4,
    localparam int unsigned RANGES  = ENTRIES + 1,
    localparam int unsigned EXCL_W  = 22
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [         7:0] excl_bins_i,
    input  logic        [         7:0] excl_sweeps_i,
    input  logic                       clear_i,
    input  logic                       insert_i,
    input  logic signed [OFFSET_W-1:0] insert_offset_i,
    input  logic                       age_i,
    input  logic signed [OFFSET_W-1:0] nco_offset_i,
    input  logic                       best_valid_i,
    input  logic signed [OFFSET_W-1:0] best_line_i,
    output logic        [  RANGES-1:0] valid_o,
    output logic signed [  EXCL_W-1:0] lo_o           [RANGES],
    output logic signed [  EXCL_W-1:0] hi_o           [RANGES]
);

  `include "mbt_assert.svh"

  localparam int unsigned DC_BIN = FFT_POINTS / 2;

  typedef struct packed {
    logic                       valid;
    logic signed [OFFSET_W-1:0] offset;
    logic [7:0]                 count;
  } excl_entry_t;

  excl_entry_t excl_q[ENTRIES];

  // Free entries rank lowest, then entries by count. The pairwise tournament
  // keeps the lower index on a tie.
  logic [8:0] excl_rank[ENTRIES];
  logic [1:0] excl_pair_low;
  logic [1:0] excl_pair_high;
  logic [1:0] excl_slot;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      excl_rank[e] = excl_q[e].valid ? {1'b1, excl_q[e].count} : '0;
    end
    excl_pair_low = (excl_rank[1] < excl_rank[0]) ? 2'd1 : 2'd0;
    excl_pair_high = (excl_rank[3] < excl_rank[2]) ? 2'd3 : 2'd2;
    excl_slot      = (excl_rank[excl_pair_high] < excl_rank[excl_pair_low]) ? excl_pair_high :
        excl_pair_low;
  end

  // The slot is registered, since the list never changes on the clock
  // before an insert.
  logic [1:0] excl_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_slot_q <= '0;
    end else begin
      excl_slot_q <= excl_slot;
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_q <= '{default: '0};
    end else if (clear_i) begin
      excl_q <= '{default: '0};
    end else if (insert_i) begin
      if (excl_sweeps_i != '0) begin
        excl_q[excl_slot_q] <= '{valid: 1'b1, offset: insert_offset_i, count: excl_sweeps_i};
      end
    end else if (age_i) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (excl_q[e].valid) begin
          excl_q[e].count <= excl_q[e].count - 1'b1;
          if (excl_q[e].count <= 8'd1) begin
            excl_q[e].valid <= 1'b0;
          end
        end
      end
    end
  end

  // Ranges in bins of the current spectrum. The list and the NCO offset change
  // at least a capture before the peak search reads the ranges, so two
  // register stages cost nothing.
  logic signed [  EXCL_W-1:0] excl_centre_q[RANGES];
  logic signed [  EXCL_W-1:0] excl_lo_q    [RANGES];
  logic signed [  EXCL_W-1:0] excl_hi_q    [RANGES];
  logic signed [  EXCL_W-1:0] below_dc_q;
  // Local copy of the NCO offset, which drives many subtractors in the unit
  (* keep *)logic signed [OFFSET_W-1:0] nco_local_q;
  logic signed [  EXCL_W-1:0] above_dc_q;

  // The DC bin goes in with the half-width, so every stage adds two terms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_centre_q <= '{default: '0};
      excl_lo_q     <= '{default: '0};
      excl_hi_q     <= '{default: '0};
      below_dc_q    <= '0;
      above_dc_q    <= '0;
      nco_local_q   <= '0;
    end else begin
      nco_local_q <= nco_offset_i;
      below_dc_q  <= EXCL_W'(DC_BIN) - EXCL_W'(excl_bins_i);
      above_dc_q  <= EXCL_W'(DC_BIN) + EXCL_W'(excl_bins_i);
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        excl_centre_q[e] <= EXCL_W'(excl_q[e].offset) - EXCL_W'(nco_local_q);
      end
      excl_centre_q[ENTRIES] <= EXCL_W'(best_line_i) - EXCL_W'(nco_local_q);
      for (int unsigned e = 0; e < RANGES; e++) begin
        excl_lo_q[e] <= excl_centre_q[e] + below_dc_q;
        excl_hi_q[e] <= excl_centre_q[e] + above_dc_q;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      valid_o[e] = excl_q[e].valid;
    end
    valid_o[ENTRIES] = best_valid_i;
  end

  assign lo_o = excl_lo_q;
  assign hi_o = excl_hi_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_excl_check
    `MBT_ASSERT(excl_count_live_a, excl_q[e].valid |-> excl_q[e].count != '0, clk_i, rst_ni)
  end
  `MBT_ASSERT(excl_one_insert_a, insert_i && !clear_i && excl_sweeps_i != '0 |=> excl_q[$past
                                 (excl_slot_q)].valid, clk_i, rst_ni)
  `MBT_ASSERT(excl_slot_settled_a, insert_i |-> excl_slot_q == excl_slot, clk_i, rst_ni)
  `MBT_ASSERT(excl_one_change_a, !(insert_i && age_i), clk_i, rst_ni)

endmodule
