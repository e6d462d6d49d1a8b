`verilator_config
// =============================================================================
// testbench_off.vlt
// Testbench files left out of line and branch coverage
// =============================================================================

// Cover properties of the testbench are kept, because coverage_off does not
// remove user coverage.
coverage_off -file "*/dv/*"
