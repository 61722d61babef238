// ============================================================================
// opk_tb_ack_cases.svh  Acknowledges in a rejoin and in the safe state
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int          AckStormBlocks    = 8;
  localparam int          AckBurstRounds    = 60;
  localparam int          AckCloseGap       = 48;
  localparam int          AckIssueGap       = 30;
  localparam int          AckStormIntoDual  = 2;
  localparam int          AckQueueEntries   = 32;
  localparam int          AckBracketRounds  = 12;
  localparam int          AckHoldAfter      = 24;
  localparam int          AckHoldLimit      = 200;
  localparam int unsigned AckLossCycles     = 400;

  bit          ack_on;
  string       ack_kind;
  bit          ack_setup_done;
  bit          ack_level_on;
  int          ack_storm_first;
  int          ack_irq_records [$];
  int unsigned ack_chip;
  int          ack_entry_cycle;

  // Rejoin storm: pair acknowledges from the MODE write to the rejoin's halt
  bit          ack_window_open;
  bit          ack_window_done;
  int          ack_window_lead;
  int          ack_window_from;
  int          ack_window_count;
  int          ack_window_waits;
  int          ack_window_at_halt;
  int          ack_waits_at_halt;
  int          ack_window_halt;
  int          ack_window_measure;
  int          ack_window_demand;
  bit          ack_halted_prev;
  bit          ack_rst_prev;
  int          ack_port_dual;
  int          ack_chip_dual;
  int          ack_held_peak;

  // Bracket: what the block holds when safe_state_o rises
  int          ack_trap_ops [$];
  bit          ack_armed;
  bit          ack_fire;
  int          ack_fire_at;
  int          ack_track_lead;
  int          ack_track_partner;
  bit          ack_hold;
  int          ack_hold_from;
  int          ack_tries;
  int          ack_port_times [$];
  int          ack_last_port;
  int          ack_dev_lead;
  int          ack_dev_partner;
  int          ack_dev_shown;
  bit          ack_ar_wait;
  int          ack_rise;
  int          ack_rise_held;
  bit          ack_rise_dev_unissued;
  bit          ack_rise_dev_partner;
  int          ack_safe_chip;
  int          ack_chip_bracket;

  function automatic bit ack_cases_active();
    return ack_on;
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Single-lane ALU ops, so that each takes one cycle at the ports
  function automatic void ack_single_ops(tb_gen gen, int count);
    int first;
    first = gen.prog.ops.size();
    gen.alu_burst(count);
    for (int i = first; i < gen.prog.ops.size(); i++) gen.prog.ops[i].pair = 0;
  endfunction

  // Blocks of interrupt rounds with an empty handler, so the pair
  // acknowledges every second retire. A core acknowledges a halt only with
  // no read open, so each line fill comes after a gap in which the closes of
  // the burst end, and the next burst starts once the fill is out. The uses
  // wait until the storm is over.
  function automatic tb_program ack_storm_program();
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(600, 1);
    gen.alu_burst(8);
    ack_storm_first = gen.prog.ops.size();
    for (int block = 0; block < AckStormBlocks; block++) begin
      for (int round = 0; round < AckBurstRounds; round++) begin
        logic [63:0] epc;
        tb_op_t trap;
        int trap_index;
        epc = gen.pc;
        trap = gen.trap_op(1, TimerCause, epc);
        trap_index = gen.prog.ops.size();
        gen.pc = RamBase + 64'h100;
        gen.prog.add(trap);
        gen.mret_op(epc);
        gen.prog.ops[trap_index].skip_to = gen.prog.ops.size();
      end
      ack_single_ops(gen, AckCloseGap);
      gen.fill_op();
      ack_single_ops(gen, AckIssueGap);
    end
    while (gen.open_fills.size() > 0) gen.use_op();
    gen.random_body(gen.prog.ops.size() + 300, 0);
    gen.end_op();
    gen.prog.name = "dual_iack_rejoin_storm";
    return gen.prog;
  endfunction

  // Stores, an interrupt with an empty handler and a device read right
  // behind it, then a gap long enough for the epoch to close. The device
  // write ahead of the stores closes the epoch, so the stores stay below the
  // store-hold high-water mark, whose close would halt the pair before the
  // device read.
  function automatic tb_program ack_bracket_program();
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(600, 1);
    gen.alu_burst(8);
    ack_storm_first = gen.prog.ops.size();
    ack_trap_ops.delete();
    for (int round = 0; round < AckBracketRounds; round++) begin
      logic [63:0] epc;
      tb_op_t trap;
      int trap_index;
      gen.device_write(GateAddr, gen.xreg[gen.rand_range(1, 31)]);
      ack_single_ops(gen, 40);
      for (int k = 0; k < 3; k++) gen.random_store();
      ack_single_ops(gen, 8);
      epc = gen.pc;
      trap = gen.trap_op(1, TimerCause, epc);
      trap_index = gen.prog.ops.size();
      ack_trap_ops.push_back(trap_index);
      gen.pc = RamBase + 64'h100;
      gen.prog.add(trap);
      gen.mret_op(epc);
      gen.prog.ops[trap_index].skip_to = gen.prog.ops.size();
      gen.torque_read();
      gen.alu_burst(gen.rand_range(40, 80));
    end
    gen.random_body(gen.prog.ops.size() + 300, 0);
    gen.end_op();
    gen.prog.name = "safe_dual_ack_bracket";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // dual_iack_rejoin_storm_sS: interrupt storm in dual mode, memory latency
  //   80 to 100, rejoin by a MODE write right after a voted read
  // safe_dual_ack_bracket_sS: interrupt, then a device read held in its
  //   bracket behind writes waiting on m_aw, and a pair core's domain lost
  function automatic bit ack_cases_setup(string test, string words[$]);
    ack_on = 0;
    if (test inside {"dual_iack_rejoin_storm_s0", "dual_iack_rejoin_storm_s3"}) ack_kind = "rejoin";
    else if (test inside {"safe_dual_ack_bracket_s0", "safe_dual_ack_bracket_s3"}) ack_kind = "bracket";
    else return 0;
    ack_on = 1;
    ack_setup_done = 0;
    ack_level_on = 0;
    ack_window_open = 0;
    ack_window_done = 0;
    ack_armed = 0;
    ack_fire = 0;
    ack_fire_at = -1;
    ack_hold = 0;
    ack_hold_from = -1;
    ack_tries = 0;
    ack_rise = -1;
    if (ack_kind == "rejoin") cfg.latency = 80 + $urandom % 21;

    dual_defaults();
    cfg.max_cycles = 80000;
    dual_s = stagger_of(words);
    dual_test = test;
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

    // The core models take an interrupt whenever the level is high
    cfg.irq_level = 1;
    if (ack_kind == "rejoin") begin
      prog = ack_storm_program();
    end else begin
      mode_power_setup();
      prog = ack_bracket_program();
      knob_r_latency = 8;
      knob_b_latency = 8;

      // A pair core's run state lost, as in power_loss_dual
      power_on = 1;
      power_kind = "dual";
      power_core = 1;
      power_other = -1;
      power_length = AckLossCycles;
      dual_safe_expected = 1;
      mode_test_on = 1;
      add_result("ports");
      power_start_run();
      add_result("status");
    end
    special_op = ack_storm_first;
    dual_counters = 1;
    add_result("counters");
    add_result("epoch");
    $display("INFO ack case test=%s S=%0d latency=%0d directed op %0d", test, dual_s, cfg.latency,
             special_op);
    return 1;
  endfunction

  function automatic void ack_cases_start_run();
    ack_chip = 0;
    ack_entry_cycle = -1;
    ack_irq_records.delete();
    foreach (prog.ops[i]) if (prog.ops[i].kind == OP_IRQ) ack_irq_records.push_back(model.record_of_op(i));
    ack_window_count = 0;
    ack_window_waits = 0;
    ack_window_at_halt = -1;
    ack_waits_at_halt = 0;
    ack_window_halt = -1;
    ack_window_measure = -1;
    ack_window_demand = -1;
    ack_halted_prev = 0;
    ack_rst_prev = 0;
    ack_port_dual = 0;
    ack_chip_dual = 0;
    ack_held_peak = 0;
    ack_port_times.delete();
    ack_last_port = -1000;
    ack_dev_lead = 0;
    ack_dev_partner = 0;
    ack_dev_shown = 0;
    ack_ar_wait = 0;
    ack_rise_held = 0;
    ack_rise_dev_unissued = 0;
    ack_rise_dev_partner = 0;
    ack_safe_chip = 0;
    ack_chip_bracket = 0;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic ack_wait_op(int op, int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (cores[dm.lead()].op_index < op) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail("setup", $sformatf("leading core at op %0d within %0d cycles", op, limit), $sformatf(
               "op %0d", cores[dm.lead()].op_index));
        ok = 0;
        return;
      end
    end
  endtask

  // The MODE write follows a voted read handshake, so that read is still
  // outstanding when the rejoin stops the voted master
  task automatic ack_rejoin_storm(inout bit ok);
    int start;
    if (ok) ack_wait_op(ack_storm_first + AckStormIntoDual * (2 * AckBurstRounds + AckCloseGap + AckIssueGap + 1),
                        40000, ok);
    if (!ok) return;
    start = cycle;
    while (!(m_ar_valid && m_ar_ready && !is_device(64'(m_ar_addr)))) begin
      @(posedge clk);
      if (int'(cycle) - start > 4000 || dual_stop()) begin
        if (fail_count == 0) fail("setup", "a voted read in the storm within 4000 cycles", "none");
        ok = 0;
        return;
      end
    end
    ack_window_lead = dm.lead();
    ack_window_from = cycle;
    ack_window_open = 1;
    $display("INFO cycle=%0d voted read ID %0d taken, rejoin requested with %0d acknowledges held",
             cycle, m_ar_id, ack_port_dual - ack_chip_dual);
    dm.rejoin();
    mark_event();
    mode_write(0);
    wait_mode(OPK_MODE_TMR, 8000, "rejoin", ok);
    if (!ok) return;
    wait_cycles(20);
    check_status("after the rejoin");
  endtask

  task automatic ack_bracket_loss(inout bit ok);
    int start;
    if (ok) wait_records(int'(mon_count) + 60, 40000, ok);
    if (!ok) return;
    ack_armed = 1;
    start = cycle;
    while (!ack_fire && int'(cycle) - start < 40000 && !dual_stop()) @(posedge clk);
    if (!ack_fire) begin
      fail("setup", "interrupt and device read of a round", $sformatf("not reached in %0d tries",
           ack_tries));
      ok = 0;
      return;
    end
    mark_event();
    power_drop(power_core, 0, power_length);
    power_wait_safe(300, "loss of a pair core", ok);
    if (!ok) return;
    mode_test_wait_cycles(AckHoldAfter + 40);
    power_status("in the safe state during the loss", 3'b111);
  endtask

  task automatic ack_cases_sequence();
    bit ok;
    ack_cases_start_run();
    dual_seq_busy = 1;
    while (prologue_busy) @(posedge clk);
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok && int'(mon_count) > model.record_of_op(special_op)) begin
      fail("setup", "dual mode before the directed part", $sformatf("entered at record %0d",
           mon_count));
      ok = 0;
    end
    ack_setup_done = ok;
    if (ack_kind == "rejoin") ack_rejoin_storm(ok);
    else ack_bracket_loss(ok);
    if (ok && !dm.safe) check_dropped_held("at the end of the sequence");
    dual_seq_busy = 0;
  endtask

  // ==========================================================================
  // Chip interrupt level
  // ==========================================================================

  // Raised again in the cycle after each acknowledge on the chip side. The
  // core models take interrupts from line 0, so both lines carry the level.
  function automatic void ack_cases_after_plant();
    if (!ack_on) return;
    if (ack_level_on) begin
      plant.irq = !irq_ack_valid;
      irq <= {NumIrq{plant.irq}};
    end
    if (ack_kind == "bracket") ack_bracket_plant();
  endfunction

  // ==========================================================================
  // Rejoin storm
  // ==========================================================================

  function automatic int ack_irqs_below(int position);
    int count;
    count = 0;
    foreach (ack_irq_records[i]) if (ack_irq_records[i] < position) count++;
    return count;
  endfunction

  // Acknowledges at the leading core's port in the window, and what the
  // chip has seen against the verified stream
  function automatic void ack_storm_observe();
    int lead;
    int bound;
    lead = ack_window_open ? ack_window_lead : dm.lead();
    if (in_dual() && core_rst_n[lead] && core_iack_valid[lead]) ack_port_dual++;
    if (in_dual() && irq_ack_valid) ack_chip_dual++;
    if (ack_port_dual - ack_chip_dual > ack_held_peak) ack_held_peak = ack_port_dual - ack_chip_dual;

    // A block that holds the interrupt requests leaves the core waiting at
    // its trap op, and each such wait stands for half an acknowledge of the
    // storm's rate, so the reach of the case does not depend on the hold
    if (ack_window_open && !ack_window_done) begin
      if (core_rst_n[lead] && core_iack_valid[lead]) ack_window_count++;
      if (core_rst_n[lead] && !core_halted[lead] && cores[lead].state == CORE_RUN &&
          cores[lead].op_index < prog.ops.size() && prog.ops[cores[lead].op_index].kind == OP_IRQ &&
          !core_iack_valid[lead] && core_ret_valid[lead] == '0)
        ack_window_waits++;
      if (core_halted[lead] && !ack_halted_prev) begin
        ack_window_at_halt = ack_window_count;
        ack_waits_at_halt = ack_window_waits;
        ack_window_halt = cycle;
      end
      if (ack_rst_prev && !core_rst_n[lead]) begin
        ack_window_done = 1;
        if (ack_window_halt < 0) begin
          ack_window_at_halt = ack_window_count;
          ack_waits_at_halt = ack_window_waits;
        end
        ack_window_measure = ack_window_at_halt;
        ack_window_demand = ack_window_at_halt + ack_waits_at_halt / 2;
        $display("INFO cycle=%0d pair reset by the rejoin, %0d acknowledges and %0d waits at a trap op at core %0d from the MODE write in cycle %0d to its halt in cycle %0d",
                 cycle, ack_window_measure, ack_waits_at_halt, lead, ack_window_from, ack_window_halt);
      end
    end
    ack_halted_prev = core_halted[lead];
    ack_rst_prev = core_rst_n[lead];

    if (!irq_ack_valid) return;
    if (!in_dual()) return;
    bound = dual_fault_allowed();
    if (int'(ack_chip) > ack_irqs_below(bound))
      fail($sformatf("acknowledge %0d on irq_ack_valid_o", ack_chip - 1), $sformatf(
           "at most %0d, one per interrupt record below the verified record %0d",
           ack_irqs_below(bound), bound), $sformatf("%0d", ack_chip));
  endfunction

  // ==========================================================================
  // Device read bracket
  // ==========================================================================

  function automatic int ack_held_at(int settled);
    int count;
    count = 0;
    foreach (ack_port_times[i]) if (ack_port_times[i] <= settled) count++;
    return count - ack_chip_bracket;
  endfunction

  // Runs after the plant has chosen its readies. From the leading core's
  // interrupt of a round on, m_aw is held so that the writes the bracket
  // releases wait and the device read stays unissued.
  function automatic void ack_bracket_plant();
    int lead;
    int partner;
    if (!ack_level_on) begin
      ack_ar_wait = m_ar_valid && !m_ar_ready;
      return;
    end

    // The pair as entered, because a lost core leaves the model's pair
    lead = ack_track_lead;
    partner = ack_track_partner;
    if (core_rst_n[lead] && core_iack_valid[lead]) begin
      ack_port_times.push_back(cycle);
      ack_last_port = cycle;
    end
    if (irq_ack_valid) ack_chip_bracket++;
    if (core_rst_n[lead] && core_ar_valid[lead] && core_ar_ready[lead] &&
        is_device(64'(core_ar_addr[lead])))
      ack_dev_lead++;
    if (core_rst_n[partner] && core_ar_valid[partner] && core_ar_ready[partner] &&
        is_device(64'(core_ar_addr[partner])))
      ack_dev_partner++;
    if (m_ar_valid && !ack_ar_wait && is_device(64'(m_ar_addr))) ack_dev_shown++;
    ack_ar_wait = m_ar_valid && !m_ar_ready;

    if (safe_state && ack_rise < 0) begin
      ack_rise = cycle;
      ack_rise_held = ack_held_at(int'(cycle) - dual_s - 3);
      ack_rise_dev_unissued = ack_dev_lead > ack_dev_shown;
      ack_rise_dev_partner = ack_dev_partner > ack_dev_shown;
      $display("INFO cycle=%0d safe state rises, %0d acknowledges held (last at core %0d in cycle %0d), device read unissued %0d (partner copy in %0d), m_aw %0d",
               cycle, ack_rise_held, lead, ack_last_port, ack_rise_dev_unissued, ack_rise_dev_partner,
               m_aw_valid);
    end

    if (ack_hold && ((ack_rise >= 0 && int'(cycle) >= ack_rise + AckHoldAfter) ||
                     (!ack_fire && int'(cycle) >= ack_hold_from + AckHoldLimit))) begin
      ack_hold = 0;
      if (!ack_fire) $display("INFO cycle=%0d hold released without the state", cycle);
    end

    // Loss of core 1's domain requested when the leading core reaches the
    // trap op. The safe state then rises after the device read is handed
    // over and before the acknowledge reaches the chip.
    if (ack_armed && !ack_fire && !ack_hold && ack_tries < AckBracketRounds)
      foreach (ack_trap_ops[i])
        if (cores[lead].op_index == ack_trap_ops[i] && cores[lead].state == CORE_RUN) begin
          ack_hold = 1;
          ack_hold_from = cycle;
          ack_fire = 1;
          ack_fire_at = cycle;
          ack_tries++;
          $display("INFO cycle=%0d loss requested at the trap op %0d", cycle, ack_trap_ops[i]);
        end

    if (ack_hold) begin
      plant.aw_ready = 0;
      m_aw_ready <= 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (ack_on && running && rst_n && dm != null && !obs_frozen) begin
      if (!ack_level_on && in_dual()) begin
        ack_level_on = 1;
        ack_entry_cycle = cycle;
        ack_track_lead = dm.lead();
        ack_track_partner = dm.partner();
        $display("INFO cycle=%0d interrupt level on", cycle);
      end
      if (irq_ack_valid) ack_chip++;
      if (irq_ack_valid && safe_state) ack_safe_chip++;
      if (ack_kind == "rejoin") ack_storm_observe();
    end
  end

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic void ack_cases_end_checks();
    if (!ack_on) return;
    if (ack_kind == "rejoin") begin
      $display("MEASURE dual_iack_rejoin build=%s test=%s latency=%0d acks_to_halt=%0d waits_to_halt=%0d held_peak=%0d acks=%0d expected=%0d",
               cfg.build_name, dual_test, cfg.latency, ack_window_measure, ack_waits_at_halt,
               ack_held_peak, ack_chip, model.exp_iack.size());
      if (ack_setup_done && fail_count == 0 && !ack_window_done)
        fail("setup", "the pair reset by the rejoin", "none");
      if (ack_window_done && ack_window_demand <= AckQueueEntries)
        fail("setup", $sformatf("more than %0d acknowledges, and waits at a trap op counted as halves, at the leading core from the MODE write to the halt",
             AckQueueEntries), $sformatf("%0d acknowledges and %0d waits", ack_window_measure,
             ack_waits_at_halt));
      if (stream_done() && ack_chip != model.exp_iack.size())
        fail("acknowledges on irq_ack_valid_o at the end", $sformatf(
             "%0d, one per interrupt of the verified stream", model.exp_iack.size()), $sformatf(
             "%0d", ack_chip));
      if (ack_window_done && ack_window_demand > AckQueueEntries) hit("ack_cases.rejoin_storm");
      return;
    end
    $display("MEASURE safe_dual_ack build=%s S=%0d fire=%0d rise=%0d held=%0d dev_unissued=%0d partner_copy=%0d safe_acks=%0d",
             cfg.build_name, dual_s, ack_fire_at, ack_rise, ack_rise_held, ack_rise_dev_unissued,
             ack_rise_dev_partner, ack_safe_chip);
    if (ack_rise < 0) return;
    if (ack_rise_held < 1 || !ack_rise_dev_unissued)
      fail("setup", "a held acknowledge and an unissued device read when safe_state_o rose",
           $sformatf("%0d held, device read unissued %0d", ack_rise_held, ack_rise_dev_unissued));
    else hit("ack_cases.bracket_safe");
  endfunction
