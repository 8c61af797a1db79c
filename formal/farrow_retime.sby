[tasks]
prove
cover
busy_bmc
combine_bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 34
busy_bmc: mode bmc
busy_bmc: depth 24
busy_bmc: expect fail
combine_bmc: mode bmc
combine_bmc: depth 24
combine_bmc: expect fail

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
busy_bmc: smtbmc yices
combine_bmc: smtbmc yices

[script]
prove: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_prefix_add.sv mbt_carry_save_tree.sv mbt_carry_save_mult.sv mbt_round_sat.sv mbt_tlm_farrow.sv mbt_tlm_farrow_prev.sv mbt_tlm_farrow_retime_props.sv --top mbt_tlm_farrow_retime_props
cover: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_prefix_add.sv mbt_carry_save_tree.sv mbt_carry_save_mult.sv mbt_round_sat.sv mbt_tlm_farrow.sv mbt_tlm_farrow_prev.sv mbt_tlm_farrow_retime_props.sv --top mbt_tlm_farrow_retime_props
busy_bmc: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_prefix_add.sv mbt_carry_save_tree.sv mbt_carry_save_mult.sv mbt_round_sat.sv mbt_tlm_farrow.sv mbt_tlm_farrow_prev.sv mbt_tlm_farrow_retime_props.sv --top mbt_tlm_farrow_retime_props -G ONE_AT_A_TIME=0 -G LEMMAS=0
combine_bmc: read_slang mbt_pkg.sv mbt_tlm_pkg.sv mbt_prefix_add.sv mbt_carry_save_tree.sv mbt_carry_save_mult.sv mbt_round_sat.sv mbt_tlm_farrow.sv mbt_tlm_farrow_prev.sv mbt_tlm_farrow_retime_props.sv --top mbt_tlm_farrow_retime_props -G NO_START_IN_COMBINE=0 -G LEMMAS=0
prep -top mbt_tlm_farrow_retime_props

[files]
rtl/common/mbt_pkg.sv
rtl/common/mbt_assert.svh
rtl/common/mbt_prefix_add.sv
rtl/common/mbt_carry_save_tree.sv
rtl/frontend/mbt_carry_save_mult.sv
rtl/common/mbt_round_sat.sv
rtl/tlm_common/mbt_tlm_pkg.sv
rtl/tlm_sync/mbt_tlm_farrow.sv
formal/mbt_tlm_farrow_prev.sv
formal/mbt_tlm_farrow_retime_props.sv
