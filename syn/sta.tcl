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

# Paths from input ports to output ports
# The inputs that reach each output bus are found by tracing its fan-in. The
# worst of those paths is then timed with every input delay raised far above
# the period, so that a path from an input is worse than any from a flop. A
# search with -from on thousands of inputs takes too long. The output buses
# whose worst path then starts at an input must be the traced ones, or the run
# fails. The input delays are left raised, so this comes after every report.
proc bus_of {name} {
  return [regsub {\[[0-9]+\]$} $name {}]
}

set input_names [dict create]
foreach port [all_inputs -no_clocks] {
  dict set input_names [get_full_name $port] 1
}
set output_buses [dict create]
foreach port [all_outputs] {
  dict lappend output_buses [bus_of [get_full_name $port]] $port
}

set sources [dict create]
dict for {bus ports} $output_buses {
  foreach pin [get_fanin -to $ports -flat -startpoints_only -trace_arcs timing] {
    set name [get_full_name $pin]
    if {[dict exists $input_names $name]} {
      dict set sources $bus [bus_of $name] 1
    }
  }
}

set raised 100000
set_input_delay -clock clk -max $raised {*}$reference [all_inputs -no_clocks]
set worst_io [dict create]
foreach path [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 1000000 \
                -endpoint_path_count 1] {
  set start [get_full_name [get_property $path startpoint]]
  if {![dict exists $input_names $start]} {
    continue
  }
  set bus [bus_of [get_full_name [get_property $path endpoint]]]
  if {![dict exists $sources $bus [bus_of $start]]} {
    error "port paths: $start reaches $bus but was not traced"
  }
  set points [get_property $path points]
  set delay [expr {[get_property [lindex $points end] arrival] - [get_property [lindex $points 0] arrival]}]
  if {[dict exists $worst_io $bus] && $delay <= [lindex [dict get $worst_io $bus] 0]} {
    continue
  }
  set through {}
  foreach point $points {
    set instance [instance_of [instance_of [get_full_name [get_property $point pin]]]]
    if {$instance ne {} && $instance ne [lindex $through end]} {
      lappend through $instance
    }
  }
  set slack [expr {[get_property $path slack] + $raised - $input_max}]
  dict set worst_io $bus [list $delay $slack [bus_of $start] $through]
}
if {[lsort [dict keys $sources]] ne [lsort [dict keys $worst_io]]} {
  error "port paths: traced [lsort [dict keys $sources]], timed [lsort [dict keys $worst_io]]"
}

set ports_rpt [open $out/ports.rpt w]
if {[dict size $sources] == 0} {
  puts $ports_rpt none
}
foreach bus [lsort [dict keys $sources]] {
  lassign [dict get $worst_io $bus] delay slack start through
  puts $ports_rpt [format "%-24s %9.1f ps %9.1f ps  worst from %s" $bus $delay $slack $start]
  puts $ports_rpt "  inputs  [lsort [dict keys [dict get $sources $bus]]]"
  foreach instance $through {
    puts $ports_rpt "  through $instance"
  }
}
close $ports_rpt
exit
