+incdir+../common
mbt_tlm_agc.sv
mbt_tlm_mf.sv
mbt_tlm_band_edge.sv
mbt_tlm_split_add.sv
mbt_tlm_farrow.sv
mbt_tlm_gardner.sv
mbt_tlm_timing_loop.sv
mbt_tlm_timing.sv
