`verilator_config
// Assertions sample the reset in disable iff and $past, which Verilator counts as a synchronous
// use. In the logic, the reset reaches only asynchronous clear pins, which make elab checks.
lint_off -rule SYNCASYNCNET -file "*rtl/bv_vpu*.sv" -match "*: '*rst_n*'"
// Each build uses one of the two configurations in bv_pkg
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bv_pkg.sv" -match "*Bv*Cfg*"
// The size functions read only the configuration fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bv_pkg.sv" -match "*'cfg'*"
