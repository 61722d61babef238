// ============================================================================
// opk_tb_recovery_defects.svh  Faults and losses at the end of a recovery
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int RecoverLength       = 3000;
  localparam int RecoverFirstCore    = 1;
  localparam int RecoverArmLimit     = 4000;
  localparam int RecoverRaiseLimit   = 2000;
  localparam int RecoverRollbackWait = 2000;
  localparam int RecoverStepLimit    = 6000;
  localparam int RecoverFirstLimit   = 3500;
  localparam int RecoverBackBound    = 3000;
  localparam int RecoverSkipSearch   = 4;

  // The domain stays out long enough for the first sequence to end while it
  // is out, so the vote mask without the lost core can be read
  localparam int RecoverLossCycles   = 1500;

  bit              recover_on;
  string           recover_kind;
  string           recover_step;
  int              recover_core;
  int              recover_offset;

  // Second flip after a rollback's release
  int              resumed_restart;
  int              resumed_op;
  int unsigned     resumed_base;
  int              resumed_fired_at;
  bit              resumed_armed;
  bit              resumed_raised;
  bit              resumed_fix_rewind;
  bit              resumed_track;
  int              resumed_position;
  int              resumed_gap;
  logic [63:0]     resumed_gap_pc;
  logic [63:0]     resumed_after_pc;
  tb_fault_t       resumed_fault;

  // Domain of core m lost in a sequence that is to release it
  int              loss_at;
  int              loss_silent_at;
  int              loss_back_at;
  int              loss_first_release;
  int              loss_reset_after_back;
  int              loss_core_release;
  bit              loss_seen_out;
  bit              loss_others_reset [NumCores];
  bit              loss_rst_prev     [NumCores];

  // ==========================================================================
  // Setup
  // ==========================================================================

  // resumed_mismatch_cC_rN_sS: after a rollback started by a flip on pair
  //   core 1, record N after the release (0 is the first) of pair core C
  //   carries a second flip
  // minority_loss_cM_STEP_sS: the domain of core m powers off in the halt,
  //   invalidate or copy step of its own resynchronization
  // rejoin_loss_STEP_sS: the domain of core 2 powers off in the invalidate
  //   or copy step of its rejoin
  function automatic bit recovery_defects_setup(string test, string words[$]);
    int last;
    recover_on = 0;
    last = words.size() - 1;
    if (words.size() < 4 || words[last].len() != 2 || words[last][0] != "s" ||
        words[last][1] < "0" || words[last][1] > "3")
      return 0;
    recover_core = -1;
    recover_offset = -1;
    recover_step = "";
    if (words[0] == "resumed" && words[1] == "mismatch" && words.size() == 5 &&
        words[2].len() == 2 && words[2][0] == "c" && words[3].len() == 2 && words[3][0] == "r") begin
      recover_kind = "resumed";
      recover_core = words[2].substr(1, 1).atoi();
      recover_offset = words[3].substr(1, 1).atoi();
      if (recover_core > 1 || recover_offset > 2) return 0;
    end else if (words[0] == "minority" && words[1] == "loss" && words.size() == 5 &&
                 words[2].len() == 2 && words[2][0] == "c") begin
      recover_kind = "minority";
      recover_core = words[2].substr(1, 1).atoi();
      recover_step = words[3];
      if (recover_core > 2 || !(recover_step inside {"halt", "inv", "copy"})) return 0;
    end else if (words[0] == "rejoin" && words[1] == "loss" && words.size() == 4) begin
      recover_kind = "rejoin";
      recover_core = 2;
      recover_step = words[2];
      if (!(recover_step inside {"inv", "copy"})) return 0;
    end else begin
      return 0;
    end
    recover_on = 1;

    dual_defaults();
    dual_s = stagger_of(words);
    dual_test = test.substr(0, test.len() - 4);
    dm = new(dual_s);
    dm.bucket_inc = 16;
    dm.pair_threshold = 256;
    if (dual_s != 2) begin
      cfg.stagger = dual_s;
      prologue(RegStagger, dual_s);
      hold_domains(40, 55, 47);
    end
    prologue(RegLeakPeriod, 32'hFFFF);
    prologue(RegPairThreshold, 32'h100);
    prog = make_random(RecoverLength, "fills", 0);

    mode_power_setup();
    mode_test_on = 1;
    add_result("ports");
    dual_counters = 1;
    add_result("counters");
    add_result("status");
    if (recover_kind == "resumed") add_result("epoch");

    resumed_armed = 0;
    resumed_raised = 0;
    resumed_fix_rewind = 0;
    resumed_track = 0;
    resumed_fired_at = -1;
    resumed_gap = -1;
    loss_at = -1;
    loss_silent_at = -1;
    loss_back_at = -1;
    loss_first_release = -1;
    loss_reset_after_back = -1;
    loss_core_release = -1;
    loss_seen_out = 0;
    for (int c = 0; c < int'(NumCores); c++) begin
      loss_others_reset[c] = 0;
      loss_rst_prev[c] = 0;
    end
    $display("INFO recovery defect test=%s kind=%s core=%0d offset=%0d step=%s S=%0d", test,
             recover_kind, recover_core, recover_offset, recover_step, dual_s);
    return 1;
  endfunction

  function automatic bit recovery_defects_active();
    return recover_on;
  endfunction

  // A domain that has really powered off answers no invalidate, also one
  // that was started before the power went
  function automatic bit recovery_inv_muted(int core);
    return recover_on && recover_kind != "resumed" && !qch_powered(core);
  endfunction

  // ==========================================================================
  // Second flip after the release of a rollback
  // ==========================================================================

  // Armed while both pair cores are held in reset by the first rollback, so
  // the restart record is final. The flip goes on the record of the replay
  // at the given offset from the restart.
  task automatic resumed_arm(output bit ok);
    int record;
    tb_op_t op;
    ok = 1;
    resumed_restart = obs_verified;
    record = resumed_restart + recover_offset;
    if (record >= model.exp_ret_op.size()) begin
      fail("setup", $sformatf("record %0d in the trace", record), "past its end");
      ok = 0;
      return;
    end
    resumed_op = model.exp_ret_op[record];
    op = prog.ops[resumed_op];
    resumed_fault.core = recover_core;
    resumed_fault.reg_index = 0;
    resumed_fault.delay = 20;
    resumed_fault.at_op = resumed_op;
    if (op.kind == OP_REC && op.rec.rd_valid && !op.rec.trap_valid) begin
      resumed_fault.kind = FLT_FLIP_WB;
      resumed_fault.bit_index = int'($urandom % Xlen);
    end else begin
      resumed_fault.kind = FLT_FLIP_PC;
      resumed_fault.bit_index = 2 + int'($urandom % 16);
    end
    resumed_base = cores[recover_core].fault_done.size();
    cores[recover_core].faults.push_back(resumed_fault);
    dm.mismatch(resumed_fault, 1);

    // The harness's own watch still names the first flip, which would take
    // a second fault of the same core for its own
    watch_core = -1;
    resumed_fix_rewind = recover_offset == 0;
    // The slot of the second flip carries up to one record per lane, and
    // none of them is forwarded
    ret_rewind_slack = int'(Lanes);
    resumed_armed = 1;
    hit($sformatf("recover.resumed.c%0d.r%0d", recover_core, recover_offset));
    $display("INFO cycle=%0d restart at record %0d, %s armed on core %0d record %0d op %0d pc %h",
             cycle, resumed_restart, fault_name(resumed_fault.kind), recover_core, record,
             resumed_op, model.exp_ret[record].pc);
  endtask

  task automatic resumed_sequence(output bit ok);
    int start;
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
    if (ok) inject_mismatch(RecoverFirstCore, "ret0", 8, ok);
    if (ok) begin
      start = cycle;
      while (rollback_resets < 2 && int'(cycle) - start < RecoverArmLimit && !dual_stop())
        @(posedge clk);
      if (rollback_resets < 2) begin
        if (fail_count == 0)
          fail("first rollback", $sformatf("both pair cores reset within %0d cycles", RecoverArmLimit),
               $sformatf("%0d resets", rollback_resets));
        ok = 0;
      end
    end
    if (ok && !dual_stop()) resumed_arm(ok);

    // The second flip raises its mismatch once the first rollback has ended
    if (ok && !dual_stop()) begin
      start = cycle;
      while (!resumed_raised && int'(cycle) - start < RecoverRaiseLimit && !dual_stop())
        status_poll();
      if (!resumed_raised) begin
        if (fail_count == 0)
          fail("setup", $sformatf("second flip on core %0d after the first release", recover_core),
               (resumed_fired_at < 0) ? "never fired" : "first rollback still pending");
        ok = 0;
      end
    end
    if (ok && !dual_stop()) wait_rollback(RecoverRollbackWait, ok);
    if (ok && !dual_stop()) wait_records(int'(mon_count) + 300, 40000, ok);
  endtask

  // The replayed stream on mon_* against the trace, from the restart of the
  // first rollback. A record that is not forwarded opens a gap, and only a
  // later restart at or before the gap closes it.
  function automatic void resumed_follow(tb_ret_t seen);
    int size;
    int found;
    size = model.exp_ret.size();
    if (resumed_position < size && same_record(seen, model.exp_ret[resumed_position])) begin
      resumed_position++;
      return;
    end
    found = -1;
    for (int q = resumed_position + 1; q <= resumed_position + RecoverSkipSearch && q < size; q++)
      if (same_record(seen, model.exp_ret[q])) begin
        found = q;
        break;
      end
    if (found >= 0) begin
      if (resumed_gap < 0) begin
        resumed_gap = resumed_position;
        resumed_gap_pc = model.exp_ret[resumed_position].pc;
        resumed_after_pc = seen.pc;
      end
      resumed_position = found + 1;
      return;
    end
    for (int q = resumed_position - 1; q >= resumed_restart; q--)
      if (same_record(seen, model.exp_ret[q])) begin
        found = q;
        break;
      end
    if (found >= 0) begin
      if (resumed_gap >= found) resumed_gap = -1;
      resumed_position = found + 1;
      return;
    end
    fail("voted retire stream after the restart", $sformatf("record %0d (pc %h) or a restart",
         resumed_position, (resumed_position < size) ? model.exp_ret[resumed_position].pc : '0),
         $sformatf("pc %h", seen.pc));
  endfunction

  function automatic void resumed_observe();
    if (!resumed_armed) return;
    if (resumed_fired_at < 0 && cores[recover_core].fault_done.size() > resumed_base) begin
      resumed_fired_at = cycle;
      if (cores[recover_core].restore_k != resumed_restart)
        fail("setup", $sformatf("core %0d restarted at record %0d", recover_core, resumed_restart),
             $sformatf("record %0d", cores[recover_core].restore_k));
    end

    // The harness's mismatch, once the first rollback has released the pair
    if (resumed_fired_at >= 0 && !resumed_raised && !mismatch_pending) begin
      resumed_raised = 1;
      mismatch_pending = 1;
      mismatch_core = recover_core;
      mismatch_fire = resumed_fired_at;
      mismatch_record = resumed_restart + recover_offset;
      mismatch_cycle = -1;
      lat_on = 0;
      mark_event();
      $display("INFO cycle=%0d second flip fired on core %0d at cycle %0d", cycle, recover_core,
               resumed_fired_at);
    end

    // No copy of the first record after the restart is forwarded, so the
    // monitor's rewind starts at the record after it
    if (resumed_fix_rewind && ret_rewind == resumed_restart) begin
      ret_rewind = resumed_restart + 1;
      resumed_fix_rewind = 0;
    end

    if (!resumed_track && core_rst_n[dm.lead()] && core_rst_n[dm.partner()]) begin
      resumed_track = 1;
      resumed_position = resumed_restart;
    end
    if (resumed_track)
      for (int l = 0; l < int'(Lanes); l++) if (mon_valid[l]) resumed_follow(mon_record(l));
  endfunction

  function automatic void resumed_end_checks();
    if (!resumed_armed) return;
    if (resumed_gap >= 0)
      fail("voted retire stream after the restart", $sformatf(
           "record %0d (pc %h) forwarded or replayed", resumed_gap, resumed_gap_pc), $sformatf(
           "missing, the monitor went on at pc %h", resumed_after_pc));
    if (dual_stop()) return;
    if (rollback_cycles.size() != 2)
      fail("rollbacks", "2, each timed from its mismatch at the core ports", $sformatf("%0d",
           rollback_cycles.size()));
    foreach (rollback_cycles[i]) begin
      $display("MEASURE recover_rollback build=%s value=%0d target=<=%0d S=%0d index=%0d",
               cfg.build_name, rollback_cycles[i], RollbackBound, dual_s, i);
      if (rollback_cycles[i] > RollbackBound)
        fail($sformatf("rollback %0d", i), $sformatf("restart within %0d cycles of its mismatch",
             RollbackBound), $sformatf("%0d cycles", rollback_cycles[i]));
    end
  endfunction

  // ==========================================================================
  // Domain lost after a command that is to release the core
  // ==========================================================================

  function automatic bit loss_domain_runs(int core);
    return core_qreqn[core] && core_qacceptn[core] && !core_qdeny[core];
  endfunction

  // QACCEPTn falls with QREQn high and the domain loses its power. A core
  // still out of reset falls silent once the block can see the loss.
  task automatic loss_drop(int core);
    power_command(core, 0, RecoverLossCycles);
    cores[core].left_behind = 1;
    dm.qrun[core] = 1'b0;
    loss_at = cycle + 1;
    loss_silent_at = int'(cycle) + 1 + PowerSilentDelay;
    for (int c = 0; c < int'(NumCores); c++) loss_others_reset[c] = !core_rst_n[c];
    hit($sformatf("recover.%s.%s.c%0d", recover_kind, recover_step, core));
    $display("INFO cycle=%0d domain of core %0d powered off in the %s step for %0d cycles", cycle,
             core, recover_step, RecoverLossCycles);
  endtask

  function automatic void loss_observe();
    int core;
    bit others;
    core = recover_core;
    if (loss_at < 0) begin
      for (int c = 0; c < int'(NumCores); c++) loss_rst_prev[c] = core_rst_n[c];
      return;
    end
    if (loss_silent_at >= 0 && int'(cycle) >= loss_silent_at) begin
      cores[core].hung = 1;
      loss_silent_at = -1;
    end

    // Release of the other cores that ends the interrupted sequence
    others = 1;
    for (int c = 0; c < int'(NumCores); c++) begin
      if (c == core) continue;
      if (!core_rst_n[c]) loss_others_reset[c] = 1;
      if (!loss_others_reset[c] || !core_rst_n[c]) others = 0;
    end
    if (others && loss_first_release < 0) begin
      loss_first_release = cycle;
      $display("INFO cycle=%0d released without core %0d, %0d cycles after its loss", cycle, core,
               int'(cycle) - loss_at);
    end

    // Domain back in run, then a resynchronization issued after that
    if (!loss_domain_runs(core)) loss_seen_out = 1;
    else if (loss_seen_out && loss_back_at < 0) begin
      loss_back_at = cycle;
      dm.run_back(core);
      $display("INFO cycle=%0d domain of core %0d in run again", cycle, core);
    end
    if (loss_back_at >= 0 && loss_reset_after_back < 0 && core_rst_n == '0)
      loss_reset_after_back = cycle;

    // Core m leaves reset only at the release of that resynchronization
    if (core_rst_n[core] && !loss_rst_prev[core] && loss_core_release < 0) begin
      loss_core_release = cycle;
      if (loss_reset_after_back < 0)
        fail($sformatf("core %0d release after its domain was lost at cycle %0d", core, loss_at),
             "in reset until a resynchronization issued after the domain runs again",
             (loss_back_at < 0) ? "released with the domain out" :
                                  "released by no resynchronization after the return");
      else
        $display("INFO cycle=%0d core %0d released, %0d cycles after its domain returned", cycle,
                 core, int'(cycle) - loss_back_at);
      if (loss_back_at >= 0 && int'(cycle) - loss_back_at > RecoverBackBound)
        fail($sformatf("resynchronization of core %0d after its domain returned", core),
             $sformatf("release within %0d cycles", RecoverBackBound), $sformatf("%0d cycles",
             int'(cycle) - loss_back_at));
    end
    for (int c = 0; c < int'(NumCores); c++) loss_rst_prev[c] = core_rst_n[c];
  endfunction

  // STATUS while the domain is still out: the mode of the ended sequence,
  // core m outside the vote mask and its run bit low, no safe state
  task automatic loss_status(string when);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] care;
    logic [2:0]  run;
    if (dual_stop()) return;
    for (int c = 0; c < int'(NumCores); c++) run[c] = loss_domain_runs(c);
    expected = '0;
    expected[1:0] = OPK_MODE_TMR;
    expected[4:2] = 3'b111 & ~(3'b001 << recover_core);
    expected[7:5] = run;
    care = 32'h0000_40FF;
    reg_read(RegStatus, rdata);
    if ((rdata & care) != (expected & care))
      sub_fail("status", $sformatf("STATUS %s", when), $sformatf("%h under mask %h",
               expected & care, care), $sformatf("%h", rdata));
    if (core_rst_n[recover_core])
      fail($sformatf("core %0d %s", recover_core, when), "held in reset", "out of reset");
  endtask

  task automatic loss_wait_step(output bit ok);
    int start;
    bit seen;
    start = cycle;
    seen = 0;
    ok = 1;
    while (!seen && int'(cycle) - start < RecoverStepLimit && !dual_stop()) begin
      @(posedge clk);
      case (recover_step)
        "halt": seen = core_halt != '0;
        "inv":  seen = core_inv[recover_core];
        default: seen = core_sw_valid[recover_core];
      endcase
    end
    if (!seen) begin
      if (fail_count == 0)
        fail("setup", $sformatf("the %s step for core %0d within %0d cycles", recover_step,
             recover_core, RecoverStepLimit), "none");
      ok = 0;
      return;
    end
    #1;
  endtask

  // Release without core m, STATUS with the domain out, then the
  // resynchronization once the domain runs again
  task automatic loss_after_drop(string what, output bit ok);
    int start;
    ok = 1;
    start = cycle;
    while (loss_first_release < 0 && int'(cycle) - start < RecoverFirstLimit && !dual_stop())
      mode_test_poll();
    if (loss_first_release < 0) begin
      if (fail_count == 0)
        fail($sformatf("%s after the loss of core %0d in its %s step", what, recover_core,
             recover_step), $sformatf("release of the other cores within %0d cycles",
             RecoverFirstLimit), safe_seen ? "safe state" : "none");
      ok = 0;
      return;
    end
    if (recover_kind == "rejoin")
      mode_test_wait_mode(OPK_MODE_TMR, 200, "TMR mode at the release of the rejoin", ok);
    if (!ok || dual_stop()) return;
    mode_test_wait_cycles(30);
    if (loss_back_at < 0) loss_status($sformatf("after the %s with the domain out", what));
    else $display("INFO domain of core %0d back before the STATUS read, not judged", recover_core);
    mode_test_wait_records(int'(mon_count) + 100, 20000, ok);
    if (!ok || dual_stop()) return;
    start = cycle;
    while (loss_core_release < 0 && int'(cycle) - start < RecoverLossCycles + RecoverBackBound + 200 &&
           !dual_stop())
      mode_test_poll();
    if (loss_core_release < 0) begin
      if (fail_count == 0)
        fail($sformatf("core %0d after its domain returned", recover_core),
             "released by a resynchronization", "still in reset");
      ok = 0;
      return;
    end
    mode_test_wait_cycles(30);
    check_status("after the resynchronization of the lost core");
    mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
  endtask

  task automatic minority_sequence(output bit ok);
    int start;
    mode_test_wait_records(400, 20000, ok);
    if (ok && !dual_stop()) begin
      inject(recover_core, "ret0", 30, 0, ok);
      dm.need(OPK_FAULT_VALUE, recover_core);
      dm.need(OPK_FAULT_TRANSIENT, recover_core);
      dm.need(OPK_FAULT_RESYNC_DONE, recover_core, 2);
    end
    if (ok && !dual_stop()) begin
      start = cycle;
      while (!watch_fired && int'(cycle) - start < 20000 && !dual_stop()) @(posedge clk);
      if (!watch_fired) begin
        if (fail_count == 0) fail("setup", $sformatf("flip on core %0d", recover_core), "never fired");
        ok = 0;
      end
    end
    if (ok && !dual_stop()) loss_wait_step(ok);
    if (ok && !dual_stop()) loss_drop(recover_core);
    if (ok && !dual_stop()) loss_after_drop("resynchronization", ok);
  endtask

  task automatic rejoin_loss_sequence(output bit ok);
    set_policy(2, PolicyAccept, 40, 30);
    mode_test_wait_records(200, 20000, ok);
    if (ok && !dual_stop()) mode_test_enter(ok);
    if (ok && !dual_stop()) wait_dropped_settled(4000, ok);
    if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
    if (ok && !dual_stop()) begin
      mark_event();
      dm.rejoin();
      dm.need(OPK_FAULT_RESYNC_DONE, 2);
      mode_test_rejoin_start = cycle;
      mode_write(0);
      mode_test_wait_copy(6000, ok);
    end
    if (ok && !dual_stop()) loss_wait_step(ok);
    if (ok && !dual_stop()) loss_drop(recover_core);
    if (ok && !dual_stop()) loss_after_drop("rejoin", ok);
  endtask

  function automatic void loss_end_checks();
    if (recover_kind == "resumed" || dual_stop()) return;
    if (loss_at < 0) fail("setup", "the loss of the domain", "none");
    else if (loss_first_release < 0) fail("release after the loss", "the other cores released", "none");
    else if (loss_core_release < 0) fail("release of the lost core", "after its domain returned", "none");
  endfunction

  // ==========================================================================
  // Sequence, observers and end checks
  // ==========================================================================

  task automatic recovery_defects_sequence();
    bit ok;
    dual_seq_busy = 1;
    while (prologue_busy) @(posedge clk);
    ok = 1;
    case (recover_kind)
      "resumed":  resumed_sequence(ok);
      "minority": minority_sequence(ok);
      default:    rejoin_loss_sequence(ok);
    endcase
    dual_seq_busy = 0;
  endtask

  always @(posedge clk) begin
    if (recover_on && running && rst_n && dm != null && !obs_frozen) begin
      if (recover_kind == "resumed") resumed_observe();
      else loss_observe();
    end
  end

  function automatic void recovery_defects_end_checks();
    if (!recover_on) return;
    resumed_end_checks();
    loss_end_checks();
  endfunction
