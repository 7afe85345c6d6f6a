`verilator_config
// The package declares constants for every unit, and one lane uses few of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bv_pkg.sv"
// disable iff samples the reset synchronously inside the assertions
lint_off -rule SYNCASYNCNET
// The model reads only the fields of the request that it needs
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mul/tb_mul.sv"
