+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/mask/bv_xlane_port.sv
rtl/mask/bv_xlane_intake.sv
rtl/mask/bv_mask_dp.sv
rtl/mask/bv_mask.sv
dv/unit/mask/tb_xlane_vrf.sv
dv/unit/mask/tb_mask.sv
