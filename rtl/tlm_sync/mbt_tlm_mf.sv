// Root-raised-cosine matched filter on one time-shared MAC
module mbt_tlm_mf
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [MF_UNIQUE-1:0][COEF_W-1:0] coef_i,
    input  logic                             clear_i,
    input  tlm_sample_t                      sample_i,
    output tlm_sample_t                      sample_o,
    output logic                             sat_o
);

  `include "mbt_assert.svh"

  assign sample_o = '0;
  assign sat_o    = 1'b0;

  `MBT_ASSERT_KNOWN(MfValidKnown, sample_o.valid, clk_i, rst_ni)

endmodule
