-F ../../rtl/common/common.f
-F ../../rtl/track/track.f
../track/tb_track.sv
tb_track_long.sv
