+incdir+rtl/pkg
dv/unit/mul/tb_mul.vlt
rtl/pkg/bv_pkg.sv
rtl/alu/bv_simd_pkg.sv
rtl/alu/bv_simd_add.sv
rtl/alu/bv_fxp_round.sv
rtl/mdu/bv_csa_tree.sv
rtl/mdu/bv_mul_lane.sv
dv/unit/mul/tb_mul.sv
