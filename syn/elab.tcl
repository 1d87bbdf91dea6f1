# ============================================================================
# elab.tcl : Yosys elaboration and structural checks
# ============================================================================

set top $::env(TOP)
set file_list $::env(FILE_LIST)

# Read and elaborate
yosys read_slang -D SYNTHESIS -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# Latches
yosys select -assert-none {t:$*latch*}

# Undriven nets
# read_slang ties an undriven variable to x, which check does not report. Mux
# don't-care inputs are folded first, then every x left becomes a marker cell.
# The unused clock input of an asynchronous memory read port is excluded.
yosys opt_expr -mux_undef
yosys opt_clean
yosys setundef -undriven -anyseq * {t:$memrd*} %d
yosys opt_clean
yosys select -assert-none {t:$anyseq} %co

# Loops, conflicting drivers, undriven wires
yosys check -assert

# Paths from input ports to output ports
# Written by make ports only. Each output is traced back through every cell
# except flops and latches, before any logic is optimized away, so the list
# can hold a pair that synthesis removes but never misses one.
if {[info exists ::env(PORT_PATHS)]} {
  set sequential {$dff,$adff,$dffe,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr}
  set report [open $::env(PORT_PATHS) w]
  set pairs 0
  foreach output [yosys tee -q -s result.string select -list o:*] {
    set output [regsub {^[^/]*/} $output {}]
    foreach input [yosys tee -q -s result.string select -list w:$output %ci*:-$sequential i:* %i] {
      puts $report [format "%-28s %s" [regsub {^[^/]*/} $input {}] $output]
      incr pairs
    }
  }
  if {$pairs == 0} {
    puts $report none
  }
  close $report
}
