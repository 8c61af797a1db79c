-F ../../rtl/common/common.f
-F ../../rtl/tlm_common/tlm_common.f
../../rtl/ctrl/mbt_ctrl_tables_pkg.sv
../../rtl/ctrl/mbt_nco_steer.sv
-F ../../rtl/tlm_ctrl/tlm_ctrl.f
../tb/mbt_apb_master.sv
tb_tlm_ctrl.sv
