`verilator_config
// Line and branch counters in the RTL only; the testbench classes would multiply the model size
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
