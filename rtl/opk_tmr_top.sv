// ============================================================================
// opk_tmr_top.sv  Opunake-TMR lockstep and rollback subsystem top
// ============================================================================

`include "opk_typedef.svh"

module opk_tmr_top
  import opk_pkg::*;
#(
    parameter opk_build_e Build = opk_build_e'(`OPK_BUILD),
    localparam opk_cfg_t Cfg = opk_cfg_of(Build),
    localparam int unsigned Lanes = Cfg.ret_lanes,
    localparam int unsigned Xlen = Cfg.xlen,
    localparam int unsigned AddrW = Cfg.axi_addr_w,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = Cfg.axi_data_w / 8,
    localparam int unsigned IdW = Cfg.axi_id_w
) (
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Core retire ports
    // ------------------------------------------------------------------------
    input logic [NumCores-1:0][Lanes-1:0]                 core_ret_valid_i,
    input logic [NumCores-1:0][Lanes-1:0][      Xlen-1:0] core_ret_pc_i,
    input logic [NumCores-1:0][Lanes-1:0]                 core_ret_rd_valid_i,
    input logic [NumCores-1:0][Lanes-1:0]                 core_ret_rd_fp_i,
    input logic [NumCores-1:0][Lanes-1:0][   RegIdxW-1:0] core_ret_rd_idx_i,
    input logic [NumCores-1:0][Lanes-1:0][      Xlen-1:0] core_ret_rd_value_i,
    input logic [NumCores-1:0][Lanes-1:0]                 core_ret_csr_valid_i,
    input logic [NumCores-1:0][Lanes-1:0][  CsrAddrW-1:0] core_ret_csr_addr_i,
    input logic [NumCores-1:0][Lanes-1:0][      Xlen-1:0] core_ret_csr_value_i,
    input logic [NumCores-1:0][Lanes-1:0]                 core_ret_trap_valid_i,
    input logic [NumCores-1:0][Lanes-1:0][TrapCauseW-1:0] core_ret_trap_cause_i,

    // ------------------------------------------------------------------------
    // Core AXI4 masters, slave side
    // ------------------------------------------------------------------------
    input  logic [NumCores-1:0]                core_aw_valid_i,
    output logic [NumCores-1:0]                core_aw_ready_o,
    input  logic [NumCores-1:0][      IdW-1:0] core_aw_id_i,
    input  logic [NumCores-1:0][    AddrW-1:0] core_aw_addr_i,
    input  logic [NumCores-1:0][  AxiLenW-1:0] core_aw_len_i,
    input  logic [NumCores-1:0][ AxiSizeW-1:0] core_aw_size_i,
    input  logic [NumCores-1:0][          1:0] core_aw_burst_i,
    input  logic [NumCores-1:0]                core_aw_lock_i,
    input  logic [NumCores-1:0][AxiCacheW-1:0] core_aw_cache_i,
    input  logic [NumCores-1:0][ AxiProtW-1:0] core_aw_prot_i,
    input  logic [NumCores-1:0][  AxiQosW-1:0] core_aw_qos_i,

    input  logic [NumCores-1:0]            core_w_valid_i,
    output logic [NumCores-1:0]            core_w_ready_o,
    input  logic [NumCores-1:0][DataW-1:0] core_w_data_i,
    input  logic [NumCores-1:0][StrbW-1:0] core_w_strb_i,
    input  logic [NumCores-1:0]            core_w_last_i,

    output logic [NumCores-1:0]          core_b_valid_o,
    input  logic [NumCores-1:0]          core_b_ready_i,
    output logic [NumCores-1:0][IdW-1:0] core_b_id_o,
    output logic [NumCores-1:0][    1:0] core_b_resp_o,

    input  logic [NumCores-1:0]                core_ar_valid_i,
    output logic [NumCores-1:0]                core_ar_ready_o,
    input  logic [NumCores-1:0][      IdW-1:0] core_ar_id_i,
    input  logic [NumCores-1:0][    AddrW-1:0] core_ar_addr_i,
    input  logic [NumCores-1:0][  AxiLenW-1:0] core_ar_len_i,
    input  logic [NumCores-1:0][ AxiSizeW-1:0] core_ar_size_i,
    input  logic [NumCores-1:0][          1:0] core_ar_burst_i,
    input  logic [NumCores-1:0]                core_ar_lock_i,
    input  logic [NumCores-1:0][AxiCacheW-1:0] core_ar_cache_i,
    input  logic [NumCores-1:0][ AxiProtW-1:0] core_ar_prot_i,
    input  logic [NumCores-1:0][  AxiQosW-1:0] core_ar_qos_i,

    output logic [NumCores-1:0]            core_r_valid_o,
    input  logic [NumCores-1:0]            core_r_ready_i,
    output logic [NumCores-1:0][  IdW-1:0] core_r_id_o,
    output logic [NumCores-1:0][DataW-1:0] core_r_data_o,
    output logic [NumCores-1:0][      1:0] core_r_resp_o,
    output logic [NumCores-1:0]            core_r_last_o,

    // ------------------------------------------------------------------------
    // Core interrupts
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0][   NumIrq-1:0] core_irq_o,
    input  logic [NumCores-1:0]                core_iack_valid_i,
    input  logic [NumCores-1:0][IrqCauseW-1:0] core_iack_cause_i,

    // ------------------------------------------------------------------------
    // Core state ports
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0]               core_rst_no,
    output logic [NumCores-1:0]               core_clk_en_o,
    output logic [NumCores-1:0]               core_halt_o,
    output logic [NumCores-1:0]               core_resume_o,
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
    // Voted AXI4 master
    // ------------------------------------------------------------------------
    output logic                 m_aw_valid_o,
    input  logic                 m_aw_ready_i,
    output logic [      IdW-1:0] m_aw_id_o,
    output logic [    AddrW-1:0] m_aw_addr_o,
    output logic [  AxiLenW-1:0] m_aw_len_o,
    output logic [ AxiSizeW-1:0] m_aw_size_o,
    output logic [          1:0] m_aw_burst_o,
    output logic                 m_aw_lock_o,
    output logic [AxiCacheW-1:0] m_aw_cache_o,
    output logic [ AxiProtW-1:0] m_aw_prot_o,
    output logic [  AxiQosW-1:0] m_aw_qos_o,

    output logic             m_w_valid_o,
    input  logic             m_w_ready_i,
    output logic [DataW-1:0] m_w_data_o,
    output logic [StrbW-1:0] m_w_strb_o,
    output logic             m_w_last_o,

    input  logic           m_b_valid_i,
    output logic           m_b_ready_o,
    input  logic [IdW-1:0] m_b_id_i,
    input  logic [    1:0] m_b_resp_i,

    output logic                 m_ar_valid_o,
    input  logic                 m_ar_ready_i,
    output logic [      IdW-1:0] m_ar_id_o,
    output logic [    AddrW-1:0] m_ar_addr_o,
    output logic [  AxiLenW-1:0] m_ar_len_o,
    output logic [ AxiSizeW-1:0] m_ar_size_o,
    output logic [          1:0] m_ar_burst_o,
    output logic                 m_ar_lock_o,
    output logic [AxiCacheW-1:0] m_ar_cache_o,
    output logic [ AxiProtW-1:0] m_ar_prot_o,
    output logic [  AxiQosW-1:0] m_ar_qos_o,

    input  logic             m_r_valid_i,
    output logic             m_r_ready_o,
    input  logic [  IdW-1:0] m_r_id_i,
    input  logic [DataW-1:0] m_r_data_i,
    input  logic [      1:0] m_r_resp_i,
    input  logic             m_r_last_i,

    // ------------------------------------------------------------------------
    // Chip interrupts
    // ------------------------------------------------------------------------
    input  logic [   NumIrq-1:0] irq_i,
    output logic                 irq_ack_valid_o,
    output logic [IrqCauseW-1:0] irq_ack_cause_o,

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
    output logic                  err_p_o,
    output logic                  err_n_o,
    output logic                  fcu_valid_o,
    input  logic                  fcu_ready_i,
    output logic [FaultCodeW-1:0] fcu_code_o,
    output logic                  safe_state_o,
    output opk_mode_e             mode_o,

    // ------------------------------------------------------------------------
    // Voted retire monitor
    // ------------------------------------------------------------------------
    output logic [Lanes-1:0]                 mon_valid_o,
    output logic [Lanes-1:0][      Xlen-1:0] mon_pc_o,
    output logic [Lanes-1:0]                 mon_rd_valid_o,
    output logic [Lanes-1:0]                 mon_rd_fp_o,
    output logic [Lanes-1:0][   RegIdxW-1:0] mon_rd_idx_o,
    output logic [Lanes-1:0][      Xlen-1:0] mon_rd_value_o,
    output logic [Lanes-1:0]                 mon_csr_valid_o,
    output logic [Lanes-1:0][  CsrAddrW-1:0] mon_csr_addr_o,
    output logic [Lanes-1:0][      Xlen-1:0] mon_csr_value_o,
    output logic [Lanes-1:0]                 mon_trap_valid_o,
    output logic [Lanes-1:0][TrapCauseW-1:0] mon_trap_cause_o
);

  `OPK_TYPEDEF_ALL(Cfg)

  localparam int unsigned OutstandingW = $clog2(Cfg.outstanding + 1);

  // --------------------------------------------------------------------------
  // Record packing
  // --------------------------------------------------------------------------

  opk_ret_lane_t [NumCores-1:0][Lanes-1:0] core_ret;
  opk_ax_t       [NumCores-1:0]            core_aw;
  opk_w_t        [NumCores-1:0]            core_w;
  opk_ax_t       [NumCores-1:0]            core_ar;
  opk_iack_t     [NumCores-1:0]            core_iack;
  opk_r_t        [NumCores-1:0]            core_r;
  opk_b_t        [NumCores-1:0]            core_b;

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        core_ret[core][lane].valid      = core_ret_valid_i[core][lane];
        core_ret[core][lane].pc         = core_ret_pc_i[core][lane];
        core_ret[core][lane].rd_valid   = core_ret_rd_valid_i[core][lane];
        core_ret[core][lane].rd_fp      = core_ret_rd_fp_i[core][lane];
        core_ret[core][lane].rd_idx     = core_ret_rd_idx_i[core][lane];
        core_ret[core][lane].rd_value   = core_ret_rd_value_i[core][lane];
        core_ret[core][lane].csr_valid  = core_ret_csr_valid_i[core][lane];
        core_ret[core][lane].csr_addr   = core_ret_csr_addr_i[core][lane];
        core_ret[core][lane].csr_value  = core_ret_csr_value_i[core][lane];
        core_ret[core][lane].trap_valid = core_ret_trap_valid_i[core][lane];
        core_ret[core][lane].trap_cause = core_ret_trap_cause_i[core][lane];
      end

      core_aw[core].id    = core_aw_id_i[core];
      core_aw[core].addr  = core_aw_addr_i[core];
      core_aw[core].len   = core_aw_len_i[core];
      core_aw[core].size  = core_aw_size_i[core];
      core_aw[core].burst = core_aw_burst_i[core];
      core_aw[core].lock  = core_aw_lock_i[core];
      core_aw[core].cache = core_aw_cache_i[core];
      core_aw[core].prot  = core_aw_prot_i[core];
      core_aw[core].qos   = core_aw_qos_i[core];

      core_w[core].data = core_w_data_i[core];
      core_w[core].strb = core_w_strb_i[core];
      core_w[core].last = core_w_last_i[core];

      core_ar[core].id    = core_ar_id_i[core];
      core_ar[core].addr  = core_ar_addr_i[core];
      core_ar[core].len   = core_ar_len_i[core];
      core_ar[core].size  = core_ar_size_i[core];
      core_ar[core].burst = core_ar_burst_i[core];
      core_ar[core].lock  = core_ar_lock_i[core];
      core_ar[core].cache = core_ar_cache_i[core];
      core_ar[core].prot  = core_ar_prot_i[core];
      core_ar[core].qos   = core_ar_qos_i[core];

      core_iack[core].cause = core_iack_cause_i[core];

      core_r_id_o[core]   = core_r[core].id;
      core_r_data_o[core] = core_r[core].data;
      core_r_resp_o[core] = core_r[core].resp;
      core_r_last_o[core] = core_r[core].last;
      core_b_id_o[core]   = core_b[core].id;
      core_b_resp_o[core] = core_b[core].resp;
    end
  end

  // --------------------------------------------------------------------------
  // Mode, vote mask and sequence signals
  // --------------------------------------------------------------------------

  logic                               resync_req;
  logic         [CoreIdxW-1:0]        resync_core;
  logic                               perm_req;
  logic         [CoreIdxW-1:0]        perm_core;
  logic                               rollback_req;
  logic                               dual_mode;
  logic         [NumCores-1:0][OffsetW-1:0] offset;
  logic         [NumCores-1:0]        readmit;
  logic                               rollback_done;
  logic                               pc_mismatch;
  logic         [NumCores-1:0]        deny;
  logic                               resync_active;
  logic                               rollback_active;
  logic                               rejoin_active;
  logic                               seq_safe;
  logic                               seq_fault_valid;
  opk_fault_code_t                    seq_fault_code;
  logic                               seq_valid;
  opk_seq_cmd_t                       seq_cmd;
  logic                               seq_ready;
  logic                               seq_done;
  opk_seq_result_e                    seq_result;
  logic                               seq_busy;
  opk_seq_op_e                        seq_op;
  logic                               seq_copying;
  logic                               seq_rel;
  logic         [NumCores-1:0]        seq_out_mask;
  logic         [NumCores-1:0]        seq_hold;
  logic                               settled;
  logic                               read_settled;
  logic                               hold_release;
  logic                               hold_discard;
  logic                               hold_empty;
  logic                               hold_draining;
  logic                               hold_safe;
  logic                               close_req;
  logic                               hold_code_valid;
  opk_fault_code_t                    hold_code;
  logic                               stop_aw;
  logic                               stop_ar;
  logic         [NumCores-1:0]        seq_halt;
  logic         [NumCores-1:0]        seq_resume;
  logic         [NumCores-1:0]        seq_run;
  logic                               count_cycle;
  logic                               sh_capture;
  logic         [Xlen-1:0]            sh_pc;
  logic                               sh_priv;
  logic                               sh_close;
  logic                               sh_rollback;
  logic                               rs_req;
  opk_copy_e                          rs_copy;
  opk_restore_kind_e                  rs_kind;
  logic         [5:0]                 rs_index;

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------

  opk_ctrl_t                                     ctrl;
  logic                                          mode_write;
  logic      [NumLanes-1:0][CoreIdxW-1:0]        st_core;
  logic      [NumLanes-1:0][FirstBitW-1:0]       st_bit;
  logic      [NumLanes-1:0][CounterW-1:0]        st_passed;
  logic                                          counter_clear;
  logic                                          parity_error;
  logic      [NumCores-1:0]                      run_mask;
  logic      [NumCores-1:0]                      vote_mask;
  logic      [NumCores-1:0]                      excluded;
  logic      [NumCores-1:0]                      permanent;
  logic      [NumCores-1:0][NumLanes-1:0][CounterW-1:0] counter;
  logic      [NumCores-1:0][ BucketW-1:0]        bucket;
  logic      [BucketW-1:0]                       pair_bucket;
  logic      [NumFaultKinds-1:0]                 fault_set;
  logic      [CounterW-1:0]                      fault_lost;
  logic                                          safe_state;
  opk_mode_e                                     mode;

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

  // The Q-Channel inputs are the only asynchronous inputs. Reset values are
  // those of a running domain, so nothing is released before the inputs
  // have been sampled twice.
  opk_sync #(
      .Width     (3 * NumCores),
      .ResetValue('0)
  ) u_qch_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .async_i({core_qactive_i, core_qdeny_i, core_qacceptn_i}),
      .sync_o({qactive_sync, qdeny_sync, qacceptn_sync})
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
      .close_req_i        (close_req),
      .safe_i             (safe_state),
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
      .mode_o             (mode),
      .dual_mode_o        (dual_mode),
      .vote_mask_o        (vote_mask),
      .run_mask_o         (run_mask),
      .offset_o           (offset),
      .readmit_o          (readmit),
      .rollback_done_o    (rollback_done),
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
  // Input distributor
  // --------------------------------------------------------------------------

  logic [NumCores-1:0] core_aw_ready;
  logic [NumCores-1:0] core_w_ready;
  logic [NumCores-1:0] core_ar_ready;
  logic                lead_aw_ready;
  logic                lead_w_ready;
  logic                lead_ar_ready;
  logic                hold_r_valid;
  opk_r_t              hold_r;
  logic                hold_r_ready;
  logic                hold_b_valid;
  opk_b_t              hold_b;
  logic                hold_b_ready;
  logic [NumCores-1:0] late_r;
  logic [NumCores-1:0] late_b;
  logic                resp_idle;

  opk_input_dist #(
      .Cfg(Cfg),
      .r_t(opk_r_t),
      .b_t(opk_b_t)
  ) u_input_dist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .offset_i       (offset),
      .vote_mask_i    (vote_mask),
      .run_mask_i     (run_mask),
      .m_r_valid_i    (hold_r_valid),
      .m_r_i          (hold_r),
      .m_r_ready_o    (hold_r_ready),
      .m_b_valid_i    (hold_b_valid),
      .m_b_i          (hold_b),
      .m_b_ready_o    (hold_b_ready),
      .core_r_valid_o (core_r_valid_o),
      .core_r_o       (core_r),
      .core_r_ready_i (core_r_ready_i),
      .core_b_valid_o (core_b_valid_o),
      .core_b_o       (core_b),
      .core_b_ready_i (core_b_ready_i),
      .lead_aw_ready_i(lead_aw_ready),
      .lead_w_ready_i (lead_w_ready),
      .lead_ar_ready_i(lead_ar_ready),
      .core_aw_ready_o(core_aw_ready),
      .core_w_ready_o (core_w_ready),
      .core_ar_ready_o(core_ar_ready),
      .irq_i          (irq_i),
      .core_irq_o     (core_irq_o),
      .halt_i         (seq_halt),
      .resume_i       (seq_resume),
      .core_halt_o    (core_halt_o),
      .core_resume_o  (core_resume_o),
      .cores_run_i    (seq_run),
      .core_rst_no    (core_rst_no),
      .late_r_o       (late_r),
      .late_b_o       (late_b),
      .resp_idle_o    (resp_idle)
  );

  assign core_aw_ready_o = core_aw_ready;
  assign core_w_ready_o  = core_w_ready;
  assign core_ar_ready_o = core_ar_ready;

  // --------------------------------------------------------------------------
  // Retire aligner and writeback voter
  // --------------------------------------------------------------------------

  logic                                    dec_valid;
  logic          [NumCores-1:0]            dec_present;
  logic                                    dec_complete;
  opk_ret_lane_t [NumCores-1:0][Lanes-1:0] dec_copy;
  logic                                    dec_take;
  logic                                    dec_forward;
  logic                                    cls_valid;
  logic          [NumCores-1:0]            cls_present;
  logic          [NumCores-1:0]            cls_vote;
  logic                                    cls_forward;
  logic                                    cls_no_majority;
  logic                                    cls_lone;
  logic          [NumCores-1:0]            cls_late;
  opk_ret_lane_t [NumCores-1:0][Lanes-1:0] cls_copy;
  logic          [NumCores-1:0]            charge_ahead;
  logic          [NumCores-1:0]            charge_lone;
  logic                                    align_busy;
  logic                                    voter_busy;
  opk_ret_lane_t [Lanes-1:0]               voted;
  opk_vote_rpt_t [Lanes-1:0]               ret_rpt;
  opk_st_req_t   [NumLanes-1:0]            st_req;

  opk_retire_align #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_retire_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_ret_i       (core_ret),
      .vote_mask_i      (vote_mask),
      .hang_time_i      (ctrl.hang_time),
      .dual_mode_i      (dual_mode),
      .dec_valid_o      (dec_valid),
      .dec_present_o    (dec_present),
      .dec_complete_o   (dec_complete),
      .dec_copy_o       (dec_copy),
      .dec_take_i       (dec_take),
      .dec_forward_i    (dec_forward),
      .cls_valid_o      (cls_valid),
      .cls_present_o    (cls_present),
      .cls_vote_o       (cls_vote),
      .cls_forward_o    (cls_forward),
      .cls_no_majority_o(cls_no_majority),
      .cls_lone_o       (cls_lone),
      .cls_late_o       (cls_late),
      .cls_copy_o       (cls_copy),
      .charge_ahead_o   (charge_ahead),
      .charge_lone_o    (charge_lone),
      .busy_o           (align_busy)
  );

  opk_wb_voter #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_wb_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .st_req_i         (st_req[Lanes-1:0]),
      .dec_valid_i      (dec_valid),
      .dec_present_i    (dec_present),
      .dec_complete_i   (dec_complete),
      .dec_copy_i       (dec_copy),
      .dec_take_o       (dec_take),
      .dec_forward_o    (dec_forward),
      .cls_valid_i      (cls_valid),
      .cls_present_i    (cls_present),
      .cls_vote_i       (cls_vote),
      .cls_forward_i    (cls_forward),
      .cls_no_majority_i(cls_no_majority),
      .cls_lone_i       (cls_lone),
      .cls_late_i       (cls_late),
      .cls_copy_i       (cls_copy),
      .charge_ahead_i   (charge_ahead),
      .charge_lone_i    (charge_lone),
      .align_busy_i     (align_busy),
      .voted_o          (voted),
      .rpt_o            (ret_rpt),
      .busy_o           (voter_busy)
  );

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      mon_valid_o[lane]      = voted[lane].valid;
      mon_pc_o[lane]         = voted[lane].pc;
      mon_rd_valid_o[lane]   = voted[lane].rd_valid;
      mon_rd_fp_o[lane]      = voted[lane].rd_fp;
      mon_rd_idx_o[lane]     = voted[lane].rd_idx;
      mon_rd_value_o[lane]   = voted[lane].rd_value;
      mon_csr_valid_o[lane]  = voted[lane].csr_valid;
      mon_csr_addr_o[lane]   = voted[lane].csr_addr;
      mon_csr_value_o[lane]  = voted[lane].csr_value;
      mon_trap_valid_o[lane] = voted[lane].trap_valid;
      mon_trap_cause_o[lane] = voted[lane].trap_cause;
    end
  end

  // --------------------------------------------------------------------------
  // Bus voter
  // --------------------------------------------------------------------------

  logic                             vote_aw_valid;
  opk_ax_t                          vote_aw;
  logic                             vote_aw_ready;
  logic                             vote_w_valid;
  opk_w_t                           vote_w;
  logic                             vote_w_ready;
  logic                             vote_ar_valid;
  opk_ax_t                          vote_ar;
  logic                             vote_ar_ready;
  logic                             vote_iack_valid;
  opk_iack_t                        vote_iack;
  logic                             vote_b_done;
  logic                             vote_r_done;
  logic          [OutstandingW-1:0] wr_outstanding;
  logic          [OutstandingW-1:0] rd_outstanding;
  logic                             bus_idle;
  logic                             bus_idle_except_ar;
  opk_vote_rpt_t [NumBusLanes-1:0]  bus_rpt;

  opk_bus_voter #(
      .Cfg   (Cfg),
      .ax_t  (opk_ax_t),
      .w_t   (opk_w_t),
      .iack_t(opk_iack_t)
  ) u_bus_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vote_mask_i      (vote_mask),
      .hang_time_i      (ctrl.hang_time),
      .dual_mode_i      (dual_mode),
      .safe_i           (safe_state),
      .stop_aw_i        (stop_aw),
      .stop_ar_i        (stop_ar),
      .core_aw_valid_i  (core_aw_valid_i),
      .core_aw_i        (core_aw),
      .core_aw_ready_i  (core_aw_ready),
      .core_w_valid_i   (core_w_valid_i),
      .core_w_i         (core_w),
      .core_w_ready_i   (core_w_ready),
      .core_ar_valid_i  (core_ar_valid_i),
      .core_ar_i        (core_ar),
      .core_ar_ready_i  (core_ar_ready),
      .core_iack_valid_i(core_iack_valid_i),
      .core_iack_i      (core_iack),
      .lead_aw_ready_o  (lead_aw_ready),
      .lead_w_ready_o   (lead_w_ready),
      .lead_ar_ready_o  (lead_ar_ready),
      .m_aw_valid_o     (vote_aw_valid),
      .m_aw_o           (vote_aw),
      .m_aw_ready_i     (vote_aw_ready),
      .m_w_valid_o      (vote_w_valid),
      .m_w_o            (vote_w),
      .m_w_ready_i      (vote_w_ready),
      .m_ar_valid_o     (vote_ar_valid),
      .m_ar_o           (vote_ar),
      .m_ar_ready_i     (vote_ar_ready),
      .iack_valid_o     (vote_iack_valid),
      .iack_o           (vote_iack),
      .m_b_done_i       (vote_b_done),
      .m_r_done_i       (vote_r_done),
      .wr_outstanding_o (wr_outstanding),
      .rd_outstanding_o (rd_outstanding),
      .idle_o           (bus_idle),
      .idle_except_ar_o (bus_idle_except_ar),
      .st_req_i         (st_req[NumLanes-1:NumLanes-NumBusLanes]),
      .rpt_o            (bus_rpt)
  );

  // --------------------------------------------------------------------------
  // Store hold, rollback and voted master
  // --------------------------------------------------------------------------

  opk_ax_t             m_aw;
  opk_w_t              m_w;
  opk_ax_t             m_ar;
  logic    [Lanes-1:0] lead_ret;

  // Retire lanes of the leading voting core
  always_comb begin
    lead_ret = '0;
    for (int core = NumCores - 1; core >= 0; core--) begin
      if (vote_mask[core]) begin
        lead_ret = core_ret_valid_i[core];
      end
    end
  end

  opk_rollback #(
      .Cfg   (Cfg),
      .ax_t  (opk_ax_t),
      .w_t   (opk_w_t),
      .r_t   (opk_r_t),
      .b_t   (opk_b_t),
      .iack_t(opk_iack_t)
  ) u_rollback (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dual_mode_i        (dual_mode),
      .epoch_len_i        (ctrl.epoch_len),
      .lead_ret_i         (lead_ret),
      .s_aw_valid_i       (vote_aw_valid),
      .s_aw_i             (vote_aw),
      .s_aw_ready_o       (vote_aw_ready),
      .s_w_valid_i        (vote_w_valid),
      .s_w_i              (vote_w),
      .s_w_ready_o        (vote_w_ready),
      .s_ar_valid_i       (vote_ar_valid),
      .s_ar_i             (vote_ar),
      .s_ar_ready_o       (vote_ar_ready),
      .s_iack_valid_i     (vote_iack_valid),
      .s_iack_i           (vote_iack),
      .s_b_done_o         (vote_b_done),
      .s_r_done_o         (vote_r_done),
      .m_aw_valid_o       (m_aw_valid_o),
      .m_aw_o             (m_aw),
      .m_aw_ready_i       (m_aw_ready_i),
      .m_w_valid_o        (m_w_valid_o),
      .m_w_o              (m_w),
      .m_w_ready_i        (m_w_ready_i),
      .m_ar_valid_o       (m_ar_valid_o),
      .m_ar_o             (m_ar),
      .m_ar_ready_i       (m_ar_ready_i),
      .m_r_valid_i        (m_r_valid_i),
      .m_r_i              ('{id: m_r_id_i, data: m_r_data_i, resp: m_r_resp_i, last: m_r_last_i}),
      .m_r_ready_o        (m_r_ready_o),
      .m_b_valid_i        (m_b_valid_i),
      .m_b_i              ('{id: m_b_id_i, resp: m_b_resp_i}),
      .m_b_ready_o        (m_b_ready_o),
      .irq_ack_valid_o    (irq_ack_valid_o),
      .irq_ack_cause_o    (irq_ack_cause_o),
      .c_r_valid_o        (hold_r_valid),
      .c_r_o              (hold_r),
      .c_r_ready_i        (hold_r_ready),
      .c_b_valid_o        (hold_b_valid),
      .c_b_o              (hold_b),
      .c_b_ready_i        (hold_b_ready),
      .hold_release_i     (hold_release),
      .hold_discard_i     (hold_discard),
      .settled_i          (read_settled),
      .mismatch_i         (rollback_req),
      .halt_i             (|seq_halt),
      .resume_i           (|seq_resume),
      .safe_i             (safe_state),
      .close_req_o        (close_req),
      .hold_empty_o       (hold_empty),
      .drain_outstanding_o(hold_draining),
      .safe_req_o         (hold_safe),
      .code_valid_o       (hold_code_valid),
      .code_o             (hold_code)
  );

  assign m_aw_id_o       = m_aw.id;
  assign m_aw_addr_o     = m_aw.addr;
  assign m_aw_len_o      = m_aw.len;
  assign m_aw_size_o     = m_aw.size;
  assign m_aw_burst_o    = m_aw.burst;
  assign m_aw_lock_o     = m_aw.lock;
  assign m_aw_cache_o    = m_aw.cache;
  assign m_aw_prot_o     = m_aw.prot;
  assign m_aw_qos_o      = m_aw.qos;
  assign m_w_data_o      = m_w.data;
  assign m_w_strb_o      = m_w.strb;
  assign m_w_last_o      = m_w.last;
  assign m_ar_id_o       = m_ar.id;
  assign m_ar_addr_o     = m_ar.addr;
  assign m_ar_len_o      = m_ar.len;
  assign m_ar_size_o     = m_ar.size;
  assign m_ar_burst_o    = m_ar.burst;
  assign m_ar_lock_o     = m_ar.lock;
  assign m_ar_cache_o    = m_ar.cache;
  assign m_ar_prot_o     = m_ar.prot;
  assign m_ar_qos_o      = m_ar.qos;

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
      .lane_t(opk_ret_lane_t)
  ) u_shadow_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .voted_i       (voted),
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
      .settled_i         (settled),
      .wr_outstanding_i  ((wr_outstanding != '0) || hold_draining || m_aw_valid_o || m_w_valid_o),
      .rd_outstanding_i  ((rd_outstanding != '0) || m_ar_valid_o),
      .resp_idle_i       (resp_idle),
      .hold_empty_i      (hold_empty),
      .hold_release_o    (hold_release),
      .hold_discard_o    (hold_discard),
      .stop_aw_o         (stop_aw),
      .stop_ar_o         (stop_ar),
      .halt_o            (seq_halt),
      .resume_o          (seq_resume),
      .run_o             (seq_run),
      .out_mask_o        (seq_out_mask),
      .hold_i            (seq_hold),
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

  opk_vote_rpt_t [NumLanes-1:0]  lane_rpt;
  logic                          class_safe;
  logic                          class_idle;
  logic                          fault_valid;
  opk_fault_code_t               fault_code;
  logic          [CounterW-1:0]  class_lost;

  always_comb begin
    lane_rpt                = '0;
    lane_rpt[OPK_LANE_RET0] = ret_rpt[0];
    if (Lanes > 1) begin
      lane_rpt[OPK_LANE_RET1] = ret_rpt[Lanes-1];
    end
    lane_rpt[OPK_LANE_AW]   = bus_rpt[BusLaneAw];
    lane_rpt[OPK_LANE_W]    = bus_rpt[BusLaneW];
    lane_rpt[OPK_LANE_AR]   = bus_rpt[BusLaneAr];
    lane_rpt[OPK_LANE_IACK] = bus_rpt[BusLaneIack];
  end

  opk_fault_class #(
      .Cfg(Cfg)
  ) u_fault_class (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode),
      .vote_mask_i       (vote_mask),
      .rpt_i             (lane_rpt),
      .late_r_i          (late_r),
      .late_b_i          (late_b),
      .ecc_corr_i        (ecc_corr),
      .ecc_uncorr_i      (ecc_uncorr),
      .seq_fault_valid_i (seq_fault_valid),
      .seq_fault_code_i  (seq_fault_code),
      .bus_fault_valid_i (hold_code_valid),
      .bus_fault_code_i  (hold_code),
      .pc_mismatch_i     (pc_mismatch),
      .bucket_inc_i      (ctrl.bucket_inc),
      .leak_period_i     (ctrl.leak_period),
      .bucket_threshold_i(ctrl.bucket_threshold),
      .pair_threshold_i  (ctrl.pair_threshold),
      .cnt_clear_i       (counter_clear),
      .readmit_i         (readmit),
      .rollback_done_i   (rollback_done),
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

  opk_fault_code_t fcu_code;
  logic            self_test_fail;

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
      .safe_req_i      (class_safe | seq_safe | hold_safe),
      .parity_error_i  (parity_error),
      .err_p_o         (err_p_o),
      .err_n_o         (err_n_o),
      .fcu_valid_o     (fcu_valid_o),
      .fcu_ready_i     (fcu_ready_i),
      .fcu_code_o      (fcu_code),
      .safe_state_o    (safe_state),
      .fault_set_o     (fault_set),
      .fault_lost_o    (fault_lost),
      .st_req_o        (st_req),
      .st_rpt_i        (lane_rpt),
      .st_fail_o       (self_test_fail),
      .st_core_o       (st_core),
      .st_bit_o        (st_bit),
      .st_passed_o     (st_passed)
  );

  assign fcu_code_o   = fcu_code;
  assign safe_state_o = safe_state;

  // Every slot before a halt boundary decided and no decision in flight
  assign settled = !align_busy && !voter_busy && bus_idle && class_idle;

  // The device-read bracket leaves the AR lane out. The held read waits in
  // that lane's output register until the bracket releases it, and every
  // older read has already passed it.
  assign read_settled = !align_busy && !voter_busy && bus_idle_except_ar && class_idle;

  // Read only by the register file of the small build or by other units
  logic unused_top;
  assign unused_top = ^{shadow_idle, self_test_fail, ctrl.lock, seq_op,
                        st_req[OPK_LANE_RET1]};

endmodule
