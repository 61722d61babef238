// ============================================================================
// opk_tb_waivers.vlt  Testbench waivers of the top-level build
// ============================================================================

`verilator_config

// Parity tests deposit upsets on the configuration flops
lint_off -rule MULTIDRIVEN -file "*opk_cfg_regs.sv" -match "*ctrl_q*"
lint_off -rule MULTIDRIVEN -file "*opk_cfg_regs.sv" -match "*parity_q*"
