# The worst setup endpoints at the slow corner, one path each, for scripts/worst_paths.py
proc akm_worst_paths { stage { count 20 } } {
  set report $::env(REPORTS_DIR)/akm_worst_paths_${stage}.rpt
  report_checks -scenes WC -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack -fields {fanout} -digits 2 > $report
}
