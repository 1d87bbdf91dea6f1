# ============================================================================
# pnr_corners.tcl : per-corner timing after the final extraction
# ============================================================================

# Sourced by the flow's final report, after the extracted parasitics are read
set summary [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Clock
foreach clock [all_clocks] {
  set propagated [expr {[get_property $clock is_propagated] ? "propagated" : "ideal"}]
  puts $summary [format "%-8s %-22s %s" clock [get_name $clock] $propagated]
}

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $summary [format "%-8s %-22s %12.1f ps" $corner "worst setup slack" \
    [worst_slack -max -corner $corner]]
  puts $summary [format "%-8s %-22s %12.1f ps" $corner "total setup slack" \
    [total_negative_slack -max -corner $corner]]
  puts $summary [format "%-8s %-22s %12.1f ps" $corner "worst hold slack" \
    [worst_slack -min -corner $corner]]
  puts $summary [format "%-8s %-22s %12.1f ps" $corner "total hold slack" \
    [total_negative_slack -min -corner $corner]]

  report_checks -corner $corner -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
    -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/6_paths_max_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
    -digits 1 > $::env(REPORTS_DIR)/6_paths_min_$corner.rpt
}
close $summary
