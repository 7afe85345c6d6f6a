# Slow-corner timing of the synthesized design: worst slack per unit and worst paths.
# Only data pins are timed before placement, because the reset and clock nets are unbuffered.
# The reset synchronizer is a unit of its own here, so the path between its stages is timed.
# The unit netlists and the top's glue are linked into one design, so paths between units are
# timed whole. A unit synthesized alone is grouped by its own submodule instances.
set out $::env(BV_SYN_OUT)
set top $::env(BV_SYN_TOP)
set full [string match bv_vpu* $top]
set units {u_issue u_commit u_scoreboard u_vrf u_mask u_perm u_lsu u_mem_if u_alu u_mdu u_fpu
  g_lane[0].u_lane g_lane[1].u_lane g_lane[2].u_lane g_lane[3].u_lane u_rst_sync}

proc fail {msg} {
  puts "synth: $msg"
  exit 1
}

foreach lib $::env(BV_SYN_LIBS) {
  read_liberty $lib
}
read_liberty $::env(BV_SYN_MACRO_LIB)
set handle [open $out/elab/modules.txt r]
set modules [split [string trim [read $handle]] "\n"]
close $handle
foreach module $modules {
  if {![file exists $out/net/$module.v]} {
    fail "no netlist of $module"
  }
  read_verilog $out/net/$module.v
}
link_design $top
read_sdc syn/bv_vpu.sdc

# The SDC leaves out the asynchronous set and clear pins only, which in ASAP7 are the RESETN and
# SETN pins of DFFASRHQNx1
set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
  fail "no asynchronous register pins for the reset exception"
}
foreach pin $async_pins {
  if {[lsearch -exact {RESETN SETN} [get_property $pin name]] < 0} {
    fail "asynchronous pin [get_full_name $pin] is not a RESETN or SETN pin"
  }
}

# A module without a netlist would be linked as a black box and its paths left out
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0"] {
  if {[get_property $cell liberty_cell] eq "NULL"} {
    fail "[get_full_name $cell] of [get_property $cell ref_name] has no netlist"
  }
}

# Pieces of split units, timed as rows of their own below their unit. The late selects that
# synthesis keeps whole are part of the unit around them.
set pieces {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1"] {
  if {[string match bv_late_sel* [get_property $cell ref_name]]} {
    continue
  }
  set name [string map {\\ {}} [get_full_name $cell]]
  if {[string match */* $name] || !$full} {
    lappend pieces $name
  }
}

# Endpoints by unit: register D pins and macro inputs but the clock, then the output ports
set endpoints [dict create]
if {$top eq "bv_vpu"} {
  foreach unit $units {
    dict set endpoints $unit {}
  }
}
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
set macro_pins [get_pins -quiet -of_objects $macros -filter "direction == input"]
set data_pins {}
foreach pin [all_registers -data_pins] {
  if {[get_property $pin name] eq "D"} {
    lappend data_pins $pin
  }
}
foreach pin $macro_pins {
  if {[get_property $pin name] ne "clk"} {
    lappend data_pins $pin
  }
}
foreach pin $data_pins {
  set name [string map {\\ {}} [get_full_name $pin]]
  if {$full} {
    set found [regexp {^([^/]+)/.+/} $name match unit]
  } else {
    set found [regexp {^((g_[^./]+\.)*u_[^./]+)[./]} $name match unit]
  }
  if {!$found} {
    set unit $top
  }
  if {$top eq "bv_vpu" && ![dict exists $endpoints $unit]} {
    fail "endpoint $name belongs to no known unit"
  }
  dict lappend endpoints $unit $pin
  if {[regexp {^([^/]+/[^/]+)/.+/} $name match piece] && [lsearch -exact $pieces $piece] >= 0} {
    dict lappend endpoints $piece $pin
  }
}
dict set endpoints ports [all_outputs]

# Units a path passes through, in order, with the count of its cells
proc path_route {path_end pieces} {
  set route {}
  set cells {}
  foreach point [get_property $path_end points] {
    set name [string map {\\ {}} [get_full_name [get_property $point pin]]]
    set parts [split $name /]
    if {[llength $parts] == 1} {
      set place port
    } else {
      set place [lindex $parts 0]
      if {[lsearch -exact $pieces [join [lrange $parts 0 1] /]] >= 0} {
        set place [join [lrange $parts 0 1] /]
      }
      if {[llength $parts] == 2} {
        set place top
      }
      set cell [join [lrange $parts 0 end-1] /]
      if {[lsearch -exact $cells $cell] < 0} {
        lappend cells $cell
      }
    }
    if {[lindex $route end] ne $place} {
      lappend route $place
    }
  }
  return [list [llength $cells] $route]
}

# Worst slack per unit
set report [open $out/${top}_timing.rpt w]
puts $report "Setup at the ASAP7 RVT slow corner against 2500 ps, before placement."
puts $report "Only data pins are timed: the reset and clock nets are unbuffered until placement,"
puts $report "so recovery, removal and clock skew are left to the layout run."
if {$top eq "bv_vpu"} {
  puts $report "The top's reset distribution is timed on its own (bv_vpu_reset.rpt)."
}
puts $report ""
set worst_all {}
puts $report [format "%-22s %9s %7s %10s %5s  %s" unit endpoints failing "slack(ps)" cells \
  "worst path, and the units it passes"]
foreach unit [dict keys $endpoints] {
  set pins [dict get $endpoints $unit]
  if {[llength $pins] == 0} {
    fail "unit $unit has no timed endpoint"
  }
  set path_ends [find_timing_paths -to $pins -path_delay max -group_path_count 1]
  if {[llength $path_ends] == 0} {
    fail "unit $unit has no constrained path"
  }
  set worst {}
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {![string is double -strict $slack]} {
      fail "unit $unit has slack '$slack'"
    }
    if {$worst eq {} || $slack < [lindex $worst 0]} {
      set worst [list $slack $path_end]
    }
  }
  lassign $worst slack path_end
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  lassign [path_route $path_end $pieces] cells route
  set failing [llength [find_timing_paths -to $pins -path_delay max -slack_max 0 \
    -group_path_count [llength $pins] -endpoint_path_count 1]]
  puts $report [format "%-22s %9d %7d %10.1f %5d  %s -> %s" $unit [llength $pins] $failing \
    $slack $cells $start $end]
  puts $report [format "%-22s %34s  through %s" "" "" [join $route " "]]
  if {$worst_all eq {} || $slack < $worst_all} {
    set worst_all $slack
  }
}
puts $report ""
close $report

# Worst paths in full
report_checks -path_delay max -to [concat $data_pins [all_outputs]] -group_path_count 20 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} -digits 1 \
  >> $out/${top}_timing.rpt
file delete -force $out/${top}_paths_by_unit.rpt
foreach unit [dict keys $endpoints] {
  report_checks -path_delay max -to [dict get $endpoints $unit] -fields {fanout} -digits 1 \
    >> $out/${top}_paths_by_unit.rpt
}

set summary [open $out/${top}_timing.rpt r]
puts [read $summary]
close $summary
if {$worst_all < 0} {
  puts "synth: setup violated, worst slack $worst_all ps"
  exit 1
}
puts "synth: setup met at 2500 ps, worst slack $worst_all ps"
