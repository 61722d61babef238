// ============================================================================
// opk_bus_voter.sv  Slot alignment and majority for AXI channels
// ============================================================================

module opk_bus_voter
  import opk_pkg::*;
#(
    parameter opk_cfg_t Cfg = OpkCfgLarge,
    parameter type ax_t = logic,
    parameter type w_t = logic,
    parameter type iack_t = logic,
    localparam int unsigned OutstandingW = $clog2(Cfg.outstanding + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ NumCores-1:0] vote_mask_i,
    input logic [HangTimeW-1:0] hang_time_i,
    input logic                 dual_mode_i,
    input logic                 safe_i,
    input logic                 stop_aw_i,
    input logic                 stop_ar_i,

    input logic [NumCores-1:0] core_aw_valid_i,
    input ax_t  [NumCores-1:0] core_aw_i,
    input logic [NumCores-1:0] core_aw_ready_i,

    input logic [NumCores-1:0] core_w_valid_i,
    input w_t   [NumCores-1:0] core_w_i,
    input logic [NumCores-1:0] core_w_ready_i,

    input logic [NumCores-1:0] core_ar_valid_i,
    input ax_t  [NumCores-1:0] core_ar_i,
    input logic [NumCores-1:0] core_ar_ready_i,

    input logic  [NumCores-1:0] core_iack_valid_i,
    input iack_t [NumCores-1:0] core_iack_i,

    output logic lead_aw_ready_o,
    output logic lead_w_ready_o,
    output logic lead_ar_ready_o,

    output logic m_aw_valid_o,
    output ax_t  m_aw_o,
    input  logic m_aw_ready_i,

    output logic m_w_valid_o,
    output w_t   m_w_o,
    input  logic m_w_ready_i,

    output logic m_ar_valid_o,
    output ax_t  m_ar_o,
    input  logic m_ar_ready_i,

    output logic  iack_valid_o,
    output iack_t iack_o,

    input logic m_b_done_i,
    input logic m_r_done_i,

    output logic [OutstandingW-1:0] wr_outstanding_o,
    output logic [OutstandingW-1:0] rd_outstanding_o,
    output logic                    idle_o,
    output logic                    idle_except_ar_o,

    input  opk_st_req_t   [NumBusLanes-1:0] st_req_i,
    output opk_vote_rpt_t [NumBusLanes-1:0] rpt_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned BurstDepth = Cfg.outstanding;
  localparam int unsigned BurstPtrW = $clog2(BurstDepth);
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);
  localparam logic [OutstandingW-1:0] OutstandingMax = OutstandingW'(Cfg.outstanding);

  typedef struct packed {
    logic               forward;
    logic [AxiLenW-1:0] len;
  } burst_t;

  logic [NumBusLanes-1:0] lane_idle;
  logic [NumBusLanes-1:0] lane_idle_except_ar;

  // Burst queue, beat and outstanding counts, on the queue group gate below
  logic                   queue_clk_en;
  logic                   queue_clk;

  // Idle apart from the read address lane
  assign lane_idle_except_ar = lane_idle | (NumBusLanes'(1) << BusLaneAr);

  // ==========================================================================
  // Write address lane
  // ==========================================================================

  logic [OutstandingW-1:0] wr_count_q;
  logic [OutstandingW-1:0] rd_count_q;
  logic [ BurstCountW-1:0] burst_count_q;
  logic                    aw_allow;
  logic                    aw_forward_unused;
  logic                    aw_decided;
  logic                    aw_decided_forward;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the burst length of a decided write address is queued
  ax_t                     aw_decided_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    lead_aw_ready_raw;
  logic                    aw_slot_active;

  // The stop of the leading readies leaves copies that the cores have already
  // handed over, so the safe state also stops the address decisions. Bursts
  // already decided keep their W beats.
  assign aw_allow = !safe_i && (burst_count_q != BurstCountW'(BurstDepth))
                 && ((wr_count_q + OutstandingW'(m_aw_valid_o)) < OutstandingMax);

  opk_bus_lane #(
      .Cfg        (Cfg),
      .rec_t      (ax_t),
      .KeepDropped(1'b0)
  ) u_aw_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vote_mask_i  (vote_mask_i),
      .dual_mode_i  (dual_mode_i),
      .hang_time_i  (hang_time_i),
      .core_valid_i (core_aw_valid_i),
      .core_rec_i   (core_aw_i),
      .core_ready_i (core_aw_ready_i),
      .lead_ready_o (lead_aw_ready_raw),
      .allow_i      (aw_allow),
      .flush_i      (1'b0),
      .out_valid_o  (m_aw_valid_o),
      .out_forward_o(aw_forward_unused),
      .out_rec_o    (m_aw_o),
      .out_ready_i  (m_aw_ready_i),
      .dec_valid_o  (aw_decided),
      .dec_forward_o(aw_decided_forward),
      .dec_rec_o    (aw_decided_rec),
      .st_req_i     (st_req_i[BusLaneAw]),
      .rpt_o        (rpt_o[BusLaneAw]),
      .idle_o       (lane_idle[BusLaneAw]),
      .slot_active_o(aw_slot_active)
  );

  assign lead_aw_ready_o = lead_aw_ready_raw && !stop_aw_i;

  // ==========================================================================
  // Read address lane
  // ==========================================================================

  logic ar_allow;
  logic ar_forward_unused;
  logic ar_decided_unused;
  logic ar_decided_forward_unused;
  ax_t  ar_decided_rec_unused;
  logic lead_ar_ready_raw;
  logic ar_slot_active_unused;

  assign ar_allow = !safe_i && ((rd_count_q + OutstandingW'(m_ar_valid_o)) < OutstandingMax);

  opk_bus_lane #(
      .Cfg        (Cfg),
      .rec_t      (ax_t),
      .KeepDropped(1'b0)
  ) u_ar_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vote_mask_i  (vote_mask_i),
      .dual_mode_i  (dual_mode_i),
      .hang_time_i  (hang_time_i),
      .core_valid_i (core_ar_valid_i),
      .core_rec_i   (core_ar_i),
      .core_ready_i (core_ar_ready_i),
      .lead_ready_o (lead_ar_ready_raw),
      .allow_i      (ar_allow),
      .flush_i      (1'b0),
      .out_valid_o  (m_ar_valid_o),
      .out_forward_o(ar_forward_unused),
      .out_rec_o    (m_ar_o),
      .out_ready_i  (m_ar_ready_i),
      .dec_valid_o  (ar_decided_unused),
      .dec_forward_o(ar_decided_forward_unused),
      .dec_rec_o    (ar_decided_rec_unused),
      .st_req_i     (st_req_i[BusLaneAr]),
      .rpt_o        (rpt_o[BusLaneAr]),
      .idle_o       (lane_idle[BusLaneAr]),
      .slot_active_o(ar_slot_active_unused)
  );

  assign lead_ar_ready_o = lead_ar_ready_raw && !stop_ar_i;

  // ==========================================================================
  // Interrupt acknowledge lane
  // ==========================================================================

  logic  iack_forward_unused;
  logic  iack_decided_unused;
  logic  iack_decided_forward_unused;
  iack_t iack_decided_rec_unused;
  logic  lead_iack_ready_unused;
  logic  iack_slot_active_unused;

  opk_bus_lane #(
      .Cfg        (Cfg),
      .rec_t      (iack_t),
      .KeepDropped(1'b0)
  ) u_iack_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vote_mask_i  (vote_mask_i),
      .dual_mode_i  (dual_mode_i),
      .hang_time_i  (hang_time_i),
      .core_valid_i (core_iack_valid_i),
      .core_rec_i   (core_iack_i),
      .core_ready_i ({NumCores{1'b1}}),
      .lead_ready_o (lead_iack_ready_unused),
      .allow_i      (1'b1),
      .flush_i      (1'b0),
      .out_valid_o  (iack_valid_o),
      .out_forward_o(iack_forward_unused),
      .out_rec_o    (iack_o),
      .out_ready_i  (1'b1),
      .dec_valid_o  (iack_decided_unused),
      .dec_forward_o(iack_decided_forward_unused),
      .dec_rec_o    (iack_decided_rec_unused),
      .st_req_i     (st_req_i[BusLaneIack]),
      .rpt_o        (rpt_o[BusLaneIack]),
      .idle_o       (lane_idle[BusLaneIack]),
      .slot_active_o(iack_slot_active_unused)
  );

  // ==========================================================================
  // Write data lane
  // ==========================================================================

  logic w_valid;
  logic w_flush;
  logic w_forward;
  w_t   w_rec;
  logic w_ready;
  logic w_decided_unused;
  logic w_decided_forward_unused;
  w_t   w_decided_rec_unused;
  logic w_slot_active_unused;

  opk_bus_lane #(
      .Cfg        (Cfg),
      .rec_t      (w_t),
      .KeepDropped(1'b1)
  ) u_w_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vote_mask_i  (vote_mask_i),
      .dual_mode_i  (dual_mode_i),
      .hang_time_i  (hang_time_i),
      .core_valid_i (core_w_valid_i),
      .core_rec_i   (core_w_i),
      .core_ready_i (core_w_ready_i),
      .lead_ready_o (lead_w_ready_o),
      .allow_i      (1'b1),
      .flush_i      (w_flush),
      .out_valid_o  (w_valid),
      .out_forward_o(w_forward),
      .out_rec_o    (w_rec),
      .out_ready_i  (w_ready),
      .dec_valid_o  (w_decided_unused),
      .dec_forward_o(w_decided_forward_unused),
      .dec_rec_o    (w_decided_rec_unused),
      .st_req_i     (st_req_i[BusLaneW]),
      .rpt_o        (rpt_o[BusLaneW]),
      .idle_o       (lane_idle[BusLaneW]),
      .slot_active_o(w_slot_active_unused)
  );

  // ==========================================================================
  // Burst queue from write address decisions
  // ==========================================================================

  // One entry per decided write address, so W beats never reach the port
  // ahead of their own address and the beats of a dropped address are
  // discarded instead of joining the next burst.
  burst_t [BurstDepth-1:0] burst_q;
  logic   [ BurstPtrW-1:0] burst_write_q;
  logic   [ BurstPtrW-1:0] burst_read_q;
  logic                    burst_push;
  logic                    burst_pop;
  logic                    burst_drop;
  burst_t                  burst_head;
  logic                    burst_valid;

  assign burst_push  = aw_decided;
  assign burst_valid = burst_count_q != '0;
  assign burst_head  = burst_q[burst_read_q];

  always_ff @(posedge queue_clk) begin
    for (int i = 0; i < BurstDepth; i++) begin
      if (burst_push && (burst_write_q == BurstPtrW'(i))) begin
        burst_q[i].forward <= aw_decided_forward;
        burst_q[i].len     <= aw_decided_rec.len;
      end
    end
  end

  always_ff @(posedge queue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_write_q <= '0;
      burst_read_q  <= '0;
      burst_count_q <= '0;
    end else if (burst_push || burst_pop) begin
      // Written without hold muxes, so that the queue keeps one enable
      burst_write_q <= (burst_push && (burst_write_q == BurstPtrW'(BurstDepth - 1)))
                     ? '0 : burst_write_q + BurstPtrW'(burst_push);
      burst_read_q <= (burst_pop && (burst_read_q == BurstPtrW'(BurstDepth - 1)))
                    ? '0 : burst_read_q + BurstPtrW'(burst_pop);
      burst_count_q <= burst_count_q + BurstCountW'(burst_push) - BurstCountW'(burst_pop);
    end
  end

  // Once no core votes, a voted W beat without an open burst belongs to a
  // write whose address was never taken, as when the AW ready was stopped
  // before a rollback or resynchronization. It is dropped so that the W lane
  // restarts aligned with the AW lane.
  assign w_flush = (vote_mask_i == '0) && !burst_valid;

  // A dropped address whose beats had not all arrived when no core votes
  // any more never gets them, because the cores are reset. Its burst is
  // removed then, one per cycle, or it would take the first beat of the
  // replayed write. A forwarded burst is kept, as the drain completes it.
  assign burst_drop = (vote_mask_i == '0) && burst_valid && !burst_head.forward;

  // ==========================================================================
  // Write data toward the port
  // ==========================================================================

  logic [AxiLenW-1:0] beat_q;
  logic               poison_q;
  logic               w_last;
  logic               w_take;

  assign w_last      = beat_q == burst_head.len;
  assign m_w_valid_o = w_valid && burst_valid && burst_head.forward;
  assign w_ready     = burst_valid && (!burst_head.forward || m_w_ready_i);
  assign w_take      = w_valid && w_ready;
  assign burst_pop   = (w_take && w_last) || burst_drop;

  // A beat without majority and the rest of its burst go out with no strobe
  always_comb begin
    m_w_o      = w_rec;
    m_w_o.last = w_last;
    if (!w_forward || poison_q) begin
      m_w_o.strb = '0;
    end
  end

  always_ff @(posedge queue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      poison_q <= 1'b0;
    end else if (burst_drop) begin
      beat_q   <= '0;
      poison_q <= 1'b0;
    end else if (w_take) begin
      beat_q   <= w_last ? '0 : beat_q + 1'b1;
      poison_q <= !w_last && (poison_q || !w_forward);
    end
  end

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================

  // Both counts share one enable and are written without hold muxes
  logic wr_up;
  logic wr_down;
  logic rd_up;
  logic rd_down;

  assign wr_up   = m_aw_valid_o && m_aw_ready_i;
  assign wr_down = m_b_done_i && (wr_count_q != '0);
  assign rd_up   = m_ar_valid_o && m_ar_ready_i;
  assign rd_down = m_r_done_i && (rd_count_q != '0);

  always_ff @(posedge queue_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
      rd_count_q <= '0;
    end else if (wr_up || wr_down || rd_up || rd_down) begin
      wr_count_q <= wr_count_q + OutstandingW'(wr_up) - OutstandingW'(wr_down);
      rd_count_q <= rd_count_q + OutstandingW'(rd_up) - OutstandingW'(rd_down);
    end
  end

  // ==========================================================================
  // Queue group gate
  // ==========================================================================

  // A push needs a decision of the write address lane, and so a slot of that
  // lane in use. The enable takes that condition from the lane's flops and
  // handshake instead of its decision strobe.
  assign queue_clk_en = aw_slot_active || burst_valid || m_aw_valid_o || m_ar_valid_o
                     || m_b_done_i || m_r_done_i;

  opk_clock_gate u_queue_clock_gate (
      .clk_i    (clk_i),
      .en_i     (queue_clk_en),
      .test_en_i(1'b0),
      .clk_o    (queue_clk)
  );

  assign wr_outstanding_o = wr_count_q;
  assign rd_outstanding_o = rd_count_q;
  assign idle_o           = (&lane_idle) && !burst_valid;
  assign idle_except_ar_o = (&lane_idle_except_ar) && !burst_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition
  // Voted master handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_aw_valid_o && !m_aw_ready_i |=> m_aw_valid_o && $stable(
      m_aw_o
  ))
  else $error("opk_bus_voter: AW changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_w_valid_o && !m_w_ready_i |=> m_w_valid_o && $stable(
      m_w_o
  ))
  else $error("opk_bus_voter: W changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_ar_valid_o && !m_ar_ready_i |=> m_ar_valid_o && $stable(
      m_ar_o
  ))
  else $error("opk_bus_voter: AR changed before ready");

  // A response of a transaction abandoned by a block reset is legal and only
  // leaves the count at zero
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_b_done_i && wr_count_q == '0 && !(m_aw_valid_o && m_aw_ready_i));

  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_r_done_i && rd_count_q == '0 && !(m_ar_valid_o && m_ar_ready_i));

  // Outstanding counts stay in range
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_count_q <= OutstandingMax && rd_count_q <= OutstandingMax)
  else $error("opk_bus_voter: outstanding count past its limit");

  // W beats need a decided address and stay inside its burst
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_w_valid_o |-> burst_valid && burst_head.forward && beat_q <= burst_head.len)
  else $error("opk_bus_voter: W beat outside a forwarded burst");

  // A dropped address removed without its beats
  cover property (@(posedge clk_i) disable iff (!rst_ni) burst_drop && !w_take);

  // No W beat waits for an address once no core votes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vote_mask_i == '0 && !burst_valid |=> !w_valid)
  else $error("opk_bus_voter: W beat kept without address or voting core");

  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_count_q <= BurstCountW'(BurstDepth))
  else $error("opk_bus_voter: burst queue overflow");

  // The queue gate opens for every write behind it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_push || burst_pop || burst_drop || w_take || wr_up || wr_down || rd_up || rd_down
      |-> queue_clk_en)
  else $error("opk_bus_voter: queue register written with its group gate closed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
