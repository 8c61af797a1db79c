[tasks]
order
life
cover_order
cover_life

[options]
order: mode prove
order: depth 4
life: mode prove
life: depth 6
cover_order: mode cover
cover_order: depth 40
cover_life: mode cover
cover_life: depth 60

[engines]
order: smtbmc yices
cover_order: smtbmc yices
life: abc pdr
cover_life: smtbmc yices

[script]
order: read_slang mbt_pkg.sv mbt_ram_sp.sv mbt_tlm_symbol_fifo.sv mbt_tlm_symbol_fifo_props.sv --top mbt_tlm_symbol_fifo_props
cover_order: read_slang mbt_pkg.sv mbt_ram_sp.sv mbt_tlm_symbol_fifo.sv mbt_tlm_symbol_fifo_props.sv --top mbt_tlm_symbol_fifo_props
life: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_tlm_symbol_packer.sv mbt_tlm_packet_life_props.sv --top mbt_tlm_packet_life_props
cover_life: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_tlm_symbol_packer.sv mbt_tlm_packet_life_props.sv --top mbt_tlm_packet_life_props
order: prep -top mbt_tlm_symbol_fifo_props
cover_order: prep -top mbt_tlm_symbol_fifo_props
life: prep -top mbt_tlm_packet_life_props
cover_life: prep -top mbt_tlm_packet_life_props

[files]
rtl/common/mbt_pkg.sv
rtl/common/mbt_ram_sp.sv
rtl/common/mbt_assert.svh
rtl/tlm_common/mbt_tlm_pkg.sv
rtl/tlm_output/mbt_tlm_symbol_fifo.sv
rtl/tlm_output/mbt_tlm_symbol_packer.sv
formal/mbt_tlm_symbol_fifo_props.sv
formal/mbt_tlm_packet_life_props.sv
