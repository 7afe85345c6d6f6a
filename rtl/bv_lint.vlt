`verilator_config
// Assertions sample rst_ni inside disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
