-F ../../rtl/common/common.f
-F ../../rtl/tlm_common/tlm_common.f
-F ../../rtl/output/output.f
-F ../../rtl/tlm_output/tlm_output.f
../tb/mbt_stream_sink.sv
tb_tlm_output.sv
