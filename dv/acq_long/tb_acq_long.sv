// Long acquisition statistics: the acquisition bench under another name
module tb_acq_long;
  tb_acq u_bench ();
endmodule
