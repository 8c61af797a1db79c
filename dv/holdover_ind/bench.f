-F ../../rtl/common/common.f
-F ../../rtl/track/track.f
-F ../../rtl/holdover/holdover.f
tb_holdover_ind.sv
