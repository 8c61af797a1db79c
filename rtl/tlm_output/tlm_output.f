mbt_tlm_soft.sv
mbt_tlm_symbol_fifo.sv
mbt_tlm_symbol_packer.sv
mbt_tlm_record_builder.sv
mbt_tlm_queue_arbiter.sv
mbt_tlm_output.sv
