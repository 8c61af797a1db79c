mbt_tlm_frontend.sv
