`verilator_config
// The decimation list brings its coefficient package, whose tables only the
// receiver's engines read.
lint_off -rule UNUSEDPARAM -file "*mbt_decim_coefs.sv"
