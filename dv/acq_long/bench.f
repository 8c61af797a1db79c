-F ../../rtl/common/common.f
-F ../../rtl/acq/acq.f
../acq/tb_acq.sv
tb_acq_long.sv
