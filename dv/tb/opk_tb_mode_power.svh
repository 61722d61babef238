// ============================================================================
// opk_tb_mode_power.svh  Mode changes, Q-Channel answers and rejoins
// ============================================================================

  // ==========================================================================
  // State
  // ==========================================================================

  localparam int     ModeTestMaxStagger = 3;

  bit                mode_test_on;
  string             mode_test_words              [$];
  int                mode_test_last_release;
  int                mode_test_out_cycles         [NumCores];
  bit                mode_test_rst_prev           [NumCores];
  bit                mode_test_qreqn_prev         [NumCores];
  opk_mode_e         mode_test_mode_history       [2];
  logic [31:0]       mode_test_status_prev;
  int                mode_test_status_prev_cycle;
  int                mode_test_poll_count;
  int                mode_test_rejoin_start;
  int                mode_test_rejoin_cycles      [$];
  bit                mode_test_withdrawn          [NumCores];
  int                mode_test_entry_after        [NumCores];
  int                mode_test_entry_seen         [NumCores];
  int                mode_test_entry_until        [NumCores];

  // minstret of the rejoined core
  bit                mode_test_minstret_on;
  bit                mode_test_minstret_armed;
  int                mode_test_minstret_reads;
  int                mode_test_minstret_restores;

  // mcycle and minstret after a rejoin, at the cores and on the monitor
  bit                mode_test_counters_on;
  int                mode_test_counters_from;
  int                mode_test_voted_position;
  bit                mode_test_counter_rst_prev   [NumCores];
  bit                mode_test_ack_taken          [NumCores];
  logic [63:0]       mode_test_ack_mcycle         [NumCores];
  int                mode_test_mcycle_restores;
  int                mode_test_core_mcycle_reads;
  int                mode_test_voted_minstret_reads;
  int                mode_test_voted_mcycle_reads;

  // Dual-mode R and interrupt latency toward the pair
  bit                mode_test_latency_prev;
  int unsigned       mode_test_read_voted         [$];
  int                mode_test_read_shown_count   [NumCores];
  bit                mode_test_read_shown         [NumCores];
  int                mode_test_read_take          [NumCores];
  int                mode_test_read_max           [NumCores];
  logic [NumIrq-1:0] mode_test_irq_prev;
  logic [NumIrq-1:0] mode_test_irq_value;
  int                mode_test_irq_time;
  bit                mode_test_irq_open           [NumCores];
  int                mode_test_irq_max            [NumCores];

  // ==========================================================================
  // Setup, called at the end of the dual-mode setup
  // ==========================================================================

  function automatic void mode_test_split(string test);
    string part;
    mode_test_words.delete();
    part = "";
    for (int i = 0; i < test.len(); i++) begin
      if (test[i] == "_") begin
        mode_test_words.push_back(part);
        part = "";
      end else part = {part, string'(test[i])};
    end
    mode_test_words.push_back(part);
  endfunction

  function automatic void mode_power_setup();
    mode_test_on = 0;
    mode_test_last_release = -1000;
    mode_test_status_prev = '0;
    mode_test_status_prev_cycle = -1;
    mode_test_poll_count = 0;
    mode_test_rejoin_start = -1;
    mode_test_rejoin_cycles.delete();
    mode_test_minstret_on = 0;
    mode_test_minstret_armed = 0;
    mode_test_minstret_reads = 0;
    mode_test_minstret_restores = 0;
    mode_test_counters_on = 0;
    mode_test_counters_from = -1;
    mode_test_voted_position = 0;
    mode_test_mcycle_restores = 0;
    mode_test_core_mcycle_reads = 0;
    mode_test_voted_minstret_reads = 0;
    mode_test_voted_mcycle_reads = 0;
    for (int c = 0; c < int'(NumCores); c++) begin
      mode_test_counter_rst_prev[c] = 0;
      mode_test_ack_taken[c] = 0;
      mode_test_ack_mcycle[c] = '0;
      mode_test_read_max[c] = -1000;
      mode_test_irq_max[c] = -1000;
      mode_test_out_cycles[c] = 0;
      mode_test_rst_prev[c] = 0;
      mode_test_qreqn_prev[c] = 1;
      mode_test_withdrawn[c] = 0;
      mode_test_entry_after[c] = -1;
      mode_test_entry_seen[c] = -1;
      mode_test_entry_until[c] = -1;
    end
    mode_test_latency_prev = 0;
    mode_test_split(dual_test);
    if (drain_setup()) return;
    if (mode_test_words.size() < 2) return;

    // Permanent fault with the quiescence request denied
    if (mode_test_words[0] == "mode" && mode_test_words[1] == "perm" && mode_test_words.size() == 4) begin
      int core;
      mode_test_on = 1;
      add_result("ports");
      core = mode_test_words[3].substr(1, 1).atoi();
      prologue(RegBucketThreshold, 32'h10);
      static_fault(core, FLT_FLIP_WB, find_op(prog.ops.size() / 6, 0), int'($urandom % Xlen), 0);
      dual_latency_check = 1;
      return;
    end

    if (mode_test_words[0] != "mode") return;
    if (!(dual_test inside {"mode_round_trip", "mode_deny_write", "mode_deny_qactive",
                            "mode_deny_continue", "mode_rollback_exit", "mode_rollback_continue",
                            "mode_rollback_qactive", "mode_write_entry", "mode_write_copy",
                            "mode_reset_tmr", "mode_reset_safe", "mode_reset_copy",
                            "mode_reset_denied", "mode_rejoin_minstret", "mode_qch_late_deny",
                            "mode_qch_late_accept", "mode_qch_withdraw", "mode_safe_status",
                            "mode_qch_deny_copy", "mode_qch_exit_deny", "mode_rejoin_counters",
                            "mode_qch_entry_change", "mode_qch_rejoin_change"}))
      return;
    mode_test_on = 1;
    add_result("ports");

    // minstret reads all through the run, none of mcycle
    if (dual_test == "mode_rejoin_minstret") begin
      mode_test_minstret_on = 1;
      add_result("minstret");
      prog = mode_test_counter_program(4000, 0);
    end

    // minstret and mcycle reads mixed
    if (dual_test == "mode_rejoin_counters") begin
      mode_test_minstret_on = 1;
      mode_test_counters_on = 1;
      add_result("minstret");
      add_result("rejoin_counters");
      prog = mode_test_counter_program(4000, 1);
    end

    // Longer program for the tests with several rounds. Each length leaves
    // about a third of the records after the last round, and +ops sets
    // another one.
    if (dual_test inside {"mode_round_trip", "mode_deny_write", "mode_deny_qactive",
                          "mode_deny_continue"}) begin
      int ops;
      case (dual_test)
        "mode_round_trip":   ops = 3600;
        "mode_deny_write":   ops = 4800;
        "mode_deny_qactive": ops = 3400;
        default:             ops = 3200;
      endcase
      void'($value$plusargs("ops=%d", ops));
      prog = make_random(ops, "fills", 0);
    end
    if (mode_test_words[1] == "reset") dual_reset_test = 1;
    if (dual_test == "mode_safe_status") add_result("safe_status");
    if (dual_test inside {"mode_reset_safe", "mode_safe_status"}) begin
      prologue(RegPairThreshold, 32'h10);
      dm.pair_threshold = 16;
      dual_safe_expected = 1;
    end
  endfunction

  function automatic tb_program mode_test_counter_program(int length, bit with_mcycle);
    tb_seq_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    while (gen.prog.ops.size() < length) begin
      gen.random_body(gen.prog.ops.size() + gen.rand_range(20, 60), 1);
      gen.counter_read(with_mcycle ? ($urandom % 2) : 0);
    end
    gen.end_op();
    gen.prog.name = "minstret";
    return gen.prog;
  endfunction

  // ==========================================================================
  // minstret of the rejoined core
  // ==========================================================================

  // The rejoin restores core 2 with the count of the voted stream at the
  // restore point, the same as the pair cores
  function automatic void mode_test_minstret_written(int core, int position, logic [63:0] value);
    if (!mode_test_minstret_on || core != 2 || mode_test_rejoin_start < 0) return;
    mode_test_minstret_restores++;
    $display("INFO cycle=%0d core 2 minstret written %0d at record %0d", cycle, value & cfg.xmask(),
             position);
  endfunction

  // Every minstret read that the rejoined core retires returns the count
  // of the program up to that read
  function automatic void mode_test_ret_seen(int core, int lane, int position);
    int op;
    logic [63:0] expected;
    logic [63:0] seen;
    if (!mode_test_minstret_on || !mode_test_minstret_armed || core != 2) return;
    if (position < 0 || position >= model.exp_ret_op.size()) return;
    if ((64'(core_ret_pc[core][lane]) & cfg.xmask()) != (model.exp_ret[position].pc & cfg.xmask())) begin
      sub_fail("minstret", $sformatf("core 2 record %0d after the rejoin", position), $sformatf(
               "PC %h", model.exp_ret[position].pc & cfg.xmask()), $sformatf(
               "%h", core_ret_pc[core][lane]));
      return;
    end
    op = model.exp_ret_op[position];
    if (prog.ops[op].counter == CsrMcycle && mode_test_counters_on) begin
      mode_test_core_mcycle_check(lane, position, op);
      return;
    end
    if (prog.ops[op].counter != CsrMinstret) return;
    expected = prog.ops[op].rec.rd_value & cfg.xmask();
    seen = 64'(core_ret_rd_value[core][lane]) & cfg.xmask();
    mode_test_minstret_reads++;
    if (seen != expected)
      sub_fail("minstret", $sformatf("core 2 minstret read at record %0d after the rejoin", position),
               $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  // ==========================================================================
  // mcycle and minstret across a rejoin
  // ==========================================================================

  // mcycle read by core 2 after the rejoin: the count of the core model
  // that retired the read first, which runs on from the count checked at
  // its restore
  function automatic void mode_test_core_mcycle_check(int lane, int position, int op);
    logic [63:0] seen;
    seen = 64'(core_ret_rd_value[2][lane]) & cfg.xmask();
    mode_test_core_mcycle_reads++;
    if (!trace_map.counter_value.exists(op))
      sub_fail("rejoin_counters", $sformatf("core 2 mcycle read at record %0d after the rejoin", position),
               "a value from a pair core", "none retired yet");
    else if (seen != (trace_map.counter_value[op] & cfg.xmask()))
      sub_fail("rejoin_counters", $sformatf("core 2 mcycle read at record %0d after the rejoin", position),
               $sformatf("%0d", trace_map.counter_value[op] & cfg.xmask()), $sformatf("%0d", seen));
  endfunction

  // Last mcycle write to a core since its reset
  function automatic bit mode_test_mcycle_written(int core, output logic [63:0] value);
    bit found;
    found = 0;
    foreach (obs_sw[core][i])
      if (obs_sw[core][i].target == 2'd2 && obs_sw[core][i].index == CsrMcycle) begin
        value = obs_sw[core][i].value & cfg.xmask();
        found = 1;
      end
    return found;
  endfunction

  // The rejoin resets the halted pair and writes all three cores with the
  // count that the leading core held at its halt acknowledge (the model's
  // own count, not the value written to it). Voted counter reads after the
  // rejoin are checked against the program (minstret) and the first core
  // model that retired them (mcycle).
  always @(posedge clk) begin
    if (running && rst_n && dual_on && mode_test_counters_on && !obs_frozen) begin
      int lanes;
      for (int c = 0; c < int'(NumCores); c++) begin
        if (mode_test_rejoin_start >= 0 && mode_test_counter_rst_prev[c] && !core_rst_n[c] &&
            c != 2 && !mode_test_ack_taken[c]) begin
          mode_test_ack_taken[c] = 1;
          mode_test_ack_mcycle[c] = cores[c].halt_mcycle & cfg.xmask();
        end
        if (mode_test_rejoin_start >= 0 && !mode_test_counter_rst_prev[c] && core_rst_n[c] &&
            mode_test_ack_taken[0]) begin
          logic [63:0] written;
          mode_test_mcycle_restores++;
          if (mode_test_ack_taken[1] && mode_test_ack_mcycle[1] != mode_test_ack_mcycle[0])
            sub_fail("rejoin_counters", "mcycle of the pair cores at the rejoin halt", $sformatf(
                     "equal, core 0 %0d", mode_test_ack_mcycle[0]), $sformatf(
                     "core 1 %0d", mode_test_ack_mcycle[1]));
          if (!mode_test_mcycle_written(c, written))
            sub_fail("rejoin_counters", $sformatf("core %0d mcycle at the rejoin", c), "written", "not written");
          else if (written != mode_test_ack_mcycle[0])
            sub_fail("rejoin_counters", $sformatf("core %0d mcycle written at the rejoin", c), $sformatf(
                     "%0d, the count of core 0 at its halt acknowledge", mode_test_ack_mcycle[0]),
                     $sformatf("%0d", written));
          $display("INFO cycle=%0d core %0d released by the rejoin, mcycle written %0d", cycle, c,
                   written);
        end
        mode_test_counter_rst_prev[c] = core_rst_n[c];
      end

      lanes = 0;
      for (int l = 0; l < int'(Lanes); l++) begin
        if (!mon_valid[l]) continue;
        if (mode_test_counters_from >= 0 && mode_test_voted_position + lanes >= mode_test_counters_from &&
            mode_test_voted_position + lanes < model.exp_ret_op.size()) begin
          int          op;
          logic [63:0] expected;
          logic [63:0] seen;
          op = model.exp_ret_op[mode_test_voted_position + lanes];
          seen = 64'(mon_rd_value[l]) & cfg.xmask();
          if (prog.ops[op].counter == CsrMinstret) begin
            mode_test_voted_minstret_reads++;
            expected = prog.ops[op].rec.rd_value & cfg.xmask();
            if (seen != expected)
              sub_fail("rejoin_counters", $sformatf("voted minstret at record %0d after the rejoin",
                       mode_test_voted_position + lanes), $sformatf("%0d", expected), $sformatf("%0d", seen));
          end else if (prog.ops[op].counter == CsrMcycle) begin
            mode_test_voted_mcycle_reads++;
            expected = trace_map.counter_value.exists(op) ? trace_map.counter_value[op] & cfg.xmask() : '1;
            if (seen != expected)
              sub_fail("rejoin_counters", $sformatf("voted mcycle at record %0d after the rejoin",
                       mode_test_voted_position + lanes), $sformatf("%0d", expected), $sformatf("%0d", seen));
          end
        end
        lanes++;
      end
      mode_test_voted_position += lanes;
    end
  end

  function automatic void mode_test_counters_end();
    if (!mode_test_counters_on) return;
    $display("MEASURE rejoin_counter_reads build=%s S=%0d voted_minstret=%0d voted_mcycle=%0d core2_mcycle=%0d",
             cfg.build_name, dual_s, mode_test_voted_minstret_reads, mode_test_voted_mcycle_reads,
             mode_test_core_mcycle_reads);
    if (mode_test_mcycle_restores != 3)
      sub_fail("rejoin_counters", "cores released by the rejoin with their mcycle checked", "3", $sformatf(
               "%0d", mode_test_mcycle_restores));
    if (mode_test_voted_minstret_reads < 5 || mode_test_voted_mcycle_reads < 5 ||
        mode_test_core_mcycle_reads < 5)
      sub_fail("rejoin_counters", "counter reads after the rejoin", "at least 5 voted minstret, 5 voted mcycle and 5 mcycle of core 2",
               $sformatf("%0d, %0d and %0d", mode_test_voted_minstret_reads, mode_test_voted_mcycle_reads,
               mode_test_core_mcycle_reads));
  endfunction

  // ==========================================================================
  // Port-level checks: Q-Channel run state, vote mask and STATUS
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(NumCores); c++) begin
        mode_test_rst_prev[c] <= 1'b0;
        mode_test_qreqn_prev[c] <= 1'b1;
      end
    end else if (running && dual_on && mode_test_on && !obs_frozen) begin
      mode_test_mode_history[1] <= mode_test_mode_history[0];
      mode_test_mode_history[0] <= mode;
      for (int c = 0; c < int'(NumCores); c++) begin
        bit run;
        run = core_qreqn[c] && core_qacceptn[c] && !core_qdeny[c];
        mode_test_out_cycles[c] <= run ? 0 : mode_test_out_cycles[c] + 1;
        if (core_rst_n[c] && !mode_test_rst_prev[c]) mode_test_last_release <= cycle;
        if (core_resume[c]) mode_test_last_release <= cycle;

        // QREQn falls only in run, and rises only once stopped or denied. An
        // answer withdrawn while QREQn was low still counts as the answer.
        if (mode_test_qreqn_prev[c] && !core_qreqn[c] && !(core_qacceptn[c] && !core_qdeny[c]))
          sub_fail("ports", $sformatf("core %0d QREQn fall", c), "only with QACCEPTn high and QDENY low",
                   $sformatf("QACCEPTn %b QDENY %b", core_qacceptn[c], core_qdeny[c]));
        if (!mode_test_qreqn_prev[c] && core_qreqn[c] && core_qacceptn[c] && !core_qdeny[c] &&
            !mode_test_withdrawn[c])
          sub_fail("ports", $sformatf("core %0d QREQn rise", c), "only with QACCEPTn low or QDENY high",
                   "QACCEPTn high, QDENY low");
        mode_test_rst_prev[c] <= core_rst_n[c];
        mode_test_qreqn_prev[c] <= core_qreqn[c];
      end
      mode_test_entry_judge();
    end
  end

  // A core left in reset keeps its rank, so when the leading core is held
  // the release first shows at a lagging core, up to 2S cycles after the
  // mask changed. An entry seen with no release before it waits for a
  // release that, taken back to the leading timeline by its offset, falls
  // between the two STATUS reads.
  function automatic void mode_test_entry_judge();
    int released;
    released = -1000;
    for (int c = 0; c < int'(NumCores); c++)
      if ((core_rst_n[c] && !mode_test_rst_prev[c]) || core_resume[c])
        if (int'(cycle) - dm.offset(c) > released) released = int'(cycle) - dm.offset(c);
    for (int c = 0; c < int'(NumCores); c++) begin
      if (mode_test_entry_after[c] < 0) continue;
      if (released >= mode_test_entry_after[c] - 4 &&
          released <= mode_test_entry_seen[c]) begin
        $display("INFO cycle=%0d core %0d entered the vote mask at the release of cycle %0d", cycle,
                 c, released);
        mode_test_entry_after[c] = -1;
      end else if (int'(cycle) > mode_test_entry_until[c]) begin
        sub_fail("ports", $sformatf("core %0d entering the vote mask", c), $sformatf(
                 "at a release after cycle %0d", mode_test_entry_after[c]), $sformatf(
                 "last release at cycle %0d", mode_test_last_release));
        mode_test_entry_after[c] = -1;
      end
    end
  endfunction

  // STATUS read through APB and checked against the ports
  task automatic mode_test_poll();
    logic [31:0] rdata;
    logic [2:0]  mask;
    logic [2:0]  qrun;
    int          read_from;
    read_from = cycle;
    reg_read(RegStatus, rdata);
    mode_test_poll_count++;
    mask = rdata[4:2];
    qrun = rdata[7:5];
    if (rdata[1:0] != mode && rdata[1:0] != mode_test_mode_history[0] && rdata[1:0] != mode_test_mode_history[1])
      sub_fail("ports", "STATUS mode", $sformatf("mode_o %0d", mode), $sformatf("%0d", rdata[1:0]));
    if ((mask & ~qrun) != 0)
      sub_fail("ports", "STATUS vote mask", $sformatf("within the Q-Channel run bits %b", qrun),
               $sformatf("%b", mask));
    for (int c = 0; c < int'(NumCores); c++) begin
      if (mask[c] && mode_test_out_cycles[c] > 6)
        sub_fail("ports", $sformatf("core %0d in the vote mask", c), "Q-Channel in run at the ports",
                 $sformatf("out of run for %0d cycles", mode_test_out_cycles[c]));
      if (mask[c] && !mode_test_status_prev[2+c] && mode_test_status_prev_cycle >= 0 &&
          mode_test_last_release < mode_test_status_prev_cycle - 4) begin
        mode_test_entry_after[c] = mode_test_status_prev_cycle;
        mode_test_entry_seen[c] = cycle;
        mode_test_entry_until[c] = int'(cycle) + 2 * ModeTestMaxStagger + 1;
      end
    end

    // The safe state may freeze a sequence bit, so only TMR and dual are judged
    if (rdata[17] && rdata[1:0] == OPK_MODE_TMR)
      sub_fail("ports", "STATUS rejoin bit", "clear in TMR mode", "set");
    if (rdata[16] && rdata[1:0] == OPK_MODE_TMR)
      sub_fail("ports", "STATUS rollback bit", "clear in TMR mode", "set");
    if (rdata[15] && rdata[1:0] == OPK_MODE_DUAL)
      sub_fail("ports", "STATUS resynchronization bit", "clear in dual mode", "set");
    status_judge(rdata, read_from);
    mode_test_status_prev = rdata;
    mode_test_status_prev_cycle = cycle;
  endtask

  // ==========================================================================
  // Waits that poll STATUS
  // ==========================================================================

  // Polling stops at a failure, because the end checks then take the APB
  task automatic mode_test_wait_cycles(int count);
    int start;
    start = cycle;
    while (int'(cycle) - start < count && !dual_stop()) mode_test_poll();
  endtask

  task automatic mode_test_wait_records(int count, int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (int'(mon_count) < count) begin
      mode_test_poll();
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail("traffic", $sformatf("%0d records within %0d cycles", count, limit), $sformatf(
               "%0d", mon_count));
        ok = 0;
        return;
      end
    end
  endtask

  task automatic mode_test_wait_mode(opk_mode_e target, int limit, string what, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (mode != target) begin
      mode_test_poll();
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail(what, $sformatf("mode_o %0d within %0d cycles", target, limit), $sformatf(
               "%0d", mode));
        ok = 0;
        return;
      end
    end
  endtask

  task automatic mode_test_wait_qch(int core, opk_qch_state_e target, int limit, string what,
                                    output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (qch_state(core) != target) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail(what, $sformatf("core %0d Q-Channel %s within %0d cycles", core, target.name(),
               limit), qch_state(core).name());
        ok = 0;
        return;
      end
    end
  endtask

  task automatic mode_test_enter(output bit ok);
    mark_event();
    dm.enter_dual(2);
    mode_write(1);
    mode_test_wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
  endtask

  task automatic mode_test_rejoin_register(int limit, output bit ok);
    mark_event();
    dm.rejoin();
    mode_test_rejoin_start = cycle;
    mode_write(0);
    mode_test_wait_mode(OPK_MODE_TMR, limit, "rejoin", ok);
    if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
  endtask

  task automatic mode_test_rejoin_qactive(int limit, output bit ok);
    mark_event();
    dm.rejoin();
    mode_test_rejoin_start = cycle;
    qch[2].qactive_level = 1;
    mode_test_wait_mode(OPK_MODE_TMR, limit, "rejoin on QACTIVE", ok);
    if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
  endtask

  // Answer of core 2's controller held until commanded
  task automatic mode_test_hold_answer(bit deny, int unsigned exit_cycles);
    set_policy(2, deny ? PolicyDeny : PolicyAccept, 0, exit_cycles);
    qch[2].hold_answer = 1;
  endtask

  task automatic mode_test_answer_now();
    qch[2].cmd_answer = 1;
  endtask

  // Rejoin halt-and-copy phase reached: core 2 back in run and the pair reset
  task automatic mode_test_wait_copy(int limit, output bit ok);
    int start;
    start = cycle;
    ok = 0;
    while (int'(cycle) - start < limit && mode == OPK_MODE_DUAL) begin
      @(posedge clk);
      if (qch_state(2) == OPK_Q_RUN && !core_rst_n[dm.lead()] && !mismatch_pending) begin
        ok = 1;
        break;
      end
    end
    if (!ok) fail("setup", "a rejoin copy phase with the pair in reset", "none");
  endtask

  // ==========================================================================
  // Deny during a rejoin, one round per arrival point
  // ==========================================================================

  // The deny reaches the controller's outputs offset cycles after the
  // rejoin trigger starts (negative: before it). The MODE write takes
  // effect two or three cycles after it starts, so the offsets cover the
  // cycles around the block taking the request.
  task automatic mode_test_deny_round(int offset, int unsigned exit_cycles, bit by_qactive, output bit ok);

    // The deny of the last round is history, the clock-gate check is per entry
    dm.deny[2] = 1'b0;
    mode_test_hold_answer(1, exit_cycles);
    mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
    if (ok) mode_test_enter(ok);
    if (ok) wait_request(2, 2000, ok);
    if (!ok) return;
    mode_test_wait_cycles(20);
    @(posedge clk);
    #1;
    if (offset < 0) begin
      mode_test_answer_now();
      repeat (-offset) @(posedge clk);
      #1;
    end else begin
      fork
        begin
          repeat (offset) @(posedge clk);
          #1;
          mode_test_answer_now();
        end
      join_none
    end
    $display("INFO cycle=%0d deny round offset %0d exit delay %0d", cycle, offset, exit_cycles);
    mark_event();
    dm.rejoin();
    mode_test_rejoin_start = cycle;
    if (by_qactive) qch[2].qactive_level = 1;
    else reg_write(RegMode, 0);
    hit($sformatf("mode.deny_offset.%0d", offset));
    mode_test_wait_mode(OPK_MODE_TMR, 8000 + int'(exit_cycles), "rejoin after a deny", ok);
    if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
    if (qch[2].accepts != 0)
      fail("core 2 power after a deny", "never powered off", $sformatf("%0d accepts",
           qch[2].accepts));
    if (qch[2].denies == 0) fail("core 2 deny", "given by the controller", "none");
    qch[2].hold_answer = 0;
    if (ok) mode_test_wait_cycles(20);
    if (ok) check_status($sformatf("after the rejoin of deny offset %0d", offset));
  endtask

  // ==========================================================================
  // Test bodies
  // ==========================================================================

  task automatic mode_power_sequence(output bit known);
    bit ok;
    int start;
    known = mode_test_on || drain_on;
    ok = 1;
    if (drain_on) begin
      drain_sequence(ok);
      return;
    end
    if (!mode_test_on) return;

    if (mode_test_words[1] == "perm") begin
      int core;
      core = mode_test_words[3].substr(1, 1).atoi();
      set_policy(core, PolicyDeny, 30, 10);
      dm.need(OPK_FAULT_VALUE, core);
      dm.permanent_fault(core);
      dm.enter_dual(core);
      mode_test_wait_mode(OPK_MODE_DUAL, 40000, "dual-mode entry on the permanent fault", ok);
      if (ok) wait_dropped_settled(4000, ok);
      if (ok && qch_state(core) != OPK_Q_DENIED)
        fail($sformatf("core %0d Q-Channel after the entry", core), "denied", qch_state(core).name());
      if (ok) check_status("after a denied entry on a permanent fault");
      if (ok) check_dropped_held("after a denied entry on a permanent fault");
      if (ok) mode_test_wait_records(int'(mon_count) + 600, 60000, ok);
      if (ok) begin
        mode_write(0);
        mode_test_wait_cycles(3000);
        if (mode != OPK_MODE_DUAL)
          fail($sformatf("MODE write of TMR with core %0d permanent and denied", core),
               "dual mode kept", $sformatf("mode_o %0d", mode));
        check_status("after a MODE write with a permanent core");
      end
      return;
    end

    case (dual_test)
      // Entry and exit by register, entry again, rejoin on QACTIVE
      "mode_round_trip": begin
        set_policy(2, PolicyAccept, 50, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) wait_dropped_settled(6000, ok);
        if (ok) check_status("after the first entry");
        if (ok) mode_test_wait_records(int'(mon_count) + 600, 40000, ok);
        if (ok) mode_test_rejoin_register(6000, ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 400, 40000, ok);
        if (ok) begin
          reg_write(RegControl, 32'h1);
          mode_test_enter(ok);
        end
        if (ok) wait_dropped_settled(6000, ok);
        if (ok) check_status("after the second entry");
        if (ok) mode_test_wait_records(int'(mon_count) + 400, 40000, ok);
        if (ok) mode_test_rejoin_qactive(6000, ok);
        if (ok) mode_test_wait_cycles(20);
        if (ok) check_status("after the rejoin on QACTIVE");
        if (ok) mode_test_wait_records(int'(mon_count) + 400, 40000, ok);
      end

      // Deny reaching the controller's outputs around a rejoin by register
      "mode_deny_write": begin
        int offsets[$];
        int unsigned exits[$];
        offsets = '{-20, -2, -1, 0, 1, 2, 3, 4, 6, 200};
        exits = '{0, 1, 3, 10, 200, 0, 1, 3, 10, 200};
        foreach (offsets[i]) begin
          if (!ok) break;
          mode_test_deny_round(offsets[i], exits[i], 0, ok);
        end
      end

      // As above, the rejoin started by QACTIVE
      "mode_deny_qactive": begin
        int offsets[$];
        int unsigned exits[$];
        offsets = '{-20, -1, 0, 1, 2, 4, 200};
        exits = '{3, 0, 1, 10, 0, 200, 3};
        reg_write(RegControl, 32'h1);
        foreach (offsets[i]) begin
          if (!ok) break;
          mode_test_deny_round(offsets[i], exits[i], 1, ok);
        end
      end

      // QDENY falling at several delays after QREQn rises, the deny given
      // well before the rejoin
      "mode_deny_continue": begin
        int unsigned exits[$];
        exits = '{0, 1, 2, 5, 600};
        foreach (exits[i]) begin
          if (!ok) break;
          mode_test_deny_round(-200, exits[i], 0, ok);
        end
      end

      // Mismatch while the slow controller powers core 2 up, QREQn high and
      // QACCEPTn still low; the rollback must not wait for the controller
      "mode_rollback_exit", "mode_rollback_qactive": begin
        bit qactive;
        qactive = dual_test == "mode_rollback_qactive";
        set_policy(2, PolicyAccept, 40, 2500);
        if (qactive) reg_write(RegControl, 32'h1);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) mode_test_wait_qch(2, OPK_Q_STOPPED, 4000, "core 2 powered off", ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) begin
          mark_event();
          dm.rejoin();
          mode_test_rejoin_start = cycle;
          if (qactive) qch[2].qactive_level = 1;
          else mode_write(0);
          mode_test_wait_qch(2, OPK_Q_EXIT, 2000, "power-up request", ok);
        end
        if (ok) begin
          mode_test_wait_cycles(100);
          inject_mismatch(qactive ? 1 : 0, "ret0", 2, ok);
        end
        if (ok) wait_rollback(3000, ok);
        if (ok && qch_state(2) != OPK_Q_EXIT)
          fail("rollback during the power-up", "restart before the controller answers", $sformatf(
               "core 2 Q-Channel %s", qch_state(2).name()));
        if (ok && mode != OPK_MODE_DUAL)
          fail("rollback during the power-up", "still dual mode at the restart", $sformatf(
               "mode_o %0d", mode));
        if (ok) mode_test_wait_mode(OPK_MODE_TMR, 8000, "rejoin after the rollback", ok);
        if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
        if (ok) mode_test_wait_cycles(20);
        if (ok) check_status("after the rejoin that followed a rollback");
      end

      // Mismatch while QDENY is held high after QREQn rose
      "mode_rollback_continue": begin
        set_policy(2, PolicyDeny, 40, 2500);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) mode_test_wait_qch(2, OPK_Q_DENIED, 4000, "core 2 denied", ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) begin
          mark_event();
          dm.rejoin();
          mode_test_rejoin_start = cycle;
          mode_write(0);
          mode_test_wait_qch(2, OPK_Q_CONTINUE, 2000, "QREQn raised on the denied channel", ok);
        end
        if (ok) begin
          mode_test_wait_cycles(100);
          inject_mismatch(1, "ret0", 2, ok);
        end
        if (ok) wait_rollback(3000, ok);
        if (ok && qch_state(2) != OPK_Q_CONTINUE)
          fail("rollback while QDENY is high", "restart before QDENY falls", $sformatf(
               "core 2 Q-Channel %s", qch_state(2).name()));
        if (ok) mode_test_wait_mode(OPK_MODE_TMR, 8000, "rejoin after the rollback", ok);
        if (ok) mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
        if (ok) mode_test_wait_cycles(20);
        if (ok) check_status("after the rejoin that followed a rollback");
      end

      // MODE write of TMR while the entry sequence runs: the entry
      // completes, then the rejoin follows
      "mode_write_entry": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(300, 20000, ok);
        if (ok) begin
          mark_event();
          dm.enter_dual(2);
          mode_write(1);
          wait_halt_any(3000, ok);
        end
        if (ok) begin
          dm.rejoin();
          mode_write(0);
          if (mode != OPK_MODE_TMR)
            fail("MODE write during the entry", "entry still running when written", $sformatf(
                 "mode_o %0d", mode));
          mode_test_wait_mode(OPK_MODE_DUAL, 3000, "entry completed before the later request", ok);
        end
        if (ok) mode_test_wait_mode(OPK_MODE_TMR, 8000, "rejoin requested during the entry", ok);
        if (ok) mode_test_wait_cycles(20);
        if (ok) check_status("after the rejoin requested during the entry");
      end

      // MODE write of dual during the rejoin's copy phase: the rejoin
      // completes, then a new entry follows
      "mode_write_copy": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) begin
          mark_event();
          dm.rejoin();
          mode_write(0);
          mode_test_wait_copy(6000, ok);
        end
        if (ok) begin
          mode_write(1);
          mode_test_wait_mode(OPK_MODE_TMR, 4000, "rejoin completed before the later request", ok);
        end
        if (ok) begin
          dm.enter_dual(2);
          mode_test_wait_mode(OPK_MODE_DUAL, 6000, "entry requested during the copy phase", ok);
        end
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) check_status("after the entry requested during the copy phase");
      end

      // Rejoin, then the minstret reads of core 2, and with mcycle reads the
      // counters written at the rejoin and read on the monitor
      "mode_rejoin_minstret", "mode_rejoin_counters": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(300, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) wait_dropped_settled(4000, ok);
        if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 400, 40000, ok);
        if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
        if (ok && !dual_stop()) begin
          mode_test_minstret_armed = 1;
          mode_test_counters_from = int'(mon_count);
          mode_test_wait_records(int'(mon_count) + (mode_test_counters_on ? 1500 : 600), 60000, ok);
        end
        if (ok && !dual_stop()) mode_test_wait_cycles(20);
        if (ok && !dual_stop()) check_status("after the rejoin");
        if (ok && !dual_stop() && mode_test_minstret_restores != 1)
          sub_fail("minstret", "minstret writes to core 2 at the rejoin", "1", $sformatf(
                   "%0d", mode_test_minstret_restores));
        if (ok && !dual_stop() && mode_test_minstret_reads < 5)
          sub_fail("minstret", "minstret reads of core 2 after the rejoin", "at least 5", $sformatf(
                   "%0d", mode_test_minstret_reads));
        $display("INFO cycle=%0d core 2 minstret reads checked after the rejoin %0d", cycle,
                 mode_test_minstret_reads);
        if (ok && !dual_stop()) mode_test_counters_end();
      end

      // QDENY rises on the stopped channel of the dropped core: no deny bit,
      // no QCH_DENY, the core counts as powered off and powers up at the
      // rejoin
      "mode_qch_late_deny": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) mode_test_wait_qch(2, OPK_Q_STOPPED, 4000, "core 2 powered off", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(20);
          mark_event();
          qch[2].cmd_late_deny = 1;
          hit("mode.qch.late_deny");
          mode_test_wait_cycles(200);
          check_status("after QDENY rose on the stopped channel");
          check_dropped_held("after QDENY rose on the stopped channel");
          mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        end
        if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
        if (ok && !dual_stop() && qch[2].exits != 1)
          fail("core 2 power-up at the rejoin", "one exit handshake", $sformatf("%0d", qch[2].exits));
        if (ok && !dual_stop()) mode_test_wait_cycles(20);
        if (ok && !dual_stop()) check_status("after the rejoin that followed the late deny");
      end

      // QACCEPTn falls on the denied channel: the core stays denied with its
      // deny bit, one QCH_DENY, and rejoins without power-up
      "mode_qch_late_accept": begin
        set_policy(2, PolicyDeny, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) mode_test_wait_qch(2, OPK_Q_DENIED, 4000, "core 2 denied", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(20);
          mark_event();
          qch[2].cmd_late_accept = 1;
          hit("mode.qch.late_accept");
          mode_test_wait_cycles(200);
          check_status("after QACCEPTn fell on the denied channel");
          check_dropped_held("after QACCEPTn fell on the denied channel");
          mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        end
        if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
        if (ok && !dual_stop()) mode_test_wait_cycles(20);
        if (ok && !dual_stop()) check_status("after the rejoin that followed the late accept");
        mode_test_deny_codes(1);
      end

      // Accept withdrawn, then deny withdrawn, each followed by a rejoin
      // that raises QREQn with the channel showing no answer
      "mode_qch_withdraw": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) mode_test_wait_qch(2, OPK_Q_STOPPED, 4000, "core 2 powered off", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(20);
          mark_event();
          mode_test_withdrawn[2] = 1;
          qch[2].cmd_withdraw = 1;
          hit("mode.qch.withdraw_accept");
          mode_test_wait_cycles(200);
          check_status("after the accept was withdrawn");
          check_dropped_held("after the accept was withdrawn");
          mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        end
        if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
        mode_test_withdrawn[2] = 0;
        if (ok && !dual_stop()) mode_test_wait_cycles(20);
        if (ok && !dual_stop()) check_status("after the rejoin that followed the withdrawn accept");
        if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok && !dual_stop()) begin
          dm.deny[2] = 1'b0;
          set_policy(2, PolicyDeny, 40, 30);
          mode_test_enter(ok);
        end
        if (ok && !dual_stop()) mode_test_wait_qch(2, OPK_Q_DENIED, 4000, "core 2 denied", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(20);
          mark_event();
          mode_test_withdrawn[2] = 1;
          qch[2].cmd_withdraw = 1;
          hit("mode.qch.withdraw_deny");
          mode_test_wait_cycles(200);
          check_status("after the deny was withdrawn");
          check_dropped_held("after the deny was withdrawn");
          mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        end
        if (ok && !dual_stop()) mode_test_rejoin_register(6000, ok);
        mode_test_withdrawn[2] = 0;
        if (ok && !dual_stop()) mode_test_wait_cycles(20);
        if (ok && !dual_stop()) check_status("after the rejoin that followed the withdrawn deny");
        mode_test_deny_codes(1);
      end

      // QDENY rises on core 2 in the copy phase of its rejoin, after the
      // rejoin command was issued: the rejoin completes into TMR mode with
      // core 2 out of the vote mask, and core 2 is resynchronized once
      // QDENY falls, with no TRANSIENT code and no counter charge
      "mode_qch_deny_copy": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) wait_dropped_settled(4000, ok);
        if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok && !dual_stop()) begin
          mark_event();
          dm.rejoin();
          mode_test_rejoin_start = cycle;
          mode_write(0);
          mode_test_wait_copy(6000, ok);
        end
        if (ok && !dual_stop()) begin
          dm.need(OPK_FAULT_RESYNC_DONE, 2);
          qch[2].deny_raise_cycles = 300;
          qch[2].cmd_deny_raise = 1;
          hit("mode.qch.deny_copy");
          mode_test_wait_mode(OPK_MODE_TMR, 4000, "rejoin completed after the loss in the copy phase", ok);
        end
        if (ok && !dual_stop()) begin
          logic [31:0] rdata;
          mode_test_wait_cycles(30);
          reg_read(RegStatus, rdata);
          if (qch_state(2) == OPK_Q_CONTINUE && rdata[4:2] != 3'b011)
            fail("STATUS vote mask after the rejoin with core 2 out of run", "011", $sformatf(
                 "%b", rdata[4:2]));
          start = cycle;
          while (qch_state(2) != OPK_Q_RUN && int'(cycle) - start < 2000) mode_test_poll();
          mode_test_wait_cycles(3000);
          check_status("after the resynchronization of core 2");
        end
      end

      // Safe state from the pair bucket while the quiescence request of the
      // entry waits for its answer. STATUS in the safe state, a deny that
      // arrives there, and a MODE write of TMR that starts no rejoin.
      "mode_safe_status": begin
        set_policy(2, PolicyDeny, 40, 30);
        qch[2].hold_answer = 1;
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) wait_request(2, 2000, ok);
        if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok && !dual_stop()) inject_mismatch(0, "ret0", 2, ok);
        if (ok && !dual_stop()) begin
          start = cycle;
          while (!safe_seen && int'(cycle) - start < 4000) @(posedge clk);
          if (!safe_seen) begin
            fail("safe state", "requested by the pair bucket", "none");
            ok = 0;
          end
        end
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(20);
          mode_test_safe_status("in the safe state with the request of core 2 pending");
          mark_event();
          qch[2].cmd_answer = 1;
          hit("mode.safe.deny");
          mode_test_wait_cycles(100);
          if (qch[2].denies != 1)
            fail("core 2 deny in the safe state", "given by the controller", "none");
          mode_test_safe_status("after the deny in the safe state");
          if (!dual_stop()) mode_write(0);
          mode_test_wait_cycles(300);
          if (core_qreqn[2])
            fail("MODE write of TMR in the safe state", "no rejoin, QREQn of core 2 low", "high");
          mode_test_safe_status("after a MODE write of TMR in the safe state");
        end
        qch[2].hold_answer = 0;
        mode_test_deny_codes(1);
      end

      // Block resets, each with an access in the first cycle after it
      "mode_reset_tmr": begin
        mode_test_wait_records(800, 20000, ok);
        if (ok) block_reset("in TMR mode");
      end

      "mode_reset_copy": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) begin
          mark_event();
          dm.rejoin();
          mode_write(0);
          mode_test_wait_copy(6000, ok);
        end
        if (ok) begin
          repeat (5) @(posedge clk);
          block_reset("during a rejoin copy phase");
        end
      end

      "mode_reset_denied": begin
        set_policy(2, PolicyDeny, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) mode_test_wait_qch(2, OPK_Q_DENIED, 4000, "core 2 denied", ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) block_reset("in dual mode with the dropped core denied");
      end

      // Safe state from the pair bucket, then a reset of the block alone
      "mode_reset_safe": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok) mode_test_enter(ok);
        if (ok) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) inject_mismatch(0, "ret0", 2, ok);
        if (ok) begin
          start = cycle;
          while (!safe_seen && int'(cycle) - start < 4000) @(posedge clk);
          if (!safe_seen) begin
            fail("safe state", "requested by the pair bucket", "none");
            ok = 0;
          end
        end
        if (ok) begin
          mode_test_wait_cycles(200);
          mode_test_reset_from_safe();
        end
      end

      "mode_qch_exit_deny": mode_exit_deny_sequence(ok);

      "mode_qch_entry_change", "mode_qch_rejoin_change": begin
        bit change_known;
        change_sequence(change_known, ok);
      end

      default: fail("setup", "mode test sequence", dual_test);
    endcase
    $display("INFO cycle=%0d mode sequence done at record %0d of %0d", cycle, mon_count,
             model.exp_ret.size());
  endtask

  // QCH_DENY codes: one per deny given by the controller, whatever the
  // channel's inputs did after it
  function automatic void mode_test_deny_codes(int expected);
    int count;
    count = 0;
    foreach (codes[i]) if (codes[i].kind == OPK_FAULT_QCH_DENY) count++;
    if (count != expected)
      code_fail($sformatf("%0d QCH_DENY code%s", expected, (expected == 1) ? "" : "s"), $sformatf(
                "%0d", count));
  endfunction

  // STATUS in the safe state. The vote mask is the model's mask when the
  // safe state started less the cores out of run, and the sequence bits
  // read zero. The excluded field follows the classifier and is not judged.
  task automatic mode_test_safe_status(string when);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] care;
    logic [2:0]  run;
    if (dual_stop()) return;
    for (int c = 0; c < int'(NumCores); c++)
      run[c] = core_qreqn[c] && core_qacceptn[c] && !core_qdeny[c];
    expected = '0;
    expected[1:0] = OPK_MODE_SAFE;
    expected[4:2] = dm.mask & run;
    expected[7:5] = run;
    expected[13:11] = dm.permanent;
    expected[14] = 1'b1;
    expected[20:18] = dm.deny;
    care = 32'h003F_F8FF;
    reg_read(RegStatus, rdata);
    if ((rdata & care) != (expected & care))
      sub_fail("safe_status", $sformatf("STATUS %s", when), $sformatf("%h under mask %h",
               expected & care, care), $sformatf("%h", rdata));
  endtask

  // Reset of the block in the safe state. The run then starts over and
  // must end without a safe state.
  task automatic mode_test_reset_from_safe();
    logic [31:0] rdata;
    logic [31:0] care;
    $display("INFO cycle=%0d block reset in the safe state", cycle);
    hit("dual.reset.safe");
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    dual_safe_expected = 0;
    safe_seen = 0;
    start_run();
    regs.reset();
    dm.needs.delete();
    signaled_code_cycle = -1;
    rst_n = 1'b1;
    reg_read(RegStatus, rdata, 1);
    care = 32'h3 | (32'h7 << 11) | (32'h1F << 14);
    if ((rdata & care) != 0)
      fail("STATUS in the first cycle after a reset in the safe state", "TMR, no sequence, not safe",
           $sformatf("%h", rdata));
    if (safe_state) fail("safe_state_o after the reset", "low", "high");
  endtask

  // Read addresses at the cores and on the voted master, with +port_trace
  always @(posedge clk) begin
    if (running && rst_n && dual_on && mode_test_on && port_trace) begin
      for (int c = 0; c < int'(NumCores); c++)
        if (core_rst_n[c] && core_ar_valid[c] && core_ar_ready[c])
          $display("TRACE cycle=%0d core %0d AR id %0d addr %h", cycle, c, core_ar_id[c],
                   core_ar_addr[c]);
      if (m_ar_valid && m_ar_ready) begin
        $display("TRACE cycle=%0d voted AR id %0d addr %h", cycle, m_ar_id, m_ar_addr);
        for (int k = int'(ar_count); k < int'(ar_count) + 4 && k < model.exp_ar.size(); k++)
          $display("TRACE expected AR %0d id %0d addr %h", k, model.exp_ar[k].id,
                   model.exp_ar[k].addr);
      end
    end
  end

  // ==========================================================================
  // Dual-mode R and interrupt latency toward the pair
  // ==========================================================================

  // From the release into dual mode the n-th voted R beat is the n-th beat
  // shown to each pair core, because the entry halt completed every read.
  // A beat can be shown only after the core took the one before, so the
  // bound counts from the later of the voted handshake and that take.
  always @(posedge clk) begin
    if (running && rst_n && dual_on && dual_latency_check && !obs_frozen) begin
      if (lat_on && !mode_test_latency_prev) begin
        mode_test_read_voted.delete();
        for (int c = 0; c < int'(NumCores); c++) begin
          mode_test_read_shown_count[c] = 0;
          mode_test_read_shown[c] = 0;
          mode_test_read_take[c] = -1000;
          mode_test_irq_open[c] = 0;
        end
      end
      mode_test_latency_prev = lat_on;
      if (lat_on) begin
        if (m_r_valid && m_r_ready) mode_test_read_voted.push_back(cycle);
        if (irq != mode_test_irq_prev) begin
          mode_test_irq_value = irq;
          mode_test_irq_time = cycle;
          for (int c = 0; c < int'(NumCores); c++) mode_test_irq_open[c] = dm.mask[c];
        end
        for (int c = 0; c < int'(NumCores); c++) begin
          int offset;
          if (!dm.mask[c] || !core_rst_n[c]) continue;
          offset = dm.offset(c);
          if (core_r_valid[c] && !mode_test_read_shown[c]) begin
            int k;
            k = mode_test_read_shown_count[c];
            mode_test_read_shown[c] = 1;
            mode_test_read_shown_count[c]++;
            if (k < mode_test_read_voted.size()) begin
              int base;
              int latency;
              base = int'(mode_test_read_voted[k]);
              if (mode_test_read_take[c] + 1 - 2 - offset > base) base = mode_test_read_take[c] + 1 - 2 - offset;
              latency = int'(cycle) - base - offset;
              if (latency > mode_test_read_max[c]) mode_test_read_max[c] = latency;
            end
          end
          if (core_r_valid[c] && core_r_ready[c]) begin
            mode_test_read_shown[c] = 0;
            mode_test_read_take[c] = cycle;
          end
          if (mode_test_irq_open[c] && core_irq[c] == mode_test_irq_value) begin
            mode_test_irq_open[c] = 0;
            if (int'(cycle) - mode_test_irq_time - offset > mode_test_irq_max[c])
              mode_test_irq_max[c] = int'(cycle) - mode_test_irq_time - offset;
          end
        end
      end
      mode_test_irq_prev = irq;
    end
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  function automatic void mode_power_report();
    if (!dual_on) return;
    for (int c = 0; c < int'(NumCores); c++)
      if (mode_test_on && mode_test_entry_after[c] >= 0)
        sub_fail("ports", $sformatf("core %0d entering the vote mask", c), $sformatf(
                 "at a release after cycle %0d", mode_test_entry_after[c]),
                 "run ended before a release");
    if (mode_test_on)
      $display("MEASURE status_polls build=%s count=%0d", cfg.build_name, mode_test_poll_count);
    foreach (mode_test_rejoin_cycles[i])
      $display("MEASURE rejoin_cycles build=%s value=%0d S=%0d", cfg.build_name,
               mode_test_rejoin_cycles[i], dual_s);
    if (!dual_latency_check) return;
    for (int c = 0; c < int'(NumCores); c++) begin
      if (!dm.mask[c]) continue;
      $display("MEASURE dual_r_latency_core%0d build=%s max=%s target=2+d d=%0d", c,
               cfg.build_name, figure(mode_test_read_max[c] + dm.offset(c)), dm.offset(c));
      $display("MEASURE dual_irq_latency_core%0d build=%s max=%s target=2+d d=%0d", c,
               cfg.build_name, figure(mode_test_irq_max[c] + dm.offset(c)), dm.offset(c));
      if (mode_test_read_max[c] < -100) fail($sformatf("dual-mode R latency core %0d", c), "measured",
                                   "no sample");
      else if (mode_test_read_max[c] > 2)
        fail($sformatf("dual-mode R latency core %0d", c), $sformatf("<= %0d", 2 + dm.offset(c)),
             $sformatf("%0d", mode_test_read_max[c] + dm.offset(c)));
      if (mode_test_irq_max[c] > 2)
        fail($sformatf("dual-mode interrupt latency core %0d", c), $sformatf("<= %0d", 2 +
             dm.offset(c)), $sformatf("%0d", mode_test_irq_max[c] + dm.offset(c)));
    end
  endfunction
