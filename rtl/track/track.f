mbt_track_tables_pkg.sv
mbt_wide_acc.sv
mbt_wide_cmp.sv
mbt_scale_mult.sv
mbt_log2.sv
mbt_cordic.sv
mbt_coherent_sum.sv
mbt_discriminator.sv
mbt_fll_filter.sv
mbt_pll_filter.sv
mbt_lock_detect.sv
mbt_track.sv
mbt_agc.sv
mbt_cn0_est.sv
