`verilator_config
// Class arithmetic mixes int, longint and field widths on purpose; each value is bounded where used
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"
lint_off -rule WIDTHTRUNC -file "*dv/tests/*"
// An include file holds a group of related classes
lint_off -rule DECLFILENAME -file "*dv/tb/*"
lint_off -rule DECLFILENAME -file "*dv/tests/*"
// Classes drive and read the interface through a virtual interface, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/tb/bv_tb_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/bv_tb_if.sv"
// Encoding tables and trace records carry every field, and not every test reads each one
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.svh"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*.svh"
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh"
// Cover points decode only the instruction and vtype fields that their bins name
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/*"
