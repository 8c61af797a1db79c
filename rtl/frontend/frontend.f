mbt_sine_table.sv
mbt_nco.sv
mbt_sincos.sv
mbt_carry_save_mult.sv
mbt_mixer.sv
mbt_cic_integrator.sv
mbt_cic_comb.sv
mbt_frontend.sv
