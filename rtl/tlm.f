-F common/common.f
-F frontend/frontend.f
-F decim/decim.f
-F track/track.f
-F output/output.f
-F ctrl/ctrl.f
-F tlm_common/tlm_common.f
-F tlm_front/tlm_front.f
-F tlm_sync/tlm_sync.f
-F tlm_demod/tlm_demod.f
-F tlm_output/tlm_output.f
-F tlm_ctrl/tlm_ctrl.f
-F tlm_top/tlm_top.f
