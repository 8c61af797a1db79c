+define+MBT_ADDERS_PROVED
-F ../../rtl/tlm.f
+incdir+../tlm_top
../tb/mbt_adc_player.sv
../tb/mbt_apb_master.sv
../tb/mbt_stream_sink.sv
../tb/mbt_pps_source.sv
../tlm_top/tb_tlm_top.sv
tb_tlm_top_long.sv
