# Elaboration checks run by make elab
yosys hierarchy -check
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert -noinit
yosys stat

# The reset reaches only asynchronous clear pins: rst_ni drives the synchronizer's flops and its
# one output gate, and that gate's output drives nothing else
yosys opt_clean -purge
yosys select -set reset_gate w:rst_ni %co1:-\[ALOAD,ARST\] w:rst_ni %d
yosys select -assert-count 1 @reset_gate
yosys select -assert-count 1 @reset_gate t:\$logic_and t:\$and %u %i
yosys select -set reset_net @reset_gate %co1:+\[Y\] @reset_gate %d
yosys select -assert-count 1 @reset_net
yosys select -assert-none @reset_net %co1:-\[ALOAD,ARST\] @reset_net %d
