// NCO steering of the telemetry demodulator. The owner of the current state
// gets its writes through and every other write is dropped, and in HOLD
// nothing passes. A loaded frequency is clamped to the tracking limits in two
// stages with the 64-bit compares split into halves, and entering host
// ownership zeroes the rate. The sweep writer sits here too.
module mbt_tlm_nco_steer
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input tlm_owner_e owner_i,
    input nco_cmd_t   host_cmd_i,
    input nco_cmd_t   loop_cmd_i,
    input freq_t      limit_lo_i,
    input freq_t      limit_hi_i,

    // Sweep
    input logic              advance_i,
    input logic              recentre_i,
    input logic              sweep_start_i,
    input logic        [8:0] sweep_index_i,
    input logic       [31:0] sweep_step_i,
    input freq_t             nco_freq_i,
    input rate_t             nco_rate_i,

    output nco_cmd_t nco_cmd_o,
    output logic     clamp_o
);

  `include "mbt_assert.svh"

  localparam int unsigned HALF_W = FREQ_W / 2;
  localparam int unsigned WRITERS = 2;
  localparam int unsigned HOST = 0;
  localparam int unsigned LOOP = 1;

  tlm_owner_e owner_prev_q;
  nco_cmd_t   sweep_cmd;
  nco_cmd_t   selected;
  nco_cmd_t   freeze_cmd;
  logic       freeze;
  logic       sweep_busy;

  // The host load also places the sweep frame
  mbt_tlm_sweep u_sweep (
      .clk_i,
      .rst_ni,
      .advance_i,
      .load_i     (host_cmd_i.valid),
      .load_freq_i(host_cmd_i.freq),
      .load_rate_i(host_cmd_i.rate),
      .recentre_i,
      .nco_freq_i,
      .nco_rate_i,
      .start_i    (sweep_start_i),
      .index_i    (sweep_index_i),
      .step_i     (sweep_step_i),
      .cmd_o      (sweep_cmd),
      .busy_o     (sweep_busy)
  );

  // Owner select
  assign freeze = owner_i == TLM_OWNER_HOST && owner_prev_q != TLM_OWNER_HOST;

  always_comb begin
    freeze_cmd         = '0;
    freeze_cmd.valid   = 1'b1;
    freeze_cmd.mode    = NCO_LOAD;
    freeze_cmd.rate_en = 1'b1;
  end

  always_comb begin
    unique case (owner_i)
      TLM_OWNER_HOST: selected = host_cmd_i.valid ? host_cmd_i : (freeze ? freeze_cmd : '0);
      TLM_OWNER_SWEEP: selected = sweep_cmd;
      TLM_OWNER_LOOP: selected = loop_cmd_i;
      default: selected = '0;
    endcase
  end

  // Stage 1: half compares of each loading writer against both limits, kept
  // apart so that synthesis does not move the owner select in front of them
  typedef struct packed {
    logic lo_upper_lt;
    logic lo_upper_eq;
    logic lo_lower_lt;
    logic hi_upper_gt;
    logic hi_upper_eq;
    logic hi_lower_gt;
  } compare_t;

  freq_t writer_freq[WRITERS];
  (* keep *) compare_t [WRITERS-1:0] writer_compare;
  compare_t compare;

  assign writer_freq[HOST] = host_cmd_i.freq;
  assign writer_freq[LOOP] = loop_cmd_i.freq;

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      writer_compare[w].lo_upper_lt = $signed(
          writer_freq[w][FREQ_W-1:HALF_W]
      ) < $signed(
          limit_lo_i[FREQ_W-1:HALF_W]
      );
      writer_compare[w].lo_upper_eq = writer_freq[w][FREQ_W-1:HALF_W]
          == limit_lo_i[FREQ_W-1:HALF_W];
      writer_compare[w].lo_lower_lt = writer_freq[w][HALF_W-1:0] < limit_lo_i[HALF_W-1:0];
      writer_compare[w].hi_upper_gt = $signed(
          writer_freq[w][FREQ_W-1:HALF_W]
      ) > $signed(
          limit_hi_i[FREQ_W-1:HALF_W]
      );
      writer_compare[w].hi_upper_eq = writer_freq[w][FREQ_W-1:HALF_W]
          == limit_hi_i[FREQ_W-1:HALF_W];
      writer_compare[w].hi_lower_gt = writer_freq[w][HALF_W-1:0] > limit_hi_i[HALF_W-1:0];
    end
  end

  // A freeze and the sweep load no frequency, so their compare does not matter
  assign compare = owner_i == TLM_OWNER_LOOP ? writer_compare[LOOP] : writer_compare[HOST];

  nco_cmd_t cmd_q;
  freq_t    limit_lo_q;
  freq_t    limit_hi_q;
  compare_t compare_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_prev_q <= TLM_OWNER_HOST;
      cmd_q        <= '0;
      limit_lo_q   <= '0;
      limit_hi_q   <= '0;
      compare_q    <= '0;
    end else begin
      owner_prev_q <= owner_i;
      cmd_q        <= selected;
      limit_lo_q   <= limit_lo_i;
      limit_hi_q   <= limit_hi_i;
      compare_q    <= compare;
    end
  end

  // Stage 2: clamp a loaded frequency
  logic below;
  logic above;
  logic clamp;

  assign below = compare_q.lo_upper_lt || (compare_q.lo_upper_eq && compare_q.lo_lower_lt);
  assign above = compare_q.hi_upper_gt || (compare_q.hi_upper_eq && compare_q.hi_lower_gt);
  assign clamp = cmd_q.valid && cmd_q.mode == NCO_LOAD && cmd_q.freq_en && (below || above);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_cmd_o <= '0;
      clamp_o   <= 1'b0;
    end else begin
      nco_cmd_o <= cmd_q;
      // A write held at a limit also stops the rate, because the NCO ignores
      // its own trips for a few clocks after a frequency write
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
  logic [2:0] taken;

  assign taken = {
    owner_i == TLM_OWNER_LOOP && loop_cmd_i.valid,
    owner_i == TLM_OWNER_SWEEP && sweep_cmd.valid,
    owner_i == TLM_OWNER_HOST && (host_cmd_i.valid || freeze)
  };

  `MBT_ASSERT(one_owner_a, $onehot0(taken), clk_i, rst_ni)
  `MBT_ASSERT(only_owner_passes_a, selected.valid == (taken != '0), clk_i, rst_ni)
  `MBT_ASSERT(none_in_hold_a, owner_i == TLM_OWNER_NONE |-> !selected.valid, clk_i, rst_ni)
  `MBT_ASSERT(sweep_adds_a, owner_i == TLM_OWNER_SWEEP && selected.valid |-> selected.mode ==
              NCO_ADD, clk_i, rst_ni)
  `MBT_ASSERT(load_inside_limits_a,
              (nco_cmd_o.valid && nco_cmd_o.mode == NCO_LOAD && nco_cmd_o.freq_en && $signed
              ($past(limit_lo_q)) <= $signed($past(limit_hi_q))) |-> ($signed(nco_cmd_o.freq)
              >= $signed($past(limit_lo_q)) && $signed(nco_cmd_o.freq) <= $signed
              ($past(limit_hi_q))), clk_i, rst_ni)
  `MBT_ASSERT(clamped_write_stops_a, clamp |=> nco_cmd_o.rate_en && nco_cmd_o.rate == '0, clk_i,
              rst_ni)
  `MBT_ASSERT_KNOWN(cmd_valid_known_a, nco_cmd_o.valid, clk_i, rst_ni)
  `MBT_COVER(sweep_write_c, owner_i == TLM_OWNER_SWEEP && sweep_cmd.valid && sweep_busy == 1'b0,
             clk_i, rst_ni)

endmodule
