-F ../../rtl/common/common.f
-F ../../rtl/tlm_common/tlm_common.f
-F ../../rtl/frontend/frontend.f
-F ../../rtl/decim/decim.f
-F ../../rtl/tlm_front/tlm_front.f
../tb/mbt_adc_player.sv
tb_tlm_front.sv
