rtl/bv_lint.vlt
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/sb/bv_scoreboard.sv
dv/unit/sb/tb_sb.sv
