`verilator_config
// The packages declare constants for every unit, and the port uses few of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lsu/bv_lsu_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/bv_lsu_pkg.sv"
// disable iff samples the reset synchronously inside the assertions
lint_off -rule SYNCASYNCNET
// The model updates its queues in place from the clocked checks
lint_off -rule BLKSEQ -file "*dv/unit/lsu_wport/tb_lsu_wport.sv"
