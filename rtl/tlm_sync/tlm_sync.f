+incdir+../common
mbt_tlm_agc.sv
mbt_tlm_mf.sv
mbt_tlm_band_edge.sv
mbt_tlm_timing.sv
