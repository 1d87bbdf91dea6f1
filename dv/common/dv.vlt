// ============================================================================
// dv.vlt : Verilator waivers for the testbenches
// ============================================================================

`verilator_config

// Testbench reset
// The reset net of a testbench feeds both the asynchronous reset of the design
// and the disable iff clause of its assertions. Only the reset net is waived.
lint_off -rule SYNCASYNCNET -file "*dv/*" -match "*.rst_ni'*"
