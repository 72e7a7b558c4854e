# ============================================================================
# corner_report.tcl : slack per corner and unrouted nets of a layout
# ============================================================================

set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report_file [open $corner_report w]
close $report_file

proc corner_puts {corner_report line} {
  set report_file [open $corner_report a]
  puts $report_file $line
  close $report_file
}

# ============================================================================
# Worst slack and worst paths
# ============================================================================
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    corner_puts $corner_report "corner $corner $check"
    report_checks -path_delay $path_delay -corner $corner -group_path_count 5 \
      -sort_by_slack -format end -digits 1 >> $corner_report
  }
}

# ============================================================================
# Unrouted nets
# ============================================================================
# A signal net with two or more pins and no wire is unrouted
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    corner_puts $corner_report "unrouted [$net getName]"
  }
}
corner_puts $corner_report "unrouted nets $unrouted_nets"
