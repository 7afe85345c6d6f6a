+incdir+dv/unit/common
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/fpu/bv_fma_pkg.sv
rtl/fpu/bv_fp_lzc.sv
rtl/fpu/bv_fp_csa_tree.sv
rtl/fpu/bv_fma_mul.sv
rtl/fpu/bv_fp_add.sv
rtl/fpu/bv_fma_front.sv
rtl/fpu/bv_fma_sum.sv
rtl/fpu/bv_fma_round.sv
rtl/fpu/bv_fma_core.sv
rtl/fpu/bv_fp_misc.sv
rtl/fpu/bv_fp_cvt.sv
rtl/fpu/bv_frec7_table.sv
rtl/fpu/bv_frsqrt7_table.sv
rtl/fpu/bv_fp_est.sv
rtl/fpu/bv_fma_lane.sv
dv/unit/fma/tb_fma.sv
