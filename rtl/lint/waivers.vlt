// ============================================================================
// waivers.vlt  Lint waivers of Verilator, each with its reason
// ============================================================================

`verilator_config

// Package constants serve testbenches, software and units of both builds
lint_off -rule UNUSEDPARAM -file "*rtl/opk_pkg.sv"

// Build-configuration functions read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/opk_pkg.sv" -match "*function variable*cfg*"

// The array size and the macro geometry are read only in the ASAP7 flow
lint_off -rule UNUSEDPARAM -file "*rtl/opk_ram_1r1w.sv"
