mbt_ctrl_tables_pkg.sv
mbt_reg_pkg.sv
mbt_commit_check.sv
mbt_reg_config.sv
mbt_status_capture.sv
mbt_apb_regs.sv
mbt_sequencer.sv
mbt_nco_steer.sv
