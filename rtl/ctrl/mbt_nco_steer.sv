// NCO steering mux. Only the unit that owns the NCO in the current state gets
// its writes through, and writes of every other unit are dropped. A loaded
// frequency at or beyond a tracking limit is clamped to it in two stages, with
// the 64-bit compares split into halves. Entering host ownership zeroes the rate, so the
// NCO stays at the frequency it had.
module mbt_nco_steer
  import mbt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  nco_owner_e owner_i,
    input  nco_cmd_t   host_cmd_i,
    input  nco_cmd_t   acq_cmd_i,
    input  nco_cmd_t   track_cmd_i,
    input  nco_cmd_t   holdover_cmd_i,
    input  freq_t      limit_lo_i,
    input  freq_t      limit_hi_i,
    output nco_cmd_t   nco_cmd_o,
    output logic       clamp_o
);

  `include "mbt_assert.svh"

  localparam int unsigned HALF_W = FREQ_W / 2;

  nco_owner_e owner_prev_q;
  nco_cmd_t   selected;
  nco_cmd_t   freeze_cmd;
  logic       freeze;

  // Owner select
  assign freeze = owner_i == OWNER_HOST && owner_prev_q != OWNER_HOST;

  always_comb begin
    freeze_cmd         = '0;
    freeze_cmd.valid   = 1'b1;
    freeze_cmd.mode    = NCO_LOAD;
    freeze_cmd.rate_en = 1'b1;
  end

  always_comb begin
    unique case (owner_i)
      OWNER_HOST: selected = host_cmd_i.valid ? host_cmd_i : (freeze ? freeze_cmd : '0);
      OWNER_ACQ: selected = acq_cmd_i;
      OWNER_TRACK: selected = track_cmd_i;
      default: selected = holdover_cmd_i;
    endcase
  end

  // Stage 1: half compares of every writer against both limits. The owner
  // picks among the results, so the compares start at the writers' registers
  // and not at the sequencer state.
  localparam int unsigned WRITERS = 4;

  typedef struct packed {
    logic lo_upper_lt;
    logic lo_upper_eq;
    logic lo_lower_le;
    logic hi_upper_gt;
    logic hi_upper_eq;
    logic hi_lower_ge;
  } compare_t;

  // Synthesis would share one set of comparators behind the owner select,
  // which puts the select back in front of them, so the results are kept
  freq_t                          writer_freq    [WRITERS];
  (* keep *) compare_t [WRITERS-1:0] writer_compare;
  compare_t                       compare;

  // A host freeze and an empty host slot load no frequency, so the host
  // compare may look at the host frequency alone
  assign writer_freq[OWNER_HOST]     = host_cmd_i.freq;
  assign writer_freq[OWNER_ACQ]      = acq_cmd_i.freq;
  assign writer_freq[OWNER_TRACK]    = track_cmd_i.freq;
  assign writer_freq[OWNER_HOLDOVER] = holdover_cmd_i.freq;

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      writer_compare[w].lo_upper_lt = $signed(
          writer_freq[w][FREQ_W-1:HALF_W]
      ) < $signed(
          limit_lo_i[FREQ_W-1:HALF_W]
      );
      writer_compare[w].lo_upper_eq = writer_freq[w][FREQ_W-1:HALF_W]
          == limit_lo_i[FREQ_W-1:HALF_W];
      writer_compare[w].lo_lower_le = writer_freq[w][HALF_W-1:0] <= limit_lo_i[HALF_W-1:0];
      writer_compare[w].hi_upper_gt = $signed(
          writer_freq[w][FREQ_W-1:HALF_W]
      ) > $signed(
          limit_hi_i[FREQ_W-1:HALF_W]
      );
      writer_compare[w].hi_upper_eq = writer_freq[w][FREQ_W-1:HALF_W]
          == limit_hi_i[FREQ_W-1:HALF_W];
      writer_compare[w].hi_lower_ge = writer_freq[w][HALF_W-1:0] >= limit_hi_i[HALF_W-1:0];
    end
  end

  always_comb begin
    unique case (owner_i)
      OWNER_HOST: compare = writer_compare[OWNER_HOST];
      OWNER_ACQ: compare = writer_compare[OWNER_ACQ];
      OWNER_TRACK: compare = writer_compare[OWNER_TRACK];
      default: compare = writer_compare[OWNER_HOLDOVER];
    endcase
  end

  nco_cmd_t cmd_q;
  freq_t    limit_lo_q;
  freq_t    limit_hi_q;
  logic     lo_upper_lt_q;
  logic     lo_upper_eq_q;
  logic     lo_lower_le_q;
  logic     hi_upper_gt_q;
  logic     hi_upper_eq_q;
  logic     hi_lower_ge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_prev_q  <= OWNER_HOST;
      cmd_q         <= '0;
      limit_lo_q    <= '0;
      limit_hi_q    <= '0;
      lo_upper_lt_q <= 1'b0;
      lo_upper_eq_q <= 1'b0;
      lo_lower_le_q <= 1'b0;
      hi_upper_gt_q <= 1'b0;
      hi_upper_eq_q <= 1'b0;
      hi_lower_ge_q <= 1'b0;
    end else begin
      owner_prev_q  <= owner_i;
      cmd_q         <= selected;
      limit_lo_q    <= limit_lo_i;
      limit_hi_q    <= limit_hi_i;
      lo_upper_lt_q <= compare.lo_upper_lt;
      lo_upper_eq_q <= compare.lo_upper_eq;
      lo_lower_le_q <= compare.lo_lower_le;
      hi_upper_gt_q <= compare.hi_upper_gt;
      hi_upper_eq_q <= compare.hi_upper_eq;
      hi_lower_ge_q <= compare.hi_lower_ge;
    end
  end

  // Stage 2: clamp a loaded frequency
  // A write exactly at a limit counts as clamped. The loop filters limit
  // their own written frequency to the tracking limits and keep their rate,
  // and that rate must be stopped at the limit like any other.
  logic below;
  logic above;
  logic clamp;

  assign below = lo_upper_lt_q || (lo_upper_eq_q && lo_lower_le_q);
  assign above = hi_upper_gt_q || (hi_upper_eq_q && hi_lower_ge_q);
  assign clamp = cmd_q.valid && cmd_q.mode == NCO_LOAD && cmd_q.freq_en && (below || above);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_cmd_o <= '0;
      clamp_o   <= 1'b0;
    end else begin
      nco_cmd_o <= cmd_q;
      // A write held at a limit also stops the rate. The NCO drops its own
      // trips for four clocks after a frequency write, so an outward rate
      // would carry it past the limit before its clamp acts.
      if (clamp) begin
        nco_cmd_o.freq    <= below ? limit_lo_q : limit_hi_q;
        nco_cmd_o.rate_en <= 1'b1;
        nco_cmd_o.rate    <= '0;
      end
      clamp_o <= clamp;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  logic [3:0] taken;

  assign taken = {
    owner_i == OWNER_HOLDOVER && holdover_cmd_i.valid,
    owner_i == OWNER_TRACK && track_cmd_i.valid,
    owner_i == OWNER_ACQ && acq_cmd_i.valid,
    owner_i == OWNER_HOST && (host_cmd_i.valid || freeze)
  };

  `MBT_ASSERT(one_owner_a, $onehot0(taken), clk_i, rst_ni)
  `MBT_ASSERT(only_owner_passes_a, selected.valid == (taken != '0), clk_i, rst_ni)
  `MBT_ASSERT(load_inside_limits_a,
              (nco_cmd_o.valid && nco_cmd_o.mode == NCO_LOAD && nco_cmd_o.freq_en && $signed
              ($past(limit_lo_q)) <= $signed($past(limit_hi_q))) |-> ($signed(nco_cmd_o.freq)
              >= $signed($past(limit_lo_q)) && $signed(nco_cmd_o.freq) <= $signed
              ($past(limit_hi_q))), clk_i, rst_ni)
  `MBT_ASSERT(clamped_write_stops_a, clamp |=> nco_cmd_o.rate_en && nco_cmd_o.rate == '0, clk_i,
              rst_ni)
  `MBT_ASSERT(load_at_limit_stops_a,
              (nco_cmd_o.valid && nco_cmd_o.mode == NCO_LOAD && nco_cmd_o.freq_en && (nco_cmd_o.freq
              == $past(limit_lo_q) || nco_cmd_o.freq == $past(limit_hi_q))) |-> (nco_cmd_o.rate_en
              && nco_cmd_o.rate == '0), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(cmd_valid_known_a, nco_cmd_o.valid, clk_i, rst_ni)

endmodule
