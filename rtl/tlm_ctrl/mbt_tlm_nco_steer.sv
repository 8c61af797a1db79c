// NCO steering of the telemetry demodulator. The receiver's steering mux does
// the owner select and the clamp, with the sweep in the acquisition's place
// and no writer in the holdover's, so nothing passes in HOLD. The sweep writer
// sits here too.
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

  nco_owner_e owner;
  nco_cmd_t   sweep_cmd;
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

  // Owner select and clamp
  always_comb begin
    unique case (owner_i)
      TLM_OWNER_HOST:  owner = OWNER_HOST;
      TLM_OWNER_SWEEP: owner = OWNER_ACQ;
      TLM_OWNER_LOOP:  owner = OWNER_TRACK;
      default:         owner = OWNER_HOLDOVER;
    endcase
  end

  mbt_nco_steer u_steer (
      .clk_i,
      .rst_ni,
      .owner_i       (owner),
      .host_cmd_i,
      .acq_cmd_i     (sweep_cmd),
      .track_cmd_i   (loop_cmd_i),
      .holdover_cmd_i('0),
      .limit_lo_i,
      .limit_hi_i,
      .nco_cmd_o,
      .clamp_o
  );

  // Checks
  `MBT_ASSERT(none_in_hold_a, owner_i == TLM_OWNER_NONE |=> ##1 !nco_cmd_o.valid, clk_i, rst_ni)
  `MBT_ASSERT(sweep_adds_a, owner_i == TLM_OWNER_SWEEP && sweep_cmd.valid |-> sweep_cmd.mode ==
              NCO_ADD, clk_i, rst_ni)
  `MBT_COVER(sweep_write_c, owner_i == TLM_OWNER_SWEEP && sweep_cmd.valid && !sweep_busy, clk_i,
             rst_ni)

endmodule
