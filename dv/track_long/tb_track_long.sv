// Long phase-noise runs: the tracking bench without the AGC
module tb_track_long;
  tb_track #(.WITH_AGC(1'b0)) u_bench ();
endmodule
