+incdir+../../rtl/common
../../rtl/output/mbt_axis_tx.sv
../mbt_axis_tx_props.sv
mbt_axis_tx_props_tb.sv
