# No element group is read before its producer writes it, and a registered go answer meets no
# hazard where it is used (bv_scoreboard, unbounded)
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL bv_pkg.sv bv_scoreboard.sv bv_fv_sb.sv --top bv_fv_sb
prep -top bv_fv_sb

[files]
bv_axi_typedef.svh ../rtl/pkg/bv_axi_typedef.svh
bv_pkg.sv ../rtl/pkg/bv_pkg.sv
bv_scoreboard.sv ../rtl/sb/bv_scoreboard.sv
bv_fv_sb.sv
