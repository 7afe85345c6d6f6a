`verilator_config
// The package declares constants for every unit, and this bench uses few of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/vrf/bv_seq_pkg.sv"
// disable iff samples the reset synchronously inside the assertions
lint_off -rule SYNCASYNCNET
// The model is written in blocking assignments inside its clocked blocks, on whole EG fields
lint_off -rule BLKSEQ -file "*dv/unit/vrf/tb_vrf.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/vrf/tb_vrf.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/vrf/tb_vrf.sv"
