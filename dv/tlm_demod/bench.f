-F ../../rtl/common/common.f
-F ../../rtl/frontend/frontend.f
-F ../../rtl/decim/decim.f
-F ../../rtl/track/track.f
-F ../../rtl/tlm_common/tlm_common.f
-F ../../rtl/tlm_sync/tlm_sync.f
-F ../../rtl/tlm_demod/tlm_demod.f
tb_tlm_demod.sv
