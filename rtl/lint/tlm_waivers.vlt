`verilator_config
// Lint waivers of the demodulator's units, each with its reason.

// The decimation chain takes its settings and flags in the shared structs and
// reads only the halfband count and the front-end saturation bits of them.
lint_off -rule UNUSEDSIGNAL -file "*/mbt_tlm_decim.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/mbt_tlm_decim.sv" -match "*'sat_i'*"

// With the demodulator's decimation chain as the top, Verilator compares the
// reduction function's local word with a signal of the enclosing multiplier
// module, which the function cannot see.
lint_off -rule VARHIDDEN -file "*/mbt_carry_save_tree.sv" -match "*'next'*"

// The front end reads every setting but the halfband count, which belongs to
// the decimation chain.
lint_off -rule UNUSEDSIGNAL -file "*/mbt_tlm_frontend.sv" -match "*'cfg_i'*"

// The units are checked with one file list, so the chain's coefficient package
// is elaborated with the front end alone as the top.
lint_off -rule UNUSEDPARAM -file "*/mbt_decim_coefs.sv"
