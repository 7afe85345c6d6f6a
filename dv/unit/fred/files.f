+incdir+dv/unit/common
rtl/fpu/bv_fred_pkg.sv
rtl/fpu/bv_fp_add.sv
rtl/fpu/bv_fp_lzc.sv
rtl/fpu/bv_fred_core.sv
rtl/fpu/bv_fred_add.sv
rtl/fpu/bv_fred_widen.sv
dv/unit/fred/tb_fred.sv
