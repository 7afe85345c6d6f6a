-f rtl/bv_vpu.f
dv/tb/bv_tb.vlt
+incdir+dv/tb
+incdir+dv/tests
dv/tb/bv_tb_if.sv
dv/coverage/bv_cov_points.sv
dv/tb/bv_tb_pkg.sv
dv/tb/tb_top.sv
