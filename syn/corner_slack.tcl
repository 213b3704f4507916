# Worst setup and hold slack of each corner, read back by scripts/pnr_report.py
proc akm_corner_slack { stage } {
  set report $::env(REPORTS_DIR)/akm_corner_slack_${stage}.rpt
  close [open $report w]
  foreach corner [sta::scenes] {
    foreach {check delay} {setup max hold min} {
      set file [open $report a]
      puts $file "corner $corner $check"
      close $file
      report_checks -scenes $corner -path_delay $delay -format slack_only >> $report
    }
  }
}
