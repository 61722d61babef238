// ============================================================================
// opk_tb_dual_faults.svh  Dual-mode faults, store hold and rollback
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  bit              dual_fault_on;
  string           dual_fault_kind;
  int              dual_fault_core;
  int              dual_fault_op;
  bit              dual_fault_unmeasured;
  bit              dual_fault_expect_fire;
  opk_fault_e      dual_fault_any_kinds     [$];

  // Voted W beats and acknowledges against the verified epochs
  int              dual_fault_aw_count;
  int              dual_fault_w_count;
  int              dual_fault_iack_count;
  int              dual_fault_iack_record   [$];

  // No voted write of the epoch of a pending mismatch
  bit              dual_fault_strict;
  int              dual_fault_strict_from;

  // Retire groups of the pair at the ports, for the slot-depth rule
  bit              dual_fault_track;
  bit              dual_fault_late;
  int              dual_fault_groups        [NumCores];
  int              dual_fault_diff_max;
  int              dual_fault_late_fired;

  // Interrupt taken again after the rollback
  int              dual_fault_irq_op;
  int              dual_fault_irq_index;
  int              dual_fault_lead_iacks;

  // Held writes when the rollback reset the pair
  int              dual_fault_held;

  // Device read issued before the resume PC difference
  bit              dual_fault_dev_watch;
  bit              dual_fault_dev_read_seen;

  localparam int   SlotDepth = 16;

  // ==========================================================================
  // Hooks
  // ==========================================================================

  // The kind tests meet their mismatch where the ports cannot place it (a
  // copy left alone, a core ahead), so they give no rollback figure
  function automatic bit dual_fault_no_figure();
    return dual_fault_on && dual_fault_unmeasured;
  endfunction

  // Records of a pending mismatch that the monitor may pass over. A
  // corrupted register can spoil several records in a row, and none of
  // those slots is forwarded.
  function automatic int dual_fault_skip();
    return (dual_fault_on && dual_fault_kind == "corrupt_reg") ? SlotDepth : 2;
  endfunction

  function automatic void dual_fault_start_run();
    dual_fault_aw_count = 0;
    dual_fault_w_count = 0;
    dual_fault_iack_count = 0;
    dual_fault_lead_iacks = 0;
    dual_fault_diff_max = 0;
    dual_fault_late_fired = -1;
    dual_fault_dev_watch = 0;
    dual_fault_dev_read_seen = 0;
    dual_fault_strict_from = -1;
    for (int c = 0; c < int'(NumCores); c++) dual_fault_groups[c] = 0;
    dual_fault_iack_record.delete();
    if (prog != null) foreach (prog.ops[i])
      if (prog.ops[i].kind == OP_IRQ) dual_fault_iack_record.push_back(model.record_of_op(i));
  endfunction

  function automatic int dual_fault_allowed();
    int allowed;
    allowed = (obs_bracket > obs_verified) ? obs_bracket : obs_verified;
    if (obs_candidate > allowed) allowed = obs_candidate;
    return allowed;
  endfunction

  // Normal stores retired by the leading core in the open epoch
  function automatic int dual_fault_open_stores();
    int count;
    count = 0;
    for (int r = obs_verified; r < obs_pos[dm.lead()] && r < model.exp_ret_op.size(); r++) begin
      tb_op_t op;
      op = prog.ops[model.exp_ret_op[r]];
      if (op.mem == MEM_STORE && !is_device(op.addr)) count++;
    end
    return count;
  endfunction

  // Called at the start of every observed dual-mode cycle, before the
  // observer moves the verified position
  function automatic void dual_fault_observe();
    int allowed;
    allowed = dual_fault_allowed();

    // Write data and acknowledges of closed epochs only
    if (m_w_valid && m_w_ready) begin
      if (in_dual() && dual_fault_w_count < model.exp_aw_op.size()) begin
        int record;
        record = model.record_of_op(model.exp_aw_op[dual_fault_w_count]);
        if (record >= allowed)
          fail($sformatf("voted W %0d of record %0d", dual_fault_w_count, record), $sformatf(
               "from a closed epoch (below record %0d)", allowed), "unverified");
        if (dual_fault_strict && mismatch_pending && dual_fault_strict_from >= 0 && record >= dual_fault_strict_from)
          fail($sformatf("voted W %0d of record %0d", dual_fault_w_count, record), $sformatf(
               "no write of the epoch from record %0d while its mismatch is pending",
               dual_fault_strict_from), "written");
      end
      dual_fault_w_count++;
    end
    if (m_aw_valid && m_aw_ready) begin
      if (in_dual() && dual_fault_strict && mismatch_pending && dual_fault_strict_from >= 0 &&
          dual_fault_aw_count < model.exp_aw_op.size()) begin
        int record;
        record = model.record_of_op(model.exp_aw_op[dual_fault_aw_count]);
        if (record >= dual_fault_strict_from)
          fail($sformatf("voted AW %0d of record %0d", dual_fault_aw_count, record), $sformatf(
               "no write of the epoch from record %0d while its mismatch is pending",
               dual_fault_strict_from), "written");
      end
      dual_fault_aw_count++;
    end
    if (irq_ack_valid) begin
      if (in_dual() && dual_fault_iack_count < dual_fault_iack_record.size() &&
          dual_fault_iack_record[dual_fault_iack_count] >= allowed)
        fail($sformatf("voted acknowledge %0d of record %0d", dual_fault_iack_count,
             dual_fault_iack_record[dual_fault_iack_count]), $sformatf("from a closed epoch (below record %0d)",
             allowed), "unverified");
      dual_fault_iack_count++;
    end

    // Reads over words of writes not yet answered (PC-10) or released and
    // not yet issued (PC-11)
    if (m_ar_valid && m_ar_ready && in_dual() && !is_device(64'(m_ar_addr))) begin
      logic [63:0] first;
      logic [63:0] last;
      first = 64'(m_ar_addr) & ~64'(Xlen / 8 - 1);
      last = 64'(m_ar_addr) + 64'((int'(m_ar_len) + 1) << int'(m_ar_size)) - 1;
      foreach (wr_open_word[id]) foreach (wr_open_word[id][k])
        if (wr_open_word[id][k] >= first && wr_open_word[id][k] <= last)
          hit("store_hold.read_over_unanswered_write");
      for (int i = dual_fault_aw_count; i < model.exp_aw_op.size(); i++) begin
        logic [63:0] word;
        if (model.record_of_op(model.exp_aw_op[i]) >= obs_verified) break;
        word = 64'(model.exp_aw[i].addr) & ~64'(Xlen / 8 - 1);
        if (word >= first && word <= last) hit("store_hold.read_over_unissued_write");
      end
    end
    if (!dual_fault_on) return;

    if (core_iack_valid[dm.lead()] && core_rst_n[dm.lead()]) dual_fault_lead_iacks++;

    if (m_ar_valid && m_ar_ready && in_dual() && dual_fault_dev_watch && is_device(64'(m_ar_addr)))
      dual_fault_dev_read_seen = 1;

    // Start of the epoch whose write mismatches, taken at the fault
    if (dual_fault_strict && !mismatch_pending) dual_fault_strict_from = -1;
    else if (dual_fault_strict && dual_fault_strict_from < 0) dual_fault_strict_from = obs_verified;

    // A pair core whose retire count runs 17 groups past the other's has
    // presented a group 16 slots past the oldest open slot
    if (dual_fault_track && in_dual()) begin
      int diff;
      int lead;
      int partner;
      lead = dm.lead();
      partner = dm.partner();
      for (int c = 0; c < int'(NumCores); c++)
        if (core_rst_n[c] && core_ret_valid[c] != 0) dual_fault_groups[c]++;
      diff = dual_fault_groups[lead] - dual_fault_groups[partner];
      if (diff < 0) diff = -diff;
      if (watch_fired && !mismatch_pending && rollback_resets == 0 && diff > dual_fault_diff_max)
        dual_fault_diff_max = diff;
      if (dual_fault_late && watch_fired && dual_fault_late_fired < 0) dual_fault_late_fired = cycle;
      if (dual_fault_late && watch_fired && !mismatch_pending && dm.rollbacks == 0 &&
          diff >= SlotDepth + 1) begin
        tb_fault_t fault;
        fault = watch_fault;
        mismatch_pending = 1;
        mismatch_core = dual_fault_core;
        mismatch_fire = cycle;
        mismatch_record = -1;
        mismatch_cycle = cycle;
        dm.mismatch(fault, 0, LaneOpen);
        dm.need(OPK_FAULT_AHEAD, -1);
        hit("dual.kind.late_ahead");
        $display("INFO cycle=%0d pair retire counts %0d apart, AHEAD expected", cycle, diff);
      end

      // A close that halts the late core at another boundary leaves the
      // other core's copies alone, so the hang time or the slot depth ends it
      if (dual_fault_late && watch_fired && !mismatch_pending && dm.rollbacks == 0 &&
          core_halted[lead] && core_halted[partner] && obs_pos[lead] != obs_pos[partner]) begin
        tb_fault_t fault;
        fault = watch_fault;
        mismatch_pending = 1;
        mismatch_core = dual_fault_core;
        mismatch_fire = cycle;
        mismatch_record = -1;
        mismatch_cycle = cycle;
        dm.mismatch(fault, 0, LaneOpen);
        dual_fault_any_kinds = '{OPK_FAULT_LONE, OPK_FAULT_AHEAD};
        dm.allow(OPK_FAULT_LONE);
        dm.allow(OPK_FAULT_AHEAD);
        hit("dual.kind.late_split_halt");
        $display("INFO cycle=%0d pair halted at records %0d and %0d, LONE or AHEAD expected", cycle,
                 obs_pos[lead], obs_pos[partner]);
      end

      // A close inside the skipped stall halts the core that runs ahead past
      // the other, and the hang time then ends its copies as LONE
      if (dual_fault_kind == "run_ahead" && watch_fired && rollback_resets == 0 &&
          dual_fault_any_kinds.size() == 1 && core_halted[lead] && core_halted[partner] &&
          obs_pos[lead] != obs_pos[partner]) begin
        dual_fault_any_kinds = '{OPK_FAULT_LONE, OPK_FAULT_AHEAD};
        dm.allow(OPK_FAULT_LONE);
        hit("dual.kind.ahead_split_halt");
        $display("INFO cycle=%0d pair halted at records %0d and %0d, LONE or AHEAD expected", cycle,
                 obs_pos[lead], obs_pos[partner]);
      end
    end
  endfunction

  // At least one code of the listed kinds for the mismatch of a kind test
  function automatic void dual_fault_check_codes();
    int count;
    string names;
    if (!dual_fault_on || dual_fault_any_kinds.size() == 0) return;
    count = 0;
    names = "";
    foreach (dual_fault_any_kinds[k]) begin
      names = {names, (k == 0) ? "" : " or ", dual_fault_any_kinds[k].name()};
      foreach (codes[i]) if (codes[i].kind == dual_fault_any_kinds[k]) count++;
    end
    if (count == 0) code_fail({names, " code of the mismatch"}, "none");
  endfunction

  // ==========================================================================
  // Programs and faults
  // ==========================================================================

  // First op from which the given number of plain records follow, so that
  // a core that keeps retiring there does so at full rate
  function automatic int plain_run(int from, int length);
    for (int i = from; i < prog.ops.size(); i++) begin
      int run;
      run = 0;
      while (i + run < prog.ops.size() && prog.ops[i+run].kind == OP_REC &&
             prog.ops[i+run].mem == MEM_NONE && !prog.ops[i+run].rec.trap_valid)
        run++;
      if (run >= length && (i == 0 || !prog.ops[i-1].pair)) return i;
    end
    return -1;
  endfunction

  // Fault on one pair core kept from the model, which predicts the
  // fault-free streams in dual mode
  function automatic void dual_fault_inject(int core, tb_fault_kind_e kind, int at, int bit_index,
                                            bit is_mismatch);
    tb_fault_t fault;
    if (at < 0) begin
      fail("setup", $sformatf("a position for %s", fault_name(kind)), "none in program");
      return;
    end
    fault.core = core;
    fault.kind = kind;
    fault.at_op = at;
    fault.bit_index = bit_index;
    fault.reg_index = 0;
    fault.delay = (kind inside {FLT_SLOW_RREADY, FLT_SLOW_BREADY}) ? 30 : 20;
    if (kind == FLT_CORRUPT_REG) begin
      int writer;
      fault.reg_index = prog.ops[at].rs1;
      writer = 0;
      for (int i = 0; i < at; i++)
        if (prog.ops[i].rec.rd_valid && !prog.ops[i].rec.rd_fp &&
            int'(prog.ops[i].rec.rd_idx) == fault.reg_index)
          writer = i;
      fault.at_op = (at - 4 > writer) ? at - 4 : writer + 1;
    end
    core_faults.push_back(fault);
    watch_core = core;
    watch_count = 0;
    watch_op = fault.at_op;
    watch_fault = fault;
    watch_mismatch = is_mismatch;
    watch_fired = 0;
    watch_on_record = 0;
    dual_fault_op = fault.at_op;
    hit($sformatf("fault.c%0d.%s", core, fault_name(kind)));
  endfunction

  // Random program with a directed piece after the dual-mode entry
  function automatic tb_program dual_fault_program(string piece, int length);
    tb_seq_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(length / 3, 1);
    special_op = gen.prog.ops.size();
    for (int k = 0; k < 6; k++) begin
      logic [63:0] word;
      word = DirectedBase + 64'(k * 256);
      case (piece)
        "same_word_ids": begin
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'hA1, 8));
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'hB2, 9));
          gen.alu_burst(20);
          gen.device_write(GateAddr, mix(word, 64'hC3, 10));
          gen.alu_burst(6);
          ref_load(gen, word, int'(Xlen / 8));
        end
        "stores_device_load": stores_then_device_load(gen, word);

        // The close of the device write passes inside the burst, so the
        // load issues after the store is released
        "store_close_gap_load": begin
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'h6D, 14));
          gen.device_write(GateAddr, mix(word, 64'h7E, 15));
          gen.alu_burst(24);
          ref_load(gen, word, int'(Xlen / 8));
        end
        "timer": gen.timer_tick(gen.rand_range(30, 60));
        "minstret": begin
          gen.alu_burst(gen.rand_range(4, 10));
          gen.counter_read(0);
          gen.alu_burst(gen.rand_range(6, 12));
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'h5C, 13));
          gen.counter_read(0);
        end
        default: ;
      endcase
      gen.alu_burst(gen.rand_range(20, 60));
      gen.random_body(gen.prog.ops.size() + 150, 1);
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = {"dual_", piece};
    return gen.prog;
  endfunction

  function automatic int first_kind_op(int from, tb_op_kind_e kind);
    for (int i = from; i < prog.ops.size(); i++) if (prog.ops[i].kind == kind) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  function automatic bit dual_fault_setup(string test, string words[$]);
    int length;
    string name;
    bit is_kind;
    is_kind = words.size() >= 4 && words[0] == "dual" && words[1] == "kind";
    name = test;
    if (words[words.size()-1].len() == 2 && words[words.size()-1][0] == "s" &&
        words[words.size()-1][1] >= "0" && words[words.size()-1][1] <= "3")
      name = test.substr(0, test.len() - 4);
    if (!is_kind && !(name inside {"dual_same_word_ooo", "dual_store_dev_read", "dual_w_dev_read",
                                   "dual_irq_rollback", "dual_resume_pc_c1", "dual_dev_read_pc",
                                   "dual_minstret", "dual_pair_threshold", "dual_rollbacks",
                                   "reset_rollback_held", "dual_read_unanswered",
                                   "dual_read_unissued"}))
      return 0;
    dual_fault_on = 1;
    dual_fault_kind = "";
    dual_fault_core = -1;
    dual_fault_op = -1;
    dual_fault_unmeasured = 0;
    dual_fault_expect_fire = 0;
    dual_fault_any_kinds.delete();
    dual_fault_strict = 0;
    dual_fault_strict_from = -1;
    dual_fault_track = 0;
    dual_fault_late = 0;
    dual_fault_irq_op = -1;
    dual_fault_irq_index = -1;
    dual_fault_held = -1;

    dual_defaults();
    cfg.max_cycles = 40000;
    dual_s = stagger_of(words);
    dual_test = name;
    dual_reset_test = words[0] == "reset";
    length = 3000;
    dm = new(dual_s);
    dm.bucket_inc = 16;
    dm.pair_threshold = 256;
    if (dual_s != 2) begin
      cfg.stagger = dual_s;
      prologue(RegStagger, dual_s);
      hold_domains(40, 55, 47);
    end
    prologue(RegLeakPeriod, 32'hFFFF);
    if (name == "dual_pair_threshold") begin
      prologue(RegPairThreshold, 32'd48);
      dm.pair_threshold = 48;
      dual_safe_expected = 1;
    end else begin
      prologue(RegPairThreshold, 32'h100);
    end

    // One injection kind on one pair core: dual_kind_KIND_cC
    if (is_kind) begin
      string special;
      int from;
      dual_fault_kind = words[2];
      for (int i = 3; i < words.size() - 1; i++) dual_fault_kind = {dual_fault_kind, "_", words[i]};
      dual_fault_core = words[words.size()-1].substr(1, 1).atoi();
      special = "";
      case (dual_fault_kind)
        "run_ahead": special = "run_ahead";
        "lone_ar", "lone_ret": special = "lone";
        "slow_rready": special = "slow_r";
        "slow_bready": special = "slow_b";
        default: ;
      endcase
      prog = make_random(length, special, 0);
      from = prog.ops.size() / 3;
      dual_fault_unmeasured = 1;
      dual_fault_expect_fire = 1;
      dual_fault_track = 1;
      case (dual_fault_kind)
        "corrupt_reg": begin
          dual_fault_inject(dual_fault_core, FLT_CORRUPT_REG, find_op(from, 5), int'($urandom % Xlen), 1);
          dual_fault_any_kinds = '{OPK_FAULT_NO_MAJORITY, OPK_FAULT_AHEAD, OPK_FAULT_LONE};
        end
        "hang": begin
          dual_fault_inject(dual_fault_core, FLT_HANG, plain_run(from, 40), 0, 1);
          dual_fault_any_kinds = '{OPK_FAULT_AHEAD, OPK_FAULT_LONE};
        end
        "late": begin
          dual_fault_inject(dual_fault_core, FLT_LATE, plain_run(from, 40), 0, 0);
          dual_fault_late = 1;
        end
        "run_ahead": begin
          dual_fault_inject(dual_fault_core, FLT_RUN_AHEAD, special_op, 0, 1);
          dual_fault_any_kinds = '{OPK_FAULT_AHEAD};
        end
        "skip_irq": begin
          dual_fault_inject(dual_fault_core, FLT_SKIP_IRQ, find_op(from, 3), 0, 1);
          dual_fault_any_kinds = '{OPK_FAULT_NO_MAJORITY, OPK_FAULT_AHEAD, OPK_FAULT_LONE};
        end
        "lone_ar": begin
          dual_fault_inject(dual_fault_core, FLT_SPURIOUS_AR, special_op, 0, 1);
          dual_fault_any_kinds = '{OPK_FAULT_LONE};
        end
        "lone_ret": begin
          dual_fault_inject(dual_fault_core, FLT_SPURIOUS_RET, special_op, 0, 1);
          dual_fault_any_kinds = '{OPK_FAULT_LONE};
        end
        // With two voting cores a slow response take is no fault
        "slow_rready": dual_fault_inject(dual_fault_core, FLT_SLOW_RREADY, special_op, 0, 0);
        "slow_bready": dual_fault_inject(dual_fault_core, FLT_SLOW_BREADY, special_op, 0, 0);
        default: fail("setup", "known fault kind", dual_fault_kind);
      endcase
    end

    case (name)
      "dual_same_word_ooo": begin
        prog = dual_fault_program("same_word_ids", length);
        knob_defer = 1;
        knob_slow_word = DirectedBase;
        knob_slow_delay = 50;
        knob_slow_count = 1;
      end
      "dual_store_dev_read": prog = dual_fault_program("stores_device_load", length);

      // PC-10 and PC-11 with the load after the release
      "dual_read_unanswered": begin
        prog = dual_fault_program("store_close_gap_load", length);
        knob_defer = 1;
        knob_b_latency = 20;
        knob_r_latency = 60;
      end
      "dual_read_unissued": begin
        prog = dual_fault_program("store_close_gap_load", length);
        knob_defer = 1;
        knob_aw_period = 64;
        knob_aw_open = 4;
      end
      "dual_w_dev_read": begin
        int at;
        prog = dual_fault_program("stores_device_load", length);
        at = piece_op(special_op, 1);
        dual_fault_inject(1, FLT_FLIP_W, at, (at < 0) ? 0 : 8 * int'(prog.ops[at].addr % cfg.bus_bytes) +
                   int'($urandom % 8), 1);
        watch_on_record = 1;
        dual_fault_strict = 1;
      end
      "dual_irq_rollback": begin
        prog = dual_fault_program("timer", length);
        dual_fault_irq_op = first_kind_op(special_op, OP_IRQ);
        dual_fault_irq_index = 0;
        for (int i = 0; i < dual_fault_irq_op; i++) if (prog.ops[i].kind == OP_IRQ) dual_fault_irq_index++;
        dual_fault_inject(0, FLT_FLIP_WB, find_op(dual_fault_irq_op + 1, 0), int'($urandom % Xlen), 1);
        watch_on_record = 1;
      end
      "dual_resume_pc_c1", "dual_pair_threshold", "dual_rollbacks", "reset_rollback_held":
        prog = make_random(length, "", 0);
      "dual_dev_read_pc": begin
        prog = dual_fault_program("stores_device_load", length);
        dual_safe_expected = 1;
      end
      "dual_minstret": begin
        int read_op;
        prog = dual_fault_program("minstret", length);
        read_op = -1;
        for (int i = special_op; i < prog.ops.size() && read_op < 0; i++)
          if (prog.ops[i].counter == CsrMinstret) read_op = i;
        dual_fault_inject(1, FLT_FLIP_WB, find_op(read_op + 1, 0), int'($urandom % Xlen), 1);
        watch_on_record = 1;
      end
      default: ;
    endcase
    dual_counters = 1;
    add_result("counters");
    add_result("epoch");
    return 1;
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================

  // Dual mode entered before the fault or directed piece
  task automatic dual_fault_enter(output bit ok);
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok && special_op >= 0 && int'(mon_count) > model.record_of_op(special_op)) begin
      fail("setup", "dual mode before the directed part", $sformatf("entered at record %0d",
           mon_count));
      ok = 0;
    end
    if (ok && dual_fault_op >= 0 && int'(mon_count) > model.record_of_op(dual_fault_op)) begin
      fail("setup", "dual mode before the fault", $sformatf("entered at record %0d", mon_count));
      ok = 0;
    end
  endtask

  task automatic wait_fired(int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (!watch_fired) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail("fault", $sformatf("%s fired on core %0d within %0d cycles", fault_name(watch_fault.kind),
               watch_core, limit), "not fired");
        ok = 0;
        return;
      end
    end
  endtask

  // Resume PC of one pair core flipped from the halt command of the next
  // close until its acknowledge falls
  task automatic flip_resume_pc(int core, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (!core_halt[core] && int'(cycle) - start < 20000) @(posedge clk);
    if (!core_halt[core]) begin
      fail("resume PC", $sformatf("a close halting core %0d", core), "none");
      ok = 0;
      return;
    end
    pc_flip_core = core;
    pc_flip_armed = 1;
    mismatch_pending = 1;
    mismatch_core = core;
    mismatch_fire = cycle;
    mismatch_cycle = -1;
    mismatch_record = -1;
    mark_event();
    $display("INFO cycle=%0d resume PC of core %0d flipped at the close of record %0d", cycle, core,
             obs_pos[core]);
    while (!core_halted[core] && int'(cycle) - start < 20000) @(posedge clk);
    mismatch_cycle = cycle;
    while (core_halted[core] && int'(cycle) - start < 20000) @(posedge clk);
    pc_flip_armed = 0;
  endtask

  task automatic dual_fault_sequence(output bit known, output bit ok);
    int start;
    known = dual_fault_on;
    ok = 1;
    if (!known) return;

    if (dual_fault_kind != "") begin
      dual_fault_enter(ok);
      if (ok && watch_mismatch) dm.mismatch(watch_fault, 0, LaneOpen);
      foreach (dual_fault_any_kinds[k]) dm.allow(dual_fault_any_kinds[k]);
      if (ok) wait_fired(40000, ok);
      if (ok && dual_fault_late) begin
        // The late core has caught up once the counts are close again
        start = cycle;
        while (int'(cycle) - start < 400 && !mismatch_pending) @(posedge clk);
        $display("INFO largest pair retire count difference %0d", dual_fault_diff_max);
        if (mismatch_pending) wait_rollback(40000, ok);
      end else if (ok && watch_mismatch) begin
        wait_rollback(40000, ok);
      end
      if (ok && dm.rollbacks == 0)
        $display("INFO %s on core %0d gave no mismatch, largest pair count difference %0d",
                 dual_fault_kind, dual_fault_core, dual_fault_diff_max);
      return;
    end

    case (dual_test)
      // Store-hold cases: the scoreboards, the epoch rules and the final
      // memory judge the run
      "dual_same_word_ooo", "dual_store_dev_read", "dual_read_unanswered", "dual_read_unissued": begin
        string point;
        dual_fault_enter(ok);
        if (ok) wait_records(model.record_of_op(prog.ops.size() - 1), 200000, ok);
        if (ok && dual_test == "dual_same_word_ooo" && dplant.slow_left != 0)
          fail("setup", "the first write to the directed word answered late", "not written");
        point = (dual_test == "dual_read_unanswered") ? "store_hold.read_over_unanswered_write" :
            (dual_test == "dual_read_unissued") ? "store_hold.read_over_unissued_write" : "";
        if (ok && point != "" && !cover_hits.exists(point))
          fail("setup", {"a voted read that meets ", point}, "none");
      end

      "dual_w_dev_read", "dual_minstret": begin
        dual_fault_enter(ok);
        if (ok) begin
          dm.mismatch(watch_fault, 1);
          wait_fired(40000, ok);
        end
        if (ok) wait_rollback(40000, ok);
      end

      // The trap's acknowledge is held with its epoch, so the mismatch right
      // after it discards the acknowledge and the replay takes it again
      "dual_irq_rollback": begin
        int lead_before;
        dual_fault_enter(ok);
        if (ok) begin
          dm.mismatch(watch_fault, 1);
          wait_fired(40000, ok);
        end
        if (ok) begin
          lead_before = dual_fault_lead_iacks;
          if (int'(iack_count) > dual_fault_irq_index)
            fail("setup", $sformatf("mismatch before acknowledge %0d is released", dual_fault_irq_index),
                 $sformatf("%0d acknowledges on the chip side", iack_count));
          wait_rollback(40000, ok);
        end
        if (ok) begin
          start = cycle;
          while (dual_fault_lead_iacks == lead_before && int'(cycle) - start < 20000) @(posedge clk);
          if (dual_fault_lead_iacks == lead_before)
            fail("interrupt after the rollback", "taken again by the leading core", "not taken");
          start = cycle;
          while (int'(iack_count) <= dual_fault_irq_index && int'(cycle) - start < 20000) @(posedge clk);
          if (int'(iack_count) <= dual_fault_irq_index)
            fail($sformatf("voted acknowledge %0d after the rollback", dual_fault_irq_index), "once",
                 "none");
          else hit("dual.irq_retaken");
        end
      end

      "dual_resume_pc_c1": begin
        dual_fault_enter(ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          tb_fault_t none;
          none.core = 1;
          none.kind = FLT_FLIP_PC;
          none.at_op = -1;
          none.bit_index = 4;
          none.reg_index = 0;
          none.delay = 0;
          dm.mismatch(none, 0);
          flip_resume_pc(1, ok);
        end
        if (ok) wait_rollback(3000, ok);
      end

      // The device read has left the block, so a resume PC difference at
      // its close cannot be rolled back and requests the safe state. The
      // classifier still reports the mismatch with a ROLLBACK code.
      "dual_dev_read_pc": begin
        dual_fault_enter(ok);
        if (ok) begin
          dual_fault_dev_watch = 1;
          start = cycle;
          while (!dual_fault_dev_read_seen && int'(cycle) - start < 40000 && !dual_stop()) @(posedge clk);
          if (!dual_fault_dev_read_seen) begin
            fail("setup", "the directed device read on the voted master", "none");
            ok = 0;
          end
        end
        if (ok) begin
          pc_flip_core = 1;
          pc_flip_armed = 1;
          mark_event();
          begin
            tb_fault_t none;
            none.core = 1;
            none.kind = FLT_FLIP_PC;
            none.at_op = -1;
            none.bit_index = 4;
            none.reg_index = 0;
            none.delay = 0;
            dm.mismatch(none, 0);
          end
          dm.request_safe();
          dm.need(OPK_FAULT_COMMON_CAUSE, 3);
          $display("INFO cycle=%0d device read issued, resume PC of core 1 flipped at its close",
                   cycle);
          start = cycle;
          while (!safe_seen && rollback_resets == 0 && int'(cycle) - start < 4000) @(posedge clk);
          if (rollback_resets != 0) begin
            pc_flip_armed = 0;
            fail("close after an issued device read with differing resume PCs", "safe state",
                 "rollback");
          end
          while (!safe_seen && int'(cycle) - start < 4000) @(posedge clk);
          pc_flip_armed = 0;
        end
      end

      "dual_pair_threshold": begin
        string lanes[3];
        lanes = '{"ret0", "w", "ret0"};
        dual_fault_enter(ok);
        for (int round = 0; round < 3 && ok; round++) begin
          wait_records(int'(mon_count) + 200, 40000, ok);
          if (ok) inject_mismatch(round % 2, lanes[round], 8, ok);
          if (ok && round < 2) wait_rollback(40000, ok);
        end
        if (ok) begin
          start = cycle;
          while (!safe_seen && int'(cycle) - start < 40000) @(posedge clk);
        end
      end

      // Several rollbacks on writes and records; the voted write stream must
      // still be the fault-free one, each store once
      "dual_rollbacks": begin
        string lanes[6];
        lanes = '{"w", "aw", "ret0", "w", "aw", "ret0"};
        dual_fault_enter(ok);
        for (int round = 0; round < 6 && ok; round++) begin
          wait_records(int'(mon_count) + 150, 40000, ok);
          if (ok) inject_mismatch(round % 2, lanes[round], 4, ok);
          if (ok) wait_rollback(40000, ok);
        end
        if (ok && dm.rollbacks != 6) fail("setup", "6 rollbacks", $sformatf("%0d", dm.rollbacks));
      end

      // Block reset once the rollback has reset the pair with normal stores
      // of the discarded epoch still held
      "reset_rollback_held": begin
        dual_fault_enter(ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          start = cycle;
          while (dual_fault_open_stores() == 0 && int'(cycle) - start < 20000) @(posedge clk);
          if (dual_fault_open_stores() == 0) begin
            fail("setup", "a held store in the open epoch", "none");
            ok = 0;
          end
        end
        if (ok) inject_mismatch(1, "ret0", 0, ok);
        if (ok) begin
          start = cycle;
          while (rollback_resets == 0 && int'(cycle) - start < 3000) @(posedge clk);
          dual_fault_held = dual_fault_open_stores();
          $display("INFO cycle=%0d pair reset by the rollback with %0d stores of the epoch held",
                   cycle, dual_fault_held);
          if (rollback_resets == 0) fail("rollback", "pair reset after the mismatch", "none");
          else if (dual_fault_held == 0) fail("setup", "held stores at the rollback reset", "none");
          else block_reset("during a rollback with held stores");
        end
      end

      default: fail("setup", "dual-mode test sequence", dual_test);
    endcase
  endtask

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic void dual_fault_end_checks();
    if (!dual_fault_on) return;
    if (dual_fault_expect_fire && !watch_fired)
      fail(dual_fault_kind, $sformatf("fault fired on core %0d", dual_fault_core), "never");
    if (dual_fault_late)
      $display("MEASURE dual_late_difference build=%s core=%0d value=%0d ahead_from=%0d rollbacks=%0d",
               cfg.build_name, dual_fault_core, dual_fault_diff_max, SlotDepth + 1, dm.rollbacks);

    // What each pair core still waits for when the program did not end
    if (!dm.safe && !stream_done())
      for (int c = 0; c < int'(NumCores); c++)
        if (dm.mask[c])
          $display("INFO core %0d at op %0d state %s halted %0d aw %0d w %0d unanswered writes %0d reads %0d",
                   c, cores[c].op_index, cores[c].state.name(), cores[c].halted,
                   cores[c].aw_queue.size(), cores[c].w_queue.size(), cores[c].write_words.size(),
                   cores[c].reads_open);
  endfunction
