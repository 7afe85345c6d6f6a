# Elaboration for make synth: one RTLIL checkpoint per unit and one for the top's glue
yosys -import

set out $::env(BV_SYN_OUT)
set top $::env(BV_SYN_TOP)
set elab $out/elab
file mkdir $elab

read_liberty -lib $::env(BV_SYN_MACRO_LIB)
read_slang -f rtl/bv_vpu.f --top $top -D BV_ASAP7_MACROS --ignore-assertions --keep-hierarchy
hierarchy -check -top $top

proc read_list {file} {
  set handle [open $file r]
  set items [split [string trim [read $handle]] "\n"]
  close $handle
  return $items
}

# Children of a module, each renamed to its source name and given its own checkpoint later.
# Every instance of one source module shares the first instance's module, so the four lanes
# are synthesized once. Late selects stay inside the module around them.
proc split_children {parent elab} {
  set children {}
  select -write $elab/cells.txt $parent/c:*
  foreach path [read_list $elab/cells.txt] {
    set cell [string range $path [expr {[string length $parent] + 1}] end]
    tee -q -o $elab/module.txt select -list-mod $parent/$cell %M
    set module [lindex [read_list $elab/module.txt] 0]
    if {$module eq {} || [string match bv_late_sel* $module]} {
      continue
    }
    set base [lindex [split $module \$] 0]
    if {[lsearch -exact $children $base] < 0} {
      yosys rename $module $base
      lappend children $base
    }
    chtype -set $base $parent/$cell
  }
  return $children
}

# Units of a full build, and the pieces of the units too large for one synthesis run
set units {}
set pieces [dict create]
if {[string match bv_vpu* $top]} {
  set units [split_children $top $elab]
  foreach unit $units {
    if {[lsearch -exact $::env(BV_SYN_SPLIT) $unit] >= 0} {
      dict set pieces $unit [split_children $unit $elab]
    }
  }
  hierarchy -check -top $top
} elseif {[lsearch -exact $::env(BV_SYN_SPLIT) $top] >= 0} {
  dict set pieces $top [split_children $top $elab]
  hierarchy -check -top $top
}

# One checkpoint per unit and piece, with its own submodules. A split unit keeps its pieces as
# black boxes.
set modules {}
foreach unit $units {
  set children {}
  if {[dict exists $pieces $unit]} {
    set children [dict get $pieces $unit]
  }
  foreach piece $children {
    design -push-copy
    hierarchy -top $piece
    write_rtlil $elab/$piece.il
    design -pop
  }
  design -push-copy
  if {[llength $children] > 0} {
    blackbox {*}$children
  }
  hierarchy -top $unit
  write_rtlil $elab/$unit.il
  design -pop
  lappend modules {*}$children $unit
}

# The top with the units as black boxes, or a lone unit whole or with its pieces as black boxes
if {[llength $units] > 0} {
  blackbox {*}$units
  hierarchy -top $top
} elseif {[dict exists $pieces $top]} {
  foreach piece [dict get $pieces $top] {
    design -push-copy
    hierarchy -top $piece
    write_rtlil $elab/$piece.il
    design -pop
  }
  blackbox {*}[dict get $pieces $top]
  hierarchy -top $top
  lappend modules {*}[dict get $pieces $top]
}
write_rtlil $elab/$top.il

# Largest checkpoint first, so the longest runs start early
set sizes {}
foreach module [concat $modules [list $top]] {
  lappend sizes [list $module [file size $elab/$module.il]]
}
set handle [open $elab/modules.txt w]
foreach entry [lsort -integer -decreasing -index 1 $sizes] {
  puts $handle [lindex $entry 0]
}
close $handle
