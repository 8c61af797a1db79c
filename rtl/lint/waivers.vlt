`verilator_config
// Lint waivers for the shipped build, each with its reason.

// The packages publish widths and offsets for every unit, and not every unit uses all of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Assertions sample the reset inside disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset. Simulation only.
lint_off -rule SYNCASYNCNET

// The loop rate in the tracking status is read by the holdover unit alone;
// the register file and the record builder take the other fields.
lint_off -rule UNUSEDSIGNAL -file "*/mbt_apb_regs.sv" -match "*'track_status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/mbt_record_builder.sv" -match "*'track_status_i'*"

// The status packet copies only some fields of the demodulator and NCO status;
// the pulses, loop states and NCO flags are read by the packer or not at all.
lint_off -rule UNUSEDSIGNAL -file "*/mbt_tlm_record_builder.sv" -match "*'demod_status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/mbt_tlm_record_builder.sv" -match "*'nco_status_i'*"
