+incdir+.
mbt_pkg.sv
mbt_sync.sv
mbt_reset_sync.sv
mbt_round_sat.sv
mbt_carry_save_tree.sv
mbt_prefix_add.sv
mbt_lane_delay.sv
mbt_ram_sp.sv
mbt_divider.sv
