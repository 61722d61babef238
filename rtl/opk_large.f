// ============================================================================
// opk_large.f  File list of the large build
// ============================================================================
+incdir+rtl
+define+OPK_BUILD=0
rtl/opk_pkg.sv
rtl/opk_secded_pkg.sv
rtl/opk_clock_gate.sv
rtl/opk_sync.sv
rtl/opk_ram_1r1w.sv
rtl/opk_secded_enc.sv
rtl/opk_secded_dec.sv
rtl/opk_majority.sv
rtl/opk_first_bit.sv
rtl/opk_delay_line.sv
rtl/opk_resp_buf.sv
rtl/opk_input_dist.sv
rtl/opk_retire_align.sv
rtl/opk_wb_voter.sv
rtl/opk_bus_lane.sv
rtl/opk_bus_voter.sv
rtl/opk_shadow_word.sv
rtl/opk_shadow_reg_flags.sv
rtl/opk_shadow_csr.sv
rtl/opk_shadow_state.sv
rtl/opk_fault_class.sv
rtl/opk_cfg_regs.sv
rtl/opk_err_sig.sv
rtl/opk_store_hold.sv
rtl/opk_read_merge.sv
rtl/opk_epoch.sv
rtl/opk_rollback.sv
rtl/opk_resync_copy.sv
rtl/opk_resync_pc_cmp.sv
rtl/opk_resync_cores.sv
rtl/opk_resync_cycle.sv
rtl/opk_resync.sv
rtl/opk_qch_ctrl.sv
rtl/opk_vote_run.sv
rtl/opk_mode_pwr.sv
rtl/opk_mode_cmd.sv
rtl/opk_mode_qch.sv
rtl/opk_mode_fault.sv
rtl/opk_vote_path.sv
rtl/opk_control.sv
rtl/opk_tmr_top.sv
