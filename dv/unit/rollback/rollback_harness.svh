// ============================================================================
// rollback_harness.svh  Build, instance and clock of the rollback testbenches
// ============================================================================

  // Included at the top of a testbench module that imports opk_pkg and has the
  // bit parameter Small

  // ==========================================================================
  // Build and record types
  // ==========================================================================

  localparam opk_cfg_t Cfg = Small ? OpkCfgSmall : OpkCfgLarge;
  localparam string BuildName = Small ? "small" : "large";

  `OPK_TYPEDEF_ALL(Cfg)

  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned BusBytes = DataW / 8;
  localparam int unsigned WordW = Cfg.xlen;
  localparam int unsigned WordBytes = WordW / 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBeats = LineBytes / BusBytes;

  localparam longint NormalBase = 64'h8000_0000;
  localparam longint DeviceBase = 64'h4000_0000;
  localparam logic [AxiCacheW-1:0] CacheNormal = 4'b0011;
  localparam logic [AxiCacheW-1:0] CacheDevice = 4'b0000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic dual_mode_i;
  logic [EpochLenW-1:0] epoch_len_i;
  logic [Cfg.ret_lanes-1:0] lead_ret_i;
  logic voting_i;
  logic s_aw_valid_i, s_aw_ready_o, s_w_valid_i, s_w_ready_o, s_ar_valid_i, s_ar_ready_o;
  opk_ax_t s_aw_i, s_ar_i, m_aw_o, m_ar_o;
  opk_w_t s_w_i, m_w_o;
  logic s_iack_valid_i;
  opk_iack_t s_iack_i;
  logic s_b_done_o, s_r_done_o;
  logic m_aw_valid_o, m_aw_ready_i, m_w_valid_o, m_w_ready_i, m_ar_valid_o, m_ar_ready_i;
  logic m_r_valid_i, m_r_ready_o, m_b_valid_i, m_b_ready_o;
  opk_r_t m_r_i, c_r_o;
  opk_b_t m_b_i, c_b_o;
  logic irq_ack_valid_o;
  logic [IrqCauseW-1:0] irq_ack_cause_o;
  logic irq_hold_o;
  logic c_r_valid_o, c_r_ready_i, c_b_valid_o, c_b_ready_i;
  logic hold_release_i, hold_discard_i, settled_i, mismatch_i, halt_i, resume_i, safe_i;
  logic close_req_o, hold_empty_o, drain_outstanding_o, safe_req_o, code_valid_o;
  opk_fault_code_t code_o;

  opk_rollback #(
      .Cfg   (Cfg),
      .ax_t  (opk_ax_t),
      .w_t   (opk_w_t),
      .r_t   (opk_r_t),
      .b_t   (opk_b_t),
      .iack_t(opk_iack_t)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dual_mode_i        (dual_mode_i),
      .epoch_len_i        (epoch_len_i),
      .lead_ret_i         (lead_ret_i),
      .voting_i           (voting_i),
      .s_aw_valid_i       (s_aw_valid_i),
      .s_aw_i             (s_aw_i),
      .s_aw_ready_o       (s_aw_ready_o),
      .s_w_valid_i        (s_w_valid_i),
      .s_w_i              (s_w_i),
      .s_w_ready_o        (s_w_ready_o),
      .s_ar_valid_i       (s_ar_valid_i),
      .s_ar_i             (s_ar_i),
      .s_ar_ready_o       (s_ar_ready_o),
      .s_iack_valid_i     (s_iack_valid_i),
      .s_iack_i           (s_iack_i),
      .s_b_done_o         (s_b_done_o),
      .s_r_done_o         (s_r_done_o),
      .m_aw_valid_o       (m_aw_valid_o),
      .m_aw_o             (m_aw_o),
      .m_aw_ready_i       (m_aw_ready_i),
      .m_w_valid_o        (m_w_valid_o),
      .m_w_o              (m_w_o),
      .m_w_ready_i        (m_w_ready_i),
      .m_ar_valid_o       (m_ar_valid_o),
      .m_ar_o             (m_ar_o),
      .m_ar_ready_i       (m_ar_ready_i),
      .m_r_valid_i        (m_r_valid_i),
      .m_r_i              (m_r_i),
      .m_r_ready_o        (m_r_ready_o),
      .m_b_valid_i        (m_b_valid_i),
      .m_b_i              (m_b_i),
      .m_b_ready_o        (m_b_ready_o),
      .irq_ack_valid_o    (irq_ack_valid_o),
      .irq_ack_cause_o    (irq_ack_cause_o),
      .irq_hold_o         (irq_hold_o),
      .c_r_valid_o        (c_r_valid_o),
      .c_r_o              (c_r_o),
      .c_r_ready_i        (c_r_ready_i),
      .c_b_valid_o        (c_b_valid_o),
      .c_b_o              (c_b_o),
      .c_b_ready_i        (c_b_ready_i),
      .hold_release_i     (hold_release_i),
      .hold_discard_i     (hold_discard_i),
      .settled_i          (settled_i),
      .mismatch_i         (mismatch_i),
      .halt_i             (halt_i),
      .resume_i           (resume_i),
      .safe_i             (safe_i),
      .close_req_o        (close_req_o),
      .hold_empty_o       (hold_empty_o),
      .drain_outstanding_o(drain_outstanding_o),
      .safe_req_o         (safe_req_o),
      .code_valid_o       (code_valid_o),
      .code_o             (code_o)
  );

  always #5 clk_i = ~clk_i;
