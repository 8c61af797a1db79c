+incdir+../../rtl/common
../../rtl/common/mbt_pkg.sv
../../rtl/tlm_common/mbt_tlm_pkg.sv
../../rtl/tlm_output/mbt_tlm_symbol_packer.sv
../mbt_tlm_packet_life_props.sv
mbt_tlm_packet_life_props_tb.sv
