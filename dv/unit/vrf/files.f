dv/unit/vrf/tb_vrf.vlt
+incdir+rtl/pkg
rtl/pkg/bv_pkg.sv
rtl/vrf/bv_seq_pkg.sv
rtl/common/bv_age_arb.sv
rtl/common/bv_late_sel.sv
rtl/common/bv_ram_1r1w.sv
rtl/vrf/bv_vrf_rdq.sv
rtl/vrf/bv_vrf_rdarb.sv
rtl/vrf/bv_vrf_rdxbar.sv
rtl/vrf/bv_vrf_wslot.sv
rtl/vrf/bv_vrf.sv
dv/unit/vrf/tb_vrf.sv
