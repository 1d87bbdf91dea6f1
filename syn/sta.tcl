# ============================================================================
# sta.tcl : OpenSTA setup and hold checks at the slow corner
# ============================================================================

set top     $::env(TOP)
set out     $::env(SYN_OUT)

# Liberty warnings
# The slow-corner libraries carry timing groups on output pins, which OpenSTA
# reports once per cell and ignores.
suppress_msg 1212

foreach lib [concat $::env(STD_LIBS) $::env(MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc syn/bng.sdc

# Checks
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_max.rpt
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -digits 1 > $out/paths_min.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt

# Summary
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set whs [worst_slack -min]
set endpoints 0
foreach path [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
  if {[get_property $path slack] < 0} {
    incr endpoints
  }
}
set summary [open $out/timing.rpt w]
puts $summary [format "worst setup slack     %9.1f ps" $wns]
puts $summary [format "total negative slack  %9.1f ps" $tns]
puts $summary [format "failing endpoints     %9d" $endpoints]
puts $summary [format "worst hold slack      %9.1f ps" $whs]
close $summary
exit
