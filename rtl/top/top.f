mbt_top.sv
