// ============================================================================
// opk_mode_qch.sv  Dropped-core power-down and rejoin Q-Channel phase
// ============================================================================

module opk_mode_qch
  import opk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Q-Channels, inputs synchronized
    // ------------------------------------------------------------------------
    input  logic [NumCores-1:0] qacceptn_i,
    input  logic [NumCores-1:0] qdeny_i,
    output logic [NumCores-1:0] core_qreqn_o,

    // ------------------------------------------------------------------------
    // Manager events
    // ------------------------------------------------------------------------
    input logic [CoreIdxW-1:0] dropped_i,
    input logic                entry_done_i,
    input logic                rejoin_go_i,
    input logic                rejoin_retry_i,
    input logic                rejoin_issue_i,
    input logic                rejoin_done_i,
    input logic                issue_i,

    // ------------------------------------------------------------------------
    // Channel and rejoin state
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] run_o,
    output logic [NumCores-1:0] deny_event_o,
    output logic [NumCores-1:0] deny_o,
    output logic [NumCores-1:0] clk_en_o,
    output logic                rejoin_idle_o,
    output logic                rejoin_wait_o
);

  // Reset of a dropped core reaches it through its delay line before the
  // quiescence request
  localparam int unsigned SettleCycles = 2 * MaxStagger + 2;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef logic [NumCores-1:0] core_mask_t;

  typedef enum logic [1:0] {
    DROP_IDLE   = 2'd0,
    DROP_SETTLE = 2'd1,
    DROP_WAIT   = 2'd2,
    DROP_DONE   = 2'd3
  } drop_phase_e;

  typedef enum logic [1:0] {
    REJOIN_IDLE = 2'd0,
    REJOIN_QCH  = 2'd1,
    REJOIN_WAIT = 2'd2,
    REJOIN_HALT = 2'd3
  } rejoin_phase_e;

  // ==========================================================================
  // Q-Channel controllers
  // ==========================================================================

  core_mask_t                    run;
  core_mask_t                    quiesce_q;
  opk_qch_state_e [NumCores-1:0] qch_state;
  opk_qch_state_e [NumCores-1:0] qch_state_q;
  core_mask_t                    deny_event;
  core_mask_t                    stop_event;

  for (genvar c = 0; c < NumCores; c++) begin : g_qch
    opk_qch_ctrl u_qch_ctrl (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .quiesce_i (quiesce_q[c]),
        .qacceptn_i(qacceptn_i[c]),
        .qdeny_i   (qdeny_i[c]),
        .qreqn_o   (core_qreqn_o[c]),
        .state_o   (qch_state[c]),
        .run_o     (run[c])
    );

    assign deny_event[c] = (qch_state[c] == OPK_Q_DENIED) && (qch_state_q[c] != OPK_Q_DENIED);
    assign stop_event[c] = (qch_state[c] == OPK_Q_STOPPED) && (qch_state_q[c] == OPK_Q_REQUEST);
  end

  // ==========================================================================
  // Dropped core and rejoin phases
  // ==========================================================================

  rejoin_phase_e               rejoin_q;
  drop_phase_e                 drop_q;
  logic          [SettleW-1:0] settle_q;
  core_mask_t                  gate_q;
  core_mask_t                  deny_q;

  rejoin_phase_e               rejoin_d;
  drop_phase_e                 drop_d;
  logic          [SettleW-1:0] settle_d;
  core_mask_t                  gate_d;
  core_mask_t                  quiesce_d;
  core_mask_t                  deny_d;
  logic                        rejoin_start;
  logic                        rejoin_run;
  logic                        rejoin_lost;
  logic          [        1:0] rejoin_bits;
  logic                        rejoin_may;
  logic                        phase_load;

  always_comb begin
    drop_d    = drop_q;
    settle_d  = settle_q;
    gate_d    = gate_q;
    quiesce_d = quiesce_q;
    deny_d    = deny_q | deny_event;

    // A completed rejoin clears the deny status
    if (rejoin_done_i) begin
      deny_d = deny_event;
    end

    // Dropped core: reset settles, then clock gate and quiescence
    if (entry_done_i) begin
      settle_d = '0;
      if (rejoin_q == REJOIN_IDLE) begin
        drop_d = DROP_SETTLE;
      end
    end

    case (drop_q)
      DROP_SETTLE: begin
        settle_d = settle_q + 1'b1;
        if (settle_q == SettleW'(SettleCycles)) begin
          drop_d               = DROP_WAIT;
          gate_d[dropped_i]    = 1'b1;
          quiesce_d[dropped_i] = 1'b1;
        end
      end
      DROP_WAIT: begin
        if (stop_event[dropped_i] || deny_event[dropped_i]) begin
          drop_d = DROP_DONE;
        end
      end
      default: ;
    endcase

    // Rejoin: Q-Channel phase while the pair runs, then the halt phase
    if (rejoin_start) begin
      drop_d               = DROP_IDLE;
      quiesce_d[dropped_i] = 1'b0;
    end

    if (rejoin_run) begin
      gate_d[dropped_i] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Rejoin phase
  // --------------------------------------------------------------------------

  // The phase is written as logic on its two bits rather than as a state
  // machine, so that it keeps the group enable and is not recoded. Later
  // terms take priority: the channel steps over the command results, a
  // completed rejoin over an issue, and an issue over a retry, which
  // returns a preempted or refused halt phase to the wait.
  assign rejoin_start = rejoin_go_i && (rejoin_q == REJOIN_IDLE);
  assign rejoin_run   = (rejoin_q == REJOIN_QCH) && (qch_state[dropped_i] == OPK_Q_RUN)
                     && !quiesce_q[dropped_i];
  assign rejoin_lost = (rejoin_q == REJOIN_WAIT) && !run[dropped_i] && !issue_i;

  assign rejoin_bits[1] = rejoin_run || (!(rejoin_lost || rejoin_start) && !rejoin_done_i
                                        && (rejoin_issue_i || rejoin_retry_i || rejoin_q[1]));
  assign rejoin_bits[0] = !rejoin_run
                       && (rejoin_lost || rejoin_start || (!rejoin_done_i
                           && (rejoin_issue_i || (!rejoin_retry_i && rejoin_q[0]))));
  assign rejoin_d = rejoin_phase_e'(rejoin_bits);

  // Channel states and phases share one enable. The rejoin phase can
  // follow the run state of the dropped core, so it takes a wider term that
  // is free of the run decode. A rejoin command is issued only in the wait
  // phase.
  assign rejoin_may = rejoin_retry_i || rejoin_done_i || rejoin_go_i
                   || (rejoin_q == REJOIN_QCH) || (rejoin_q == REJOIN_WAIT);

  assign phase_load = (qch_state != qch_state_q) || (drop_d != drop_q) || (settle_d != settle_q)
                   || (gate_d != gate_q) || (quiesce_d != quiesce_q) || (deny_d != deny_q)
                   || rejoin_may;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qch_state_q <= {NumCores{OPK_Q_RUN}};
      rejoin_q    <= REJOIN_IDLE;
      drop_q      <= DROP_IDLE;
      settle_q    <= '0;
      gate_q      <= '0;
      quiesce_q   <= '0;
      deny_q      <= '0;
    end else if (phase_load) begin
      qch_state_q <= qch_state;
      rejoin_q    <= rejoin_d;
      drop_q      <= drop_d;
      settle_q    <= settle_d;
      gate_q      <= gate_d;
      quiesce_q   <= quiesce_d;
      deny_q      <= deny_d;
    end
  end

  assign run_o         = run;
  assign deny_event_o  = deny_event;
  assign deny_o        = deny_q;
  assign clk_en_o      = run & ~gate_q;
  assign rejoin_idle_o = rejoin_q == REJOIN_IDLE;
  assign rejoin_wait_o = rejoin_q == REJOIN_WAIT;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_qch
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        core_qreqn_o[c]
    ) |-> $past(
        qch_state[c]
    ) == OPK_Q_RUN)
    else $error("opk_mode_qch: QREQn fell outside Q_RUN");

    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        core_qreqn_o[c]
    ) |-> $past(
        qch_state[c]
    ) inside {OPK_Q_STOPPED, OPK_Q_DENIED})
    else $error("opk_mode_qch: QREQn rose outside Q_STOPPED or Q_DENIED");

    // A quiesced core has its clock gated
    assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_q[c] |-> gate_q[c])
    else $error("opk_mode_qch: quiescence requested with the clock on");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rejoin_issue_i |-> rejoin_q == REJOIN_WAIT)
  else $error("opk_mode_qch: rejoin issued outside the wait phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !phase_load |-> rejoin_d == rejoin_q)
  else $error("opk_mode_qch: rejoin phase changed with its enable low");

  // Only the dropped core is quiesced or gated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((quiesce_q | gate_q) & ~(core_mask_t'(1) << dropped_i)) == '0)
  else $error("opk_mode_qch: a core other than the dropped one quiesced or gated");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
