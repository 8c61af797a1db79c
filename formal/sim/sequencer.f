+incdir+../../rtl/common
../../rtl/common/mbt_pkg.sv
../../rtl/ctrl/mbt_sequencer.sv
../mbt_sequencer_props.sv
mbt_sequencer_props_tb.sv
