+incdir+dv/tb
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/mask/bv_xlane_port.sv
rtl/mask/bv_xlane_intake.sv
rtl/perm/bv_perm_pkg.sv
rtl/fpu/bv_fred_pkg.sv
rtl/perm/bv_perm_setup.sv
rtl/perm/bv_perm_slide.sv
rtl/perm/bv_perm_red.sv
rtl/perm/bv_perm_gather.sv
rtl/fpu/bv_fp_add.sv
rtl/fpu/bv_fp_lzc.sv
rtl/fpu/bv_fred_core.sv
rtl/fpu/bv_fred_add.sv
rtl/fpu/bv_fred_widen.sv
rtl/perm/bv_perm_fred.sv
rtl/perm/bv_perm_step.sv
rtl/perm/bv_perm.sv
dv/unit/mask/tb_xlane_vrf.sv
dv/unit/perm/tb_perm.sv
