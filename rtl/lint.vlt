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

// Synchronized reset
// The synchronizer output is the asynchronous reset of every unit and also
// feeds the disable iff clause of their assertions.
lint_off -rule SYNCASYNCNET -file "*rtl/bng_reset_sync.sv" -match "*sync_q*"

// In-reset assertions
// BNG_ASSERT_IN_RESET arms its check at the first clock edge with a flag that
// starts at 0. It exists only with assertions on and never reaches synthesis.
lint_off -rule PROCASSINIT -file "*" -match "*_armed_q*"
