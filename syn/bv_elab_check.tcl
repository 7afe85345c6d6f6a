# Elaboration checks run by make elab
yosys hierarchy -check
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert -noinit
yosys stat
