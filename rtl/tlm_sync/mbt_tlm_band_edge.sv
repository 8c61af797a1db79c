// Band-edge frequency detector
module mbt_tlm_band_edge
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  tlm_filter_cfg_t cfg_i,
    input  logic            clear_i,
    input  tlm_sample_t     sample_i,
    output tlm_be_error_t   error_o
);

  `include "mbt_assert.svh"

  assign error_o = '0;

  `MBT_ASSERT_KNOWN(BandEdgeValidKnown, error_o.valid, clk_i, rst_ni)

endmodule
