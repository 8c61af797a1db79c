+incdir+../common
mbt_tlm_esn0_table_pkg.sv
mbt_tlm_costas.sv
mbt_tlm_fll.sv
mbt_tlm_carrier.sv
mbt_tlm_lock.sv
mbt_tlm_esn0.sv
mbt_tlm_demod.sv
