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

# Paths from input ports to output ports
# Each output bus is traced back through logic to the inputs that reach it,
# and the worst setup path of every input and output bus pair is kept. The
# outputs that a timed path from any input reaches must be the same set, or
# the run fails.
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

set reached_by_fanin [dict create]
set port_pairs [dict create]
dict for {output_bus ports} $output_buses {
  foreach port $ports {
    foreach pin [get_fanin -to $port -flat -startpoints_only -trace_arcs timing] {
      set name [get_full_name $pin]
      if {[dict exists $input_names $name]} {
        dict set port_pairs [list [bus_of $name] $output_bus] 1
        dict set reached_by_fanin [get_full_name $port] 1
      }
    }
  }
}

set reached_by_paths [dict create]
foreach path [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
                -group_path_count 1000000 -endpoint_path_count 1] {
  dict set reached_by_paths [get_full_name [get_property $path endpoint]] 1
}
if {[lsort [dict keys $reached_by_fanin]] ne [lsort [dict keys $reached_by_paths]]} {
  error "port paths: [dict size $reached_by_fanin] outputs traced, [dict size $reached_by_paths] timed"
}

set ports_rpt [open $out/ports.rpt w]
puts $ports_rpt [format "%-28s %-28s %9s %9s" input output "delay ps" "slack ps"]
foreach pair [lsort [dict keys $port_pairs]] {
  lassign $pair input_bus output_bus
  set from {}
  foreach port [all_inputs -no_clocks] {
    if {[bus_of [get_full_name $port]] eq $input_bus} {
      lappend from $port
    }
  }
  set path [lindex [find_timing_paths -path_delay max -from $from -to [dict get $output_buses $output_bus] \
                      -group_path_count 1 -endpoint_path_count 1] 0]
  if {$path eq {}} {
    error "port paths: no timed path from $input_bus to $output_bus"
  }
  set points [get_property $path points]
  set delay [expr {[get_property [lindex $points end] arrival] - [get_property [lindex $points 0] arrival]}]
  puts $ports_rpt [format "%-28s %-28s %9.1f %9.1f" $input_bus $output_bus $delay [get_property $path slack]]
  set last -
  foreach point $points {
    set instance [instance_of [instance_of [get_full_name [get_property $point pin]]]]
    if {$instance ne $last && $instance ne {}} {
      puts $ports_rpt "  through $instance"
    }
    set last $instance
  }
}
if {[dict size $port_pairs] == 0} {
  puts $ports_rpt "none"
}
close $ports_rpt

set summary [open $out/timing.rpt w]
puts $summary [format "worst setup slack     %9.1f ps" $wns]
puts $summary [format "total negative slack  %9.1f ps" $tns]
puts $summary [format "failing endpoints     %9d" $endpoints]
puts $summary [format "worst hold slack      %9.1f ps" $whs]
close $summary
exit
