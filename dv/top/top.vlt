// ============================================================================
// top.vlt : Verilator lint waivers of the top-level testbench
// ============================================================================

`verilator_config

// Register map
// The constants come from the whole register header, and the testbench
// reads only some of them.
lint_off -rule UNUSEDPARAM -file "*dv_top/bng_regs.svh"

// Interface signals driven by classes
// Writes through a virtual interface are not followed by the linter, so the
// signals the bus-functional models drive are reported as undriven.
lint_off -rule UNDRIVEN -file "*dv/top/bng_*_if.sv"

// Class members
// Members set or read through a handle from another class are reported as
// undriven or unused.
lint_off -rule UNDRIVEN -file "*dv/top/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*.svh"

// Constructors
// Constructor arguments carry the names of the members they set.
lint_off -rule VARHIDDEN -file "*dv/top/*.svh"

// Class files
// A header holds a bus-functional model with its transaction class.
lint_off -rule DECLFILENAME -file "*dv/top/*.svh"

// Reset in assertions
// The disable iff clauses are counted as synchronous uses of the reset.
lint_off -rule SYNCASYNCNET -file "*dv/top/*" -match "*rst_n*"
