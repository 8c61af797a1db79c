+incdir+../../rtl/common
../../rtl/common/mbt_pkg.sv
../../rtl/common/mbt_ram_sp.sv
../../rtl/tlm_output/mbt_tlm_symbol_fifo.sv
../mbt_tlm_symbol_fifo_props.sv
mbt_tlm_symbol_fifo_props_tb.sv
