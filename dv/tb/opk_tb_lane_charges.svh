// ============================================================================
// opk_tb_lane_charges.svh  Bus-lane charges, decisions and self test in sequences
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int CoverQuietOps = 32;
  localparam int CoverHandlerOps = 30;
  localparam int CoverWalkLimit = 4000;
  localparam int CoverWalkPoll = 40;

  bit          cover_on;
  string       cover_kind;
  int          cover_core;
  tb_fault_t   cover_fault_of_run;
  bit          walk_seen     [NumLanes];
  logic [15:0] walk_last     [NumLanes];

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Normal store followed by plain records only, so the core's later copies
  // on other lanes cannot meet its first charge
  function automatic int quiet_store(int from);
    for (int i = from; i + CoverQuietOps < prog.ops.size(); i++) begin
      bit quiet;
      if (!(prog.ops[i].kind == OP_REC && prog.ops[i].mem == MEM_STORE && !is_device(prog.ops[i].addr)))
        continue;
      quiet = 1;
      for (int k = i + 1; k <= i + CoverQuietOps; k++)
        if (!(prog.ops[k].kind inside {OP_REC, OP_STALL}) || prog.ops[k].mem != MEM_NONE ||
            prog.ops[k].rec.trap_valid)
          quiet = 0;
      if (quiet) return i;
    end
    return -1;
  endfunction

  // Timer tick whose handler runs plain records for a while before its
  // device write
  function automatic int long_tick(tb_gen gen, int delay);
    logic [63:0] epc;
    tb_op_t trap;
    int trap_index;
    gen.device_write(TimerAddr, 64'(delay));
    gen.alu_burst(6);
    epc = gen.pc;
    trap = gen.trap_op(1, TimerCause, epc);
    trap_index = gen.prog.ops.size();
    gen.pc = RamBase + 64'h100;
    gen.prog.add(trap);
    gen.alu_burst(CoverHandlerOps);
    gen.device_write(GateAddr, gen.xreg[gen.rand_range(1, 31)]);
    gen.mret_op(epc);
    gen.prog.ops[trap_index].skip_to = gen.prog.ops.size();
    gen.alu_burst(8);
    return trap_index;
  endfunction

  // Random program with a directed piece after its first third: a timer
  // tick with a long handler, or a stall skipped by a core that runs ahead
  // and then one store or line fill per cycle up to the slot depth
  function automatic tb_program cover_program(int length, string piece);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    special_op = -1;
    gen.prologue();
    gen.random_body(length / 3, 1);
    case (piece)
      "tick": special_op = long_tick(gen, 80);
      // Every core first stalls until its earlier requests are answered, so
      // the one that runs ahead has its whole outstanding limit free
      "stores": begin
        gen.stall_op(120);
        special_op = gen.prog.ops.size();
        gen.stall_op(60);
        for (int i = 0; i < SlotDepth; i++) gen.random_store();
        gen.stall_op(60);
      end
      "fills": begin
        gen.stall_op(120);
        special_op = gen.prog.ops.size();
        gen.stall_op(60);
        for (int i = 0; i < SlotDepth; i++) gen.fill_op();
        gen.stall_op(60);
        while (gen.open_fills.size() > 0) gen.use_op();
      end
      default: ;
    endcase
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = {"cover_", piece};
    return gen.prog;
  endfunction

  // Op whose record is retired in lane 1, a plain register write
  function automatic int lane1_op(int from);
    tb_model lanes;
    lanes = new(cfg, prog);
    lanes.build_streams();
    foreach (lanes.exp_ret_op[r]) begin
      tb_op_t op;
      op = prog.ops[lanes.exp_ret_op[r]];
      if (lanes.exp_ret_op[r] >= from && lanes.exp_lane[r] == 1 && op.kind == OP_REC &&
          op.mem == MEM_NONE && op.rec.rd_valid && !op.rec.trap_valid)
        return lanes.exp_ret_op[r];
    end
    return -1;
  endfunction

  function automatic void delayed_fault(int core, tb_fault_kind_e kind, int at, int bit_index,
                                      int delay);
    add_fault(core, kind, at, bit_index);
    if (faults.size() > 0) faults[faults.size()-1].delay = delay;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // cover_KIND_cC one fault of core C, cover_perm_LANE a permanent decision
  // of core 1 on LANE, cover_common_LANE two cores charged in one slot of
  // LANE, walk_resync and walk_dual the self test through sequences
  function automatic bit cover_setup(string test, string words[$]);
    string kind;
    int length;
    int from;
    cover_on = 0;
    cover_kind = "";
    cover_core = -1;
    length = 1500;
    if (test == "walk_resync") begin
      prog = make_random(length, "", 0);
      prologue(RegSelfTestRate, 32'd1);
      hold_domains(30, 30, 30);
      single_fault("flip_wb", 1, prog.ops.size() / 3);
      cover_kind = "walk_resync";
      add_result("walk");
    end else if (test == "walk_dual") begin
      string entry[$];
      entry = '{"dual", "entry"};
      void'(dual_setup("dual_entry", entry));
      prologue(RegSelfTestRate, 32'd1);
      cover_kind = "walk_dual";
      add_result("walk");
    end else if (words[0] == "cover" && words.size() == 3 && words[1] == "perm") begin
      // The permanent-fault run of the dual-mode harness on core 1, with
      // its fault moved to the lane under test
      string perm_words[$];
      tb_fault_kind_e kind_of_lane;
      int at;
      int bit_index;
      if (!(words[2] inside {"ret1", "aw", "w", "ar", "iack"})) return 0;
      perm_words = '{"perm", "c1"};
      void'(dual_setup("perm_c1", perm_words));
      from = prog.ops.size() / 6;
      bit_index = int'($urandom % Xlen);
      case (words[2])
        "ret1": begin
          kind_of_lane = FLT_FLIP_WB;
          at = lane1_op(from);
          if (Lanes < 2) fail("setup", "lane 1 in the build", "small build");
        end
        "aw", "ar": begin
          kind_of_lane = FLT_WRONG_ADDR;
          at = find_op(from, (words[2] == "aw") ? 1 : 2);
          bit_index = 6;
        end
        "w": begin
          kind_of_lane = FLT_FLIP_W;
          at = find_op(from, 1);
          if (at >= 0)
            bit_index = 8 * int'(prog.ops[at].addr % cfg.bus_bytes) +
                int'($urandom % (8 * prog.ops[at].size));
        end
        default: begin
          kind_of_lane = FLT_FLIP_IACK;
          at = find_op(from, 3);
          bit_index = int'($urandom % IrqCauseW);
        end
      endcase
      core_faults.delete();
      dm.tmr_charges.delete();
      static_fault(1, kind_of_lane, at, bit_index, 0);
      if (core_faults.size() > 0) cover_fault_of_run = core_faults[0];
      cover_kind = "perm";
      add_result("cover");
    end else if (words[0] == "cover" && words.size() == 3 && words[1] == "common") begin
      int at;
      prog = make_random(length, "", 0);
      from = prog.ops.size() / 3;
      case (words[2])
        "ar": begin
          at = find_op(from, 2);
          add_fault(1, FLT_WRONG_ADDR, at, 6);
          add_fault(2, FLT_WRONG_ADDR, at, 7);
        end
        "iack": begin
          at = find_op(from, 3);
          add_fault(1, FLT_FLIP_IACK, at, 0);
          add_fault(2, FLT_FLIP_IACK, at, 1);
        end
        default: return 0;
      endcase
      cover_kind = "common";
    end else if (words[0] == "cover" && words.size() >= 3 && words[words.size()-1].len() == 2 &&
               words[words.size()-1][0] == "c") begin
      kind = words[1];
      for (int i = 2; i < words.size() - 1; i++) kind = {kind, "_", words[i]};
      cover_core = words[words.size()-1].substr(1, 1).atoi();
      case (kind)
        "late_w": begin
          prog = make_random(length, "", 0);
          delayed_fault(cover_core, FLT_LATE_W, quiet_store(prog.ops.size() / 3), 0, 20);
        end
        // The core reaches the trap op well before the timer fires and
        // stalls past it, so it misses the interrupt that the others take
        "late_iack": begin
          prog = cover_program(length, "tick");
          delayed_fault(cover_core, FLT_LATE, special_op, 0, 200);
        end
        "lone_aw", "lone_w", "lone_iack", "ahead_iack": begin
          prog = make_random(length, "lone", 0);
          delayed_fault(cover_core, (kind == "lone_aw") ? FLT_SPURIOUS_AW : (kind == "lone_w") ?
                      FLT_SPURIOUS_W : FLT_SPURIOUS_IACK, special_op, 0,
                      (kind == "ahead_iack") ? SlotDepth : 1);
        end
        // Only the core with the largest offset gets the slot depth of
        // transfers ahead through the ready, at stagger 3
        "ahead_aw", "ahead_ar": begin
          cfg.stagger = 3;
          prologue(RegStagger, cfg.stagger);
          hold_domains(40, 55, 47);
          prog = cover_program(length, (kind == "ahead_aw") ? "stores" : "fills");
          add_fault(cover_core, FLT_RUN_AHEAD, special_op, 0);
          if (int'(cfg.outstanding) < SlotDepth)
            fail("setup", $sformatf("%0d outstanding requests per direction", SlotDepth), $sformatf(
                 "%0d in this build", cfg.outstanding));
        end
        "flip_iack": begin
          prog = make_random(length, "", 0);
          add_fault(cover_core, FLT_FLIP_IACK, find_op(prog.ops.size() / 3, 3),
                    int'($urandom % IrqCauseW));
        end
        default: return 0;
      endcase
      cover_kind = "single";
      add_result("cover");
    end else begin
      return 0;
    end
    cover_on = 1;
    $display("INFO cover test=%s kind=%s faults=%0d", test, cover_kind, faults.size());
    return 1;
  endfunction

  // ==========================================================================
  // Self-test walk
  // ==========================================================================

  // Reads every present lane: the position must match its count, and the
  // count never falls
  task automatic walk_read(string when, output logic [31:0] value[NumLanes]);
    for (int l = 0; l < int'(NumLanes); l++) begin
      value[l] = '0;
      if (!opk_lane_present(Cfg, l)) continue;
      reg_read(self_test_addr(l), value[l]);
      if (!walk_consistent(l, value[l]))
        sub_fail("walk", $sformatf("SELF_TEST[%0d] %s", l, when), $sformatf(
                 "%h", walk_expected(l, value[l][31:16])), $sformatf("%h", value[l]));
      if (walk_seen[l] && 16'(value[l][31:16] - walk_last[l]) >= 16'h8000)
        sub_fail("walk", $sformatf("SELF_TEST[%0d] count %s", l, when), $sformatf(
                 "at least %0d", walk_last[l]), $sformatf("%0d", value[l][31:16]));
      walk_seen[l] = 1;
      walk_last[l] = value[l][31:16];
    end
  endtask

  // Every present lane passes further positions after a sequence. With a
  // record limit the polls stop there, before the harness's next register
  // access.
  task automatic walk_moves(string when, int record_limit = -1);
    logic [31:0] first[NumLanes];
    logic [31:0] now[NumLanes];
    bit moved[NumLanes];
    bit all;
    int unsigned start;
    walk_read(when, first);
    start = cycle;
    foreach (moved[l]) moved[l] = !opk_lane_present(Cfg, l);
    do begin
      repeat (CoverWalkPoll) @(posedge clk);
      walk_read(when, now);
      all = 1;
      for (int l = 0; l < int'(NumLanes); l++) begin
        if (now[l][31:16] != first[l][31:16]) moved[l] = 1;
        if (!moved[l]) all = 0;
      end
    end while (!all && int'(cycle - start) < CoverWalkLimit &&
               (record_limit < 0 || int'(mon_count) < record_limit));
    for (int l = 0; l < int'(NumLanes); l++)
      if (!moved[l])
        sub_fail("walk", $sformatf("SELF_TEST[%0d] %s", l, when), $sformatf(
                 "positions passed within %0d cycles%s", CoverWalkLimit, (record_limit < 0) ? "" :
                 $sformatf(" and %0d records", record_limit)), $sformatf(
                 "count held at %0d", first[l][31:16]));
    $display("INFO cycle=%0d self-test walk passes positions %s, counts %0d %0d %0d %0d %0d %0d",
             cycle, when, now[0][31:16], now[1][31:16], now[2][31:16], now[3][31:16],
             now[4][31:16], now[5][31:16]);
  endtask

  function automatic int code_index(opk_fault_e kind);
    foreach (codes[i]) if (codes[i].kind == kind) return i;
    return -1;
  endfunction

  task automatic walk_resync_sequence();
    int unsigned start;
    walk_moves("before the fault");
    start = cycle;
    while (code_index(OPK_FAULT_RESYNC_DONE) < 0 && int'(cycle - start) < 20000) @(posedge clk);
    if (code_index(OPK_FAULT_RESYNC_DONE) < 0) begin
      sub_fail("walk", "resynchronization", "RESYNC_DONE code", "none");
      return;
    end
    hit("walk.after_resync");
    walk_moves("after the resynchronization");
  endtask

  // Entry by the dual-mode harness, two rollbacks and the rejoin here
  task automatic walk_dual_sequence();
    bit ok;
    walk_moves("before the entry", 150);
    while (dual_seq_busy) @(posedge clk);
    if (mode != OPK_MODE_DUAL) begin
      sub_fail("walk", "dual-mode entry", "mode 1", $sformatf("%0d", mode));
      return;
    end
    dual_seq_busy = 1;
    walk_moves("after the dual-mode entry");
    wait_records(int'(mon_count) + 150, 40000, ok);
    if (ok) inject_mismatch(0, "ret0", 4, ok);
    if (ok) wait_rollback(40000, ok);
    if (ok) walk_moves("after the first rollback");
    if (ok) wait_records(int'(mon_count) + 150, 40000, ok);
    if (ok) inject_mismatch(1, "w", 4, ok);
    if (ok) wait_rollback(40000, ok);
    if (ok) walk_moves("after the second rollback");
    if (ok) rejoin_by_register(8000, ok);
    if (ok) begin
      hit("walk.after_dual");
      walk_moves("after the rejoin");
    end
    if (!ok) sub_fail("walk", "dual-mode session", "entry, two rollbacks and rejoin", "stopped");
    if (ok && dm.rollbacks != 2)
      sub_fail("walk", "rollbacks", "2", $sformatf("%0d", dm.rollbacks));
    dual_seq_busy = 0;
  endtask

  // ==========================================================================
  // Code checks
  // ==========================================================================

  function automatic bit code_seen(opk_fault_code_t code, output int count);
    count = 0;
    foreach (codes[i]) if (codes[i] == code) count++;
    return count != 0;
  endfunction

  // Every charge of the deciding slot is coded once with its kind, lane and
  // bit, and the decision names the lowest lane charged
  function automatic void cover_check_charges(tb_model model, opk_fault_e decision);
    int count;
    int lowest;
    opk_fault_code_t code;
    if (!model.charge_known || model.charge_lanes.size() == 0) begin
      sub_fail("cover", "model prediction", "charges of the deciding slot", "none");
      return;
    end
    lowest = int'(NumLanes);
    foreach (model.charge_lanes[i]) begin
      code = make_code(model.charge_kind, model.code_core, int'(model.charge_lanes[i]),
                       (model.charge_kind == OPK_FAULT_VALUE) ? model.charge_bits[i] : 0);
      void'(code_seen(code, count));
      if (count != 1) sub_fail("cover", "disagreement code", code_text(code), $sformatf("%0d times", count));
      if (int'(model.charge_lanes[i]) < lowest) lowest = int'(model.charge_lanes[i]);
    end
    foreach (codes[i])
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE,
                                OPK_FAULT_NO_MAJORITY}) begin
        bit listed;
        listed = 0;
        foreach (model.charge_lanes[k]) if (codes[i].lane == model.charge_lanes[k]) listed = 1;
        if (!listed || codes[i].kind != model.charge_kind)
          sub_fail("cover", "disagreement codes of the deciding slot only", $sformatf(
                   "%s on %0d lanes", model.charge_kind.name(), model.charge_lanes.size()),
                   code_text(codes[i]));
      end
    code = make_code(decision, model.code_core, lowest, 0);
    void'(code_seen(code, count));
    if (count != 1) sub_fail("cover", "decision code", code_text(code), $sformatf("%0d times", count));
  endfunction

  task automatic cover_sequence();
    int unsigned start;
    start = cycle;
    while (!stream_done() && int'(cycle) < int'(cfg.max_cycles) - 1000) @(posedge clk);
    repeat (100) @(posedge clk);
    if (!stream_done()) begin
      sub_fail("cover", "voted streams", "complete", "not complete");
      return;
    end
    case (cover_kind)
      "single": cover_check_charges(model, OPK_FAULT_TRANSIENT);

      // The harness predicts these faults itself, so the model of the run
      // does not hold them
      "perm": begin
        tb_model perm_model;
        perm_model = new(cfg, prog);
        perm_model.faults.push_back(cover_fault_of_run);
        perm_model.predict();
        cover_check_charges(perm_model, OPK_FAULT_PERMANENT);
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    wait (running);
    if (cover_on && cover_kind != "common") begin
      foreach (walk_seen[l]) walk_seen[l] = 0;
      while (!rst_n) @(posedge clk);
      while (prologue_busy || (prologue_addr.size() > 0 && prologue_done_cycle < 0))
        @(posedge clk);
      repeat (4) @(posedge clk);
      register_busy = 1;
      case (cover_kind)
        "walk_resync": walk_resync_sequence();
        "walk_dual": walk_dual_sequence();
        default: cover_sequence();
      endcase
      foreach (codes[i])
        if (codes[i].kind == OPK_FAULT_SELF_TEST && cover_kind inside {"walk_resync", "walk_dual"})
          sub_fail("walk", "no SELF_TEST code", "none", code_text(codes[i]));
      register_busy = 0;
    end
  end
