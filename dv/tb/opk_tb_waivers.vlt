// ============================================================================
// opk_tb_waivers.vlt  Testbench waivers of the top-level build
// ============================================================================

`verilator_config

// Parity tests deposit upsets on the configuration flops
lint_off -rule MULTIDRIVEN -file "*opk_cfg_regs.sv" -match "*ctrl_q*"
lint_off -rule MULTIDRIVEN -file "*opk_cfg_regs.sv" -match "*parity_q*"

// Upset tests deposit on the shadow mcycle word and force the self-test compares
lint_off -rule MULTIDRIVEN -file "*opk_shadow_word.sv" -match "*slot_q*"
lint_off -rule MULTIDRIVEN -file "*opk_bus_lane.sv" -match "*capture_test_ok_q*"
lint_off -rule MULTIDRIVEN -file "*opk_wb_voter.sv" -match "*st_ok*"
