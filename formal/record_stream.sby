[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang mbt_pkg.sv mbt_ram_sp.sv mbt_record_fifo.sv mbt_axis_tx.sv mbt_record_stream_props.sv --top mbt_record_stream_props
prep -top mbt_record_stream_props

[files]
rtl/common/mbt_pkg.sv
rtl/common/mbt_ram_sp.sv
rtl/common/mbt_assert.svh
rtl/output/mbt_record_fifo.sv
rtl/output/mbt_axis_tx.sv
formal/mbt_record_stream_props.sv
