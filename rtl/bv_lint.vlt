`verilator_config
// Assertions sample rst_ni inside disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// Each build uses one of the two configurations in bv_pkg
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bv_pkg.sv" -match "*Bv*Cfg*"
// The size functions read only the configuration fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bv_pkg.sv" -match "*'cfg'*"
