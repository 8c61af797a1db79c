-F ../../rtl/common/common.f
-F ../../rtl/decim/decim.f
tb_decim.sv
