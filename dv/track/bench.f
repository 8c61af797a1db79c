-F ../../rtl/common/common.f
-F ../../rtl/track/track.f
tb_track.sv
