mbt_holdover_sums.sv
mbt_holdover_engine.sv
mbt_holdover_tracker.sv
mbt_holdover.sv
