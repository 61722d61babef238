// ============================================================================
// lint_rollback.sv  Rollback unit lint top with build types
// ============================================================================

`include "opk_typedef.svh"

module lint_rollback
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = opk_cfg_of(opk_build_e'(`OPK_BUILD)),
    localparam int unsigned AxW = Cfg.axi_id_w + Cfg.axi_addr_w + AxiLenW + AxiSizeW + 2 + 1
        + AxiCacheW + AxiProtW + AxiQosW,
    localparam int unsigned WW = Cfg.axi_data_w + Cfg.axi_data_w / 8 + 1,
    localparam int unsigned RW = Cfg.axi_id_w + Cfg.axi_data_w + 2 + 1,
    localparam int unsigned BW = Cfg.axi_id_w + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     dual_mode_i,
    input logic [    EpochLenW-1:0] epoch_len_i,
    input logic [Cfg.ret_lanes-1:0] lead_ret_i,
    input logic                     voting_i,

    input logic s_aw_valid_i,
    input logic [AxW-1:0] s_aw_i,
    output logic s_aw_ready_o,
    input logic s_w_valid_i,
    input logic [WW-1:0] s_w_i,
    output logic s_w_ready_o,
    input logic s_ar_valid_i,
    input logic [AxW-1:0] s_ar_i,
    output logic s_ar_ready_o,
    input logic s_iack_valid_i,
    input logic [IrqCauseW-1:0] s_iack_i,
    output logic s_b_done_o,
    output logic s_r_done_o,

    output logic m_aw_valid_o,
    output logic [AxW-1:0] m_aw_o,
    input logic m_aw_ready_i,
    output logic m_w_valid_o,
    output logic [WW-1:0] m_w_o,
    input logic m_w_ready_i,
    output logic m_ar_valid_o,
    output logic [AxW-1:0] m_ar_o,
    input logic m_ar_ready_i,
    input logic m_r_valid_i,
    input logic [RW-1:0] m_r_i,
    output logic m_r_ready_o,
    input logic m_b_valid_i,
    input logic [BW-1:0] m_b_i,
    output logic m_b_ready_o,
    output logic irq_ack_valid_o,
    output logic [IrqCauseW-1:0] irq_ack_cause_o,
    output logic irq_hold_o,

    output logic c_r_valid_o,
    output logic [RW-1:0] c_r_o,
    input logic c_r_ready_i,
    output logic c_b_valid_o,
    output logic [BW-1:0] c_b_o,
    input logic c_b_ready_i,

    input  logic            hold_release_i,
    input  logic            hold_discard_i,
    input  logic            settled_i,
    input  logic            mismatch_i,
    input  logic            halt_i,
    input  logic            resume_i,
    input  logic            safe_i,
    output logic            close_req_o,
    output logic            hold_empty_o,
    output logic            drain_outstanding_o,
    output logic            safe_req_o,
    output logic            code_valid_o,
    output opk_fault_code_t code_o
);

  `OPK_TYPEDEF_ALL(Cfg)

  opk_ax_t m_aw;
  opk_w_t  m_w;
  opk_ax_t m_ar;
  opk_r_t  c_r;
  opk_b_t  c_b;

  assign m_aw_o = m_aw;
  assign m_w_o  = m_w;
  assign m_ar_o = m_ar;
  assign c_r_o  = c_r;
  assign c_b_o  = c_b;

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
      .dual_mode_i        (dual_mode_i),
      .epoch_len_i        (epoch_len_i),
      .lead_ret_i         (lead_ret_i),
      .voting_i           (voting_i),
      .s_aw_valid_i       (s_aw_valid_i),
      .s_aw_i             (opk_ax_t'(s_aw_i)),
      .s_aw_ready_o       (s_aw_ready_o),
      .s_w_valid_i        (s_w_valid_i),
      .s_w_i              (opk_w_t'(s_w_i)),
      .s_w_ready_o        (s_w_ready_o),
      .s_ar_valid_i       (s_ar_valid_i),
      .s_ar_i             (opk_ax_t'(s_ar_i)),
      .s_ar_ready_o       (s_ar_ready_o),
      .s_iack_valid_i     (s_iack_valid_i),
      .s_iack_i           (opk_iack_t'(s_iack_i)),
      .s_b_done_o         (s_b_done_o),
      .s_r_done_o         (s_r_done_o),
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
      .m_r_i              (opk_r_t'(m_r_i)),
      .m_r_ready_o        (m_r_ready_o),
      .m_b_valid_i        (m_b_valid_i),
      .m_b_i              (opk_b_t'(m_b_i)),
      .m_b_ready_o        (m_b_ready_o),
      .irq_ack_valid_o    (irq_ack_valid_o),
      .irq_ack_cause_o    (irq_ack_cause_o),
      .irq_hold_o         (irq_hold_o),
      .c_r_valid_o        (c_r_valid_o),
      .c_r_o              (c_r),
      .c_r_ready_i        (c_r_ready_i),
      .c_b_valid_o        (c_b_valid_o),
      .c_b_o              (c_b),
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

endmodule
