mbt_tlm_reg_pkg.sv
mbt_tlm_ctrl_tables_pkg.sv
mbt_tlm_commit_check.sv
mbt_tlm_reg_config.sv
mbt_tlm_regs.sv
mbt_tlm_sequencer.sv
mbt_tlm_sweep.sv
mbt_tlm_nco_steer.sv
