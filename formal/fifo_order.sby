[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 4
full: mode prove
full: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
~full: read_slang mbt_pkg.sv mbt_ram_sp.sv mbt_record_fifo.sv mbt_record_fifo_props.sv --top mbt_record_fifo_props
full: read_slang mbt_pkg.sv mbt_ram_sp.sv mbt_record_fifo.sv mbt_record_fifo_props.sv --top mbt_record_fifo_props -G DEPTH=128
prep -top mbt_record_fifo_props

[files]
rtl/common/mbt_pkg.sv
rtl/common/mbt_ram_sp.sv
rtl/common/mbt_assert.svh
rtl/output/mbt_record_fifo.sv
formal/mbt_record_fifo_props.sv
