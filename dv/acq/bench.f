-F ../../rtl/common/common.f
-F ../../rtl/acq/acq.f
tb_acq.sv
