../../rtl/common/mbt_pkg.sv
../tb/mbt_apb_master.sv
fakeram_models.sv
tb_gl_reset.sv
