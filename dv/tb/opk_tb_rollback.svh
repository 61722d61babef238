// ============================================================================
// opk_tb_rollback.svh  Loaded rollback latency runs and epoch rate checks
// ============================================================================

  // ==========================================================================
  // Settings and state
  // ==========================================================================

  localparam int RollbackStagger   = 3;
  localparam int RollbackRounds    = 3;
  localparam int RollbackLength    = 6000;
  localparam int RollbackGap       = 120;
  localparam int RollbackWindow    = 24;
  localparam int RollbackArmLimit  = 20000;
  localparam int FullRateCycles    = 32;
  localparam int FullRateInterval  = 6;

  bit              rollback_spot      [int];
  int              rollback_armed;
  int              ep_full_cycles;
  bit              ep_halt_prev;
  bit              ep_halted_prev;
  bit              ep_full_pending;
  int              ep_full_closes;
  int              ep_full_max;

  function automatic bit rollback_test_name(string test);
    return test inside {"rollback_latency", "rollback_latency_no_bp"};
  endfunction

  // ==========================================================================
  // Program
  // ==========================================================================

  // ALU run at the full retire rate, every group as wide as the lanes
  function automatic void full_rate_run(tb_gen gen, int count);
    for (int i = 0; i < count; i++) begin
      tb_op_t op;
      op = gen.alu_op();
      op.pair = (cfg.lanes > 1) && (i + 1 < count);
      gen.prog.add(op);
    end
  endfunction

  // Random sections, each followed by a group of line fills as deep as the
  // outstanding limit. The fills are followed by single-lane ALU records,
  // which retire while the fills are still out and are the places where a
  // mismatch may be armed, and then by the uses of the lines. Every few
  // sections an ALU run longer than two epochs keeps the pair at the full
  // retire rate through an epoch close by length.
  function automatic tb_program rollback_program(int length);
    tb_gen gen;
    int section;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    rollback_spot.delete();
    gen.prologue();
    gen.random_body(400, 1);
    section = 0;
    while (gen.prog.ops.size() < length) begin
      gen.random_body(gen.prog.ops.size() + gen.rand_range(RollbackGap / 2, RollbackGap), 1);
      if (section % FullRateInterval == 1) full_rate_run(gen, 3 * int'(Cfg.epoch_len));

      // Fill group and its window
      gen.alu_burst(8);
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      for (int i = 0; i < RollbackWindow; i++) begin
        tb_op_t op;
        op = gen.alu_op();
        op.pair = 0;
        rollback_spot[gen.prog.ops.size()] = 1;
        gen.prog.add(op);
      end
      while (gen.open_fills.size() > 0) gen.use_op();
      section++;
    end
    gen.end_op();
    gen.prog.name = "dual_rollback";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Arm a value mismatch on the record the leading core retires next, once
  // it stands in a fill window with enough voted reads in flight. The halt
  // command must be low, because a halt in the next cycle would hold the
  // record back until the fills have returned.
  task automatic rollback_arm(output bit ok);
    int start;
    int lead;
    int index;
    bit found;
    ok = 1;
    found = 0;
    start = cycle;
    while (!found && int'(cycle) - start < RollbackArmLimit) begin
      @(posedge clk);
      #1;
      lead = dm.lead();
      index = cores[lead].op_index;
      found = in_dual() && !mismatch_pending && rollback_spot.exists(index) &&
          cores[lead].state == CORE_RUN && core_rst_n[lead] && !core_halt[lead] &&
          reads_in_flight() >= RollbackLoad;
    end
    if (!found) begin
      fail("setup", $sformatf("leading core in a fill window with %0d reads in flight within %0d cycles",
           RollbackLoad, RollbackArmLimit), "none");
      ok = 0;
      return;
    end
    inject(lead, "ret0", 0, 1, ok);
    if (ok && watch_op != index) begin
      fail("setup", $sformatf("mismatch armed on op %0d", index), $sformatf("op %0d", watch_op));
      ok = 0;
    end
    if (ok) rollback_armed++;
  endtask

  task automatic rollback_sequence(output bit ok);
    rollback_armed = 0;
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    for (int round = 0; round < RollbackRounds && ok; round++) begin
      rollback_arm(ok);
      if (ok) wait_rollback(20000, ok);
      if (ok) wait_records(int'(mon_count) + 150, 40000, ok);
    end
  endtask

  // ==========================================================================
  // Epoch rate, every cycle
  // ==========================================================================

  function automatic void epoch_rate_start();
    ep_full_cycles = 0;
    ep_halt_prev = 0;
    ep_halted_prev = 0;
    ep_full_pending = 0;
    ep_full_closes = 0;
    ep_full_max = 0;
  endfunction

  // A close whose halt command reaches the leading core after a run of
  // full-rate retire cycles; its length is taken at the acknowledge
  function automatic void epoch_rate_observe();
    int lead;
    int lanes;
    lead = dm.lead();
    if (!in_dual() || !core_rst_n[lead]) begin
      ep_full_cycles = 0;
      ep_full_pending = 0;
      ep_halt_prev = core_halt[lead];
      ep_halted_prev = core_halted[lead];
      return;
    end
    lanes = 0;
    for (int l = 0; l < int'(Lanes); l++) if (core_ret_valid[lead][l]) lanes++;
    if (core_halt[lead] && !ep_halt_prev)
      ep_full_pending = ep_full_cycles >= FullRateCycles && !mismatch_pending;
    if (core_halted[lead] && !ep_halted_prev && ep_full_pending) begin
      ep_full_closes++;
      if (ep_retires > ep_full_max) ep_full_max = ep_retires;
      ep_full_pending = 0;
    end
    ep_full_cycles = (lanes == int'(Lanes)) ? ep_full_cycles + 1 : 0;
    ep_halt_prev = core_halt[lead];
    ep_halted_prev = core_halted[lead];
  endfunction

  // ==========================================================================
  // End of run
  // ==========================================================================

  // The open epoch at the end of the run is bounded like a closed one. An
  // epoch cut by a rollback never closes and is left out.
  function automatic void epoch_open_check();
    int length;
    length = int'(regs.read(RegEpochLen));
    if (dm == null || !in_dual() || mismatch_pending) return;
    if (ep_retires > length)
      sub_fail("epoch", "epoch open at the end of the run", $sformatf("at most %0d retires",
           length), $sformatf("%0d", ep_retires));
  endfunction

  function automatic void rollback_report();
    int worst;
    int worst_reads;
    int loaded;
    $display("MEASURE epoch_full_rate_closes build=%s closes=%0d max_retires=%0d target=<=%0d S=%0d",
             cfg.build_name, ep_full_closes, ep_full_max, regs.read(RegEpochLen), dual_s);
    if (dual_test == "rollback_watchdog") rollback_watchdog_check();
    if (!rollback_measure_test()) return;

    // Worst case over every rollback of the run
    worst = -1;
    worst_reads = -1;
    loaded = 0;
    foreach (rollback_cycles[i]) begin
      if (rollback_reads[i] >= RollbackLoad) loaded++;
      if (rollback_cycles[i] > worst) begin
        worst = rollback_cycles[i];
        worst_reads = rollback_reads[i];
      end
    end
    $display("MEASURE rollback_worst build=%s value=%s target=<=%0d S=%0d reads_open=%0d rollbacks=%0d loaded=%0d latency=%0d backpressure=%s",
             cfg.build_name, figure(worst), RollbackBound, dual_s, worst_reads,
             rollback_cycles.size(), loaded, knob_r_latency,
             (cfg.mem_ready_off > 0) ? string'("on") : string'("off"));
    if (loaded == 0)
      fail("rollback load", $sformatf("a rollback from a mismatch with at least %0d reads in flight",
           RollbackLoad), "none");
    if (rollback_cycles.size() < rollback_armed)
      fail("rollback latency", $sformatf("%0d rollbacks measured", rollback_armed), $sformatf(
           "%0d", rollback_cycles.size()));
    if (ep_full_closes == 0)
      sub_fail("epoch", $sformatf("epoch close at the full retire rate with S = %0d", dual_s),
               "at least one", "none");
  endfunction

  // A rollback that cannot restart raises the safe state at most 400 cycles
  // after the wrong copy at the injected core's port. The ports show no
  // earlier point of the watchdog, so no lower bound is checked.
  function automatic void rollback_watchdog_check();
    int record;
    int fault;
    int value;
    record = model.record_of_op(watch_op);
    fault = -1;
    if (watch_core >= 0 && port_time[watch_core].exists(record) &&
        port_time[watch_core][record] >= mismatch_fire)
      fault = port_time[watch_core][record];
    if (fault < 0) begin
      fail("rollback watchdog", $sformatf("wrong copy of record %0d at the port of core %0d", record,
           watch_core), "none");
      return;
    end
    if (!safe_seen) begin
      fail("rollback watchdog", $sformatf("safe state by cycle %0d, %0d cycles after the mismatch at cycle %0d",
           fault + RollbackBound, RollbackBound, fault), "none");
      return;
    end
    value = int'(safe_cycle) - fault;
    $display("MEASURE rollback_watchdog_cycles build=%s value=%0d target=<=%0d S=%0d from=mismatch at the core port",
             cfg.build_name, value, RollbackBound, dual_s);
    if (value > RollbackBound)
      fail("rollback watchdog", $sformatf("safe state by cycle %0d, %0d cycles after the mismatch at cycle %0d",
           fault + RollbackBound, RollbackBound, fault), $sformatf("cycle %0d (%0d cycles)",
           safe_cycle, value));
  endfunction
