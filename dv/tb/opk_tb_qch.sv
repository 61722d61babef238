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

  import opk_pkg::*;

  // Answer to a quiescence request
  typedef enum int {
    QCH_RUN,
    QCH_ACCEPT,
    QCH_DENY,
    QCH_SLOW,
    QCH_RANDOM
  } qch_policy_e;

  // ==========================================================================
  // Settings, written by a test through hierarchical access
  // ==========================================================================

  qch_policy_e policy;
  int unsigned delay;
  int unsigned exit_delay;
  int unsigned random_max;
  bit          boot_hold;
  int unsigned hold_cycles;
  bit          qactive_level;
  bit          qactive_drop_at_run;

  // Forbidden device changes, one-shot commands
  bit          cmd_accept_drop;
  int unsigned accept_drop_cycles;
  bit          cmd_deny_raise;
  int unsigned deny_raise_cycles;

  // Answer changes while QREQn stays low: QDENY rising after the accept,
  // QACCEPTn falling after the deny, and the first answer withdrawn
  bit          cmd_late_deny;
  bit          cmd_late_accept;
  bit          cmd_withdraw;

  // A change armed before the answer lands change_delay cycles after it
  int unsigned change_delay;

  // QDENY raised in the exit handshake (QREQn high, QACCEPTn low) and held
  // for exit_deny_cycles, past the rise of QACCEPTn if the exit ends first
  bit          cmd_exit_deny;
  int unsigned exit_deny_cycles;

  // Answer of a pending request held until commanded
  bit          hold_answer;
  bit          cmd_answer;

  // ==========================================================================
  // State
  // ==========================================================================

  opk_qch_state_e state;
  logic        accept_q;
  logic        deny_q;
  logic        qreqn_q;
  int unsigned count;
  int unsigned hold_count;
  int unsigned drop_left;
  bit          answer_deny;
  int unsigned answer_delay;
  int unsigned answer_exit;
  bit          powered;
  bit          forbidden;
  bit          changed;
  bit          exit_deny;
  int unsigned since_change;
  int unsigned change_count;
  int unsigned random_state;

  // Event counts and protocol errors of the controller
  int unsigned requests;
  int unsigned accepts;
  int unsigned denies;
  int unsigned exits;
  int unsigned changes;
  int unsigned errors;
  string       error_text;
  int unsigned cycle_now;

  initial begin
    policy = QCH_RUN;
    delay = 50;
    exit_delay = 10;
    random_max = 200;
    boot_hold = 0;
    hold_cycles = 0;
    qactive_level = 0;
    qactive_drop_at_run = 1;
    cmd_accept_drop = 0;
    accept_drop_cycles = 100;
    cmd_deny_raise = 0;
    deny_raise_cycles = 0;
    cmd_late_deny = 0;
    cmd_late_accept = 0;
    cmd_withdraw = 0;
    change_delay = 0;
    cmd_exit_deny = 0;
    exit_deny_cycles = 0;
    hold_answer = 0;
    cmd_answer = 0;
    requests = 0;
    accepts = 0;
    denies = 0;
    exits = 0;
    changes = 0;
    errors = 0;
    error_text = "";
    cycle_now = 0;
    random_state = 32'h1234_5677;
  end

  function automatic int unsigned draw(int unsigned limit);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return (limit == 0) ? 0 : random_state % (limit + 1);
  endfunction

  function automatic void configure(int policy_code, int unsigned request_delay,
                                    int unsigned exit_cycles, int unsigned seed_value);
    policy = qch_policy_e'(policy_code);
    delay = request_delay;
    exit_delay = exit_cycles;
    seed(seed_value);
  endfunction

  function automatic void seed(int unsigned value);
    random_state = value * 32'h2C1B_3C6D + 32'h0000_0101;
  endfunction

  function automatic void protocol_error(string text);
    errors++;
    if (errors == 1) error_text = $sformatf("cycle %0d %s", cycle_now, text);
    $display("ERROR qch %m cycle=%0d %s", cycle_now, text);
  endfunction

  // Channel in the run state: QREQn and QACCEPTn high, QDENY low
  function automatic bit in_run();
    return qreqn_i && accept_q && !deny_q && !(boot_hold && hold_count < hold_cycles);
  endfunction

  // Answer of the next request, drawn when the request arrives
  function automatic void plan_answer();
    case (policy)
      QCH_ACCEPT: begin
        answer_deny = 0;
        answer_delay = delay;
      end
      QCH_SLOW: begin
        answer_deny = 0;
        answer_delay = delay;
      end
      QCH_DENY: begin
        answer_deny = 1;
        answer_delay = delay;
      end
      QCH_RANDOM: begin
        answer_deny = draw(1) == 1;
        answer_delay = draw(random_max);
        answer_exit = draw(random_max);
      end
      default: begin
        answer_deny = 0;
        answer_delay = 32'hFFFF_FFFF;
      end
    endcase
    if (policy != QCH_RANDOM) answer_exit = exit_delay;
  endfunction

  // ==========================================================================
  // Device side of the channel
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b1;
      deny_q <= 1'b0;
      qreqn_q <= 1'b1;
      count <= 0;
      hold_count <= 0;
      drop_left <= 0;
      state <= OPK_Q_RUN;
      powered <= 1'b1;
      forbidden <= 1'b0;
      changed <= 1'b0;
      exit_deny <= 1'b0;
      since_change <= 0;
      change_count <= 0;
    end else begin
      cycle_now <= cycle_now + 1;
      qreqn_q <= qreqn_i;
      since_change <= (qreqn_i != qreqn_q) ? 0 : since_change + 1;
      if (qreqn_i && hold_count < hold_cycles) hold_count <= hold_count + 1;

      // Controller rules: QREQn falls only in run, rises only when stopped or
      // denied. A changed answer leaves the rise to the block.
      if (qreqn_i != qreqn_q && !forbidden && !changed && !(boot_hold && hold_count < hold_cycles)) begin
        if (!qreqn_i && !(accept_q && !deny_q))
          protocol_error($sformatf("QREQn fell with QACCEPTn %b QDENY %b", accept_q, deny_q));
        if (qreqn_i && accept_q && !deny_q)
          protocol_error("QREQn rose before QACCEPTn fell or QDENY rose");
      end

      case (state)
        OPK_Q_RUN: begin
          count <= 0;
          if (!qreqn_i) begin
            state <= OPK_Q_REQUEST;
            requests <= requests + 1;
            plan_answer();
          end else if (cmd_accept_drop) begin
            cmd_accept_drop <= 1'b0;
            forbidden <= 1'b1;
            accept_q <= 1'b0;
            powered <= 1'b0;
            drop_left <= accept_drop_cycles;
            state <= OPK_Q_EXIT;
          end else if (cmd_deny_raise) begin
            cmd_deny_raise <= 1'b0;
            forbidden <= 1'b1;
            deny_q <= 1'b1;
            drop_left <= deny_raise_cycles;
            state <= OPK_Q_CONTINUE;
          end
        end
        OPK_Q_REQUEST: begin
          if (qreqn_i) begin
            state <= OPK_Q_RUN;
          end else if (cmd_answer || (!hold_answer && count >= answer_delay)) begin
            count <= 0;
            change_count <= 1;
            cmd_answer <= 1'b0;
            if (answer_deny) begin
              deny_q <= 1'b1;
              denies <= denies + 1;
              state <= OPK_Q_DENIED;
            end else begin
              accept_q <= 1'b0;
              powered <= 1'b0;
              accepts <= accepts + 1;
              state <= OPK_Q_STOPPED;
            end
          end else begin
            count <= count + 1;
          end
        end
        OPK_Q_STOPPED: begin
          count <= 0;
          if (qreqn_i && accept_q && !deny_q) begin
            powered <= 1'b1;
            changed <= 1'b0;
            exits <= exits + 1;
            state <= OPK_Q_RUN;
          end else if (qreqn_i) begin
            state <= OPK_Q_EXIT;
          end else if (change_count < change_delay) begin
            change_count <= change_count + 1;
          end else if (cmd_late_deny) begin
            cmd_late_deny <= 1'b0;
            changed <= 1'b1;
            changes <= changes + 1;
            deny_q <= 1'b1;
          end else if (cmd_withdraw) begin
            cmd_withdraw <= 1'b0;
            changed <= 1'b1;
            changes <= changes + 1;
            accept_q <= 1'b1;
          end
        end
        OPK_Q_EXIT: begin
          // A forbidden drop ends on its own timer and the domain powers up
          if (forbidden) begin
            if (drop_left > 0) drop_left <= drop_left - 1;
            else begin
              accept_q <= 1'b1;
              powered <= 1'b1;
              forbidden <= 1'b0;
              state <= OPK_Q_RUN;
            end
          end else if (!qreqn_i) begin
            state <= OPK_Q_STOPPED;
          end else begin
            if (cmd_exit_deny) begin
              cmd_exit_deny <= 1'b0;
              exit_deny <= 1'b1;
              deny_q <= 1'b1;
              drop_left <= exit_deny_cycles;
            end else if (exit_deny && drop_left > 0) begin
              drop_left <= drop_left - 1;
            end else if (exit_deny) begin
              exit_deny <= 1'b0;
              deny_q <= 1'b0;
            end
            if (count >= answer_exit) begin
              count <= 0;
              accept_q <= 1'b1;
              changed <= 1'b0;
              powered <= 1'b1;
              exits <= exits + 1;
              // A deny still held leaves the channel in continue
              if ((exit_deny && drop_left > 0) || cmd_exit_deny) begin
                state <= OPK_Q_CONTINUE;
              end else begin
                deny_q <= 1'b0;
                exit_deny <= 1'b0;
                if (qactive_drop_at_run) qactive_level <= 1'b0;
                state <= OPK_Q_RUN;
              end
            end else begin
              count <= count + 1;
            end
          end
        end
        OPK_Q_DENIED: begin
          count <= 0;
          if (qreqn_i && accept_q && !deny_q) begin
            changed <= 1'b0;
            state <= OPK_Q_RUN;
          end else if (qreqn_i) begin
            state <= OPK_Q_CONTINUE;
          end else if (change_count < change_delay) begin
            change_count <= change_count + 1;
          end else if (cmd_late_accept) begin
            cmd_late_accept <= 1'b0;
            changed <= 1'b1;
            changes <= changes + 1;
            accept_q <= 1'b0;
          end else if (cmd_withdraw) begin
            cmd_withdraw <= 1'b0;
            changed <= 1'b1;
            changes <= changes + 1;
            deny_q <= 1'b0;
          end
        end
        OPK_Q_CONTINUE: begin
          if (forbidden) begin
            if (drop_left > 0) drop_left <= drop_left - 1;
            else begin
              deny_q <= 1'b0;
              forbidden <= 1'b0;
              state <= OPK_Q_RUN;
            end
          end else if (exit_deny) begin
            if (drop_left > 0) drop_left <= drop_left - 1;
            else begin
              deny_q <= 1'b0;
              exit_deny <= 1'b0;
              if (qactive_drop_at_run) qactive_level <= 1'b0;
              state <= OPK_Q_RUN;
            end
          end else if (!qreqn_i) begin
            state <= OPK_Q_DENIED;
          end else if (count >= answer_exit) begin
            count <= 0;
            deny_q <= 1'b0;
            accept_q <= 1'b1;
            changed <= 1'b0;
            if (qactive_drop_at_run) qactive_level <= 1'b0;
            state <= OPK_Q_RUN;
          end else begin
            count <= count + 1;
          end
        end
        default: state <= OPK_Q_RUN;
      endcase
    end
  end

  // Boot hold: the domain comes out of reset stopped and answers the exit
  // request (QREQn high) only after hold_cycles cycles of it
  assign qacceptn_o = accept_q && !(boot_hold && hold_count < hold_cycles);
  assign qdeny_o    = deny_q;
  assign qactive_o  = qactive_level;

endmodule
