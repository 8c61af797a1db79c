+incdir+../../rtl/common
../../rtl/common/mbt_pkg.sv
../../rtl/common/mbt_ram_sp.sv
../../rtl/output/mbt_record_fifo.sv
../mbt_record_fifo_props.sv
mbt_record_fifo_props_tb.sv
