# Synthesis of one checkpoint module to ASAP7 cells at the slow corner, run by make synth
yosys -import

set out $::env(BV_SYN_OUT)
set module $::env(BV_SYN_MODULE)
set libs $::env(BV_SYN_LIBS)
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
file mkdir $out/net $out/log

# Cells and the LROB macro as black boxes with their port directions
foreach lib [concat $libs $::env(BV_SYN_MACRO_LIB)] {
  read_liberty -lib $lib
}
read_rtlil $out/elab/$module.il
hierarchy -check -top $module

# Generic synthesis with fast carry chains and no early ABC pass. Resource sharing is left out,
# because it puts muxes in front of shared arithmetic and its SAT search is slow on this design.
# The units inside the top's checkpoint are black boxes and stay instances.
synth -top $module -flatten -noabc -noshare \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge

# Registers take the name of the signal they drive, for readable paths
yosys rename -wire t:\$_*DFF*
dfflibmap -liberty $::env(BV_SYN_SEQ_LIB) {*}$dont_use
opt
setundef -zero

set constr [open $out/log/$module.abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# ABC's own delay script, or for the modules of BV_SYN_NO_SWEEP the same without its SAT sweep
# (&fraig -x). The sweep ran for over 35 minutes on the byte crossbars of bv_perm_gather, which map
# in two minutes without it, but it takes about 110 ps off the ALU stage, so it stays elsewhere.
if {[lsearch -exact $::env(BV_SYN_NO_SWEEP) $module] >= 0} {
  set abc_script "+strash;scorr;dc2;dretime;retime,-o,{D};strash;&get,-n;&dch,-f;&nf,{D};&put;"
  append abc_script "buffer;upsize,{D};dnsize,{D};stime,-p"
  abc -D 2500 -script $abc_script {*}$lib_args {*}$dont_use -constr $out/log/$module.abc.constr
} else {
  abc -D 2500 {*}$lib_args {*}$dont_use -constr $out/log/$module.abc.constr
}

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped
tee -o $out/log/${module}_stat.txt stat {*}$lib_args -liberty $::env(BV_SYN_MACRO_LIB)
write_verilog -noattr -noexpr -nohex -nodec $out/net/$module.v
