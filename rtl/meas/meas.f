mbt_integrate_dump.sv
mbt_log_db.sv
mbt_meas.sv
