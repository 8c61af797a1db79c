// Long demodulator runs: the demodulator bench unchanged
module tb_tlm_demod_long;
  tb_tlm_demod u_bench ();
endmodule
