-F ../../rtl/common/common.f
-F ../../rtl/output/output.f
../tb/mbt_stream_sink.sv
../tb/mbt_pps_source.sv
tb_output.sv
