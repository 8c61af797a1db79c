+incdir+../../rtl/common
../../rtl/common/mbt_pkg.sv
../../rtl/common/mbt_ram_sp.sv
../../rtl/output/mbt_record_fifo.sv
../../rtl/output/mbt_axis_tx.sv
../mbt_record_stream_props.sv
mbt_record_stream_props_tb.sv
