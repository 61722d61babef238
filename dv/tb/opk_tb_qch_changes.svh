// ============================================================================
// opk_tb_qch_changes.svh  Power-controller answers changed while QREQn is low
// ============================================================================

  // ==========================================================================
  // Rounds
  // ==========================================================================

  localparam int ChangeWithdrawAccept = 0;
  localparam int ChangeLateDeny       = 1;
  localparam int ChangeLateAccept     = 2;
  localparam int ChangeWithdrawDeny   = 3;

  localparam int ChangeAnswerDelay = 40;
  localparam int ChangeExitDelay   = 30;

  localparam int ChangeRounds = 4;

  function automatic string change_name(int kind);
    case (kind)
      ChangeWithdrawAccept: return "accept withdrawn";
      ChangeLateDeny:       return "QDENY after the accept";
      ChangeLateAccept:     return "QACCEPTn after the deny";
      default:              return "deny withdrawn";
    endcase
  endfunction

  function automatic bit change_denies(int kind);
    return kind inside {ChangeLateAccept, ChangeWithdrawDeny};
  endfunction

  // Change of core 2's answer, armed before the answer and applied delay
  // cycles after it
  function automatic void change_arm(int kind, int unsigned delay);
    qch[2].change_delay = delay;
    qch[2].cmd_withdraw = kind inside {ChangeWithdrawAccept, ChangeWithdrawDeny};
    qch[2].cmd_late_deny = kind == ChangeLateDeny;
    qch[2].cmd_late_accept = kind == ChangeLateAccept;
    mode_test_withdrawn[2] = kind inside {ChangeWithdrawAccept, ChangeWithdrawDeny};
  endfunction

  function automatic void change_disarm();
    qch[2].cmd_withdraw = 0;
    qch[2].cmd_late_deny = 0;
    qch[2].cmd_late_accept = 0;
    qch[2].change_delay = 0;
    mode_test_withdrawn[2] = 0;
  endfunction

  task automatic change_wait_applied(int unsigned count_before, int limit, string what, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (qch[2].changes == count_before) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (!dual_stop()) fail("setup", $sformatf("core 2 answer changed %s", what), "not applied");
        ok = 0;
        return;
      end
    end
  endtask

  // Deny bit of core 2 in STATUS against the first answer
  task automatic change_deny_bit(int kind, string when);
    logic [31:0] rdata;
    reg_read(RegStatus, rdata);
    if (rdata[20] != change_denies(kind))
      fail($sformatf("STATUS deny bit of core 2 %s", when), $sformatf("%0d", change_denies(kind)),
           $sformatf("%0d", rdata[20]));
  endtask

  // Power-up handshakes, accepts and denies of the round against its first
  // answer. A withdrawn accept still counts as the power-off, and the
  // rising QREQn then finds QACCEPTn high, which the model counts as the exit.
  task automatic change_counts(int kind, int unsigned exits, int unsigned accepts,
                               int unsigned denies, string when);
    int unsigned add_exit;
    add_exit = change_denies(kind) ? 0 : 1;
    if (qch[2].exits != exits + add_exit)
      fail($sformatf("core 2 power-up %s", when), $sformatf("%0d exit handshakes", exits + add_exit),
           $sformatf("%0d", qch[2].exits));
    if (qch[2].accepts != accepts + add_exit || qch[2].denies != denies + 1 - add_exit)
      fail($sformatf("core 2 answers %s", when), $sformatf("%0d accepts and %0d denies",
           accepts + add_exit, denies + 1 - add_exit), $sformatf("%0d and %0d", qch[2].accepts,
           qch[2].denies));
  endtask

  // ==========================================================================
  // Change after the quiescence request of an entry
  // ==========================================================================

  // The controller answers the entry's request and changes the answer one
  // cycle later, so the change follows the answer through the synchronizer
  // one cycle behind it. The first answer must stand until the rejoin.
  task automatic change_entry_round(int kind, output bit ok);
    int unsigned exits;
    int unsigned accepts;
    int unsigned denies;
    int unsigned changes;
    string       when;
    when = $sformatf("after the %s at the entry", change_name(kind));
    exits = qch[2].exits;
    accepts = qch[2].accepts;
    denies = qch[2].denies;
    changes = qch[2].changes;
    dm.deny[2] = 1'b0;
    set_policy(2, change_denies(kind) ? PolicyDeny : PolicyAccept, ChangeAnswerDelay, ChangeExitDelay);
    change_arm(kind, 1);
    mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
    if (ok && !dual_stop()) mode_test_enter(ok);
    if (ok && !dual_stop()) begin
      change_wait_applied(changes, 4000, "at the entry", ok);
      if (ok) begin
        mark_event();
        hit($sformatf("mode.qch.entry_change.%0d", kind));
        $display("INFO cycle=%0d core 2 %s one cycle after the answer", cycle, change_name(kind));
      end
    end
    if (ok && !dual_stop()) begin
      mode_test_wait_cycles(100);
      check_status(when);
      check_dropped_held(when);
      change_deny_bit(kind, when);
      mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
    end
    if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
    change_disarm();
    if (ok && !dual_stop()) begin
      change_counts(kind, exits, accepts, denies, $sformatf("in the round of the %s at the entry",
                    change_name(kind)));
      mode_test_wait_cycles(20);
      check_status($sformatf("after the rejoin that followed the %s at the entry", change_name(kind)));
    end
  endtask

  // ==========================================================================
  // Change while a rejoin waits for the answer
  // ==========================================================================

  // The entry's request is held unanswered, the rejoin is requested by a
  // MODE write, and the answer follows with its change delay cycles later,
  // before the block has seen the answer and raised QREQn.
  task automatic change_rejoin_round(int kind, int unsigned delay, output bit ok);
    int unsigned exits;
    int unsigned accepts;
    int unsigned denies;
    int unsigned changes;
    string       when;
    when = $sformatf("in the rejoin with the %s %0d cycles after the answer", change_name(kind), delay);
    exits = qch[2].exits;
    accepts = qch[2].accepts;
    denies = qch[2].denies;
    changes = qch[2].changes;
    dm.deny[2] = 1'b0;
    mode_test_hold_answer(change_denies(kind), ChangeExitDelay);
    mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
    if (ok && !dual_stop()) mode_test_enter(ok);
    if (ok && !dual_stop()) wait_request(2, 2000, ok);
    if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
    if (!ok || dual_stop()) begin
      qch[2].hold_answer = 0;
      return;
    end

    mark_event();
    dm.rejoin();
    mode_test_rejoin_start = cycle;
    mode_write(0);
    mode_test_wait_cycles(20);
    if (core_qreqn[2] || qch_state(2) != OPK_Q_REQUEST) begin
      fail("setup", "core 2 request pending with the rejoin requested", qch_state(2).name());
      ok = 0;
      qch[2].hold_answer = 0;
      return;
    end
    change_arm(kind, delay);
    @(posedge clk);
    #1;
    mode_test_answer_now();
    hit($sformatf("mode.qch.rejoin_change.%0d", kind));
    $display("INFO cycle=%0d core 2 answers, %s %0d cycles later", cycle, change_name(kind), delay);
    change_wait_applied(changes, 200, "before QREQn rose", ok);
    if (ok && !dual_stop()) mode_test_wait_mode(OPK_MODE_TMR, 8000, when, ok);
    if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
    qch[2].hold_answer = 0;
    change_disarm();
    if (ok && !dual_stop()) begin
      change_counts(kind, exits, accepts, denies, when);
      mode_test_wait_cycles(20);
      check_status($sformatf("after the rejoin %s", when));

      // The large build's program has fewer records left after the last round
      if (int'(mon_count) + 200 <= model.exp_ret.size())
        mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
    end
  endtask

  // ==========================================================================
  // Test bodies
  // ==========================================================================

  task automatic change_sequence(output bit known, output bit ok);
    known = dual_test inside {"mode_qch_entry_change", "mode_qch_rejoin_change"};
    ok = 1;
    if (!known) return;
    // Rounds with an accept come first, because the deny bit is not defined
    // after the rejoin that follows a deny
    for (int kind = ChangeWithdrawAccept; kind < ChangeRounds; kind++) begin
      if (!ok || dual_stop()) break;
      if (dual_test == "mode_qch_entry_change") change_entry_round(kind, ok);
      else change_rejoin_round(kind, 1 + (kind % 2), ok);
    end

    // One QCH_DENY per round whose first answer was a deny
    mode_test_deny_codes(2);
  endtask
