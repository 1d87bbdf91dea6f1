# ============================================================================
# bng.sdc : clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set period 2604

create_clock -name clk -period $period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# The neighbouring blocks are assumed to launch from and capture in flops on
# the same clock, with 40 percent of the period spent outside this block.
set input_max  [expr {0.4 * $period}]
set input_min  50
set output_max [expr {0.4 * $period}]
set output_min 50

# Port delays are measured from the clock pin of one of the design's own flops.
# The neighbours sit on the same clock tree, so once the tree is built their
# flops see about the same insertion delay, and a port path is not charged
# with it. With an ideal clock this is the clock edge itself.
set reference {}
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

set_input_delay  -clock clk -max $input_max  {*}$reference [all_inputs -no_clocks]
set_input_delay  -clock clk -min $input_min  {*}$reference [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.9 [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni of bng_top is asynchronous and is released through the reset
# synchronizer. The rst_ni of a unit is that synchronized reset, launched by a
# flop, so it keeps the port budgets.
if {[current_design] eq "bng_top"} {
  set_false_path -from [get_ports rst_ni]
}

# Before placement the synchronized reset is one unbuffered net to every flop,
# so its recovery and removal checks mean nothing and only data pins are timed.
# The layout flow buffers the reset and sets BNG_RESET_BUFFERED, and a placed
# design read by hand sets reset_buffered to 1 before reading this file.
if {![info exists reset_buffered]} {
  set reset_buffered [expr {[info exists ::env(BNG_RESET_BUFFERED)] && $::env(BNG_RESET_BUFFERED)}]
}
if {!$reset_buffered} {
  set_false_path -to [all_registers -async_pins]
}
