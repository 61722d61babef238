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
    output logic                       err_p_o,
    output logic                       err_n_o,
    output logic                       fcu_valid_o,
    input  logic                       fcu_ready_i,
    output logic      [FaultCodeW-1:0] fcu_code_o,
    output logic                       safe_state_o,
    output opk_mode_e                  mode_o,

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

  // --------------------------------------------------------------------------
  // Control toward the vote path
  // --------------------------------------------------------------------------

  logic            [   NumCores-1:0]              vote_mask;
  logic            [   NumCores-1:0]              run_mask;
  logic            [   NumCores-1:0][OffsetW-1:0] offset;
  logic                                           dual_mode;
  logic            [  HangTimeW-1:0]              hang_time;
  logic            [  EpochLenW-1:0]              epoch_len;
  logic                                           stop_aw;
  logic                                           stop_ar;
  logic            [   NumCores-1:0]              halt;
  logic            [   NumCores-1:0]              resume;
  logic            [   NumCores-1:0]              run;
  opk_st_req_t     [   NumLanes-1:0]              st_req;
  logic                                           hold_release;
  logic                                           hold_discard;
  logic                                           rollback_req;
  logic                                           class_idle;

  // --------------------------------------------------------------------------
  // Status and reports of the vote path
  // --------------------------------------------------------------------------

  logic            [   NumCores-1:0]              late_r;
  logic            [   NumCores-1:0]              late_b;
  logic                                           resp_idle;
  logic                                           settled;
  logic                                           wr_pending;
  logic                                           rd_pending;
  opk_ret_lane_t   [      Lanes-1:0]              voted;
  opk_vote_rpt_t   [      Lanes-1:0]              ret_rpt;
  opk_vote_rpt_t   [NumBusLanes-1:0]              bus_rpt;
  logic                                           close_req;
  logic                                           hold_empty;
  logic                                           hold_safe;
  logic                                           hold_code_valid;
  opk_fault_code_t                                hold_code;

  // --------------------------------------------------------------------------
  // Vote path
  // --------------------------------------------------------------------------

  opk_vote_path #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t),
      .ax_t  (opk_ax_t),
      .w_t   (opk_w_t),
      .r_t   (opk_r_t),
      .b_t   (opk_b_t),
      .iack_t(opk_iack_t)
  ) u_vote_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .core_ret_valid_i     (core_ret_valid_i),
      .core_ret_pc_i        (core_ret_pc_i),
      .core_ret_rd_valid_i  (core_ret_rd_valid_i),
      .core_ret_rd_fp_i     (core_ret_rd_fp_i),
      .core_ret_rd_idx_i    (core_ret_rd_idx_i),
      .core_ret_rd_value_i  (core_ret_rd_value_i),
      .core_ret_csr_valid_i (core_ret_csr_valid_i),
      .core_ret_csr_addr_i  (core_ret_csr_addr_i),
      .core_ret_csr_value_i (core_ret_csr_value_i),
      .core_ret_trap_valid_i(core_ret_trap_valid_i),
      .core_ret_trap_cause_i(core_ret_trap_cause_i),
      .core_aw_valid_i      (core_aw_valid_i),
      .core_aw_ready_o      (core_aw_ready_o),
      .core_aw_id_i         (core_aw_id_i),
      .core_aw_addr_i       (core_aw_addr_i),
      .core_aw_len_i        (core_aw_len_i),
      .core_aw_size_i       (core_aw_size_i),
      .core_aw_burst_i      (core_aw_burst_i),
      .core_aw_lock_i       (core_aw_lock_i),
      .core_aw_cache_i      (core_aw_cache_i),
      .core_aw_prot_i       (core_aw_prot_i),
      .core_aw_qos_i        (core_aw_qos_i),
      .core_w_valid_i       (core_w_valid_i),
      .core_w_ready_o       (core_w_ready_o),
      .core_w_data_i        (core_w_data_i),
      .core_w_strb_i        (core_w_strb_i),
      .core_w_last_i        (core_w_last_i),
      .core_b_valid_o       (core_b_valid_o),
      .core_b_ready_i       (core_b_ready_i),
      .core_b_id_o          (core_b_id_o),
      .core_b_resp_o        (core_b_resp_o),
      .core_ar_valid_i      (core_ar_valid_i),
      .core_ar_ready_o      (core_ar_ready_o),
      .core_ar_id_i         (core_ar_id_i),
      .core_ar_addr_i       (core_ar_addr_i),
      .core_ar_len_i        (core_ar_len_i),
      .core_ar_size_i       (core_ar_size_i),
      .core_ar_burst_i      (core_ar_burst_i),
      .core_ar_lock_i       (core_ar_lock_i),
      .core_ar_cache_i      (core_ar_cache_i),
      .core_ar_prot_i       (core_ar_prot_i),
      .core_ar_qos_i        (core_ar_qos_i),
      .core_r_valid_o       (core_r_valid_o),
      .core_r_ready_i       (core_r_ready_i),
      .core_r_id_o          (core_r_id_o),
      .core_r_data_o        (core_r_data_o),
      .core_r_resp_o        (core_r_resp_o),
      .core_r_last_o        (core_r_last_o),
      .core_irq_o           (core_irq_o),
      .core_iack_valid_i    (core_iack_valid_i),
      .core_iack_cause_i    (core_iack_cause_i),
      .core_rst_no          (core_rst_no),
      .core_halt_o          (core_halt_o),
      .core_resume_o        (core_resume_o),
      .m_aw_valid_o         (m_aw_valid_o),
      .m_aw_ready_i         (m_aw_ready_i),
      .m_aw_id_o            (m_aw_id_o),
      .m_aw_addr_o          (m_aw_addr_o),
      .m_aw_len_o           (m_aw_len_o),
      .m_aw_size_o          (m_aw_size_o),
      .m_aw_burst_o         (m_aw_burst_o),
      .m_aw_lock_o          (m_aw_lock_o),
      .m_aw_cache_o         (m_aw_cache_o),
      .m_aw_prot_o          (m_aw_prot_o),
      .m_aw_qos_o           (m_aw_qos_o),
      .m_w_valid_o          (m_w_valid_o),
      .m_w_ready_i          (m_w_ready_i),
      .m_w_data_o           (m_w_data_o),
      .m_w_strb_o           (m_w_strb_o),
      .m_w_last_o           (m_w_last_o),
      .m_b_valid_i          (m_b_valid_i),
      .m_b_ready_o          (m_b_ready_o),
      .m_b_id_i             (m_b_id_i),
      .m_b_resp_i           (m_b_resp_i),
      .m_ar_valid_o         (m_ar_valid_o),
      .m_ar_ready_i         (m_ar_ready_i),
      .m_ar_id_o            (m_ar_id_o),
      .m_ar_addr_o          (m_ar_addr_o),
      .m_ar_len_o           (m_ar_len_o),
      .m_ar_size_o          (m_ar_size_o),
      .m_ar_burst_o         (m_ar_burst_o),
      .m_ar_lock_o          (m_ar_lock_o),
      .m_ar_cache_o         (m_ar_cache_o),
      .m_ar_prot_o          (m_ar_prot_o),
      .m_ar_qos_o           (m_ar_qos_o),
      .m_r_valid_i          (m_r_valid_i),
      .m_r_ready_o          (m_r_ready_o),
      .m_r_id_i             (m_r_id_i),
      .m_r_data_i           (m_r_data_i),
      .m_r_resp_i           (m_r_resp_i),
      .m_r_last_i           (m_r_last_i),
      .irq_i                (irq_i),
      .irq_ack_valid_o      (irq_ack_valid_o),
      .irq_ack_cause_o      (irq_ack_cause_o),
      .mon_valid_o          (mon_valid_o),
      .mon_pc_o             (mon_pc_o),
      .mon_rd_valid_o       (mon_rd_valid_o),
      .mon_rd_fp_o          (mon_rd_fp_o),
      .mon_rd_idx_o         (mon_rd_idx_o),
      .mon_rd_value_o       (mon_rd_value_o),
      .mon_csr_valid_o      (mon_csr_valid_o),
      .mon_csr_addr_o       (mon_csr_addr_o),
      .mon_csr_value_o      (mon_csr_value_o),
      .mon_trap_valid_o     (mon_trap_valid_o),
      .mon_trap_cause_o     (mon_trap_cause_o),
      .vote_mask_i          (vote_mask),
      .run_mask_i           (run_mask),
      .offset_i             (offset),
      .dual_mode_i          (dual_mode),
      .hang_time_i          (hang_time),
      .epoch_len_i          (epoch_len),
      .safe_i               (safe_state_o),
      .stop_aw_i            (stop_aw),
      .stop_ar_i            (stop_ar),
      .halt_i               (halt),
      .resume_i             (resume),
      .run_i                (run),
      .st_req_i             (st_req),
      .hold_release_i       (hold_release),
      .hold_discard_i       (hold_discard),
      .mismatch_i           (rollback_req),
      .class_idle_i         (class_idle),
      .late_r_o             (late_r),
      .late_b_o             (late_b),
      .resp_idle_o          (resp_idle),
      .settled_o            (settled),
      .wr_pending_o         (wr_pending),
      .rd_pending_o         (rd_pending),
      .voted_o              (voted),
      .ret_rpt_o            (ret_rpt),
      .bus_rpt_o            (bus_rpt),
      .close_req_o          (close_req),
      .hold_empty_o         (hold_empty),
      .hold_safe_o          (hold_safe),
      .hold_code_valid_o    (hold_code_valid),
      .hold_code_o          (hold_code)
  );

  // --------------------------------------------------------------------------
  // Sequence and control
  // --------------------------------------------------------------------------

  opk_control #(
      .Cfg   (Cfg),
      .lane_t(opk_ret_lane_t)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_clk_en_o     (core_clk_en_o),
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
      .core_qreqn_o      (core_qreqn_o),
      .core_qacceptn_i   (core_qacceptn_i),
      .core_qdeny_i      (core_qdeny_i),
      .core_qactive_i    (core_qactive_i),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_pprot_i       (apb_pprot_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .err_p_o           (err_p_o),
      .err_n_o           (err_n_o),
      .fcu_valid_o       (fcu_valid_o),
      .fcu_ready_i       (fcu_ready_i),
      .fcu_code_o        (fcu_code_o),
      .safe_state_o      (safe_state_o),
      .mode_o            (mode_o),
      .vote_mask_o       (vote_mask),
      .run_mask_o        (run_mask),
      .offset_o          (offset),
      .dual_mode_o       (dual_mode),
      .hang_time_o       (hang_time),
      .epoch_len_o       (epoch_len),
      .stop_aw_o         (stop_aw),
      .stop_ar_o         (stop_ar),
      .halt_o            (halt),
      .resume_o          (resume),
      .run_o             (run),
      .st_req_o          (st_req),
      .hold_release_o    (hold_release),
      .hold_discard_o    (hold_discard),
      .rollback_req_o    (rollback_req),
      .class_idle_o      (class_idle),
      .late_r_i          (late_r),
      .late_b_i          (late_b),
      .resp_idle_i       (resp_idle),
      .settled_i         (settled),
      .wr_pending_i      (wr_pending),
      .rd_pending_i      (rd_pending),
      .voted_i           (voted),
      .ret_rpt_i         (ret_rpt),
      .bus_rpt_i         (bus_rpt),
      .close_req_i       (close_req),
      .hold_empty_i      (hold_empty),
      .hold_safe_i       (hold_safe),
      .hold_code_valid_i (hold_code_valid),
      .hold_code_i       (hold_code)
  );

endmodule
