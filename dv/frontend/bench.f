-F ../../rtl/common/common.f
-F ../../rtl/frontend/frontend.f
tb_frontend.sv
