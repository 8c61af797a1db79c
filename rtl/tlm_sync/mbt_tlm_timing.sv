// Symbol timing recovery
module mbt_tlm_timing
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  tlm_timing_cfg_t    cfg_i,
    input  logic               run_i,
    input  logic               hold_i,
    input  logic               clear_i,
    input  tlm_sample_t        sample_i,
    output tlm_interp_t        interp_o,
    output logic               flag_o,
    output logic               sat_o,
    output logic signed [31:0] rate_offset_o,
    output logic               slip_o
);

  `include "mbt_assert.svh"

  assign interp_o      = '0;
  assign flag_o        = 1'b0;
  assign sat_o         = 1'b0;
  assign rate_offset_o = '0;
  assign slip_o        = 1'b0;

  `MBT_ASSERT_KNOWN(TimingValidKnown, interp_o.valid, clk_i, rst_ni)

endmodule
