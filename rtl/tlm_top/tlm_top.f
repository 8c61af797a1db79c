mbt_tlm_top.sv
