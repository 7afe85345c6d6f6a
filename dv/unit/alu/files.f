+incdir+rtl/pkg
dv/unit/alu/tb_alu.vlt
rtl/pkg/bv_pkg.sv
rtl/alu/bv_simd_pkg.sv
rtl/alu/bv_simd_add.sv
rtl/alu/bv_fxp_round.sv
rtl/alu/bv_alu_lane.sv
dv/unit/alu/tb_alu.sv
