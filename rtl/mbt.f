-F common/common.f
-F frontend/frontend.f
-F decim/decim.f
-F track/track.f
-F acq/acq.f
-F holdover/holdover.f
-F meas/meas.f
-F output/output.f
-F ctrl/ctrl.f
-F top/top.f
