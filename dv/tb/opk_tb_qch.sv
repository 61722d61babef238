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

  initial begin
    policy = QCH_RUN;
    delay  = 50;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qacceptn_o <= 1'b1;
      qdeny_o <= 1'b0;
      count <= 0;
    end else begin
      case (policy)
        QCH_ACCEPT: qacceptn_o <= qreqn_i;
        QCH_DENY:   qdeny_o <= !qreqn_i;
        QCH_SLOW: begin
          if (!qreqn_i && count < delay) count <= count + 1;
          if (qreqn_i) count <= 0;
          qacceptn_o <= !(count >= delay && !qreqn_i);
        end
        default: begin
          qacceptn_o <= 1'b1;
          qdeny_o <= 1'b0;
        end
      endcase
    end
  end

  assign qactive_o = 1'b1;

endmodule
