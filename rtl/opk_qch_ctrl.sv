// ============================================================================
// opk_qch_ctrl.sv  Q-Channel controller of one core power domain
// ============================================================================

module opk_qch_ctrl
  import opk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic quiesce_i,

    input  logic qacceptn_i,
    input  logic qdeny_i,
    output logic qreqn_o,

    output opk_qch_state_e state_o,
    output logic           run_o
);

  typedef enum logic [1:0] {
    ANSWER_NONE   = 2'd0,
    ANSWER_ACCEPT = 2'd1,
    ANSWER_DENY   = 2'd2
  } answer_e;

  logic           qreqn_q;
  answer_e        answer_q;
  opk_qch_state_e input_state;
  opk_qch_state_e state;

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------

  // Accept and deny together is not a legal device answer and is read as an
  // accept. A QACCEPTn that falls without a request decodes as Q_EXIT, a
  // domain that is not running.
  always_comb begin
    case ({
      qreqn_q, qacceptn_i, qdeny_i
    })
      3'b110:  input_state = OPK_Q_RUN;
      3'b010:  input_state = OPK_Q_REQUEST;
      3'b000:  input_state = OPK_Q_STOPPED;
      3'b001:  input_state = OPK_Q_STOPPED;
      3'b100:  input_state = OPK_Q_EXIT;
      3'b101:  input_state = OPK_Q_EXIT;
      3'b011:  input_state = OPK_Q_DENIED;
      default: input_state = OPK_Q_CONTINUE;
    endcase
  end

  // The first answer to a request stands while QREQn is low. A device that
  // withdraws or turns its answer would otherwise send the channel back to a
  // pending request, which QREQn must hold, or raise a second deny.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= ANSWER_NONE;
    end else if (qreqn_q) begin
      answer_q <= ANSWER_NONE;
    end else if (answer_q == ANSWER_NONE && input_state == OPK_Q_STOPPED) begin
      answer_q <= ANSWER_ACCEPT;
    end else if (answer_q == ANSWER_NONE && input_state == OPK_Q_DENIED) begin
      answer_q <= ANSWER_DENY;
    end
  end

  always_comb begin
    state = input_state;
    if (!qreqn_q && answer_q == ANSWER_ACCEPT) begin
      state = OPK_Q_STOPPED;
    end else if (!qreqn_q && answer_q == ANSWER_DENY) begin
      state = OPK_Q_DENIED;
    end
  end

  // --------------------------------------------------------------------------
  // Quiescence request
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreqn_q <= 1'b1;
    end else if (state == OPK_Q_RUN && quiesce_i) begin
      qreqn_q <= 1'b0;
    end else if ((state == OPK_Q_STOPPED || state == OPK_Q_DENIED) && !quiesce_i) begin
      qreqn_q <= 1'b1;
    end
  end

  // The run state feeds the vote mask in the same cycle, so it is taken from
  // the input decode alone. The answer hold cannot change it, because it acts
  // only while QREQn is low.
  assign qreqn_o = qreqn_q;
  assign state_o = state;
  assign run_o   = qreqn_q && qacceptn_i && !qdeny_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  assert property (@(posedge clk_i) disable iff (!rst_ni) run_o == (state == OPK_Q_RUN))
  else $error("opk_qch_ctrl: run state differs from the channel state");

  // QREQn falls only in Q_RUN and rises only in Q_STOPPED or Q_DENIED
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      qreqn_q
  ) |-> $past(
      state
  ) == OPK_Q_RUN)
  else $error("opk_qch_ctrl: QREQn fell outside Q_RUN");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      qreqn_q
  ) |-> $past(
      state
  ) inside {OPK_Q_STOPPED, OPK_Q_DENIED})
  else $error("opk_qch_ctrl: QREQn rose outside Q_STOPPED or Q_DENIED");

  // A pending request is held until the device answers
  assert property (@(posedge clk_i) disable iff (!rst_ni) state == OPK_Q_REQUEST |=> !qreqn_q)
  else $error("opk_qch_ctrl: request withdrawn before an answer");

  // An answer stands until QREQn rises
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !qreqn_q && state inside {OPK_Q_STOPPED, OPK_Q_DENIED} |=> qreqn_q || $stable(
      state
  ))
  else $error("opk_qch_ctrl: answer changed while QREQn was low");

  // An exit or a continue is held until the domain runs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state inside {OPK_Q_EXIT, OPK_Q_CONTINUE} |=> qreqn_q)
  else $error("opk_qch_ctrl: QREQn fell before the domain ran");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
