# Mashhad-BTR timing constraints, times in picoseconds

set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# A fifth of the period is left outside the block on both sides. Every input
# but the clock, the reset and PPS included, gets a delay, so that a unit
# synthesized alone with this file is constrained the same way.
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

# Asynchronous inputs
# The reset input is asserted asynchronously and released through the
# two-flop reset synchronizer, so no path from the port has a timing
# requirement. At the top only the synchronizer flops see it.
set_false_path -from [get_ports rst_ni]

# PPS arrives at any time and enters through a two-flop synchronizer, so its
# first flop is allowed to go metastable. Units synthesized alone have no PPS
# port, hence the check.
set pps_port [get_ports -quiet pps_i]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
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
