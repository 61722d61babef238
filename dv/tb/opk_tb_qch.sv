// ============================================================================
// opk_tb_qch.sv  Q-Channel power controller model of one core
// ============================================================================

module opk_tb_qch (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  typedef enum int {
    QCH_RUN,
    QCH_ACCEPT,
    QCH_DENY,
    QCH_SLOW
  } qch_policy_e;

  // Policy and answer delay, set by a test through hierarchical access
  qch_policy_e policy;
  int unsigned delay;
  int unsigned count;
  logic        accept_q;

  // Boot hold: the domain comes out of reset stopped and answers the exit
  // request (QREQn high) only after hold_cycles cycles of it
  bit          boot_hold;
  int unsigned hold_cycles;
  int unsigned hold_count;

  initial begin
    policy = QCH_RUN;
    delay = 50;
    boot_hold = 0;
    hold_cycles = 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b1;
      qdeny_o <= 1'b0;
      count <= 0;
    end else begin
      case (policy)
        QCH_ACCEPT: accept_q <= qreqn_i;
        QCH_DENY:   qdeny_o <= !qreqn_i;
        QCH_SLOW: begin
          if (!qreqn_i && count < delay) count <= count + 1;
          if (qreqn_i) count <= 0;
          accept_q <= !(count >= delay && !qreqn_i);
        end
        default: begin
          accept_q <= 1'b1;
          qdeny_o <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_count <= 0;
    else if (qreqn_i && hold_count < hold_cycles) hold_count <= hold_count + 1;
  end

  assign qacceptn_o = accept_q && !(boot_hold && hold_count < hold_cycles);
  assign qactive_o  = 1'b1;

endmodule
