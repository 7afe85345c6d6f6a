+incdir+rtl/pkg
dv/unit/div/tb_div.vlt
rtl/pkg/bv_pkg.sv
rtl/alu/bv_simd_pkg.sv
rtl/alu/bv_simd_add.sv
rtl/mdu/bv_div_lane.sv
dv/unit/div/tb_div.sv
