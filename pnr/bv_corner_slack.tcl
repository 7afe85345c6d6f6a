# Worst setup and hold slack at each corner after extraction, read by pnr/bv_pnr_check.py
set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [sta::worst_slack -max -corner $corner]"
  puts $report "$corner hold [sta::worst_slack -min -corner $corner]"
}
close $report
