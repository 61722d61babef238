// ============================================================================
// opk_vote_path.sv  Input distribution, voters, rollback and voted master
// ============================================================================

module opk_vote_path
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type lane_t = logic,
    parameter type ax_t = logic,
    parameter type w_t = logic,
    parameter type r_t = logic,
    parameter type b_t = logic,
    parameter type iack_t = logic,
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
    // Core run control
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] core_rst_no,
    output logic [NumCores-1:0] core_halt_o,
    output logic [NumCores-1:0] core_resume_o,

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
    output logic [Lanes-1:0][TrapCauseW-1:0] mon_trap_cause_o,

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------
    input logic        [ NumCores-1:0]              vote_mask_i,
    input logic        [ NumCores-1:0]              run_mask_i,
    input logic        [ NumCores-1:0][OffsetW-1:0] offset_i,
    input logic                                     dual_mode_i,
    input logic        [HangTimeW-1:0]              hang_time_i,
    input logic        [EpochLenW-1:0]              epoch_len_i,
    input logic                                     safe_i,
    input logic                                     stop_aw_i,
    input logic                                     stop_ar_i,
    input logic        [ NumCores-1:0]              halt_i,
    input logic        [ NumCores-1:0]              resume_i,
    input logic        [ NumCores-1:0]              run_i,
    input opk_st_req_t [ NumLanes-1:0]              st_req_i,
    input logic                                     hold_release_i,
    input logic                                     hold_discard_i,
    input logic                                     mismatch_i,
    input logic                                     class_idle_i,

    // ------------------------------------------------------------------------
    // Status and reports
    // ------------------------------------------------------------------------
    output logic            [   NumCores-1:0] late_r_o,
    output logic            [   NumCores-1:0] late_b_o,
    output logic                              resp_idle_o,
    output logic                              settled_o,
    output logic                              wr_pending_o,
    output logic                              rd_pending_o,
    output lane_t           [      Lanes-1:0] voted_o,
    output opk_vote_rpt_t   [      Lanes-1:0] ret_rpt_o,
    output opk_vote_rpt_t   [NumBusLanes-1:0] bus_rpt_o,
    output logic                              close_req_o,
    output logic                              hold_empty_o,
    output logic                              hold_safe_o,
    output logic                              hold_code_valid_o,
    output opk_fault_code_t                   hold_code_o
);

  localparam int unsigned OutstandingW = $clog2(Cfg.outstanding + 1);

  // --------------------------------------------------------------------------
  // Record packing
  // --------------------------------------------------------------------------

  lane_t [NumCores-1:0][Lanes-1:0] core_ret;
  ax_t   [NumCores-1:0]            core_aw;
  w_t    [NumCores-1:0]            core_w;
  ax_t   [NumCores-1:0]            core_ar;
  iack_t [NumCores-1:0]            core_iack;
  r_t    [NumCores-1:0]            core_r;
  b_t    [NumCores-1:0]            core_b;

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
  // Input distributor
  // --------------------------------------------------------------------------

  logic [NumCores-1:0] core_aw_ready;
  logic [NumCores-1:0] core_w_ready;
  logic [NumCores-1:0] core_ar_ready;
  logic                lead_aw_ready;
  logic                lead_w_ready;
  logic                lead_ar_ready;
  logic                hold_r_valid;
  r_t                  hold_r;
  logic                hold_r_ready;
  logic                hold_b_valid;
  b_t                  hold_b;
  logic                hold_b_ready;
  logic                irq_hold;

  opk_input_dist #(
      .Cfg(Cfg),
      .r_t(r_t),
      .b_t(b_t)
  ) u_input_dist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .offset_i       (offset_i),
      .vote_mask_i    (vote_mask_i),
      .run_mask_i     (run_mask_i),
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
      .irq_hold_i     (irq_hold),
      .core_irq_o     (core_irq_o),
      .halt_i         (halt_i),
      .resume_i       (resume_i),
      .core_halt_o    (core_halt_o),
      .core_resume_o  (core_resume_o),
      .cores_run_i    (run_i),
      .core_rst_no    (core_rst_no),
      .late_r_o       (late_r_o),
      .late_b_o       (late_b_o),
      .resp_idle_o    (resp_idle_o)
  );

  assign core_aw_ready_o = core_aw_ready;
  assign core_w_ready_o  = core_w_ready;
  assign core_ar_ready_o = core_ar_ready;

  // --------------------------------------------------------------------------
  // Retire aligner and writeback voter
  // --------------------------------------------------------------------------

  logic                            dec_valid;
  logic  [NumCores-1:0]            dec_present;
  logic                            dec_complete;
  lane_t [NumCores-1:0][Lanes-1:0] dec_copy;
  logic                            dec_take;
  logic                            dec_forward;
  logic                            cls_valid;
  logic  [NumCores-1:0]            cls_present;
  logic  [NumCores-1:0]            cls_vote;
  logic                            cls_forward;
  logic                            cls_no_majority;
  logic                            cls_lone;
  logic  [NumCores-1:0]            cls_late;
  lane_t [NumCores-1:0][Lanes-1:0] cls_copy;
  logic  [NumCores-1:0]            charge_ahead;
  logic  [NumCores-1:0]            charge_lone;
  logic                            align_busy;
  logic                            voter_busy;
  lane_t [   Lanes-1:0]            voted;

  opk_retire_align #(
      .Cfg   (Cfg),
      .lane_t(lane_t)
  ) u_retire_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_ret_i       (core_ret),
      .vote_mask_i      (vote_mask_i),
      .hang_time_i      (hang_time_i),
      .dual_mode_i      (dual_mode_i),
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
      .lane_t(lane_t)
  ) u_wb_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .st_req_i         (st_req_i[Lanes-1:0]),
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
      .rpt_o            (ret_rpt_o),
      .busy_o           (voter_busy)
  );

  assign voted_o = voted;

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

  logic                     vote_aw_valid;
  ax_t                      vote_aw;
  logic                     vote_aw_ready;
  logic                     vote_w_valid;
  w_t                       vote_w;
  logic                     vote_w_ready;
  logic                     vote_ar_valid;
  ax_t                      vote_ar;
  logic                     vote_ar_ready;
  logic                     vote_iack_valid;
  iack_t                    vote_iack;
  logic                     vote_b_done;
  logic                     vote_r_done;
  logic  [OutstandingW-1:0] wr_outstanding;
  logic  [OutstandingW-1:0] rd_outstanding;
  logic                     bus_idle;
  logic                     bus_idle_except_ar;

  opk_bus_voter #(
      .Cfg   (Cfg),
      .ax_t  (ax_t),
      .w_t   (w_t),
      .iack_t(iack_t)
  ) u_bus_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vote_mask_i      (vote_mask_i),
      .hang_time_i      (hang_time_i),
      .dual_mode_i      (dual_mode_i),
      .safe_i           (safe_i),
      .stop_aw_i        (stop_aw_i),
      .stop_ar_i        (stop_ar_i),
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
      .st_req_i         (st_req_i[NumLanes-1:NumLanes-NumBusLanes]),
      .rpt_o            (bus_rpt_o)
  );

  // --------------------------------------------------------------------------
  // Store hold, rollback and voted master
  // --------------------------------------------------------------------------

  ax_t              m_aw;
  w_t               m_w;
  ax_t              m_ar;
  logic [Lanes-1:0] lead_ret;
  logic             read_settled;
  logic             hold_draining;

  // Retire lanes of the leading voting core
  always_comb begin
    lead_ret = '0;
    for (int core = NumCores - 1; core >= 0; core--) begin
      if (vote_mask_i[core]) begin
        lead_ret = core_ret_valid_i[core];
      end
    end
  end

  opk_rollback #(
      .Cfg   (Cfg),
      .ax_t  (ax_t),
      .w_t   (w_t),
      .r_t   (r_t),
      .b_t   (b_t),
      .iack_t(iack_t)
  ) u_rollback (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dual_mode_i        (dual_mode_i),
      .epoch_len_i        (epoch_len_i),
      .lead_ret_i         (lead_ret),
      .voting_i           (|vote_mask_i),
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
      .irq_hold_o         (irq_hold),
      .c_r_valid_o        (hold_r_valid),
      .c_r_o              (hold_r),
      .c_r_ready_i        (hold_r_ready),
      .c_b_valid_o        (hold_b_valid),
      .c_b_o              (hold_b),
      .c_b_ready_i        (hold_b_ready),
      .hold_release_i     (hold_release_i),
      .hold_discard_i     (hold_discard_i),
      .settled_i          (read_settled),
      .mismatch_i         (mismatch_i),
      .halt_i             (|halt_i),
      .resume_i           (|resume_i),
      .safe_i             (safe_i),
      .close_req_o        (close_req_o),
      .hold_empty_o       (hold_empty_o),
      .drain_outstanding_o(hold_draining),
      .safe_req_o         (hold_safe_o),
      .code_valid_o       (hold_code_valid_o),
      .code_o             (hold_code_o)
  );

  assign m_aw_id_o    = m_aw.id;
  assign m_aw_addr_o  = m_aw.addr;
  assign m_aw_len_o   = m_aw.len;
  assign m_aw_size_o  = m_aw.size;
  assign m_aw_burst_o = m_aw.burst;
  assign m_aw_lock_o  = m_aw.lock;
  assign m_aw_cache_o = m_aw.cache;
  assign m_aw_prot_o  = m_aw.prot;
  assign m_aw_qos_o   = m_aw.qos;
  assign m_w_data_o   = m_w.data;
  assign m_w_strb_o   = m_w.strb;
  assign m_w_last_o   = m_w.last;
  assign m_ar_id_o    = m_ar.id;
  assign m_ar_addr_o  = m_ar.addr;
  assign m_ar_len_o   = m_ar.len;
  assign m_ar_size_o  = m_ar.size;
  assign m_ar_burst_o = m_ar.burst;
  assign m_ar_lock_o  = m_ar.lock;
  assign m_ar_cache_o = m_ar.cache;
  assign m_ar_prot_o  = m_ar.prot;
  assign m_ar_qos_o   = m_ar.qos;

  // --------------------------------------------------------------------------
  // Quiet and outstanding status
  // --------------------------------------------------------------------------

  // Every slot before a halt boundary decided and no decision in flight
  assign settled_o    = !align_busy && !voter_busy && bus_idle && class_idle_i;

  // The device-read bracket leaves the AR lane out. The held read waits in
  // that lane's output register until the bracket releases it, and every
  // older read has already passed it.
  assign read_settled = !align_busy && !voter_busy && bus_idle_except_ar && class_idle_i;

  assign wr_pending_o = (wr_outstanding != '0) || hold_draining || m_aw_valid_o || m_w_valid_o;
  assign rd_pending_o = (rd_outstanding != '0) || m_ar_valid_o;

  // The small build votes one retire lane
  logic unused_st_req;
  assign unused_st_req = ^st_req_i[OPK_LANE_RET1];

endmodule
