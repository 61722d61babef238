// ============================================================================
// opk_tb_dual_defects.svh  Dual-mode acknowledges, fill latency and stagger
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int          StormRounds      = 36;
  localparam int          StormFaultRound  = 6;
  localparam int          StormGap         = 16;
  localparam int          FillRounds       = 12;
  localparam logic [63:0] FillLineBase     = DirectedBase + 64'h2000;
  localparam int          DeepRounds       = 10;
  localparam int          DeepLines        = 3;
  localparam int          DeepFills        = 8;
  localparam int          DeepReach        = 5;
  localparam logic [63:0] DeepLineBase     = DirectedBase + 64'h3000;
  localparam int          LimitRounds      = 8;
  localparam int          LimitLines       = 3;
  localparam int          LimitWords       = 24;
  localparam int          LimitFactor      = 2;
  localparam int          LimitReach       = 16;
  localparam int          LimitWaits       = 16;
  localparam int          LimitCoverShare  = 90;
  localparam logic [63:0] LimitLineBase    = DirectedBase + 64'h4000;
  localparam logic [63:0] LimitWordBase    = DirectedBase + 64'h5000;
  localparam int          EntrySettle      = 8;
  localparam int          StaggerWritten   = 3;
  localparam int          StaggerEpochLen  = 48;

  bit          defect_on;
  string       defect_kind;
  bit          defect_setup_done;
  bit          defect_deep;
  bit          defect_limit;
  bit          defect_limit_words;
  bit          defect_trace;

  // Interrupt storm: the chip level and what reached the chip
  bit          defect_level_on;
  bit          defect_level_drop;
  int          defect_handler_low;
  int          defect_handler_high;
  int          defect_storm_first;
  int          defect_storm_last;
  int          defect_gap_op;
  int          defect_irq_records [$];
  int unsigned defect_acks;
  int unsigned defect_drain_acks;
  int          defect_entry_cycle;

  // Fill latency: leading core handshakes against the voted master
  typedef struct {
    int          at;
    logic [3:0]  id;
    logic [63:0] addr;
    bit          check;
    int          key;
    int          snapshots;
    bit          covered;
  } defect_read_t;

  defect_read_t defect_reads [$];
  bit          defect_ar_shown;
  int          defect_in_flight;
  bit          defect_hold_at [int];
  int          defect_fill_first;
  int          defect_checked;
  int          defect_checked_directed;
  int          defect_excused;
  int          defect_latency_max;
  int          defect_directed_max;

  // Reads over held writes. A write of the leading core counts as held from
  // its handshake to its B handshake on the voted master, which is no later
  // than the buffer frees it; a read takes a snapshot when its beats cover
  // such a word at its AR handshake on the voted master.
  int          defect_write_serial;
  logic [63:0] defect_write_open  [int];
  int          defect_aw_order    [$];
  int          defect_b_wait      [int][$];
  int          defect_read_serial;
  int          defect_read_covers [int][$];
  int          defect_shown_key;
  bit          defect_r_snapshot  [int][$];
  int          defect_master_snapshots;
  int          defect_snapshots_peak;
  int          defect_master_snapshots_peak;
  int          defect_max_snapshots;
  int          defect_max_in_flight;

  // Outstanding limit: rises of the voted reads in flight to the limit, and
  // reads that waited on it, timed from the first cycle it let them go
  bit          defect_at_limit;
  int          defect_reach;
  int          defect_flight_peak;
  int          defect_waited;
  int          defect_waited_directed;
  int          defect_release_max;
  int          defect_directed_total;
  int          defect_directed_covered;

  // Stagger change: resumes and releases of the pair
  int          defect_write_cycle;
  bit          defect_switched;
  int          defect_resume_at   [NumCores];
  int          defect_release_at  [NumCores];
  bit          defect_rst_prev    [NumCores];
  int          defect_closes_before;
  int          defect_closes_after;
  int          defect_release_checked;

  function automatic bit dual_defect_active();
    return defect_on;
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Back-to-back interrupts of one pending level, each with a short handler
  // and no device access, so that several can be taken in one epoch
  function automatic tb_program defect_storm_program(int length);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(length / 3, 1);
    gen.alu_burst(8);
    defect_storm_first = gen.prog.ops.size();
    for (int round = 0; round < StormRounds; round++) begin
      logic [63:0] epc;
      tb_op_t trap;
      int trap_index;
      // A line fill keeps the drain of a rollback open for the memory
      // latency, and the gap lets a mismatch be found before the next close
      if (round == StormFaultRound) begin
        gen.fill_op();
        defect_gap_op = gen.prog.ops.size();
        gen.alu_burst(StormGap);
      end else begin
        gen.alu_burst(gen.rand_range(1, 3));
      end
      epc = gen.pc;
      trap = gen.trap_op(1, TimerCause, epc);
      trap_index = gen.prog.ops.size();
      gen.pc = RamBase + 64'h100;
      gen.prog.add(trap);
      gen.alu_burst(gen.rand_range(defect_handler_low, defect_handler_high));
      gen.mret_op(epc);
      gen.prog.ops[trap_index].skip_to = gen.prog.ops.size();
    end
    defect_storm_last = gen.prog.ops.size() - 1;
    while (gen.open_fills.size() > 0) gen.use_op();
    gen.random_body(length, 0);
    gen.end_op();
    gen.prog.name = "dual_iack_storm";
    return gen.prog;
  endfunction

  function automatic void defect_fill(tb_gen gen, logic [63:0] line);
    tb_op_t op;
    op = op_blank();
    op.kind = OP_FILL;
    op.addr = line;
    op.id = 1 + int'(gen.fill_count % ((gen.cfg.outstanding < 15) ? gen.cfg.outstanding : 15));
    gen.fill_count++;
    gen.open_fills.push_back(gen.prog.ops.size());
    gen.prog.add(op);
  endfunction

  // Use of the oldest open fill. The line holds the stores that precede the
  // fill in program order, which the generator's own use does not model.
  function automatic void defect_use(tb_gen gen);
    tb_op_t op;
    tb_op_t fill;
    logic [127:0] beats[$];
    fill = gen.prog.ops[gen.open_fills[0]];
    op = gen.base_op();
    op.kind = OP_USE;
    op.fill = gen.open_fills.pop_front();
    for (int i = 0; i < int'(LineBytes / gen.cfg.bus_bytes); i++) begin
      logic [127:0] beat;
      logic [63:0] base;
      beat = '0;
      base = fill.addr + 64'(i * gen.cfg.bus_bytes);
      for (int b = 0; b < int'(gen.cfg.bus_bytes); b++)
        beat[8*b+:8] = ref_byte(gen.prog, base + 64'(b), op.fill);
      beats.push_back(beat);
    end
    gen.write_x(op, gen.rand_range(1, 31), fold_line(gen.cfg, beats));
    gen.prog.add(op);
  endfunction

  // Per round two lines: stores to each, then for each line a fill and a
  // second read of the line right behind it, while the stores are held
  function automatic tb_program defect_fill_program(int length);
    tb_gen gen;
    int full;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    full = int'(Xlen / 8);
    gen.prologue();
    gen.random_body(length / 3, 1);
    defect_fill_first = gen.prog.ops.size();
    for (int round = 0; round < FillRounds; round++) begin
      logic [63:0] lines[2];
      lines[0] = FillLineBase + 64'(2 * round * LineBytes);
      lines[1] = lines[0] + 64'(LineBytes);
      foreach (lines[k]) begin
        value_store(gen, lines[k] + 64'(full), full, mix(lines[k], 64'h3C, round));
        value_store(gen, lines[k] + 64'(3 * full), full / 2, mix(lines[k], 64'h4D, round));
      end
      foreach (lines[k]) begin
        defect_fill(gen, lines[k]);
        ref_load(gen, lines[k] + 64'(((round + k) % 2 == 0) ? full : 2 * full), full);
      end
      gen.alu_burst(gen.rand_range(2, 6));
      defect_use(gen);
      defect_use(gen);
      gen.alu_burst(gen.rand_range(10, 30));
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = "dual_fill_latency";
    return gen.prog;
  endfunction

  // Per round stores to three lines, then eight fills of these lines one
  // after the other, so that with a long memory latency all eight are in
  // flight over held writes
  function automatic tb_program defect_deep_program(int length);
    tb_gen gen;
    int full;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    full = int'(Xlen / 8);
    gen.prologue();
    gen.random_body(length / 3, 1);
    defect_fill_first = gen.prog.ops.size();
    for (int round = 0; round < DeepRounds; round++) begin
      logic [63:0] lines[DeepLines];
      foreach (lines[k]) begin
        lines[k] = DeepLineBase + 64'((round * DeepLines + k) * LineBytes);
        value_store(gen, lines[k] + 64'(((round + k) % 3) * full), full, mix(lines[k], 64'h5E, round));
      end
      for (int fill = 0; fill < DeepFills; fill++) defect_fill(gen, lines[fill%DeepLines]);
      gen.alu_burst(gen.rand_range(2, 6));
      for (int fill = 0; fill < DeepFills; fill++) defect_use(gen);
      gen.alu_burst(gen.rand_range(10, 30));
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = "dual_fill_latency_deep";
    return gen.prog;
  endfunction

  // Per round a device write that closes the epoch, one store to each of
  // three lines, two loads of the stored words, twice as many fills of these
  // lines as the outstanding limit and a third load behind them. Each fill
  // has an ALU op beside it, because 64 cycles without a retire would close
  // the epoch and release the stores. Line 0 takes the same word in every
  // round and line 2 a half word, so that one snapshot can hold a released
  // and a held entry of one word. The word variant stores to three new words
  // of 24, each in a line of its own, in every round.
  function automatic logic [63:0] defect_limit_word(int round, int k, int full);
    int index;
    int per_line;
    per_line = int'(LineBytes) / full;
    if (defect_limit_words) begin
      index = (round * LimitLines + k) % LimitWords;
      return LimitWordBase + 64'(index * LineBytes) + 64'((index % per_line) * full);
    end
    case (k)
      0: return LimitLineBase;
      1: return LimitLineBase + 64'(LineBytes) + 64'((round % per_line) * full);
      default: return LimitLineBase + 64'(k * LineBytes) + 64'(((round / 2) % per_line) * full);
    endcase
  endfunction

  function automatic tb_program defect_limit_program(int length);
    tb_gen gen;
    int full;
    int burst;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    full = int'(Xlen / 8);
    burst = LimitFactor * int'(Cfg.outstanding);
    gen.prologue();
    gen.random_body(length / 3, 1);
    defect_fill_first = gen.prog.ops.size();
    for (int round = 0; round < LimitRounds; round++) begin
      logic [63:0] words[LimitLines];
      gen.device_write(GateAddr, mix(64'(round), 64'h71, 0));
      gen.alu_burst(gen.rand_range(24, 40));
      foreach (words[k]) begin
        words[k] = defect_limit_word(round, k, full);
        if (k == LimitLines - 1)
          value_store(gen, words[k] + 64'((round % 2) * full / 2), full / 2, mix(words[k], 64'h6E, round));
        else
          value_store(gen, words[k], full, mix(words[k], 64'h6F, round));
      end

      ref_load(gen, words[0], full);
      ref_load(gen, words[1], full);
      for (int read = 0; read < burst; read++) begin
        defect_fill(gen, words[read%LimitLines] & ~64'(LineBytes - 1));
        gen.alu_burst(1);
      end
      ref_load(gen, words[LimitLines-1], full);
      gen.alu_burst(gen.rand_range(2, 6));
      for (int read = 0; read < burst; read++) defect_use(gen);
      gen.alu_burst(gen.rand_range(10, 30));
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = defect_limit_words ? "dual_fill_limit_words" : "dual_fill_limit";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // dual_iack_retake: level held high, handlers of 4 to 11 instructions,
  //   acknowledge cause of core 0 flipped, memory latency 40
  // dual_iack_storm: level raised again after every voted acknowledge,
  //   handlers of 3 to 6 instructions, retire record of core 1 flipped
  // dual_fill_latency_sS: line fills over held writes, read behind each
  // dual_fill_latency_deep_sS: eight fills over held writes in flight at
  //   memory latency 30 to 40
  // dual_fill_limit_sS, dual_fill_limit_words_sS: reads over held writes
  //   past the outstanding limit, memory latency 2 to 10 (S = 1) or 30 to 40
  //   (S = 3), writes reaching RAM with their response
  // dual_stagger_rollback: STAGGER 2 written with 3, then a rollback
  function automatic bit dual_defect_setup(string test, string words[$]);
    string kind;
    if (!(test inside {"dual_iack_retake", "dual_iack_storm", "dual_fill_latency_s0",
                       "dual_fill_latency_s3", "dual_fill_latency_deep_s0",
                       "dual_fill_latency_deep_s3", "dual_fill_limit_s1", "dual_fill_limit_s3",
                       "dual_fill_limit_words_s1", "dual_fill_limit_words_s3",
                       "dual_stagger_rollback"}))
      return 0;
    kind = words[1];
    defect_on = 1;
    defect_kind = kind;
    defect_deep = kind == "fill" && words[3] == "deep";
    defect_limit = kind == "fill" && words[2] == "limit";
    defect_limit_words = defect_limit && words[3] == "words";
    defect_trace = $test$plusargs("fill_trace");
    defect_setup_done = 0;
    defect_level_on = 0;
    defect_level_drop = test == "dual_iack_storm";
    defect_storm_first = -1;
    defect_storm_last = -1;
    defect_gap_op = -1;
    defect_fill_first = -1;
    defect_write_cycle = -1;
    defect_switched = 0;
    if (test == "dual_iack_retake") cfg.latency = 40;
    if (kind == "fill") begin
      cfg.latency = (defect_deep || (defect_limit && stagger_of(words) == 3)) ? 30 + $urandom % 11 :
          2 + $urandom % 9;
      cfg.mem_ready_off = 0;
      cfg.mem_resp_gap = 0;
    end

    // The core models may keep twice as many reads open as the block lets
    // onto the voted master, so that reads wait in their slots at the limit
    if (defect_limit) begin
      cfg.outstanding = LimitFactor * Cfg.outstanding;
      cfg.fill_beside_retire = 1;
    end

    dual_defaults();
    if (defect_limit) knob_defer = 1;
    cfg.max_cycles = 60000;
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

    case (kind)
      "iack": begin
        // The core models take an interrupt again while its level stays high
        cfg.irq_level = 1;
        defect_handler_low = (test == "dual_iack_retake") ? 2 : 1;
        defect_handler_high = (test == "dual_iack_retake") ? 9 : 4;
        prog = defect_storm_program(2000);
        special_op = defect_storm_first;
      end
      "fill": begin
        if (defect_limit) prog = defect_limit_program(2000);
        else prog = defect_deep ? defect_deep_program(2000) : defect_fill_program(2000);
        special_op = defect_fill_first;
      end
      default: begin
        prologue(RegEpochLen, StaggerEpochLen);
        prog = make_random(2000, "", 0);
        special_op = -1;
      end
    endcase
    dual_counters = 1;
    add_result("counters");
    add_result("epoch");
    $display("INFO dual defect test=%s S=%0d latency=%0d piece op %0d", test, dual_s, cfg.latency,
             special_op);
    return 1;
  endfunction

  function automatic void dual_defect_start_run();
    defect_acks = 0;
    defect_drain_acks = 0;
    defect_entry_cycle = -1;
    defect_irq_records.delete();
    foreach (prog.ops[i]) if (prog.ops[i].kind == OP_IRQ) defect_irq_records.push_back(model.record_of_op(i));
    defect_reads.delete();
    defect_ar_shown = 0;
    defect_in_flight = 0;
    defect_hold_at.delete();
    defect_checked = 0;
    defect_checked_directed = 0;
    defect_excused = 0;
    defect_latency_max = -1;
    defect_directed_max = -1;
    defect_write_serial = 0;
    defect_write_open.delete();
    defect_aw_order.delete();
    defect_b_wait.delete();
    defect_read_serial = 0;
    defect_read_covers.delete();
    defect_shown_key = -1;
    defect_r_snapshot.delete();
    defect_master_snapshots = 0;
    defect_snapshots_peak = 0;
    defect_master_snapshots_peak = 0;
    defect_max_snapshots = -1;
    defect_max_in_flight = -1;
    defect_at_limit = 0;
    defect_reach = 0;
    defect_flight_peak = 0;
    defect_waited = 0;
    defect_waited_directed = 0;
    defect_release_max = -1;
    defect_directed_total = 0;
    defect_directed_covered = 0;
    defect_closes_before = 0;
    defect_closes_after = 0;
    defect_release_checked = 0;
    for (int c = 0; c < int'(NumCores); c++) begin
      defect_resume_at[c] = -1000;
      defect_release_at[c] = -1000;
      defect_rst_prev[c] = 0;
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic defect_wait_op(int op, int limit, output bit ok);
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

  // Retire-record mismatch of one pair core at the first plain record from
  // the given op, as inject does for the lane sweep
  task automatic defect_flip_record(int core, int from, output bit ok);
    tb_fault_t fault;
    int at;
    at = from;
    while (at < prog.ops.size() && !(prog.ops[at].kind == OP_REC && prog.ops[at].mem == MEM_NONE &&
                                     prog.ops[at].rec.rd_valid && !prog.ops[at].rec.trap_valid))
      at++;
    ok = at < prog.ops.size() && cores[core].op_index < at;
    if (!ok) begin
      fail("setup", $sformatf("a plain record of core %0d from op %0d", core, from), $sformatf(
           "core at op %0d", cores[core].op_index));
      return;
    end
    fault.core = core;
    fault.kind = FLT_FLIP_WB;
    fault.at_op = at;
    fault.bit_index = int'($urandom % Xlen);
    fault.reg_index = 0;
    fault.delay = 20;
    cores[core].faults.push_back(fault);
    watch_core = core;
    watch_count = cores[core].fault_done.size();
    watch_op = at;
    watch_fault = fault;
    watch_mismatch = 1;
    watch_fired = 0;
    watch_on_record = 1;
    dm.mismatch(fault, 1);
    $display("INFO cycle=%0d record of op %0d flipped on core %0d", cycle, at, core);
  endtask

  task automatic dual_defect_sequence();
    bit ok;
    dual_defect_start_run();
    dual_seq_busy = 1;
    while (prologue_busy) @(posedge clk);
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok && special_op >= 0 && int'(mon_count) > model.record_of_op(special_op)) begin
      fail("setup", "dual mode before the directed part", $sformatf("entered at record %0d",
           mon_count));
      ok = 0;
    end
    defect_setup_done = ok;

    case (defect_kind)
      // The acknowledge flip takes the interrupt right after the gap, the
      // record flip a record early in the gap
      "iack": begin
        if (ok && dual_test == "dual_iack_retake") begin
          defect_wait_op(defect_gap_op, 40000, ok);
          if (ok) inject_mismatch(0, "iack", 0, ok);
        end else if (ok) begin
          defect_wait_op(defect_gap_op - 4, 40000, ok);
          if (ok) defect_flip_record(1, defect_gap_op + 2, ok);
        end
        if (ok) wait_rollback(40000, ok);
      end
      "stagger": begin
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          reg_write(RegStagger, StaggerWritten);
          defect_write_cycle = cycle;
          $display("INFO cycle=%0d STAGGER written %0d", cycle, StaggerWritten);
          wait_cycles(100 + int'($urandom % 201));
          inject_mismatch(1, "ret0", 2, ok);
        end
        if (ok) wait_rollback(40000, ok);
        if (ok) wait_records(int'(mon_count) + 300, 40000, ok);
      end
      default: ;
    endcase

    if (ok && !dm.safe) check_dropped_held("at the end of the sequence");
    dual_seq_busy = 0;
  endtask

  // ==========================================================================
  // Chip interrupt level
  // ==========================================================================

  // Runs after the plant has chosen its outputs. The core models take
  // interrupts from line 0, so both lines carry the level.
  function automatic void dual_defect_after_plant();
    if (!defect_on || !defect_level_on) return;
    plant.irq = !(defect_level_drop && irq_ack_valid);
    irq <= {NumIrq{plant.irq}};
  endfunction

  // ==========================================================================
  // Port checks
  // ==========================================================================

  function automatic int defect_irqs_below(int position);
    int count;
    count = 0;
    foreach (defect_irq_records[i]) if (defect_irq_records[i] < position) count++;
    return count;
  endfunction

  // Every acknowledge on the chip side belongs to an interrupt record of a
  // verified epoch, once
  function automatic void defect_ack_observe();
    int bound;
    int lead;
    lead = dm.lead();
    if (!defect_level_on && in_dual()) begin
      defect_level_on = 1;
      defect_entry_cycle = cycle;
      $display("INFO cycle=%0d interrupt level on", cycle);
    end
    if (mismatch_pending && mismatch_cycle >= 0 && int'(cycle) >= mismatch_cycle &&
        rollback_resets == 0 && core_rst_n[lead] && core_iack_valid[lead])
      defect_drain_acks++;
    if (!irq_ack_valid) return;
    defect_acks++;
    if (!in_dual()) return;
    bound = dual_fault_allowed();
    if (int'(defect_acks) > defect_irqs_below(bound))
      fail($sformatf("acknowledge %0d on irq_ack_valid_o", defect_acks - 1), $sformatf(
           "at most %0d, one per interrupt record below the verified record %0d",
           defect_irqs_below(bound), bound), $sformatf("%0d", defect_acks));
  endfunction

  function automatic bit defect_directed(logic [63:0] addr);
    if (defect_limit_words) return addr >= LimitWordBase && addr < LimitWordBase + 64'(LimitWords * LineBytes);
    if (defect_limit) return addr >= LimitLineBase && addr < LimitLineBase + 64'(LimitLines * LineBytes);
    if (defect_deep) return addr >= DeepLineBase && addr < DeepLineBase + 64'(DeepRounds * DeepLines * LineBytes);
    return addr >= FillLineBase && addr < FillLineBase + 64'(2 * FillRounds * LineBytes);
  endfunction

  function automatic bit defect_covers_open(int key);
    int covers[$];
    if (!defect_read_covers.exists(key)) return 0;
    covers = defect_read_covers[key];
    foreach (covers[i]) if (defect_write_open.exists(covers[i])) return 1;
    return 0;
  endfunction

  // Snapshot reads from the leading core's handshake to the last R beat on
  // the voted master
  function automatic int defect_snapshots();
    int count;
    count = defect_master_snapshots;
    foreach (defect_reads[i]) if (defect_covers_open(defect_reads[i].key)) count++;
    if (defect_ar_shown && defect_shown_key >= 0 && defect_covers_open(defect_shown_key)) count++;
    return count;
  endfunction

  // Held writes of the leading core and the reads whose beats cover them
  function automatic void defect_snapshot_observe();
    int lead;
    lead = dm.lead();
    if (core_rst_n[lead] && core_aw_valid[lead] && core_aw_ready[lead]) begin
      if (!is_device(64'(core_aw_addr[lead])))
        defect_write_open[defect_write_serial] = 64'(core_aw_addr[lead]) & ~64'(Xlen / 8 - 1);
      if (defect_trace)
        $display("INFO cycle=%0d write %0d to %h handed over", cycle, defect_write_serial,
                 core_aw_addr[lead]);
      defect_aw_order.push_back(defect_write_serial);
      defect_write_serial++;
    end
    if (m_aw_valid && m_aw_ready && defect_aw_order.size() > 0)
      defect_b_wait[int'(m_aw_id)].push_back(defect_aw_order.pop_front());
    if (m_b_valid && m_b_ready && defect_b_wait.exists(int'(m_b_id)) && defect_b_wait[int'(m_b_id)].size() > 0) begin
      int serial;
      serial = defect_b_wait[int'(m_b_id)].pop_front();
      if (defect_trace && defect_write_open.exists(serial))
        $display("INFO cycle=%0d write %0d to %h answered on the voted master", cycle, serial,
                 defect_write_open[serial]);
      defect_write_open.delete(serial);
    end
  endfunction

  function automatic void defect_read_covered(int key, logic [63:0] addr, int len, int size);
    logic [63:0] first;
    logic [63:0] last;
    first = addr & ~64'((1 << size) - 1);
    last = first + 64'((len + 1) << size);
    defect_read_covers[key] = {};
    foreach (defect_write_open[serial])
      if (defect_write_open[serial] >= first && defect_write_open[serial] < last)
        defect_read_covers[key].push_back(serial);
  endfunction

  // Voted reads in order of the leading core's handshakes. A read is due at
  // t + S + 2 and excused when the outstanding limit or a waiting voted AR
  // holds the lane in any cycle up to its issue.
  function automatic void defect_read_observe();
    int lead;
    lead = dm.lead();
    defect_hold_at[int'(cycle)] = defect_in_flight >= int'(Cfg.outstanding) || (m_ar_valid && !m_ar_ready);

    // A read is in flight from the cycle of its AR handshake, so the limit
    // also holds a read while the last free place is being taken
    if (defect_limit && m_ar_valid && m_ar_ready && defect_in_flight + 1 >= int'(Cfg.outstanding))
      defect_hold_at[int'(cycle)] = 1;

    if (core_rst_n[lead] && core_ar_valid[lead] && core_ar_ready[lead]) begin
      defect_read_t item;
      item.at = cycle;
      item.id = 4'(core_ar_id[lead]);
      item.addr = 64'(core_ar_addr[lead]);
      item.check = in_dual() && defect_entry_cycle >= 0 && int'(cycle) >= defect_entry_cycle + EntrySettle &&
          !mismatch_pending && !is_device(item.addr);
      item.key = defect_read_serial++;
      if (!is_device(item.addr))
        defect_read_covered(item.key, item.addr, int'(core_ar_len[lead]), int'(core_ar_size[lead]));
      item.snapshots = 0;
      item.covered = defect_covers_open(item.key);
      defect_reads.push_back(item);
      if (item.covered) begin
        item.snapshots = defect_snapshots();
        defect_reads[defect_reads.size()-1].snapshots = item.snapshots;
        if (item.check && item.snapshots > defect_snapshots_peak) defect_snapshots_peak = item.snapshots;
      end
    end

    if (m_ar_valid && !defect_ar_shown) begin
      int found;
      defect_ar_shown = 1;
      defect_shown_key = -1;
      found = -1;
      foreach (defect_reads[i])
        if (found < 0 && defect_reads[i].id == 4'(m_ar_id) && defect_reads[i].addr == 64'(m_ar_addr))
          found = i;
      if (found >= 0) begin
        defect_read_t item;
        item = defect_reads[found];
        defect_reads.delete(found);
        defect_shown_key = item.key;
        if (item.check && defect_limit) defect_limit_check(item);
        else if (item.check) begin
          bit held;
          int latency;
          held = 0;
          for (int at = item.at; at < int'(cycle); at++)
            if (defect_hold_at.exists(at) && defect_hold_at[at]) held = 1;
          latency = int'(cycle) - item.at;
          if (held) defect_excused++;
          else begin
            defect_checked++;
            if (latency > defect_latency_max) begin
              defect_latency_max = latency;
              defect_max_snapshots = defect_snapshots();
              defect_max_in_flight = defect_in_flight;
            end
            if (defect_directed(item.addr)) begin
              defect_checked_directed++;
              if (latency > defect_directed_max) defect_directed_max = latency;
            end
            if (latency > dual_s + 2)
              fail($sformatf("voted AR ID %0d address %h of the leading core's handshake in cycle %0d",
                   item.id, item.addr, item.at), $sformatf("on m_ar by cycle %0d (t + S + 2, S = %0d)",
                   item.at + dual_s + 2, dual_s), $sformatf(
                   "cycle %0d with %0d reads in flight and m_ar_ready_i high, the read %0d of the reads over held writes in flight at its handshake",
                   cycle, defect_in_flight, item.snapshots));
          end
        end
      end
    end
    if (m_ar_valid && m_ar_ready) begin
      bit snapshot;
      snapshot = defect_shown_key >= 0 && defect_covers_open(defect_shown_key);
      defect_r_snapshot[int'(m_ar_id)].push_back(snapshot);
      if (snapshot) defect_master_snapshots++;
      if (defect_master_snapshots > defect_master_snapshots_peak)
        defect_master_snapshots_peak = defect_master_snapshots;
      if (defect_shown_key >= 0) defect_read_covers.delete(defect_shown_key);
      defect_shown_key = -1;
      defect_ar_shown = 0;
      defect_in_flight++;
    end
    if (m_r_valid && m_r_ready && m_r_last) begin
      defect_in_flight--;
      if (defect_r_snapshot.exists(int'(m_r_id)) && defect_r_snapshot[int'(m_r_id)].size() > 0 &&
          defect_r_snapshot[int'(m_r_id)].pop_front())
        defect_master_snapshots--;
    end

    if (defect_limit) begin
      if (defect_in_flight > defect_flight_peak) defect_flight_peak = defect_in_flight;
      if (defect_in_flight > int'(Cfg.outstanding))
        fail("voted reads in flight", $sformatf("at most %0d", Cfg.outstanding), $sformatf(
             "%0d", defect_in_flight));
      if (defect_in_flight >= int'(Cfg.outstanding) && !defect_at_limit) defect_reach++;
      defect_at_limit = defect_in_flight >= int'(Cfg.outstanding);
    end
  endfunction

  // A read that the limit or the chip's ready held back is due S + 2 cycles
  // after the first cycle from which neither holds it, and any other read at
  // t + S + 2
  function automatic void defect_limit_check(defect_read_t item);
    int held_until;
    int from;
    int latency;
    string over;
    over = "a read over held writes";
    if (!item.covered) over = "not a read over held writes";
    held_until = -1;
    for (int at = item.at; at < int'(cycle); at++)
      if (defect_hold_at.exists(at) && defect_hold_at[at]) held_until = at;
    from = (held_until >= 0) ? held_until + 1 : item.at;
    latency = int'(cycle) - from;
    if (defect_trace)
      $display("INFO cycle=%0d voted AR ID %0d address %h handed over in cycle %0d, held to %0d, %0d in flight, over held writes %0d",
               cycle, item.id, item.addr, item.at, held_until, defect_in_flight, item.covered);
    if (defect_directed(item.addr)) begin
      defect_directed_total++;
      if (item.covered) defect_directed_covered++;
    end

    if (held_until >= 0) begin
      defect_waited++;
      if (defect_directed(item.addr)) defect_waited_directed++;
      if (latency > defect_release_max) defect_release_max = latency;
    end else begin
      defect_checked++;
      if (defect_directed(item.addr)) begin
        defect_checked_directed++;
        if (latency > defect_directed_max) defect_directed_max = latency;
      end
      if (latency > defect_latency_max) begin
        defect_latency_max = latency;
        defect_max_snapshots = defect_snapshots();
        defect_max_in_flight = defect_in_flight;
      end
    end

    if (latency > dual_s + 2) begin
      if (held_until >= 0)
        fail($sformatf("voted AR ID %0d address %h of the leading core's handshake in cycle %0d, held by the outstanding limit or m_ar_ready_i up to cycle %0d",
             item.id, item.addr, item.at, held_until), $sformatf(
             "on m_ar by cycle %0d (S + 2 after the release, S = %0d)", from + dual_s + 2, dual_s),
             $sformatf("cycle %0d with %0d reads in flight, %s", cycle, defect_in_flight, over));
      else
        fail($sformatf("voted AR ID %0d address %h of the leading core's handshake in cycle %0d",
             item.id, item.addr, item.at), $sformatf("on m_ar by cycle %0d (t + S + 2, S = %0d)",
             item.at + dual_s + 2, dual_s), $sformatf(
             "cycle %0d with %0d reads in flight and m_ar_ready_i high, %s", cycle, defect_in_flight,
             over));
    end
  endfunction

  // Resume offsets of the pair at every close and reset-release offsets at
  // the rollback. A STAGGER write takes effect at the next release, which
  // here is the rollback; the closes before it keep the old offsets.
  function automatic void defect_stagger_observe();
    int lead;
    int partner;
    int expected;
    lead = dm.lead();
    partner = dm.partner();
    if (dm.mode != OPK_MODE_DUAL) begin
      for (int c = 0; c < int'(NumCores); c++) defect_rst_prev[c] = core_rst_n[c];
      return;
    end

    // The pair reset of the rollback; the release that follows is the next
    if (defect_write_cycle >= 0 && !defect_switched && mismatch_pending && !core_rst_n[lead] &&
        !core_rst_n[partner]) begin
      defect_switched = 1;
      dm.stagger = StaggerWritten;
      dual_s = StaggerWritten;
      cfg.stagger = StaggerWritten;
      $display("INFO cycle=%0d pair reset by the rollback, offsets 0 and %0d expected at its release",
               cycle, StaggerWritten);
    end
    expected = dm.offset(partner);

    if (core_resume[lead] && core_rst_n[lead]) defect_resume_at[lead] = cycle;
    if (core_resume[partner] && core_rst_n[partner]) begin
      int offset;
      offset = int'(cycle) - defect_resume_at[lead];
      if (offset <= 2 * StaggerWritten + 2 && defect_setup_done) begin
        if (defect_write_cycle >= 0 && !defect_switched) defect_closes_before++;
        if (defect_switched) defect_closes_after++;
        if (offset != expected)
          fail($sformatf("core %0d resume after the close (lead resumed in cycle %0d)", partner,
               defect_resume_at[lead]), $sformatf("%0d cycles after the leading core", expected),
               $sformatf("%0d", offset));
      end
    end

    if (!defect_rst_prev[lead] && core_rst_n[lead]) defect_release_at[lead] = cycle;
    if (!defect_rst_prev[partner] && core_rst_n[partner] && defect_switched &&
        int'(cycle) - defect_release_at[lead] <= 2 * StaggerWritten + 2) begin
      int offset;
      offset = int'(cycle) - defect_release_at[lead];
      defect_release_checked++;
      $display("INFO cycle=%0d core %0d released %0d cycles after core %0d", cycle, partner, offset,
               lead);
      if (offset != StaggerWritten)
        fail($sformatf("core %0d reset release at the rollback after STAGGER was written %0d", partner,
             StaggerWritten), $sformatf("%0d cycles after core %0d", StaggerWritten, lead),
             $sformatf("%0d", offset));
    end
    for (int c = 0; c < int'(NumCores); c++) defect_rst_prev[c] = core_rst_n[c];
  endfunction

  always @(posedge clk) begin
    if (defect_on && running && rst_n && dm != null && !obs_frozen) begin
      if (defect_kind == "iack") defect_ack_observe();
      if (defect_kind == "stagger") defect_stagger_observe();
      if (defect_kind == "fill") begin
        if (defect_entry_cycle < 0 && in_dual()) defect_entry_cycle = cycle;
        if (defect_entry_cycle >= 0) defect_snapshot_observe();
        defect_read_observe();
      end
    end
  end

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic void defect_limit_end_checks();
    $display("MEASURE dual_fill_limit build=%s S=%0d latency=%0d limit=%0d in_flight_peak=%0d reached=%0d waited=%0d waited_directed=%0d release_max=%0d max=%0d directed=%0d covered=%0d bound=%0d",
             cfg.build_name, dual_s, cfg.latency, Cfg.outstanding, defect_flight_peak, defect_reach,
             defect_waited, defect_waited_directed, defect_release_max, defect_latency_max,
             defect_directed_total, defect_directed_covered, dual_s + 2);
    if (defect_setup_done && fail_count == 0) begin
      if (defect_reach < LimitReach)
        fail("setup", $sformatf("voted reads in flight reaching the outstanding limit of %0d at least %0d times",
             Cfg.outstanding, LimitReach), $sformatf("%0d times, at most %0d in flight", defect_reach,
             defect_flight_peak));
      if (defect_waited_directed < LimitWaits)
        fail("setup", $sformatf("at least %0d reads of the directed lines held by the limit", LimitWaits),
             $sformatf("%0d", defect_waited_directed));
      if (defect_directed_covered * 100 < LimitCoverShare * defect_directed_total)
        fail("setup", $sformatf("at least %0d %% of the reads of the directed lines over held writes",
             LimitCoverShare), $sformatf("%0d of %0d", defect_directed_covered, defect_directed_total));
    end
  endfunction

  function automatic void dual_defect_end_checks();
    if (!defect_on) return;
    case (defect_kind)
      "iack": begin
        $display("MEASURE dual_iack build=%s test=%s acks=%0d expected=%0d drain_acks=%0d rollbacks=%0d",
                 cfg.build_name, dual_test, defect_acks, model.exp_iack.size(), defect_drain_acks,
                 dm.rollbacks);
        if (defect_setup_done && fail_count == 0 && defect_level_drop && defect_drain_acks == 0)
          fail("setup", "an interrupt taken by the leading core between the mismatch and the rollback reset",
               "none");
        if (stream_done() && defect_acks != model.exp_iack.size())
          fail("acknowledges on irq_ack_valid_o at the end", $sformatf(
               "%0d, one per interrupt of the verified stream", model.exp_iack.size()), $sformatf(
               "%0d", defect_acks));
        if (defect_drain_acks > 0) hit("dual_defect.iack_in_drain");
      end
      "fill": begin
        $display("MEASURE dual_fill_latency build=%s S=%0d latency=%0d checked=%0d directed=%0d excused=%0d max=%0d directed_max=%0d bound=%0d",
                 cfg.build_name, dual_s, cfg.latency, defect_checked, defect_checked_directed,
                 defect_excused, defect_latency_max, defect_directed_max, dual_s + 2);
        if (fail_count == 0 && defect_checked_directed < (defect_deep ? DeepRounds : defect_limit ? LimitRounds : FillRounds))
          fail("setup", $sformatf("at least %0d reads of the filled lines checked",
               defect_deep ? DeepRounds : defect_limit ? LimitRounds : FillRounds), $sformatf(
               "%0d, %0d excused", defect_checked_directed, defect_excused + defect_waited));
        if (defect_limit) defect_limit_end_checks();
        if (defect_deep) begin
          int reach;
          reach = (int'(Cfg.outstanding) < DeepReach) ? int'(Cfg.outstanding) : DeepReach;
          $display("MEASURE dual_fill_deep build=%s S=%0d latency=%0d max=%0d snapshots_at_max=%0d in_flight_at_max=%0d snapshots_peak=%0d master_snapshots_peak=%0d bound=%0d",
                   cfg.build_name, dual_s, cfg.latency, defect_latency_max, defect_max_snapshots,
                   defect_max_in_flight, defect_snapshots_peak, defect_master_snapshots_peak, dual_s + 2);
          if (fail_count == 0 && defect_snapshots_peak < reach)
            fail("setup", $sformatf("at least %0d snapshot reads in flight", reach), $sformatf("%0d at most",
                 defect_snapshots_peak));
          if (defect_snapshots_peak >= DeepReach) hit("dual_defect.fifth_snapshot_read");
        end
      end
      default: begin
        $display("MEASURE dual_stagger build=%s closes_before=%0d closes_after=%0d releases=%0d",
                 cfg.build_name, defect_closes_before, defect_closes_after, defect_release_checked);
        if (defect_setup_done && fail_count == 0) begin
          if (defect_closes_before == 0)
            fail("setup", "an epoch close between the STAGGER write and the mismatch", "none");
          if (defect_release_checked == 0)
            fail("rollback release", "both pair cores released after the STAGGER write", "none");
          if (defect_closes_after == 0)
            fail("setup", "an epoch close after the rollback", "none");
        end
      end
    endcase
  endfunction
