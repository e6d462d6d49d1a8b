`verilator_config
// =============================================================================
// lint_waivers.vlt
// Lint waivers with their reasons
// =============================================================================

// The reset is read synchronously only by the disable iff of concurrent assertions.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
