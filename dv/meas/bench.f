-F ../../rtl/common/common.f
../../rtl/track/mbt_track_tables_pkg.sv
../../rtl/track/mbt_log2.sv
../../rtl/track/mbt_cordic.sv
-F ../../rtl/meas/meas.f
tb_meas.sv
