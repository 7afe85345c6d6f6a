-f rtl/bv_vpu.f
dv/tb/bv_tb.vlt
+incdir+dv/tb
+incdir+dv/tests
dv/tb/bv_tb_if.sv
dv/tb/bv_tb_pkg.sv
dv/tb/tb_top.sv
