// ============================================================================
// coverage.vlt  Coverage scope of the top-level testbench build
// ============================================================================

`verilator_config

// Testbench code counts for no figure and would only slow the compile
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
