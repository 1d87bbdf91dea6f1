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
# Worst setup path into each unit
# Every endpoint within 1,000 ps of failing is sorted to the module that holds
# its flop, and the worst path per module is kept with the instances it passes.
proc instance_of {pin} {
  set cut [string last / $pin]
  if {$cut < 0} {
    return {}
  }
  return [string range $pin 0 [expr {$cut - 1}]]
}

proc module_of {instance} {
  if {$instance eq {}} {
    return $::top
  }
  return [regsub {\$.*} [get_property [get_cells $instance] ref_name] {}]
}

set worst [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
                -slack_max 1000] {
  set endpoint [get_full_name [get_property $path endpoint]]
  set module [module_of [instance_of [instance_of $endpoint]]]
  set slack [get_property $path slack]
  if {[dict exists $worst $module] && $slack >= [lindex [dict get $worst $module] 0]} {
    continue
  }
  set through {}
  set last -
  foreach point [get_property $path points] {
    set instance [instance_of [instance_of [get_full_name [get_property $point pin]]]]
    if {$instance ne $last} {
      lappend through $instance
      set last $instance
    }
  }
  dict set worst $module [list $slack [get_full_name [get_property $path startpoint]] $endpoint $through]
}

set units [open $out/units_paths.rpt w]
foreach module [lsort [dict keys $worst]] {
  lassign [dict get $worst $module] slack start end through
  puts $units [format "%-22s %9.1f ps" $module $slack]
  puts $units "  from    $start"
  puts $units "  to      $end"
  foreach instance $through {
    puts $units "  through [expr {$instance eq {} ? $top : $instance}]"
  }
}
close $units

set summary [open $out/timing.rpt w]
puts $summary [format "worst setup slack     %9.1f ps" $wns]
puts $summary [format "total negative slack  %9.1f ps" $tns]
puts $summary [format "failing endpoints     %9d" $endpoints]
puts $summary [format "worst hold slack      %9.1f ps" $whs]
close $summary
exit
