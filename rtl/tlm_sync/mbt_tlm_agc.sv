// Log-domain AGC of the telemetry demodulator
module mbt_tlm_agc
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tlm_agc_cfg_t             cfg_i,
    input  logic                     run_i,
    input  logic                     hold_i,
    input  logic                     clear_i,
    input  tlm_chain_sample_t        sample_i,
    input  tlm_sample_t              mf_i,
    output tlm_sample_t              sample_o,
    output logic signed [LOG2_W-1:0] gain_o,
    output logic                     limit_o,
    output logic                     sat_o
);

  `include "mbt_assert.svh"

  assign sample_o = '0;
  assign gain_o   = '0;
  assign limit_o  = 1'b0;
  assign sat_o    = 1'b0;

  `MBT_ASSERT_KNOWN(AgcValidKnown, sample_o.valid, clk_i, rst_ni)

endmodule
