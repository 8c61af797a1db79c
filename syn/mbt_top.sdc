# Mashhad-BTR timing constraints, times in picoseconds

set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# A fifth of the period is left outside the block on both sides. Every input
# but the clock gets a delay, rst_ni and pps_i included, because in a unit
# laid out alone these are the outputs of the reset and PPS synchronizers and
# are timed like any other register output.
set_input_delay -clock clk -max 330 [all_inputs -no_clocks]
set_input_delay -clock clk -min 30 [all_inputs -no_clocks]
set_output_delay -clock clk -max 330 [all_outputs]
set_output_delay -clock clk -min 30 [all_outputs]
set_load 2.0 [all_outputs]

# Fan-out limit
# Without it synthesis leaves wide nets such as a CORDIC direction bit on a
# single small driver for layout to repair, and the netlist timing before
# layout is then off by a few hundred picoseconds on those paths.
set_max_fanout 16 [current_design]

# Chip reset and PPS pins
# Only mbt_top and mbt_tlm_top hold the synchronizers u_reset_sync and
# u_pps_sync, and only there are rst_ni and pps_i pins of the chip. The paths
# from these pins into the synchronizers are cut, because reset is released
# and PPS arrives at any time and the first flop of each is allowed to go
# metastable. In a unit the same port names carry synchronized signals, so
# nothing is cut there. The checks on the cell lists matter, because an
# exception with an empty -to list would cut every path from the port.
set reset_sync_cells [get_cells -quiet u_reset_sync/*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from [get_ports rst_ni] -to $reset_sync_cells
}
set pps_sync_cells [get_cells -quiet u_pps_sync/*]
if {[llength $pps_sync_cells] > 0} {
  set_false_path -from [get_ports pps_i] -to $pps_sync_cells
}

# Reset tree before placement
# Recovery and removal checks on the asynchronous reset pins are cut while
# the reset net is still one unbuffered net of several thousand loads, whose
# delay means nothing yet. The synthesis script sets time_data_pins_only.
# Layout reads this file without it, so these checks are timed there once
# the reset tree is buffered.
if {[info exists time_data_pins_only] && $time_data_pins_only} {
  set_false_path -to [all_registers -async_pins]
}
