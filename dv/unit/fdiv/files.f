+incdir+dv/unit/common
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/fpu/bv_fp_lzc.sv
rtl/fpu/bv_fp_add.sv
rtl/fpu/bv_fdiv_unit.sv
rtl/fpu/bv_fdiv_lane.sv
dv/unit/fdiv/tb_fdiv.sv
