// Long demodulator runs: the top-level bench under another name
module tb_tlm_top_long;
  tb_tlm_top u_bench ();
endmodule
