mbt_decim_coefs.sv
mbt_decim_mac.sv
mbt_comp_fir.sv
mbt_halfband.sv
mbt_halfband_engine.sv
mbt_prog_fir.sv
mbt_decim.sv
