// ============================================================================
// opk_tb_seq.svh  Resynchronization tests of the top-level testbench
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned ResyncBound = 3000;
  localparam int unsigned VotingAfter = 10000;

  tb_trace_map     trace_map;
  bit              seq_test;
  bit              seq_own_codes;
  string           seq_kind;
  int              seq_core;
  int              seq_expected;
  int              seq_rounds;
  int              seq_rounds_logged;
  int              seq_seen         [NumCores];
  int              seq_release_cycle;
  bit              seq_measure;
  string           seq_load;
  bit              seq_need_store;
  bit              seq_pc_diff;
  int              seq_no_ack_core;
  bit              seq_apb_busy;
  bit              seq_status_done;
  int              seq_pc6_op;
  int              seq_pc6_hold;
  int              seq_restore_cycle [NumCores];
  int              seq_ack_cycle     [NumCores];
  bit              seq_halted_prev   [NumCores];

  function automatic void seq_clear();
    seq_test = 0;
    seq_own_codes = 0;
    seq_kind = "";
    seq_core = -1;
    seq_expected = 0;
    seq_rounds = 0;
    seq_rounds_logged = 0;
    foreach (seq_seen[c]) seq_seen[c] = 0;
    seq_release_cycle = -1;
    seq_measure = 0;
    seq_load = "";
    seq_need_store = 0;
    seq_pc_diff = 0;
    seq_no_ack_core = -1;
    seq_apb_busy = 0;
    seq_status_done = 0;
    seq_pc6_op = -1;
    seq_pc6_hold = 0;
    foreach (seq_restore_cycle[c]) begin
      seq_restore_cycle[c] = -1;
      seq_ack_cycle[c] = -1;
      seq_halted_prev[c] = 0;
    end
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Warm lines and counter reads before and after the fault point, then a
  // body long enough for 10,000 cycles of three voting cores after it
  function automatic tb_program make_seq_program(int length, string special, bit counters,
                                                 output int fault_from);
    tb_seq_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    special_op = -1;
    gen.prologue();
    gen.random_body(300, 1);
    gen.warm_up(4);
    gen.seq_body(length / 5, counters);
    fault_from = gen.prog.ops.size();
    if (special == "run_ahead") begin
      special_op = gen.prog.ops.size();
      gen.stall_op(60);
      gen.alu_burst(48);
    end else if (special == "lone") begin
      special_op = gen.prog.ops.size();
      gen.stall_op(int'(cfg.hang_time) + 150);
      gen.alu_burst(8);
    end else if (special == "slow_r") begin
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      special_op = gen.prog.ops.size();
      gen.stall_op(150);
      while (gen.open_fills.size() > 0) gen.use_op();
    end else if (special == "slow_b") begin
      for (int i = 0; i < 3; i++) gen.random_store();
      special_op = gen.prog.ops.size();
      gen.stall_op(150);
    end else if (special == "fills") begin
      special_op = gen.prog.ops.size();
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      gen.alu_burst(12);
      while (gen.open_fills.size() > 0) gen.use_op();
    end else if (special == "fills_long") begin
      // The voting cores keep retiring while the drain waits for the fills
      special_op = gen.prog.ops.size();
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      gen.alu_burst(80);
      while (gen.open_fills.size() > 0) gen.use_op();
    end else if (special == "stores") begin
      // The fault comes first and the stores retire behind it, while the
      // plant holds the voted AW off
      gen.alu_burst(20);
      special_op = gen.prog.ops.size();
      gen.alu_burst(4);
      for (int i = 0; i < 8; i++) begin
        gen.random_store();
        gen.alu_burst(2);
      end
      gen.alu_burst(6);
    end
    for (int i = 0; i < 4; i++) gen.use_line(i);
    gen.seq_body(length, counters);
    gen.end_op();
    gen.prog.name = "resync";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // resync_KIND_cN, and the seq_ tests of the resynchronization rules
  function automatic bit seq_setup(string test, string words[$]);
    int from;
    int at;
    int length;
    length = 8000;
    seq_clear();
    if (words[0] == "resync" && words.size() >= 3) begin
      string special;
      seq_kind = words[1];
      for (int i = 2; i < words.size() - 1; i++) seq_kind = {seq_kind, "_", words[i]};
      seq_core = words[words.size()-1].substr(1, 1).atoi();
      special = "";
      if (seq_kind == "run_ahead") special = "run_ahead";
      else if (seq_kind == "lone_ar" || seq_kind == "lone_ret") special = "lone";
      else if (seq_kind == "slow_rready") special = "slow_r";
      else if (seq_kind == "slow_bready") special = "slow_b";
      prog = make_seq_program(length, special, 1, from);
      single_fault(seq_kind, seq_core, from);
      seq_expected = 1;
    end else if (test == "seq_counter_read") begin
      prog = make_seq_program(length, "", 1, from);
      seq_core = 1;
      single_fault("flip_wb", seq_core, from);
      seq_expected = 1;
    end else if (test == "seq_second_fault") begin
      // Line fills outstanding keep the sequence in its drain while core 0 fails
      prog = make_seq_program(length, "fills_long", 0, from);
      seq_core = 2;
      at = find_op(special_op, 0);
      add_fault(seq_core, FLT_FLIP_WB, at, int'($urandom % Xlen));
      add_fault(0, FLT_FLIP_WB, find_op(at + 40, 6), int'($urandom % Xlen));
    end else if (test == "seq_further_fault") begin
      prog = make_seq_program(length, "fills_long", 0, from);
      seq_core = 2;
      at = find_op(special_op, 0);
      add_fault(seq_core, FLT_FLIP_WB, at, int'($urandom % Xlen));
      add_fault(seq_core, FLT_FLIP_WB, find_op(at + 30, 0), int'($urandom % Xlen));
      seq_expected = 1;
    end else if (test == "seq_pc_diff") begin
      prog = make_seq_program(length, "", 0, from);
      seq_core = 2;
      single_fault("flip_wb", seq_core, from);
      seq_pc_diff = 1;
      seq_own_codes = 1;
    end else if (test == "seq_no_ack") begin
      prog = make_seq_program(length, "", 0, from);
      seq_core = 2;
      single_fault("flip_wb", seq_core, from);
      seq_no_ack_core = 0;
      seq_own_codes = 1;
    end else if (test == "seq_measure" || test == "seq_measure_bp") begin
      prog = make_seq_program(length, "fills", 0, from);
      seq_core = 2;
      add_fault(seq_core, FLT_FLIP_WB, find_op(special_op, 0), int'($urandom % Xlen));
      seq_expected = 1;
      seq_measure = 1;
      seq_load = $sformatf("%0dx%0d", cfg.outstanding, cfg.latency);
      if (test == "seq_measure_bp") begin
        bursty = 1;
        seq_load = {seq_load, "_backpressure"};
      end
    end else if (words[0] == "seq" && words.size() == 3 && words[2][0] == "s" &&
                 (words[1] == "pc1" || words[1] == "pc3" || words[1] == "pc6")) begin
      cfg.stagger = words[2].substr(1, 1).atoi();
      prologue(RegStagger, cfg.stagger);
      hold_domains(40, 55, 47);
      seq_expected = 1;
      if (words[1] == "pc1") begin
        prog = make_seq_program(length, "lone", 0, from);
        seq_core = 1;
        single_fault("lone_ar", seq_core, from);
      end else if (words[1] == "pc3") begin
        prog = make_seq_program(length, "", 0, from);
        seq_core = 2;
        single_fault("flip_wb", seq_core, from);
      end else begin
        prog = make_seq_program(length, "stores", 0, from);
        seq_core = 2;
        seq_pc6_op = special_op - 10;
        seq_pc6_hold = 160;
        add_fault(seq_core, FLT_FLIP_WB, find_op(special_op, 0), int'($urandom % Xlen));
        seq_need_store = 1;
      end
    end else begin
      return 0;
    end
    seq_test = 1;
    cfg.max_cycles = 60000;
    $display("INFO seq test=%s core=%0d kind=%s resyncs=%0d", test, seq_core,
             (faults.size() > 0) ? fault_name(faults[0].kind) : "none", seq_expected);
    return 1;
  endfunction

  // Acknowledge behaviour of the core models, after they are built
  function automatic void seq_cores();
    for (int c = 0; c < int'(NumCores); c++) cores[c].map = trace_map;
    if (!seq_test) return;
    if (cfg.test == "seq_pc3_s0" || cfg.test == "seq_pc3_s3") begin
      // The voting cores are alike, so they share one delay
      int delay;
      delay = int'($urandom % 4);
      for (int c = 0; c < int'(NumCores); c++) cores[c].ack_delay = delay;
      cores[seq_core].ack_delay = delay + 1 + int'($urandom % (2 * cfg.stagger + 3));
    end
    if (seq_pc_diff) cores[1].resume_pc_flip = 2;
    if (seq_no_ack_core >= 0) cores[seq_no_ack_core].never_ack = 1;
  endfunction

  // Model additions: the resynchronization and its codes
  function automatic void seq_predict();
    if (!seq_test) begin
      // A transient fault may be repaired by a resynchronization
      if (model.transient_expected && !model.safe_expected)
        model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b1;
      return;
    end
    if (seq_expected > 0) begin
      model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
      model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b1;
    end
    if (seq_pc_diff || seq_no_ack_core >= 0) begin
      model.safe_expected = 1;
      model.min_records = model.record_of_op(faults[0].at_op) + 1;
      if (seq_pc_diff) model.status_must[OPK_FAULT_COMMON_CAUSE] = 1'b1;
      else begin
        model.status_must[OPK_FAULT_WATCHDOG] = 1'b1;
        model.status_may[OPK_FAULT_COMMON_CAUSE] = 1'b1;
      end
      model.status_may |= model.status_must;
    end
  endfunction

  // ==========================================================================
  // Run-time hooks
  // ==========================================================================

  // Each restore of the cores: reads after it come from a cold L1, and the
  // three cores vote again once the last one is released
  function automatic void seq_after_cores();
    int done;
    for (int c = 0; c < int'(NumCores); c++) begin
      while (cores[c].port_errors.size() > 0)
        fail("core state port", "no protocol error", cores[c].port_errors.pop_front());
      while (cores[c].mcycle_errors.size() > 0)
        sub_fail("mcycle", "mcycle restored", "own count at the halt",
                 cores[c].mcycle_errors.pop_front());
      if (cores[c].halted && !seq_halted_prev[c]) seq_ack_cycle[c] = cycle;
      seq_halted_prev[c] = cores[c].halted;
      if (cores[c].restores > seq_seen[c]) begin
        seq_seen[c] = cores[c].restores;
        seq_restore_cycle[c] = cycle;
        if (seq_seen[c] > seq_rounds) begin
          seq_rounds = seq_seen[c];
          model.resume_reads(trace_map, cores[c].restore_k, int'(ar_count));
          $display("INFO cycle=%0d core %0d restored at record %0d, reads after it %0d", cycle, c,
                   cores[c].restore_k, model.exp_ar.size() - int'(ar_count));
        end else if (cores[c].restore_k != cores[0].restore_k) begin
          fail("restore point", $sformatf("record %0d as core 0", cores[0].restore_k),
               $sformatf("core %0d at record %0d", c, cores[c].restore_k));
        end
      end
    end
    done = (seq_rounds > 0);
    for (int c = 0; c < int'(NumCores); c++) if (seq_seen[c] < seq_rounds) done = 0;
    if (done && seq_rounds_logged < seq_rounds) begin
      seq_release_cycle = cycle;
      seq_rounds_logged = seq_rounds;
      $display("INFO cycle=%0d three cores released after resynchronization %0d", cycle,
               seq_rounds);

      // Released with offsets 0, S and 2S by rank
      for (int c = 1; c < int'(NumCores); c++)
        if (seq_restore_cycle[c] - seq_restore_cycle[0] != c * int'(cfg.stagger))
          fail($sformatf("core %0d release after the resynchronization", c), $sformatf(
               "%0d cycles after core 0", c * cfg.stagger), $sformatf(
               "%0d", seq_restore_cycle[c] - seq_restore_cycle[0]));
    end

    // PC-6: the plant holds the voted AW off from a few stores before the fault
    if (seq_pc6_op >= 0 && cfg.aw_hold_until == 0 && cores[0].op_index >= seq_pc6_op) begin
      cfg.aw_hold_from  = plant.now;
      cfg.aw_hold_until = plant.now + seq_pc6_hold;
    end
  endfunction

  // Counter reads of mcycle carry the value of the cores
  function automatic bit seq_record_value(int index, output logic [63:0] value);
    int op_index;
    op_index = model.exp_ret_op[index];
    if (prog.ops[op_index].counter != CsrMcycle) return 0;
    value = trace_map.counter_value.exists(op_index) ? trace_map.counter_value[op_index] : 'x;
    return 1;
  endfunction

  // STATUS once the cores are back: TMR, three voting, none excluded
  task automatic seq_status_check(string when);
    logic [31:0] rdata;
    seq_apb_busy = 1;
    reg_read(RegStatus, rdata);
    seq_apb_busy = 0;
    if (rdata != StatusRunning)
      fail($sformatf("STATUS %s", when), $sformatf("%h (three voting, none excluded)", StatusRunning),
           $sformatf("%h", rdata));
  endtask

  task automatic seq_monitor();
    while (seq_release_cycle < 0 || int'(cycle) < seq_release_cycle + 200) @(posedge clk);
    seq_status_check("after the resynchronization");
    seq_status_done = 1;
  endtask

  // ==========================================================================
  // End checks
  // ==========================================================================

  function automatic int seq_charge_cycle();
    int record;
    int latest;
    if (faults.size() == 0) return -1;
    if (faults[0].kind != FLT_FLIP_WB) return fault_inject_cycle;
    record = model.record_of_op(faults[0].at_op);
    latest = -1;
    for (int c = 0; c < int'(NumCores); c++) begin
      if (record >= ret_time[c].size()) return -1;
      if (int'(ret_time[c][record]) > latest) latest = int'(ret_time[c][record]);
    end
    return latest;
  endfunction

  task automatic seq_end_checks();
    int charge;
    charge = seq_charge_cycle();
    if (seq_expected > 0) begin
      if (seq_rounds != seq_expected)
        fail("resynchronizations", $sformatf("%0d", seq_expected), $sformatf("%0d", seq_rounds));
      else if (seq_release_cycle < 0)
        fail("release after the resynchronization", "three cores released", "not all released");
      else begin
        if (int'(end_cycle) - seq_release_cycle < int'(VotingAfter))
          fail("three voting cores after the resynchronization", $sformatf(
               "at least %0d cycles", VotingAfter), $sformatf("%0d", int'(end_cycle) - seq_release_cycle));
        if (!seq_status_done) fail("STATUS after the resynchronization", "read", "not read");
        seq_status_check("at the end");
        if (charge >= 0) begin
          int value;
          value = seq_release_cycle - charge;
          $display("INFO resynchronization from cycle %0d to %0d", charge, seq_release_cycle);
          if (seq_measure)
            $display("MEASURE resync_cycles build=%s load=%s value=%0d target=<=%0d",
                     cfg.build_name, seq_load, value, ResyncBound);
          if (value > int'(ResyncBound))
            fail("resynchronization time", $sformatf("<= %0d cycles", ResyncBound), $sformatf(
                 "%0d", value));
        end else if (seq_measure) begin
          fail("resynchronization time", "charge cycle of the fault", "none");
        end
      end
    end else if (seq_rounds != 0) begin
      fail("resynchronizations", "none completed", $sformatf("%0d", seq_rounds));
    end
    if (seq_need_store) begin
      bit waiting;
      waiting = 0;
      for (int c = 0; c < int'(NumCores); c++)
        if (c != seq_core && cores[c].store_waiting_at_halt) waiting = 1;
      if (!waiting)
        fail("PC-6 setup", "a retired store waiting for AW when halt arrives", "none");
    end
    if (seq_no_ack_core >= 0 && safe_seen && charge >= 0) begin
      int value;
      value = int'(safe_cycle) - charge;
      $display("MEASURE watchdog_cycles build=%s value=%0d target=%0d", cfg.build_name, value,
               ResyncBound);
      if (value < int'(ResyncBound) || value > int'(ResyncBound) + 24)
        fail("watchdog safe state", $sformatf("%0d to %0d cycles after the charge", ResyncBound,
             ResyncBound + 24), $sformatf("%0d", value));
    end
    // PC-3: where the acknowledge of core m falls against the other two
    if (cfg.test == "seq_pc3_s0" || cfg.test == "seq_pc3_s3") begin
      int latest;
      latest = -1;
      for (int c = 0; c < int'(NumCores); c++)
        if (c != seq_core && seq_ack_cycle[c] > latest) latest = seq_ack_cycle[c];
      if (seq_ack_cycle[seq_core] < 0)
        $display("INFO PC-3 core %0d was reset before it acknowledged", seq_core);
      else
        $display("INFO PC-3 core %0d acknowledged %0d cycles after the voting cores", seq_core,
                 seq_ack_cycle[seq_core] - latest);
    end

    // One halt and one invalidate of every core per resynchronization
    if (seq_expected > 0 && seq_rounds == seq_expected)
      for (int c = 0; c < int'(NumCores); c++) begin
        if (cores[c].halts != seq_expected)
          fail($sformatf("halt commands to core %0d", c), $sformatf("%0d", seq_expected),
               $sformatf("%0d", cores[c].halts));
        if (cores[c].invalidates != seq_expected)
          fail($sformatf("invalidates of core %0d", c), $sformatf("%0d", seq_expected),
               $sformatf("%0d", cores[c].invalidates));
      end
    for (int c = 0; c < int'(NumCores); c++)
      $display("INFO core %0d halts=%0d acknowledged=%0d restores=%0d invalidates=%0d refills=%0d", c,
               cores[c].halts, seq_ack_cycle[c], cores[c].restores, cores[c].invalidates,
               cores[c].refills);
  endtask

  // Codes of the sequence: one TRANSIENT and one RESYNC_DONE per
  // resynchronization on core m. A decision carries the lowest lane on which
  // its core was charged and no bit; RESYNC_DONE, WATCHDOG and a sequence
  // COMMON_CAUSE carry neither.
  function automatic void check_seq_codes();
    int transient;
    int done;
    int first;
    int lowest;
    bit common;
    bit watchdog;
    transient = 0;
    done = 0;
    first = -1;
    lowest = -1;
    common = 0;
    watchdog = 0;
    foreach (codes[i])
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE} &&
          int'(codes[i].core) == seq_core && (lowest < 0 || int'(codes[i].lane) < lowest))
        lowest = int'(codes[i].lane);
    foreach (codes[i]) begin
      case (codes[i].kind)
        OPK_FAULT_TRANSIENT: begin
          if (int'(codes[i].core) == seq_core && int'(codes[i].lane) == lowest &&
              codes[i].first_bit == 0)
            transient++;
          else if (int'(codes[i].core) == seq_core)
            code_fail($sformatf("TRANSIENT core %0d lane %0d bit 0", seq_core, lowest), $sformatf(
                      "lane %0d bit %0d", codes[i].lane, codes[i].first_bit));
        end
        OPK_FAULT_RESYNC_DONE: begin
          if (int'(codes[i].core) == seq_core && codes[i].lane == 0 && codes[i].first_bit == 0)
            done++;
          else
            code_fail($sformatf("RESYNC_DONE core %0d lane 0 bit 0", seq_core), $sformatf(
                      "core %0d lane %0d bit %0d", codes[i].core, codes[i].lane, codes[i].first_bit));
        end
        OPK_FAULT_COMMON_CAUSE, OPK_FAULT_NO_MAJORITY: begin
          common = 1;
          if (seq_pc_diff && (codes[i].core != OpkCoreNone || codes[i].lane != 0 ||
                              codes[i].first_bit != 0))
            code_fail("COMMON_CAUSE of the sequence with core 3, lane 0 and bit 0", $sformatf(
                      "%s core %0d lane %0d bit %0d", codes[i].kind.name(), codes[i].core,
                      codes[i].lane, codes[i].first_bit));
        end
        OPK_FAULT_WATCHDOG: begin
          watchdog = 1;
          if (codes[i].core != OpkCoreNone || codes[i].lane != 0 || codes[i].first_bit != 0)
            code_fail("WATCHDOG with core 3, lane 0 and bit 0", $sformatf(
                      "core %0d lane %0d bit %0d", codes[i].core, codes[i].lane, codes[i].first_bit));
        end
        OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE:
        if (first < 0) first = i;
        default: ;
      endcase
    end
    if (done != seq_expected)
      code_fail($sformatf("%0d RESYNC_DONE codes", seq_expected), $sformatf("%0d", done));
    if (transient != 1)
      code_fail($sformatf("one TRANSIENT code on core %0d", seq_core), $sformatf("%0d", transient));
    if (model.safe_expected && !common && !watchdog)
      code_fail("COMMON_CAUSE, NO_MAJORITY or WATCHDOG code", "none");
    if (!model.safe_expected && (common || watchdog))
      code_fail("no COMMON_CAUSE, NO_MAJORITY or WATCHDOG code", "one");
    if (seq_no_ack_core >= 0 && !watchdog) code_fail("WATCHDOG code", "none");
    if (seq_pc_diff && !common) code_fail("COMMON_CAUSE code for differing resume PCs", "none");
    if (seq_expected > 0)
      foreach (codes[i])
        if (!(codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE,
                                    OPK_FAULT_TRANSIENT, OPK_FAULT_RESYNC_DONE}) ||
            int'(codes[i].core) != seq_core)
          code_fail($sformatf("codes of the fault and resynchronization of core %0d only", seq_core),
                    $sformatf("%s core %0d", codes[i].kind.name(), codes[i].core));
    if (!seq_own_codes) return;

    // Differing resume PCs and the watchdog come after one flip_wb on core m
    if (first < 0) begin
      code_fail($sformatf("VALUE code of core %0d", seq_core), "none");
      return;
    end
    if (codes[first].kind != OPK_FAULT_VALUE || int'(codes[first].core) != seq_core ||
        codes[first].lane != model.code_lanes[0] || int'(codes[first].first_bit) != model.code_bit)
      code_fail($sformatf("VALUE core %0d lane %0d bit %0d", seq_core, model.code_lanes[0],
                          model.code_bit), $sformatf("%s core %0d lane %0d bit %0d",
                          codes[first].kind.name(), codes[first].core, codes[first].lane,
                          codes[first].first_bit));
    foreach (codes[i]) begin
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE} &&
          i != first)
        code_fail("one disagreement code", $sformatf("%s core %0d", codes[i].kind.name(),
                                                     codes[i].core));
      if (codes[i].kind == OPK_FAULT_PERMANENT) code_fail("no PERMANENT code", "PERMANENT");
    end
  endfunction
