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
