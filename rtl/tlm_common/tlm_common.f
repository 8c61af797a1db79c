+incdir+../common
mbt_tlm_pkg.sv
