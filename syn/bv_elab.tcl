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

# Units of a full build
# Every child of the top becomes one module under its source name. The top instantiates each
# unit with its one Cfg, so the four lanes share one module and are synthesized once.
set units {}
if {[string match bv_vpu* $top]} {
  select -write $elab/cells.txt $top/c:*
  foreach path [read_list $elab/cells.txt] {
    set cell [string range $path [expr {[string length $top] + 1}] end]
    tee -q -o $elab/module.txt select -list-mod $top/$cell %M
    set module [lindex [read_list $elab/module.txt] 0]
    if {$module eq {}} {
      continue
    }
    set base [lindex [split $module \$] 0]
    if {[lsearch -exact $units $base] < 0} {
      yosys rename $module $base
      lappend units $base
    }
    chtype -set $base $top/$cell
  }
  hierarchy -check -top $top
}

# One checkpoint per unit, with its own submodules
foreach unit $units {
  design -push-copy
  hierarchy -top $unit
  write_rtlil $elab/$unit.il
  design -pop
}

# The top with the units as black boxes, or a lone unit whole
if {[llength $units] > 0} {
  blackbox {*}$units
  hierarchy -top $top
}
write_rtlil $elab/$top.il

# Largest checkpoint first, so the longest runs start early
set sizes {}
foreach module [concat $units [list $top]] {
  lappend sizes [list $module [file size $elab/$module.il]]
}
set handle [open $elab/modules.txt w]
foreach entry [lsort -integer -decreasing -index 1 $sizes] {
  puts $handle [lindex $entry 0]
}
close $handle
