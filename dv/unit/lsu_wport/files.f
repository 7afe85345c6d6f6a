+incdir+rtl/pkg
dv/unit/lsu_wport/tb_lsu_wport.vlt
rtl/pkg/bv_pkg.sv
rtl/lsu/bv_mem_pkg.sv
rtl/lsu/bv_lsu_pkg.sv
rtl/lsu/bv_lsu_wport.sv
dv/unit/lsu_wport/tb_lsu_wport.sv
