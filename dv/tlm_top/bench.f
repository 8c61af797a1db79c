+define+MBT_ADDERS_PROVED
-F ../../rtl/tlm.f
+incdir+.
../tb/mbt_adc_player.sv
../tb/mbt_apb_master.sv
../tb/mbt_stream_sink.sv
../tb/mbt_pps_source.sv
tb_tlm_top.sv
