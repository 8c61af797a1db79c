[tasks]
prove
settings2
cover

[options]
prove: mode prove
settings2: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
settings2: abc pdr
cover: smtbmc yices

[script]
~settings2: read_slang mbt_pkg.sv mbt_sequencer.sv mbt_sequencer_props.sv --top mbt_sequencer_props
settings2: read_slang mbt_pkg.sv mbt_sequencer.sv mbt_sequencer_props.sv --top mbt_sequencer_props -G SETTING_MAX=2 -G INTERVAL_LOG2_MAX=0 -G UPDATE_LOG2_MAX=0
prep -top mbt_sequencer_props

[files]
rtl/common/mbt_pkg.sv
rtl/common/mbt_assert.svh
rtl/ctrl/mbt_sequencer.sv
formal/mbt_sequencer_props.sv
