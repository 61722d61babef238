// ============================================================================
// opk_rollback.sv  Dual-mode store hold, read merge and epoch control
// ============================================================================

module opk_rollback
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type ax_t = logic,
    parameter type w_t = logic,
    parameter type r_t = logic,
    parameter type b_t = logic,
    parameter type iack_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     dual_mode_i,
    input logic [    EpochLenW-1:0] epoch_len_i,
    input logic [Cfg.ret_lanes-1:0] lead_ret_i,
    input logic                     voting_i,

    // ------------------------------------------------------------------------
    // Voted requests from the bus voter
    // ------------------------------------------------------------------------
    input  logic s_aw_valid_i,
    input  ax_t  s_aw_i,
    output logic s_aw_ready_o,

    input  logic s_w_valid_i,
    input  w_t   s_w_i,
    output logic s_w_ready_o,

    input  logic s_ar_valid_i,
    input  ax_t  s_ar_i,
    output logic s_ar_ready_o,

    input logic  s_iack_valid_i,
    input iack_t s_iack_i,

    output logic s_b_done_o,
    output logic s_r_done_o,

    // ------------------------------------------------------------------------
    // Voted master
    // ------------------------------------------------------------------------
    output logic m_aw_valid_o,
    output ax_t  m_aw_o,
    input  logic m_aw_ready_i,

    output logic m_w_valid_o,
    output w_t   m_w_o,
    input  logic m_w_ready_i,

    output logic m_ar_valid_o,
    output ax_t  m_ar_o,
    input  logic m_ar_ready_i,

    input  logic m_r_valid_i,
    input  r_t   m_r_i,
    output logic m_r_ready_o,

    input  logic m_b_valid_i,
    input  b_t   m_b_i,
    output logic m_b_ready_o,

    output logic                 irq_ack_valid_o,
    output logic [IrqCauseW-1:0] irq_ack_cause_o,
    output logic                 irq_hold_o,

    // ------------------------------------------------------------------------
    // Responses toward the input distributor
    // ------------------------------------------------------------------------
    output logic c_r_valid_o,
    output r_t   c_r_o,
    input  logic c_r_ready_i,

    output logic c_b_valid_o,
    output b_t   c_b_o,
    input  logic c_b_ready_i,

    // ------------------------------------------------------------------------
    // Sequences
    // ------------------------------------------------------------------------
    input logic hold_release_i,
    input logic hold_discard_i,
    input logic settled_i,
    input logic mismatch_i,
    input logic halt_i,
    input logic resume_i,
    input logic safe_i,

    output logic            close_req_o,
    output logic            hold_empty_o,
    output logic            drain_outstanding_o,
    output logic            safe_req_o,
    output logic            code_valid_o,
    output opk_fault_code_t code_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned Entries = Cfg.hold_entries;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned HeldW = IdxW + 1;
  localparam int unsigned WordW = Cfg.xlen;
  localparam int unsigned WordBytes = Cfg.xlen / 8;
  localparam int unsigned OutstandingW = $clog2(Cfg.outstanding + 1);
  localparam logic [OutstandingW-1:0] OutstandingMax = OutstandingW'(Cfg.outstanding);

  // The acknowledge lane has no ready, and a close can wait far longer than
  // its halt (rejoin stop step, device-read bracket), so the pair's interrupt
  // requests are held low while the queue is at the threshold. The leading
  // core takes its last interrupt in the cycle before the hold and may report
  // it one cycle later, and the trailing copy and the voter add S + 2, so up
  // to 6 acknowledges enter from the first cycle of the hold on.
  localparam int unsigned AckEntries = 32;
  localparam int unsigned AckIdxW = $clog2(AckEntries);
  localparam int unsigned VoterCycles = 2;
  localparam int unsigned RecordLag = 1;
  localparam int unsigned AcksAfterHold = RecordLag + MaxStagger + VoterCycles;
  localparam int unsigned AckThreshold = AckEntries - AcksAfterHold;

  // ==========================================================================
  // Routing
  // ==========================================================================

  // Released entries keep the master until they are gone, also after dual
  // mode ends, so a drained write is never cut off mid-handshake
  logic hold_route;
  logic drain_idle;
  logic ack_idle;

  assign hold_route = dual_mode_i || !drain_idle || !ack_idle;

  // ==========================================================================
  // Store-hold buffer
  // ==========================================================================

  logic                                        write_pending;
  logic                                        write_take;
  logic                                        hold_full;
  logic                                        device_write;
  logic                                        hold_release;
  logic [     Entries-1:0]                     pin;
  logic                                        okay_valid;
  logic [Cfg.axi_id_w-1:0]                     okay_id;
  logic                                        okay_owed;
  logic                                        okay_owed_take;
  logic                                        hold_aw_valid;
  ax_t                                         hold_aw;
  logic                                        hold_w_valid;
  w_t                                          hold_w;
  logic [     Entries-1:0]                     entry_valid;
  logic [     Entries-1:0][Cfg.axi_addr_w-1:0] entry_addr;
  logic [     Entries-1:0][         WordW-1:0] entry_data;
  logic [     Entries-1:0][     WordBytes-1:0] entry_strb;
  logic [        IdxW-1:0]                     tail_idx;
  logic [       HeldW-1:0]                     held_count;
  logic                                        hold_empty;
  logic                                        released_done;
  logic                                        ar_shown_q;
  logic                                        ar_shown_d;
  logic                                        flag_load;
  logic                                        dev_busy;
  logic                                        dev_release;

  // A read waiting on the master keeps younger writes out of its snapshot
  assign write_pending = s_aw_valid_i || s_w_valid_i;
  assign write_take    = dual_mode_i && s_aw_valid_i && s_w_valid_i && !hold_full && !ar_shown_q
                      && !dev_busy && !hold_discard_i;
  assign hold_release = hold_release_i || dev_release;

  logic            bus_err_valid;
  opk_fault_code_t bus_err_code;
  logic            drain_allow;

  opk_store_hold #(
      .Cfg (Cfg),
      .ax_t(ax_t),
      .w_t (w_t)
  ) u_store_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (write_take),
      .alloc_aw_i         (s_aw_i),
      .alloc_w_i          (s_w_i),
      .full_o             (hold_full),
      .alloc_device_o     (device_write),
      .release_i          (hold_release),
      .issue_allow_i      (drain_allow),
      .safe_i             (safe_i),
      .discard_i          (hold_discard_i),
      .pin_i              (pin),
      .okay_valid_o       (okay_valid),
      .okay_id_o          (okay_id),
      .okay_ready_i       (c_b_ready_i),
      .okay_owed_o        (okay_owed),
      .okay_owed_take_i   (okay_owed_take),
      .m_aw_valid_o       (hold_aw_valid),
      .m_aw_o             (hold_aw),
      .m_aw_ready_i       (m_aw_ready_i),
      .m_w_valid_o        (hold_w_valid),
      .m_w_o              (hold_w),
      .m_w_ready_i        (m_w_ready_i),
      .m_b_valid_i        (m_b_valid_i && hold_route),
      .m_b_id_i           (m_b_i.id),
      .m_b_err_i          (m_b_i.resp[1]),
      .entry_valid_o      (entry_valid),
      .entry_addr_o       (entry_addr),
      .entry_data_o       (entry_data),
      .entry_strb_o       (entry_strb),
      .tail_idx_o         (tail_idx),
      .held_count_o       (held_count),
      .empty_o            (hold_empty),
      .drain_idle_o       (drain_idle),
      .released_done_o    (released_done),
      .drain_outstanding_o(drain_outstanding_o),
      .bus_err_valid_o    (bus_err_valid),
      .bus_err_code_o     (bus_err_code)
  );

  // ==========================================================================
  // Write channels
  // ==========================================================================

  assign s_aw_ready_o = hold_route ? write_take : m_aw_ready_i;
  assign s_w_ready_o  = hold_route ? write_take : m_w_ready_i;
  assign m_aw_valid_o = hold_route ? hold_aw_valid : s_aw_valid_i;
  assign m_aw_o       = hold_route ? hold_aw : s_aw_i;
  assign m_w_valid_o  = hold_route ? hold_w_valid : s_w_valid_i;
  assign m_w_o        = hold_route ? hold_w : s_w_i;

  // Drain responses are absorbed, the cores had theirs at allocation
  logic c_b_fire;

  always_comb begin
    c_b_o = m_b_i;
    if (hold_route) begin
      c_b_o      = '0;
      c_b_o.id   = okay_id;
      c_b_o.resp = AxiRespOkay;
    end
  end

  assign c_b_valid_o    = hold_route ? okay_valid : m_b_valid_i;
  assign m_b_ready_o    = hold_route ? 1'b1 : c_b_ready_i;
  assign c_b_fire       = c_b_valid_o && c_b_ready_i;
  assign okay_owed_take = okay_owed && !c_b_fire;
  assign s_b_done_o     = c_b_fire || okay_owed_take;

  // ==========================================================================
  // Read channels
  // ==========================================================================

  logic ar_device;
  logic ar_hit;
  logic ar_merge_ready;
  logic normal_valid;
  logic dev_request;
  logic dev_issue;
  logic dev_drop;
  logic dev_done;
  logic ar_take;
  logic merge_idle;

  assign ar_device = !s_ar_i.cache[1];
  // The safe state presents no new address, but one already shown stays
  assign normal_valid = dual_mode_i && s_ar_valid_i && !ar_device && !dev_busy
                     && (ar_shown_q || (!safe_i && !write_pending && (!ar_hit || ar_merge_ready)));
  assign dev_request = dual_mode_i && s_ar_valid_i && ar_device && !write_pending;

  assign m_ar_valid_o = dual_mode_i ? (normal_valid || dev_issue) : s_ar_valid_i;
  assign m_ar_o = s_ar_i;
  assign ar_take = m_ar_valid_o && m_ar_ready_i;
  assign s_ar_ready_o = dual_mode_i ? (ar_take || dev_drop) : m_ar_ready_i;

  assign ar_shown_d = normal_valid && !m_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_shown_q <= 1'b0;
    end else if (flag_load) begin
      ar_shown_q <= ar_shown_d;
    end
  end

  opk_read_merge #(
      .Cfg (Cfg),
      .ax_t(ax_t),
      .r_t (r_t)
  ) u_read_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dual_mode_i     (dual_mode_i),
      .ar_i            (s_ar_i),
      .ar_hit_o        (ar_hit),
      .ar_merge_ready_o(ar_merge_ready),
      .ar_take_i       (ar_take),
      .entry_valid_i   (entry_valid),
      .entry_addr_i    (entry_addr),
      .entry_data_i    (entry_data),
      .entry_strb_i    (entry_strb),
      .tail_idx_i      (tail_idx),
      .pin_o           (pin),
      .m_r_i           (m_r_i),
      .c_r_o           (c_r_o),
      .r_fire_i        (c_r_valid_o && c_r_ready_i),
      .dev_done_o      (dev_done),
      .idle_o          (merge_idle)
  );

  // The merge is a byte multiplexer, so read data passes in the same cycle
  assign c_r_valid_o = m_r_valid_i;
  assign m_r_ready_o = c_r_ready_i;

  // A dropped device read never reaches the master, but the bus voter
  // counted it, so its completion is reported once the R port is quiet
  logic r_last_fire;
  logic drop_owed_q;
  logic drop_owed_d;

  assign r_last_fire = c_r_valid_o && c_r_ready_i && m_r_i.last;
  assign drop_owed_d = dev_drop || (drop_owed_q && r_last_fire);
  assign s_r_done_o  = r_last_fire || drop_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_owed_q <= 1'b0;
    end else if (flag_load) begin
      drop_owed_q <= drop_owed_d;
    end
  end

  // ==========================================================================
  // Voted master in flight
  // ==========================================================================

  // Both directions are counted at the master in every mode. The bus voter
  // counts a held write as done at its early response, so the drain of
  // released writes keeps to the limit with this count instead.
  logic [OutstandingW-1:0] m_wr_count_q;
  logic [OutstandingW-1:0] m_rd_count_q;
  logic                    m_wr_up;
  logic                    m_wr_down;
  logic                    m_rd_up;
  logic                    m_rd_down;

  // A response to a transaction abandoned by a block reset only leaves the
  // count at zero
  assign m_wr_up   = m_aw_valid_o && m_aw_ready_i;
  assign m_wr_down = m_b_valid_i && m_b_ready_o && (m_wr_count_q != '0);
  assign m_rd_up   = m_ar_valid_o && m_ar_ready_i;
  assign m_rd_down = m_r_valid_i && m_r_ready_o && m_r_i.last && (m_rd_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_wr_count_q <= '0;
      m_rd_count_q <= '0;
    end else if (m_wr_up || m_wr_down || m_rd_up || m_rd_down) begin
      m_wr_count_q <= m_wr_count_q + OutstandingW'(m_wr_up) - OutstandingW'(m_wr_down);
      m_rd_count_q <= m_rd_count_q + OutstandingW'(m_rd_up) - OutstandingW'(m_rd_down);
    end
  end

  // A released write starts only below the limit
  assign drain_allow = (m_wr_count_q + OutstandingW'(hold_aw_valid)) < OutstandingMax;

  // ==========================================================================
  // Epoch triggers and device-read bracket
  // ==========================================================================

  logic ack_enter;
  logic bracket_safe;
  logic close_watchdog;

  opk_epoch #(
      .Cfg(Cfg)
  ) u_epoch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dual_mode_i    (dual_mode_i),
      .epoch_len_i    (epoch_len_i),
      .lead_ret_i     (lead_ret_i),
      .held_count_i   (held_count),
      .device_write_i (device_write),
      .ack_enter_i    (ack_enter),
      .released_done_i(released_done),
      .hold_release_i (hold_release_i),
      .hold_discard_i (hold_discard_i),
      .settled_i      (settled_i),
      .mismatch_i     (mismatch_i),
      .halt_i         (halt_i),
      .resume_i       (resume_i),
      .safe_i         (safe_i),
      .dev_request_i  (dev_request),
      .dev_take_i     (ar_take && dev_issue),
      .dev_done_i     (dev_done),
      .dev_release_o  (dev_release),
      .dev_issue_o    (dev_issue),
      .dev_drop_o     (dev_drop),
      .dev_busy_o     (dev_busy),
      .close_req_o    (close_req_o),
      .safe_req_o     (bracket_safe),
      .watchdog_o     (close_watchdog)
  );

  // ==========================================================================
  // Interrupt acknowledges
  // ==========================================================================

  // Acknowledges are held in their own queue with the same release and
  // discard points as the writes. Each one starts a close.
  typedef logic [AckIdxW:0] ack_ptr_t;

  // Acknowledges of a lost epoch are dropped from the mismatch until the
  // pair votes again after its reset. The discard comes before the reset
  // reaches the cores, so acknowledges of that epoch still arrive after it,
  // and the voters drop every copy while no core votes.
  logic ack_lost;
  logic ack_lost_q;
  logic ack_lost_d;
  logic pair_out_q;
  logic pair_out_d;

  assign ack_lost   = (mismatch_i && dual_mode_i) || (ack_lost_q && !(pair_out_q && voting_i));
  assign ack_lost_d = dual_mode_i && ack_lost;
  assign pair_out_d = ack_lost_d && (pair_out_q || !voting_i);

  logic     [AckEntries-1:0][IrqCauseW-1:0] ack_q;
  ack_ptr_t                                 ack_head_q;
  ack_ptr_t                                 ack_rel_q;
  ack_ptr_t                                 ack_tail_q;
  logic                                     ack_out_valid_q;
  logic     [ IrqCauseW-1:0]                ack_out_cause_q;
  logic                                     ack_pop;
  logic                                     ack_full;
  ack_ptr_t                                 ack_count;

  // Released acknowledges stay queued in the safe state, as held writes do
  assign ack_enter = dual_mode_i && s_iack_valid_i && !ack_lost;
  assign ack_pop = (ack_head_q != ack_rel_q) && !safe_i;
  assign ack_count = ack_tail_q - ack_head_q;
  assign ack_full = ack_count == ack_ptr_t'(AckEntries);
  assign ack_idle = (ack_head_q == ack_tail_q) && !ack_out_valid_q;

  // Interrupt hold toward the input distributor, on the leading timeline
  assign irq_hold_o = dual_mode_i && (ack_count >= ack_ptr_t'(AckThreshold));

  for (genvar a = 0; a < AckEntries; a++) begin : g_ack
    always_ff @(posedge clk_i) begin
      if (ack_enter && (ack_tail_q[AckIdxW-1:0] == AckIdxW'(a))) begin
        ack_q[a] <= s_iack_i.cause;
      end
    end
  end

  // The three pointers load under one enable. The release pointer is
  // written without a hold mux, so that it stays in the group.
  logic     ack_load;
  logic     ack_rel_take;
  ack_ptr_t ack_head_d;
  ack_ptr_t ack_rel_d;
  ack_ptr_t ack_tail_d;

  assign ack_load = ack_pop || ack_enter || hold_release || hold_discard_i;
  assign ack_rel_take = hold_release && !hold_discard_i;
  assign ack_head_d = ack_head_q + ack_ptr_t'(ack_pop);
  assign ack_rel_d = (ack_rel_q & ~{(AckIdxW + 1) {ack_rel_take}})
                   | (ack_tail_q & {(AckIdxW + 1) {ack_rel_take}});
  assign ack_tail_d = hold_discard_i ? ack_rel_q : ack_tail_q + ack_ptr_t'(ack_enter);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_head_q <= '0;
      ack_rel_q  <= '0;
      ack_tail_q <= '0;
    end else if (ack_load) begin
      ack_head_q <= ack_head_d;
      ack_rel_q  <= ack_rel_d;
      ack_tail_q <= ack_tail_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_out_valid_q <= 1'b0;
    end else if (flag_load) begin
      ack_out_valid_q <= ack_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_pop) begin
      ack_out_cause_q <= ack_q[ack_head_q[AckIdxW-1:0]];
    end
  end

  // safe_i is safe_state_o of the top in the same cycle, so this also drops
  // an acknowledge popped in the cycle before the rise
  assign irq_ack_valid_o = !safe_i && (hold_route ? ack_out_valid_q : s_iack_valid_i);
  assign irq_ack_cause_o = hold_route ? ack_out_cause_q : s_iack_i.cause;

  // ==========================================================================
  // Safe requests and fault codes
  // ==========================================================================

  // A safe code waits for a cycle without a bus error. Only one can come,
  // because the safe state ends every close and rollback.
  logic       safe_code_q;
  opk_fault_e safe_kind_q;

  localparam int unsigned KindW = $bits(opk_fault_e);

  logic       safe_code_d;
  logic       safe_take;
  opk_fault_e safe_kind_new;
  opk_fault_e safe_kind_d;

  assign safe_take = bracket_safe || close_watchdog;
  assign safe_code_d = safe_take || (safe_code_q && bus_err_valid);
  assign safe_kind_new = close_watchdog ? OPK_FAULT_WATCHDOG : OPK_FAULT_COMMON_CAUSE;
  assign safe_kind_d = opk_fault_e'((safe_kind_q & ~{KindW{safe_take}})
                                  | (safe_kind_new & {KindW{safe_take}}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_code_q <= 1'b0;
      safe_kind_q <= OPK_FAULT_COMMON_CAUSE;
      ack_lost_q  <= 1'b0;
      pair_out_q  <= 1'b0;
    end else if (flag_load) begin
      safe_code_q <= safe_code_d;
      safe_kind_q <= safe_kind_d;
      ack_lost_q  <= ack_lost_d;
      pair_out_q  <= pair_out_d;
    end
  end

  // The single-bit flags and the safe kind share one enable, high only when
  // one of them changes, so that they sit behind one clock gate
  assign flag_load = (ar_shown_d != ar_shown_q) || (drop_owed_d != drop_owed_q)
                  || (ack_pop != ack_out_valid_q) || (safe_code_d != safe_code_q)
                  || (safe_kind_d != safe_kind_q) || (ack_lost_d != ack_lost_q)
                  || (pair_out_d != pair_out_q);

  assign safe_req_o = bracket_safe || close_watchdog;

  always_comb begin
    code_valid_o = bus_err_valid || safe_code_q;
    code_o       = bus_err_code;
    if (!bus_err_valid) begin
      code_o      = '0;
      code_o.kind = safe_kind_q;
      code_o.core = OpkCoreNone;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign hold_empty_o = hold_empty && ack_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  a_ack_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_enter |-> !ack_full);

  initial begin
    assert (AckThreshold + AcksAfterHold <= AckEntries)
    else $fatal(1, "opk_rollback: interrupt hold leaves no room for the acknowledges in flight");
  end

  // Holds only with cores that take an interrupt while their request is high
  a_ack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_count <= ack_ptr_t'(AckThreshold + AcksAfterHold));

  a_safe_no_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i |-> !irq_ack_valid_o);

  a_ack_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_ptr_t'(ack_rel_q - ack_head_q) <= ack_ptr_t'(ack_tail_q - ack_head_q));

  // Dual mode starts and ends only with nothing in flight in this unit
  a_mode_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      dual_mode_i
  ) |-> drain_idle && ack_idle && merge_idle && !ar_shown_q && !dev_busy);

  // Every held write and acknowledge is released and drained and every early
  // response given when dual mode starts or ends, so no write waits for a
  // release that only a later dual-mode session would give
  a_mode_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(dual_mode_i) |-> hold_empty_o);

  // Voted master handshakes hold still until taken
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_ar_valid_o && !m_ar_ready_i && $stable(
      dual_mode_i
  ) |=> m_ar_valid_o && $stable(
      m_ar_o
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_aw_valid_o && !m_aw_ready_i && $stable(
      hold_route
  ) |=> m_aw_valid_o && $stable(
      m_aw_o
  ));

  // An older write reaches this unit no later than a younger read, and no
  // younger write arrives while a read waits for the master
  a_write_behind_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_shown_q |-> !write_take);

  // Nothing unreleased reaches the master: every drained write comes from
  // the store-hold buffer while it routes the master
  a_no_pass_in_dual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dual_mode_i |-> (m_aw_valid_o == hold_aw_valid) && (m_w_valid_o == hold_w_valid));

  // Early write responses toward the cores hold still until taken
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_b_valid_o && !c_b_ready_i && hold_route && !hold_discard_i |=> c_b_valid_o && $stable(
      c_b_o
  ));

  // Outstanding limit per direction on the voted master
  a_master_wr_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_wr_count_q <= OutstandingMax);

  a_master_rd_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_rd_count_q <= OutstandingMax);

  // The safe state raises no new address on the voted master
  a_safe_no_new_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i && dual_mode_i && $past(
      dual_mode_i
  ) && m_ar_valid_o |-> $past(
      m_ar_valid_o && !m_ar_ready_i
  ));

  a_safe_no_new_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i && hold_route && $past(
      hold_route
  ) && m_aw_valid_o |-> $past(
      m_aw_valid_o && !m_aw_ready_i
  ));

  a_drop_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_drop |-> !drop_owed_q);

  // An entry under the snapshot of a read in flight is never freed
  for (genvar e = 0; e < Entries; e++) begin : g_pin_kept
    a_pin_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pin[e] && entry_valid[e] && !hold_discard_i |=> entry_valid[e]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
