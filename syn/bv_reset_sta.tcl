# Slow-corner timing of the top's reset distribution, from the synchronizer's output register to
# the rst_ni pin of every unit. The layout SDC gives every piece its reset 750 ps after the edge,
# driven by a BUFx2 in the top, so each unit pin must be reached by then.
#
# In the linked design the reset net loads every asynchronous pin of the units and is still
# unbuffered, so a path to those pins says nothing. We time the top's glue netlist alone instead,
# with the units as black boxes, and load the net with one BUFx2 input per unit pin.
set out $::env(BV_SYN_OUT)
set units {u_issue u_commit u_scoreboard u_vrf u_mask u_perm u_lsu u_mem_if u_alu u_mdu u_fpu
  g_lane[0].u_lane g_lane[1].u_lane g_lane[2].u_lane g_lane[3].u_lane}
set budget 750
set buffer BUFx2_ASAP7_75t_R

proc fail {msg} {
  puts "synth: reset distribution: $msg"
  exit 1
}

foreach lib $::env(BV_SYN_LIBS) {
  read_liberty $lib
}
foreach module {bv_vpu bv_rst_sync} {
  if {![file exists $out/net/$module.v]} {
    fail "no netlist of $module"
  }
  read_verilog $out/net/$module.v
}
link_design bv_vpu
read_sdc syn/bv_vpu.sdc

# The synchronized reset and its unit pins. Every black box of the glue must be a listed unit,
# so that no unit is left out.
set source [get_pins -quiet u_rst_sync/rst_no]
if {[llength $source] != 1} {
  fail "no synchronizer output u_rst_sync/rst_no"
}
set net [get_nets -of_objects $source]
foreach cell [get_cells *] {
  set name [string map {\\ {}} [get_full_name $cell]]
  if {[get_property $cell liberty_cell] eq "NULL" && $name ne "u_rst_sync" &&
      [lsearch -exact $units $name] < 0} {
    fail "unit $name is not in the list"
  }
}
set pins {}
foreach unit $units {
  set pin [get_pins -quiet "[string map {[ \\[ ] \\]} $unit]/rst_ni"]
  if {[llength $pin] != 1} {
    fail "no pin $unit/rst_ni"
  }
  if {[get_full_name [get_nets -of_objects $pin]] ne [get_full_name $net]} {
    fail "$unit/rst_ni is not on the synchronized reset"
  }
  lappend pins $pin
}

# Each unit pin loads one buffer input, and the pin must be reached within the budget
set buffer_cap [get_property [get_lib_pins */$buffer/A] capacitance]
set_load [expr {[llength $pins] * $buffer_cap}] $net
set_output_delay -clock clk -max [expr {2500 - $budget}] $pins

set report [open $out/bv_vpu_reset.rpt w]
puts $report "Reset distribution at the ASAP7 RVT slow corner, before placement: arrival of the"
puts $report "synchronized reset at every unit pin against $budget ps, with the net loaded by\
  [llength $pins] inputs of $buffer ([format %.3f $buffer_cap] fF each).\n"
puts $report [format "%-22s %10s %10s  %s" pin "arrival" "slack(ps)" startpoint]
set worst {}
foreach unit $units pin $pins {
  set path_ends [find_timing_paths -to $pin -path_delay max]
  if {[llength $path_ends] != 1} {
    fail "no timed path to $unit/rst_ni"
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  if {![string is double -strict $slack]} {
    fail "$unit/rst_ni has slack '$slack'"
  }
  if {![string match u_rst_sync/* $start]} {
    fail "$unit/rst_ni is reached from $start, not from the synchronizer"
  }
  puts $report [format "%-22s %10.1f %10.1f  %s" $unit/rst_ni \
    [expr {$budget - $slack}] $slack $start]
  if {$worst eq {} || $slack < $worst} {
    set worst $slack
  }
}
puts $report ""
close $report
report_checks -to [lindex $pins 0] -fields {fanout cap slew} -digits 1 >> $out/bv_vpu_reset.rpt

set summary [open $out/bv_vpu_reset.rpt r]
puts [read $summary]
close $summary
if {$worst < 0} {
  puts "synth: reset distribution misses $budget ps, worst slack [format %.1f $worst] ps"
  exit 1
}
puts "synth: reset distribution met at $budget ps, worst slack [format %.1f $worst] ps"
