// ============================================================================
// tb_waivers.vlt  Testbench waivers of the bus voter unit test
// ============================================================================

`verilator_config

// The self-test case forces the report majority, which Verilator counts as a
// second driver of that always_comb variable
lint_off -rule MULTIDRIVEN -file "*/opk_bus_lane.sv" -match "*report_majority*"
