mbt_tlm_frontend.sv
mbt_tlm_decim.sv
