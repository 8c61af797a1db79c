`verilator_config
// Lint waivers for the shipped build, each with its reason.

// The packages publish widths and offsets for every unit, and not every unit uses all of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Assertions sample the reset inside disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset. Simulation only.
lint_off -rule SYNCASYNCNET
