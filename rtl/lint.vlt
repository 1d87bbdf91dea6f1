// ============================================================================
// lint.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Package constants
// A package serves every unit of both builds, so one build or one unit
// checked as top leaves some of its constants unread.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

// Assertion reset
// The disable iff (!rst_ni) clause of the assertion macros is counted as a
// synchronous use of the asynchronous reset. Only rst_ni is waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
