[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mbt_axis_tx.sv mbt_axis_tx_props.sv --top mbt_axis_tx_props
prep -top mbt_axis_tx_props

[files]
rtl/common/mbt_assert.svh
rtl/output/mbt_axis_tx.sv
formal/mbt_axis_tx_props.sv
