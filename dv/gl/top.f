+incdir+../top
../../rtl/common/mbt_pkg.sv
../../rtl/ctrl/mbt_reg_pkg.sv
../tb/mbt_adc_player.sv
../tb/mbt_apb_master.sv
../tb/mbt_stream_sink.sv
../tb/mbt_pps_source.sv
../top/tb_top.sv
fakeram_models.sv
mbt_top_gl.sv
