# ============================================================================
# pnr_corners.tcl : sign-off timing of one corner after layout
# ============================================================================

# Each corner is timed in a session of its own, with only that corner's
# libraries read. Read together, the first corner's cells form the timing
# graph and the condition-free XOR2, XNOR2 and HAxp5 arcs of the FF library
# have no place in it (STA-1111), so BC misses them. With FF read first, WC
# would time those arcs with FF delays instead.
set corner  $::env(BNG_CORNER)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)

foreach library $::env(${corner}_LIB_FILES) {
  read_liberty $library
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Arcs
# ----------------------------------------------------------------------------

# Every arc set of a cell's library view must be an edge of every instance.
# Fillers, decaps and tap cells have no library view and no signal pin. Any
# other cell without a view counts as one arc set not timed.
set arc_sets [dict create]
set instances [dict create]
set untimed [dict create]
foreach instance [get_cells *] {
  set cell [get_lib_cells -quiet -of_objects $instance]
  if {$cell eq "" || $cell eq "NULL"} {
    if {[llength [concat {*}[get_pins -quiet -of_objects $instance]]] > 0} {
      set master "[get_property $instance ref_name] (no library view)"
      dict set arc_sets $master 0
      dict incr instances $master
      dict incr untimed $master
    }
    continue
  }
  set master [get_name $cell]
  if {![dict exists $arc_sets $master]} {
    dict set arc_sets $master [llength [$cell timing_arc_sets]]
    dict set instances $master 0
    dict set untimed $master 0
  }
  set edges [llength [concat {*}[get_timing_edges -of_objects $instance]]]
  dict incr instances $master
  dict incr untimed $master [expr {[dict get $arc_sets $master] - $edges}]
}

set arcs_file [open $reports/6_arcs_$corner.rpt w]
puts $arcs_file [format "%-30s %9s %9s %9s" cell "arc sets" instances untimed]
set untimed_total 0
foreach master [lsort [dict keys $arc_sets]] {
  puts $arcs_file [format "%-30s %9d %9d %9d" $master [dict get $arc_sets $master] \
    [dict get $instances $master] [dict get $untimed $master]]
  incr untimed_total [dict get $untimed $master]
}
close $arcs_file

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# Signal nets with two or more terminals and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ----------------------------------------------------------------------------
# Slack
# ----------------------------------------------------------------------------

# The summary is renamed into place last, so a session that stops early
# leaves none
set summary_path $reports/6_corner_$corner.rpt
set summary [open $summary_path.part w]

foreach clock [all_clocks] {
  set propagated [expr {[get_property $clock is_propagated] ? "propagated" : "ideal"}]
  puts $summary [format "%-8s %-22s %s" clock [get_name $clock] $propagated]
}

puts $summary [format "%-8s %-22s %12d" $corner "untimed arc sets" $untimed_total]
puts $summary [format "%-8s %-22s %12d" $corner "signal nets" $nets]
puts $summary [format "%-8s %-22s %12d" $corner "unrouted nets" $unrouted]
puts $summary [format "%-8s %-22s %12.1f ps" $corner "worst setup slack" [worst_slack -max]]
puts $summary [format "%-8s %-22s %12.1f ps" $corner "total setup slack" [total_negative_slack -max]]
puts $summary [format "%-8s %-22s %12.1f ps" $corner "worst hold slack" [worst_slack -min]]
puts $summary [format "%-8s %-22s %12.1f ps" $corner "total hold slack" [total_negative_slack -min]]

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
  -fields {fanout cap slew} -digits 1 > $reports/6_paths_max_$corner.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
  -digits 1 > $reports/6_paths_min_$corner.rpt

close $summary
file rename -force $summary_path.part $summary_path
