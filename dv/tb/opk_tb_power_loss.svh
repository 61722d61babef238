// ============================================================================
// opk_tb_power_loss.svh  Run state lost without a request
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  bit              power_on;
  string           power_kind;
  int              power_core;
  int              power_other;
  int unsigned     power_length;
  int              power_phase;
  int              power_lost_at;
  int              power_silent_at;
  int              power_back_at;
  int              power_reset_at;
  int              power_release_at;
  int              power_fired_at;
  bit              power_seen_out;
  bit              power_flip_watch;
  int unsigned     power_flip_base;
  bit              power_rst_prev     [NumCores];

  // The lost core's outputs stop this many cycles after QACCEPTn falls,
  // because the block can see the loss only through its synchronizer. A
  // copy missing before then would be charged LATE, which the block cannot
  // avoid.
  localparam int   PowerSilentDelay = 8;

  // Commands already in a delay line when the loss is seen
  localparam int   PowerCommandGrace = 10;

  localparam int   PowerResyncBound = 3000;

  localparam int   PhaseBefore   = 0;
  localparam int   PhaseLost     = 1;
  localparam int   PhaseBack     = 2;
  localparam int   PhaseReset    = 3;
  localparam int   PhaseReleased = 4;

  // ==========================================================================
  // Setup
  // ==========================================================================

  // power_loss_[KIND_]cN[_sS]: KIND is empty (QACCEPTn falls), deny (QDENY
  // rises), long (a loss past the resynchronization watchdog), dual or
  // dual_deny (a pair core in dual mode), second (a fault on another core
  // while core N is out), in_resync (core N lost while another core is
  // resynchronized), reset or reset_copy (a block reset in the
  // resynchronization after the loss) or open (losses timed at bus slots)
  function automatic bit power_loss_setup(string test, string words[$]);
    string name;
    int    last;
    int    length;
    power_on = 0;
    if (words.size() < 3 || words[0] != "power" || words[1] != "loss") return 0;
    name = test;
    last = words.size() - 1;
    if (words[last].len() == 2 && words[last][0] == "s") begin
      name = test.substr(0, test.len() - 4);
      last--;
    end
    if (last < 2 || words[last].len() != 2 || words[last][0] != "c") return 0;
    power_kind = "";
    for (int i = 2; i < last; i++) power_kind = (power_kind == "") ? words[i] : {power_kind, "_", words[i]};
    if (power_kind == "") power_kind = "loss";
    if (!(power_kind inside {"loss", "deny", "long", "dual", "dual_deny", "second", "in_resync",
                             "reset", "reset_copy", "open"}))
      return 0;
    power_core = words[last].substr(1, 1).atoi();
    if (power_core > 2) return 0;
    if (power_kind inside {"dual", "dual_deny"} && power_core == 2) return 0;
    power_on = 1;

    dual_defaults();
    dual_s = stagger_of(words);
    dual_test = name;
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

    length = (power_kind == "long") ? 9000 : (power_kind == "open") ? 6000 : 3000;
    prog = make_random(length, "fills", 0);
    power_length = (power_kind == "long") ? 4000 : 400;
    if (power_kind == "second") power_length = 1500;
    power_other = (power_kind == "second") ? (power_core + 1) % 3 :
                  (power_kind == "in_resync") ? (power_core + 2) % 3 : -1;

    dual_safe_expected = power_kind inside {"dual", "dual_deny", "second", "in_resync"};

    if (power_kind == "open") begin
      bursty = 1;
      open_setup();
    end

    mode_power_setup();
    mode_test_on = 1;
    add_result("ports");
    dual_counters = 1;
    add_result("counters");
    add_result("status");
    power_start_run();
    return 1;
  endfunction

  function automatic void power_start_run();
    power_phase = PhaseBefore;
    power_lost_at = -1;
    power_silent_at = -1;
    power_back_at = -1;
    power_reset_at = -1;
    power_release_at = -1;
    power_fired_at = -1;
    power_seen_out = 0;
    power_flip_watch = 0;
    for (int c = 0; c < int'(NumCores); c++) power_rst_prev[c] = 0;
  endfunction

  // ==========================================================================
  // Power controller commands
  // ==========================================================================

  function automatic void power_command(int core, bit deny, int unsigned cycles);
    case (core)
      0: begin
        qch[0].accept_drop_cycles = cycles;
        qch[0].deny_raise_cycles = cycles;
        if (deny) qch[0].cmd_deny_raise = 1;
        else qch[0].cmd_accept_drop = 1;
      end
      1: begin
        qch[1].accept_drop_cycles = cycles;
        qch[1].deny_raise_cycles = cycles;
        if (deny) qch[1].cmd_deny_raise = 1;
        else qch[1].cmd_accept_drop = 1;
      end
      default: begin
        qch[2].accept_drop_cycles = cycles;
        qch[2].deny_raise_cycles = cycles;
        if (deny) qch[2].cmd_deny_raise = 1;
        else qch[2].cmd_accept_drop = 1;
      end
    endcase
  endfunction

  function automatic bit power_run(int core);
    return core_qreqn[core] && core_qacceptn[core] && !core_qdeny[core];
  endfunction

  // Flip of a write-back value on a core, at the first plain record from an op
  function automatic tb_fault_t power_flip(int core, int from);
    tb_fault_t fault;
    int at;
    at = find_op(from, 6);
    while (at >= 0 && !prog.ops[at].rec.rd_valid) at = find_op(at + 1, 6);
    fault.core = core;
    fault.kind = FLT_FLIP_WB;
    fault.at_op = at;
    fault.bit_index = int'($urandom % Xlen);
    fault.reg_index = 0;
    fault.delay = 20;
    if (at < 0) fail("setup", $sformatf("a record for a flip on core %0d", core), "none");
    else cores[core].faults.push_back(fault);
    return fault;
  endfunction

  // The domain leaves its run state. A powered-off core falls silent. A
  // core whose QDENY rose keeps its power and runs on with a corrupted
  // record, which would be charged if the block let it vote.
  task automatic power_drop(int core, bit deny, int unsigned cycles);
    string how;
    how = deny ? "QDENY rises" : "QACCEPTn falls";
    @(posedge clk);
    #1;
    power_command(core, deny, cycles);
    cores[core].left_behind = 1;
    if (deny) void'(power_flip(core, cores[core].op_index + 30));
    dm.run_lost(core);
    power_lost_at = cycle + 1;
    power_silent_at = deny ? -1 : int'(cycle) + 1 + PowerSilentDelay;
    power_phase = PhaseLost;
    hit($sformatf("power.%s.c%0d", deny ? string'("deny") : string'("accept"), core));
    $display("INFO cycle=%0d run state of core %0d lost (%s) for %0d cycles", cycle, core, how,
             cycles);
  endtask

  // ==========================================================================
  // Port observer
  // ==========================================================================

  function automatic void power_observe();
    int core;
    core = power_core;
    if (power_silent_at >= 0 && int'(cycle) >= power_silent_at) begin
      cores[core].hung = 1;
      power_silent_at = -1;
    end

    // Two voting copies that disagree have no majority, and their slot is
    // never forwarded, so from the flip on the monitor may pass over it
    if (power_flip_watch && cores[power_other].fault_done.size() > power_flip_base) begin
      power_flip_watch = 0;
      mismatch_pending = 1;
      mismatch_core = power_other;
      mismatch_fire = cycle;
      mismatch_cycle = -1;
      mismatch_record = -1;
    end

    for (int c = 0; c < int'(NumCores); c++) begin
      // Only the run state lets a core take a sequence command
      if (run_out_cycles[c] > PowerCommandGrace &&
          (core_halt[c] || core_resume[c] || core_sw_valid[c] || core_inv[c]))
        fail($sformatf("core %0d commands", c), "none outside the run state", "command sent");

      // No core leaves reset in the safe state
      if (dm.safe && safe_seen && int'(cycle) > int'(safe_cycle) + 4 && core_rst_n[c] &&
          !power_rst_prev[c])
        fail($sformatf("core %0d release", c), "none in the safe state", "released");
    end

    // The lost core never resumes with the state it kept
    if (power_phase >= PhaseLost && core_resume[core])
      fail($sformatf("core %0d resume after the loss", core), "reset and restore", "resume");

    case (power_phase)
      PhaseLost: begin
        // No resynchronization before the domain runs again
        if (!dm.safe)
          for (int c = 0; c < int'(NumCores); c++)
            if (c != core && power_rst_prev[c] && !core_rst_n[c])
              fail($sformatf("core %0d reset during the loss of core %0d", c, core),
                   "none before the domain runs again", "reset");
        if (!power_run(core)) power_seen_out = 1;
        else if (power_seen_out) begin
          power_phase = PhaseBack;
          power_back_at = cycle;
          dm.run_back(core);
          $display("INFO cycle=%0d core %0d domain in run again", cycle, core);
        end
      end
      PhaseBack: begin
        if (!dm.safe && core_rst_n == '0) begin
          power_phase = PhaseReset;
          power_reset_at = cycle;
          dm.resync_reset();
          hit("power.resync_reset");
        end
      end
      PhaseReset: begin
        if (core_rst_n == '1) begin
          power_phase = PhaseReleased;
          power_release_at = cycle;
          $display("INFO cycle=%0d three cores released %0d cycles after the domain returned",
                   cycle, int'(cycle) - power_back_at);
        end
      end
      default: ;
    endcase
    for (int c = 0; c < int'(NumCores); c++) power_rst_prev[c] = core_rst_n[c];
  endfunction

  always @(posedge clk) begin
    if (running && rst_n && dual_on && power_on && dm != null && !obs_frozen) power_observe();
  end

  // ==========================================================================
  // STATUS checks
  // ==========================================================================

  // STATUS against the model. The resynchronization bit is not judged while
  // the domain is out, and in the safe state only the vote mask bits in
  // mask_care are.
  task automatic power_status(string when, logic [2:0] mask_care);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] care;
    logic [2:0]  run;
    if (dual_stop()) return;
    for (int c = 0; c < int'(NumCores); c++) run[c] = power_run(c);
    expected = dm.status_value();
    care = dm.status_care();
    if (dm.safe) begin
      expected[1:0] = OPK_MODE_SAFE;
      expected[4:2] = dm.mask & run;
      expected[7:5] = run;
      expected[14] = 1'b1;
      expected[17:15] = 3'b000;
      care = 32'h003F_F8FF;
    end
    if (power_phase inside {PhaseLost, PhaseBack}) care[15] = 1'b0;
    care[4:2] = care[4:2] & mask_care;
    reg_read(RegStatus, rdata);
    if ((rdata & care) != (expected & care))
      sub_fail("status", $sformatf("STATUS %s", when), $sformatf("%h under mask %h",
               expected & care, care), $sformatf("%h", rdata));
  endtask

  // ==========================================================================
  // Waits
  // ==========================================================================

  task automatic power_wait_phase(int target, int limit, string what, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (power_phase < target) begin
      mode_test_poll();
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail(what, $sformatf("within %0d cycles", limit), $sformatf("phase %0d", power_phase));
        ok = 0;
        return;
      end
    end
  endtask

  task automatic power_wait_safe(int limit, string what, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (!safe_seen) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0) fail(what, $sformatf("safe state within %0d cycles", limit), "none");
        ok = 0;
        return;
      end
    end
  endtask

  // ==========================================================================
  // Test bodies
  // ==========================================================================

  task automatic power_loss_sequence(output bit ok);
    bit deny;
    int core;
    core = power_core;
    deny = power_kind inside {"deny", "dual_deny"};
    ok = 1;
    case (power_kind)
      // Loss in TMR mode with traffic, then the resynchronization once the
      // domain runs again
      "loss", "deny", "long": begin
        mode_test_wait_records(400, 20000, ok);
        if (ok && !dual_stop()) power_drop(core, deny, power_length);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(40);
          power_status("during the loss", 3'b111);
          mode_test_wait_records(int'(mon_count) + 100, 20000, ok);
        end
        if (ok && !dual_stop())
          power_wait_phase(PhaseBack, int'(power_length) + 200, "domain back in run", ok);
        if (ok && !dual_stop())
          power_wait_phase(PhaseReleased, PowerResyncBound, "resynchronization after the loss", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(30);
          check_status("after the resynchronization of the lost core");
          mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        end
      end

      // Loss of a pair core in dual mode
      "dual", "dual_deny": begin
        set_policy(2, PolicyAccept, 40, 30);
        mode_test_wait_records(200, 20000, ok);
        if (ok && !dual_stop()) mode_test_enter(ok);
        if (ok && !dual_stop()) wait_dropped_settled(4000, ok);
        if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok && !dual_stop()) power_drop(core, deny, power_length);
        if (ok && !dual_stop()) power_wait_safe(2000, "loss of a pair core", ok);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(30);
          power_status("in the safe state during the loss", 3'b111);
          power_wait_phase(PhaseBack, int'(power_length) + 200, "domain back in run", ok);
        end
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(100);
          power_status("in the safe state after the domain returned", 3'b111);
        end
      end

      // A fault on another core while core N is out
      "second": begin
        tb_fault_t fault;
        mode_test_wait_records(400, 20000, ok);
        if (ok && !dual_stop()) power_drop(core, 0, power_length);
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(40);
          power_status("during the loss", 3'b111);
          power_flip_base = cores[power_other].fault_done.size();
          power_flip_watch = 1;
          fault = power_flip(power_other, cores[power_other].op_index + 20);
          dm.tmr_disagreement(fault);
          $display("INFO cycle=%0d flip armed on core %0d op %0d", cycle, power_other, fault.at_op);
          power_wait_safe(3000, "second fault while a core is out", ok);
        end
        if (ok && !dual_stop()) begin
          if (power_phase != PhaseLost)
            fail("setup", $sformatf("the second fault while core %0d is out", core), "after the return");
          mode_test_wait_cycles(40);
          power_status("in the safe state during the loss", 3'b001 << core);
          power_buckets(fault);
          power_wait_phase(PhaseBack, int'(power_length) + 200, "domain back in run", ok);
        end
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(200);
          power_status("in the safe state after the domain returned", 3'b001 << core);
        end
      end

      // Loss while another core is resynchronized, before its halt is sent.
      // The flip lands while the line fills of the program are outstanding.
      "in_resync": begin
        tb_fault_t fault;
        int start;
        bit halted;
        mode_test_wait_records(200, 40000, ok);
        if (ok && !dual_stop() && cores[power_other].op_index >= special_op) begin
          fail("setup", $sformatf("core %0d before op %0d", power_other, special_op), $sformatf(
               "op %0d", cores[power_other].op_index));
          ok = 0;
        end
        if (ok && !dual_stop()) begin
          fault = power_flip(power_other, special_op);
          dm.tmr_disagreement(fault);
          $display("INFO cycle=%0d flip armed on core %0d op %0d", cycle, power_other, fault.at_op);
          start = cycle;
          while (cores[power_other].fault_done.size() == 0 && int'(cycle) - start < 20000)
            @(posedge clk);
          if (cores[power_other].fault_done.size() == 0) begin
            fail("setup", $sformatf("the flip on core %0d", power_other), "never fired");
            ok = 0;
          end
        end
        // Responses held back keep the fills outstanding and the stop step
        // of the resynchronization draining, so the halt cannot be sent
        // before the loss
        if (ok && !dual_stop()) begin
          power_fired_at = cycle;
          dplant.stall_left = 150;
          halted = 0;
          repeat (6 * dual_s + 24) begin
            @(posedge clk);
            if (core_halt != '0) halted = 1;
          end
          if (halted) begin
            fail("setup", "the loss before the resynchronization halt", "halt already sent");
            ok = 0;
          end
        end
        if (ok && !dual_stop()) begin
          hit("power.loss_in_resync_drain");
          power_drop(core, 0, power_length);
          power_wait_safe(3000, "loss during a resynchronization", ok);
        end
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(40);
          power_status("in the safe state during the loss", 3'b111);
          power_wait_phase(PhaseBack, int'(power_length) + 200, "domain back in run", ok);
        end
        if (ok && !dual_stop()) begin
          mode_test_wait_cycles(100);
          power_status("in the safe state after the domain returned", 3'b111);
        end
      end

      "reset", "reset_copy": power_reset_sequence(ok);
      "open": power_open_sequence(ok);

      default: fail("setup", "power loss test sequence", dual_test);
    endcase
  endtask

  // A slot without a majority charges both voting cores, each bucket by
  // BUCKET_INC once. The lost core is never charged.
  task automatic power_buckets(tb_fault_t fault);
    logic [31:0] rdata;
    logic [31:0] increment;
    if (dual_stop()) return;
    increment = regs.read(RegBucketInc);
    for (int c = 0; c < int'(NumCores); c++) begin
      logic [31:0] expected;
      expected = (c == power_core) ? 32'd0 : increment;
      reg_read(RegBucket0 + 12'(4 * c), rdata);
      if (rdata != expected)
        sub_fail("counters", $sformatf("BUCKET%0d after the second fault", c), $sformatf("%0d",
                 expected), $sformatf("%0d", rdata));
    end
  endtask

  // ==========================================================================
  // Code checks
  // ==========================================================================

  function automatic void power_check_codes();
    int done;
    int common;
    if (!power_on) return;
    done = 0;
    common = 0;
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_RESYNC_DONE) done++;
      if (codes[i].kind == OPK_FAULT_COMMON_CAUSE) begin
        common++;
        // The manager's code for one good core left carries lane 0
        if (power_kind inside {"dual", "dual_deny"} && codes[i].lane != 0)
          code_fail("COMMON_CAUSE of the manager on lane 0", code_text(codes[i]));
      end
    end
    if (power_kind inside {"loss", "deny", "long"} && done != 1)
      code_fail($sformatf("one RESYNC_DONE code naming core %0d", power_core), $sformatf("%0d", done));
    // The block reset ends the resynchronization before its release
    if (power_kind inside {"reset", "reset_copy"} && done != 0)
      code_fail("no RESYNC_DONE code", $sformatf("%0d", done));
    if (power_kind == "open") open_check_codes(done);
    if (dual_safe_expected && common == 0) code_fail("a COMMON_CAUSE code", "none");
  endfunction
