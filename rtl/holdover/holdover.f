mbt_holdover.sv
