// ============================================================================
// opk_control.sv  Registers, mode and power, sequences and fault handling
// ============================================================================

module opk_control
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type lane_t = logic,
    localparam int unsigned Lanes = Cfg.ret_lanes,
    localparam int unsigned Xlen = Cfg.xlen
) (
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Core state ports
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0]               core_clk_en_o,
    input  logic [NumCores-1:0]               core_halted_i,
    input  logic [NumCores-1:0][    Xlen-1:0] core_resume_pc_i,
    input  logic [NumCores-1:0]               core_resume_priv_i,
    output logic [NumCores-1:0]               core_sw_valid_o,
    output logic [NumCores-1:0][         1:0] core_sw_target_o,
    output logic [NumCores-1:0][CsrAddrW-1:0] core_sw_index_o,
    output logic [NumCores-1:0][    Xlen-1:0] core_sw_value_o,
    output logic [NumCores-1:0]               core_sw_priv_o,
    output logic [NumCores-1:0]               core_inv_o,
    input  logic [NumCores-1:0]               core_inv_done_i,

    // ------------------------------------------------------------------------
    // Q-Channel per core power domain
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] core_qreqn_o,
    input  logic [NumCores-1:0] core_qacceptn_i,
    input  logic [NumCores-1:0] core_qdeny_i,
    input  logic [NumCores-1:0] core_qactive_i,

    // ------------------------------------------------------------------------
    // APB4 configuration slave
    // ------------------------------------------------------------------------
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // ------------------------------------------------------------------------
    // Safety signaling
    // ------------------------------------------------------------------------
    output logic                       err_p_o,
    output logic                       err_n_o,
    output logic                       fcu_valid_o,
    input  logic                       fcu_ready_i,
    output logic      [FaultCodeW-1:0] fcu_code_o,
    output logic                       safe_state_o,
    output opk_mode_e                  mode_o,

    // ------------------------------------------------------------------------
    // Control of the vote path
    // ------------------------------------------------------------------------
    output logic        [ NumCores-1:0]              vote_mask_o,
    output logic        [ NumCores-1:0]              run_mask_o,
    output logic        [ NumCores-1:0][OffsetW-1:0] offset_o,
    output logic                                     dual_mode_o,
    output logic        [HangTimeW-1:0]              hang_time_o,
    output logic        [EpochLenW-1:0]              epoch_len_o,
    output logic                                     stop_aw_o,
    output logic                                     stop_ar_o,
    output logic        [ NumCores-1:0]              halt_o,
    output logic        [ NumCores-1:0]              resume_o,
    output logic        [ NumCores-1:0]              run_o,
    output opk_st_req_t [ NumLanes-1:0]              st_req_o,
    output logic                                     hold_release_o,
    output logic                                     hold_discard_o,
    output logic                                     rollback_req_o,
    output logic                                     class_idle_o,

    // ------------------------------------------------------------------------
    // Status and reports of the vote path
    // ------------------------------------------------------------------------
    input logic            [   NumCores-1:0] late_r_i,
    input logic            [   NumCores-1:0] late_b_i,
    input logic                              resp_idle_i,
    input logic                              settled_i,
    input logic                              wr_pending_i,
    input logic                              rd_pending_i,
    input lane_t           [      Lanes-1:0] voted_i,
    input opk_vote_rpt_t   [      Lanes-1:0] ret_rpt_i,
    input opk_vote_rpt_t   [NumBusLanes-1:0] bus_rpt_i,
    input logic                              close_req_i,
    input logic                              hold_empty_i,
    input logic                              hold_safe_i,
    input logic                              hold_code_valid_i,
    input opk_fault_code_t                   hold_code_i
);

  // --------------------------------------------------------------------------
  // Mode, vote mask and sequence signals
  // --------------------------------------------------------------------------

  logic                                                               resync_req;
  logic              [     CoreIdxW-1:0]                              resync_core;
  logic                                                               perm_req;
  logic              [     CoreIdxW-1:0]                              perm_core;
  logic                                                               rollback_req;
  logic                                                               dual_mode;
  logic              [     NumCores-1:0][  OffsetW-1:0]               offset;
  logic              [     NumCores-1:0]                              readmit;
  logic                                                               pc_mismatch;
  logic              [     NumCores-1:0]                              deny;
  logic                                                               resync_active;
  logic                                                               rollback_active;
  logic                                                               rejoin_active;
  logic                                                               seq_safe;
  logic                                                               seq_fault_valid;
  opk_fault_code_t                                                    seq_fault_code;
  logic                                                               seq_valid;
  opk_seq_cmd_t                                                       seq_cmd;
  logic                                                               seq_ready;
  logic                                                               seq_done;
  opk_seq_result_e                                                    seq_result;
  logic                                                               seq_busy;
  opk_seq_op_e                                                        seq_op;
  logic                                                               seq_copying;
  logic                                                               seq_rel;
  logic              [     NumCores-1:0]                              seq_out_mask;
  logic              [     NumCores-1:0]                              seq_hold;
  logic              [     NumCores-1:0]                              seq_lost;
  logic                                                               hold_release;
  logic                                                               hold_discard;
  logic                                                               stop_aw;
  logic                                                               stop_ar;
  logic              [     NumCores-1:0]                              seq_halt;
  logic              [     NumCores-1:0]                              seq_resume;
  logic              [     NumCores-1:0]                              seq_run;
  logic                                                               count_cycle;
  logic                                                               sh_capture;
  logic              [         Xlen-1:0]                              sh_pc;
  logic                                                               sh_priv;
  logic                                                               sh_close;
  logic                                                               sh_rollback;
  logic                                                               rs_req;
  opk_copy_e                                                          rs_copy;
  opk_restore_kind_e                                                  rs_kind;
  logic              [              5:0]                              rs_index;

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------

  opk_ctrl_t                                                          ctrl;
  logic                                                               mode_write;
  logic              [     NumLanes-1:0][ CoreIdxW-1:0]               st_core;
  logic              [     NumLanes-1:0][FirstBitW-1:0]               st_bit;
  logic              [     NumLanes-1:0][ CounterW-1:0]               st_passed;
  logic                                                               counter_clear;
  logic                                                               parity_error;
  logic              [     NumCores-1:0]                              run_mask;
  logic              [     NumCores-1:0]                              vote_mask;
  logic              [     NumCores-1:0]                              excluded;
  logic              [     NumCores-1:0]                              permanent;
  logic              [     NumCores-1:0][ NumLanes-1:0][CounterW-1:0] counter;
  logic              [     NumCores-1:0][  BucketW-1:0]               bucket;
  logic              [      BucketW-1:0]                              pair_bucket;
  logic              [NumFaultKinds-1:0]                              fault_set;
  logic              [     CounterW-1:0]                              fault_lost;
  logic                                                               safe_state;
  logic                                                               safe_vote;
  opk_mode_e                                                          mode;

  opk_cfg_regs #(
      .Cfg(Cfg)
  ) u_cfg_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .ctrl_o           (ctrl),
      .mode_wr_o        (mode_write),
      .counter_clear_o  (counter_clear),
      .parity_error_o   (parity_error),
      .mode_i           (mode),
      .vote_mask_i      (vote_mask),
      .run_mask_i       (run_mask),
      .excluded_i       (excluded),
      .permanent_i      (permanent),
      .deny_i           (deny),
      .safe_i           (safe_state),
      .resync_active_i  (resync_active),
      .rollback_active_i(rollback_active),
      .rejoin_active_i  (rejoin_active),
      .counter_i        (counter),
      .bucket_i         (bucket),
      .pair_bucket_i    (pair_bucket),
      .fault_set_i      (fault_set),
      .fault_lost_i     (fault_lost),
      .st_core_i        (st_core),
      .st_bit_i         (st_bit),
      .st_passed_i      (st_passed)
  );

  // --------------------------------------------------------------------------
  // Mode and power manager
  // --------------------------------------------------------------------------

  logic [NumCores-1:0] qacceptn_sync;
  logic [NumCores-1:0] qdeny_sync;
  logic [NumCores-1:0] qactive_sync;

  // The Q-Channel inputs are the only asynchronous inputs. The synchronizer
  // resets to zero, which with QREQn high decodes as a domain that is not
  // running, so nothing is released before the inputs have been sampled twice.
  opk_sync #(
      .Width     (3 * NumCores),
      .ResetValue('0)
  ) u_qch_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i({core_qactive_i, core_qdeny_i, core_qacceptn_i}),
      .sync_o ({qactive_sync, qdeny_sync, qacceptn_sync})
  );

  opk_mode_pwr u_mode_pwr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mode_req_i         (ctrl.mode_req),
      .mode_wr_i          (mode_write),
      .stagger_i          (ctrl.stagger),
      .rejoin_on_qactive_i(ctrl.rejoin_on_qactive),
      .qacceptn_i         (qacceptn_sync),
      .qdeny_i            (qdeny_sync),
      .qactive_i          (qactive_sync),
      .core_qreqn_o       (core_qreqn_o),
      .core_clk_en_o      (core_clk_en_o),
      .resync_req_i       (resync_req),
      .resync_core_i      (resync_core),
      .perm_req_i         (perm_req),
      .perm_core_i        (perm_core),
      .rollback_req_i     (rollback_req),
      .excluded_i         (excluded),
      .permanent_i        (permanent),
      .close_req_i        (close_req_i),
      .safe_i             (safe_state),
      .safe_vote_i        (safe_vote),
      .seq_valid_o        (seq_valid),
      .seq_cmd_o          (seq_cmd),
      .seq_ready_i        (seq_ready),
      .seq_done_i         (seq_done),
      .seq_result_i       (seq_result),
      .seq_busy_i         (seq_busy),
      .seq_copying_i      (seq_copying),
      .seq_rel_i          (seq_rel),
      .seq_out_mask_i     (seq_out_mask),
      .seq_hold_o         (seq_hold),
      .seq_lost_o         (seq_lost),
      .mode_o             (mode),
      .dual_mode_o        (dual_mode),
      .vote_mask_o        (vote_mask),
      .run_mask_o         (run_mask),
      .offset_o           (offset),
      .readmit_o          (readmit),
      .pc_mismatch_o      (pc_mismatch),
      .deny_o             (deny),
      .resync_active_o    (resync_active),
      .rollback_active_o  (rollback_active),
      .rejoin_active_o    (rejoin_active),
      .seq_safe_o         (seq_safe),
      .seq_fault_valid_o  (seq_fault_valid),
      .seq_fault_code_o   (seq_fault_code)
  );

  assign mode_o = mode;

  // --------------------------------------------------------------------------
  // Shadow architectural state
  // --------------------------------------------------------------------------

  logic            ecc_corr;
  logic            ecc_uncorr;
  logic            shadow_idle;
  logic            restore_valid;
  logic [Xlen-1:0] restore_data;
  logic            restore_priv;

  opk_shadow_state #(
      .Cfg   (Cfg),
      .lane_t(lane_t)
  ) u_shadow_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .voted_i       (voted_i),
      .halt_capture_i(sh_capture),
      .resume_pc_i   (sh_pc),
      .resume_priv_i (sh_priv),
      .count_cycle_i (count_cycle),
      .dual_mode_i   (dual_mode),
      .epoch_close_i (sh_close),
      .rollback_i    (sh_rollback),
      .rs_req_i      (rs_req),
      .rs_copy_i     (rs_copy),
      .rs_kind_i     (rs_kind),
      .rs_index_i    (rs_index),
      .rs_valid_o    (restore_valid),
      .rs_data_o     (restore_data),
      .rs_priv_o     (restore_priv),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .idle_o        (shadow_idle)
  );

  // --------------------------------------------------------------------------
  // Sequence engine
  // --------------------------------------------------------------------------

  opk_resync #(
      .Cfg(Cfg)
  ) u_resync (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_valid_i       (seq_valid),
      .seq_cmd_i         (seq_cmd),
      .seq_ready_o       (seq_ready),
      .seq_done_o        (seq_done),
      .seq_result_o      (seq_result),
      .seq_op_o          (seq_op),
      .seq_busy_o        (seq_busy),
      .seq_copying_o     (seq_copying),
      .rel_o             (seq_rel),
      .safe_i            (safe_state),
      .hang_time_i       (ctrl.hang_time),
      .settled_i         (settled_i),
      .wr_outstanding_i  (wr_pending_i),
      .rd_outstanding_i  (rd_pending_i),
      .resp_idle_i       (resp_idle_i),
      .hold_empty_i      (hold_empty_i),
      .hold_release_o    (hold_release),
      .hold_discard_o    (hold_discard),
      .stop_aw_o         (stop_aw),
      .stop_ar_o         (stop_ar),
      .halt_o            (seq_halt),
      .resume_o          (seq_resume),
      .run_o             (seq_run),
      .out_mask_o        (seq_out_mask),
      .hold_i            (seq_hold),
      .lost_i            (seq_lost),
      .core_halted_i     (core_halted_i),
      .core_resume_pc_i  (core_resume_pc_i),
      .core_resume_priv_i(core_resume_priv_i),
      .core_sw_valid_o   (core_sw_valid_o),
      .core_sw_target_o  (core_sw_target_o),
      .core_sw_index_o   (core_sw_index_o),
      .core_sw_value_o   (core_sw_value_o),
      .core_sw_priv_o    (core_sw_priv_o),
      .core_inv_o        (core_inv_o),
      .core_inv_done_i   (core_inv_done_i),
      .sh_capture_o      (sh_capture),
      .sh_pc_o           (sh_pc),
      .sh_priv_o         (sh_priv),
      .sh_close_o        (sh_close),
      .sh_rollback_o     (sh_rollback),
      .rs_req_o          (rs_req),
      .rs_copy_o         (rs_copy),
      .rs_kind_o         (rs_kind),
      .rs_index_o        (rs_index),
      .rs_valid_i        (restore_valid),
      .rs_data_i         (restore_data),
      .rs_priv_i         (restore_priv),
      .count_cycle_o     (count_cycle)
  );

  // --------------------------------------------------------------------------
  // Fault classifier
  // --------------------------------------------------------------------------

  opk_vote_rpt_t   [NumLanes-1:0] lane_rpt;
  logic                           class_safe;
  logic                           class_idle;
  logic                           fault_valid;
  opk_fault_code_t                fault_code;
  logic            [CounterW-1:0] class_lost;

  always_comb begin
    lane_rpt                = '0;
    lane_rpt[OPK_LANE_RET0] = ret_rpt_i[0];
    if (Lanes > 1) begin
      lane_rpt[OPK_LANE_RET1] = ret_rpt_i[Lanes-1];
    end
    lane_rpt[OPK_LANE_AW]   = bus_rpt_i[BusLaneAw];
    lane_rpt[OPK_LANE_W]    = bus_rpt_i[BusLaneW];
    lane_rpt[OPK_LANE_AR]   = bus_rpt_i[BusLaneAr];
    lane_rpt[OPK_LANE_IACK] = bus_rpt_i[BusLaneIack];
  end

  opk_fault_class #(
      .Cfg(Cfg)
  ) u_fault_class (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode),
      .vote_mask_i       (vote_mask),
      .rpt_i             (lane_rpt),
      .late_r_i          (late_r_i),
      .late_b_i          (late_b_i),
      .ecc_corr_i        (ecc_corr),
      .ecc_uncorr_i      (ecc_uncorr),
      .seq_fault_valid_i (seq_fault_valid),
      .seq_fault_code_i  (seq_fault_code),
      .bus_fault_valid_i (hold_code_valid_i),
      .bus_fault_code_i  (hold_code_i),
      .pc_mismatch_i     (pc_mismatch),
      .bucket_inc_i      (ctrl.bucket_inc),
      .leak_period_i     (ctrl.leak_period),
      .bucket_threshold_i(ctrl.bucket_threshold),
      .pair_threshold_i  (ctrl.pair_threshold),
      .cnt_clear_i       (counter_clear),
      .readmit_i         (readmit),
      .excluded_o        (excluded),
      .permanent_o       (permanent),
      .resync_req_o      (resync_req),
      .resync_core_o     (resync_core),
      .perm_req_o        (perm_req),
      .perm_core_o       (perm_core),
      .rollback_req_o    (rollback_req),
      .safe_req_o        (class_safe),
      .idle_o            (class_idle),
      .fault_valid_o     (fault_valid),
      .fault_code_o      (fault_code),
      .drop_count_o      (class_lost),
      .counter_o         (counter),
      .bucket_o          (bucket),
      .pair_bucket_o     (pair_bucket)
  );

  // --------------------------------------------------------------------------
  // Error signaling and self test
  // --------------------------------------------------------------------------

  opk_fault_code_t                fcu_code;
  logic                           self_test_fail;
  opk_st_req_t     [NumLanes-1:0] st_req;

  opk_err_sig #(
      .Cfg(Cfg)
  ) u_err_sig (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .signal_mask_i   (ctrl.signal_mask),
      .self_test_rate_i(ctrl.self_test_rate),
      .fault_valid_i   (fault_valid),
      .fault_code_i    (fault_code),
      .class_lost_i    (class_lost),
      .safe_req_i      (class_safe | seq_safe | hold_safe_i),
      .parity_error_i  (parity_error),
      .err_p_o         (err_p_o),
      .err_n_o         (err_n_o),
      .fcu_valid_o     (fcu_valid_o),
      .fcu_ready_i     (fcu_ready_i),
      .fcu_code_o      (fcu_code),
      .safe_state_o    (safe_state),
      .safe_vote_o     (safe_vote),
      .fault_set_o     (fault_set),
      .fault_lost_o    (fault_lost),
      .st_req_o        (st_req),
      .st_rpt_i        (lane_rpt),
      .st_fail_o       (self_test_fail),
      .st_core_o       (st_core),
      .st_bit_o        (st_bit),
      .st_passed_o     (st_passed)
  );

  assign fcu_code_o     = fcu_code;
  assign safe_state_o   = safe_state;

  // --------------------------------------------------------------------------
  // Vote path control
  // --------------------------------------------------------------------------

  assign vote_mask_o    = vote_mask;
  assign run_mask_o     = run_mask;
  assign offset_o       = offset;
  assign dual_mode_o    = dual_mode;
  assign hang_time_o    = ctrl.hang_time;
  assign epoch_len_o    = ctrl.epoch_len;
  assign stop_aw_o      = stop_aw;
  assign stop_ar_o      = stop_ar;
  assign halt_o         = seq_halt;
  assign resume_o       = seq_resume;
  assign run_o          = seq_run;
  assign st_req_o       = st_req;
  assign hold_release_o = hold_release;
  assign hold_discard_o = hold_discard;
  assign rollback_req_o = rollback_req;
  assign class_idle_o   = class_idle;

  // Read only by the register file of the small build or by other units
  logic unused_control;
  assign unused_control = ^{shadow_idle, self_test_fail, ctrl.lock, seq_op};

endmodule
