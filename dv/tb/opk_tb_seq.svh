// ============================================================================
// opk_tb_seq.svh  Resynchronization tests of the top-level testbench
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned ResyncBound = 3000;
  localparam int unsigned VotingAfter = 10000;
  localparam int unsigned OverflowFaults = 7;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FillStallBackpressure = 18;

  tb_trace_map     trace_map;
  bit              seq_test;
  bit              seq_own_codes;
  string           seq_kind;
  int              seq_core;
  int              seq_expected;
  int              seq_rounds;
  int              seq_rounds_logged;
  int              seq_seen         [NumCores];
  int              seq_skipped      [NumCores];
  int              seq_round_core;
  int              seq_round_k;
  int              seq_release_cycle;
  bit              seq_measure;
  string           seq_load;
  bit              seq_need_store;
  bit              seq_pc_diff;
  int              seq_no_ack_core;
  bit              seq_pc1b;
  int              seq_overflow;
  int              seq_fault_ops     [$];
  bit              seq_reset_armed;
  int              seq_reset_delay;
  bit              seq_apb_busy;
  bit              seq_status_done;
  int              seq_pc6_op;
  int              seq_pc6_hold;
  int              seq_restore_cycle [NumCores];
  int              seq_ack_cycle     [NumCores];
  bit              seq_halted_prev   [NumCores];

  // Trace replay with one fault: records voted before the release, and the
  // voted streams kept for the comparison with the fault-free trace
  bit              seq_trace;
  int              seq_release_record;
  tb_ret_t         seq_voted_ret     [$];
  int              seq_voted_lane    [$];
  tb_ax_t          seq_voted_aw      [$];
  tb_w_t           seq_voted_w       [$];
  logic      [4:0] seq_voted_iack    [$];

  // Voted transactions accepted and completed at the chip-side port
  int unsigned     seq_ar_accepted   [$];
  int unsigned     seq_r_completed   [$];
  int unsigned     seq_aw_accepted   [$];
  int unsigned     seq_b_completed   [$];

  function automatic void seq_clear();
    seq_test = 0;
    seq_own_codes = 0;
    seq_kind = "";
    seq_core = -1;
    seq_expected = 0;
    seq_rounds = 0;
    seq_rounds_logged = 0;
    foreach (seq_seen[c]) seq_seen[c] = 0;
    foreach (seq_skipped[c]) seq_skipped[c] = 0;
    seq_round_core = -1;
    seq_round_k = -1;
    seq_release_cycle = -1;
    seq_measure = 0;
    seq_load = "";
    seq_need_store = 0;
    seq_pc_diff = 0;
    seq_no_ack_core = -1;
    seq_pc1b = 0;
    seq_overflow = 0;
    seq_fault_ops.delete();
    seq_reset_armed = 0;
    seq_reset_delay = 0;
    seq_apb_busy = 0;
    seq_status_done = 0;
    seq_pc6_op = -1;
    seq_pc6_hold = 0;
    seq_ar_accepted.delete();
    seq_r_completed.delete();
    seq_aw_accepted.delete();
    seq_b_completed.delete();
    seq_trace = 0;
    seq_release_record = -1;
    seq_voted_ret.delete();
    seq_voted_lane.delete();
    seq_voted_aw.delete();
    seq_voted_w.delete();
    seq_voted_iack.delete();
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
    end else if (special == "fills_held") begin
      // A stall of 18 cycles keeps the faulted record back, so that at 30 %
      // AR backpressure every voted AR is accepted before the charge (the
      // last one about 7 cycles late on average) while the first line, due
      // 40 cycles after its AR, has not yet returned.
      special_op = gen.prog.ops.size();
      for (int i = 0; i < int'(cfg.outstanding); i++) gen.fill_op();
      gen.stall_op(int'(FillStallBackpressure));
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

  // resync_KIND_cN, trace_KIND_cN, and the seq_ tests of the
  // resynchronization rules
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
    end else if (words[0] == "trace" && words.size() >= 3) begin
      // The trace given with +trace, one fault a third of the way in
      tb_trace_loader loader;
      seq_kind = words[1];
      for (int i = 2; i < words.size() - 1; i++) seq_kind = {seq_kind, "_", words[i]};
      seq_core = words[words.size()-1].substr(1, 1).atoi();
      seq_trace = 1;
      loader = new(cfg);
      prog = loader.load(cfg.trace);
      if (prog == null) begin
        fail("trace", "parsed trace", loader.error);
        prog = new();
      end else begin
        single_fault(seq_kind, seq_core, prog.ops.size() / 3);
      end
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
    end else if (test inside {"seq_no_ack", "seq_no_ack_s0", "seq_no_ack_s3"}) begin
      // The variants fault the leading core, whose wrong copy comes 2S
      // cycles before the copies that decide its slot
      if (test != "seq_no_ack") begin
        cfg.stagger = words[3].substr(1, 1).atoi();
        prologue(RegStagger, cfg.stagger);
        hold_domains(40, 55, 47);
      end
      prog = make_seq_program(length, "", 0, from);
      seq_core = (test == "seq_no_ack") ? 2 : 0;
      single_fault("flip_wb", seq_core, from);
      seq_no_ack_core = (test == "seq_no_ack") ? 0 : 1;
      seq_own_codes = 1;
    end else if (test == "seq_measure" || test == "seq_measure_bp") begin
      prog = make_seq_program(length, (test == "seq_measure_bp") ? "fills_held" : "fills", 0, from);
      seq_core = 2;
      add_fault(seq_core, FLT_FLIP_WB, find_op(special_op, 0), int'($urandom % Xlen));
      seq_expected = 1;
      seq_measure = 1;
      seq_load = $sformatf("%0dx%0d", cfg.outstanding, cfg.latency);
      if (test == "seq_measure_bp") begin
        bursty = 1;
        seq_load = {seq_load, "_backpressure"};
      end
    end else if (test == "fcu_overflow") begin
      // Transient faults in turn on the three cores, each after the previous
      // resynchronization, while the collection unit is held off
      length = 14000;
      prog = make_seq_program(length, "", 0, from);
      seq_overflow = int'(OverflowFaults);
      for (int i = 0; i < seq_overflow; i++) begin
        at = find_op(from + 500 * i, 0);
        seq_fault_ops.push_back(at);
        add_fault(i % 3, FLT_FLIP_WB, at, int'($urandom % Xlen));
      end
      seq_core = 0;
      seq_expected = seq_overflow;
      seq_own_codes = 1;
      fcu_hold = 1;
    end else if (test == "seq_reset_copy") begin
      // Block reset while the state is copied, then the run starts over
      prog = make_seq_program(length, "", 0, from);
      seq_core = 2;
      single_fault("flip_wb", seq_core, from);
      seq_expected = 1;
      seq_reset_armed = 1;
      seq_reset_delay = 2 + int'($urandom % 30);
      check_first_cycle = 1;
    end else if (words[0] == "seq" && words.size() == 3 && words[2][0] == "s" &&
                 (words[1] == "pc1" || words[1] == "pc1b" || words[1] == "pc3" ||
                  words[1] == "pc6")) begin
      cfg.stagger = words[2].substr(1, 1).atoi();
      prologue(RegStagger, cfg.stagger);
      hold_domains(40, 55, 47);
      seq_expected = 1;
      if (words[1] == "pc1") begin
        prog = make_seq_program(length, "lone", 0, from);
        seq_core = 1;
        single_fault("lone_ar", seq_core, from);
      end else if (words[1] == "pc1b") begin
        // Cores 0 and 2 hang at the stall where core 1 issues its lone AR
        prog = make_seq_program(length, "lone", 0, from);
        seq_core = 1;
        single_fault("lone_ar", seq_core, from);
        add_fault(0, FLT_HANG, special_op, 0);
        add_fault(2, FLT_HANG, special_op, 0);
        seq_expected = 0;
        seq_pc1b = 1;
        seq_own_codes = 1;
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

    // A trace keeps the cycle budget of the fault-free replay
    if (!seq_trace) cfg.max_cycles = 60000;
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
      // A transient fault in TMR mode is repaired by a resynchronization
      if (model.transient_expected && !model.safe_expected) begin
        model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
        model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b1;
      end
      return;
    end
    if (seq_expected > 0) begin
      model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
      model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b1;
    end
    if (seq_overflow > 0) seq_predict_overflow();
    if (leak_test) leak_predict();
    if (seq_pc1b) seq_predict_pc1b();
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

  // Faults repaired one after another: each charges its own lane once, and
  // every one raises a disagreement, a TRANSIENT and a RESYNC_DONE code. The
  // FIFO keeps the oldest codes, so the rest are lost.
  function automatic void seq_predict_overflow();
    model.safe_expected = 0;
    model.min_records = model.exp_ret.size();
    model.drop_record = -1;
    model.drop_count = 0;
    model.drop_aw = -1;
    model.w_check_limit = 0;
    model.same_slot = 0;
    model.common_lanes.delete();
    model.counters_known = 1;
    model.counter_exact = 1;
    foreach (model.exp_counter[c, l]) model.exp_counter[c][l] = 0;
    foreach (model.counter_from_codes[c]) model.counter_from_codes[c] = 0;
    foreach (faults[i]) begin
      int lane;
      lane = int'(model.value_lane(faults[i]));
      model.exp_counter[faults[i].core][lane] += 1;
    end
    model.status_must = '0;
    model.status_must[OPK_FAULT_VALUE] = 1'b1;
    model.status_must[OPK_FAULT_TRANSIENT] = 1'b1;
    model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b1;
    model.status_must[OPK_FAULT_OVERFLOW] = 1'b1;
    model.status_may = model.status_must;
    model.exp_lost = 3 * faults.size() - FifoDepth;
  endfunction

  // PC-1b: only the lone AR of core 1 is charged. Its resynchronization waits
  // for two halt acknowledges that never come, and nothing after the stall
  // is forwarded.
  function automatic void seq_predict_pc1b();
    model.safe_expected = 1;
    model.min_records = model.record_of_op(special_op);
    model.drop_record = -1;
    model.drop_count = 0;
    model.drop_aw = -1;
    model.w_check_limit = 0;
    model.same_slot = 0;
    model.code_core = seq_core;
    model.code_kinds = '{OPK_FAULT_LONE};
    model.code_lanes = '{OPK_LANE_AR};
    model.code_bit = 0;
    model.counters_known = 1;
    model.counter_exact = 1;
    foreach (model.exp_counter[c, l]) model.exp_counter[c][l] = 0;
    foreach (model.counter_from_codes[c]) model.counter_from_codes[c] = 0;
    model.exp_counter[seq_core][OPK_LANE_AR] = 1;
    model.status_must = '0;
    model.status_must[OPK_FAULT_LONE] = 1'b1;
    model.status_must[OPK_FAULT_TRANSIENT] = 1'b1;
    model.status_must[OPK_FAULT_WATCHDOG] = 1'b1;
    model.status_may = model.status_must;
    model.status_may[OPK_FAULT_COMMON_CAUSE] = 1'b1;
  endfunction

  // ==========================================================================
  // Run-time hooks
  // ==========================================================================

  // Each restore of the cores: reads after it come from a cold L1, and the
  // three cores vote again once the last one is released. The lowest core
  // released in a round leads it. Releases follow the rank, so a lower core
  // that is not restored by then is held in reset for the whole round (a
  // domain lost after the command) and counts as skipped.
  function automatic void seq_after_cores();
    int done;
    string released;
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
        if (seq_seen[c] + seq_skipped[c] > seq_rounds) begin
          seq_rounds = seq_seen[c] + seq_skipped[c];
          seq_round_core = c;
          seq_round_k = cores[c].restore_k;
          for (int lower = 0; lower < c; lower++)
            if (seq_seen[lower] + seq_skipped[lower] < seq_rounds) begin
              seq_skipped[lower]++;
              $display("INFO cycle=%0d core %0d left in reset in resynchronization %0d", cycle,
                       lower, seq_rounds);
            end
          model.resume_reads(trace_map, cores[c].restore_k, int'(ar_count));
          $display("INFO cycle=%0d core %0d restored at record %0d, reads after it %0d", cycle, c,
                   cores[c].restore_k, model.exp_ar.size() - int'(ar_count));
        end else if (cores[c].restore_k != seq_round_k) begin
          fail("restore point", $sformatf("record %0d as core %0d", seq_round_k, seq_round_core),
               $sformatf("core %0d at record %0d", c, cores[c].restore_k));
        end
      end
    end
    done = (seq_rounds > 0);
    for (int c = 0; c < int'(NumCores); c++)
      if (seq_seen[c] + seq_skipped[c] < seq_rounds) done = 0;
    if (done && seq_rounds_logged < seq_rounds) begin
      seq_release_cycle = cycle;
      seq_release_record = int'(mon_count);
      seq_rounds_logged = seq_rounds;
      released = "";
      for (int c = seq_round_core; c < int'(NumCores); c++)
        released = (c == seq_round_core) ? $sformatf("%0d", c) : $sformatf("%s %0d", released, c);
      $display("INFO cycle=%0d cores %s released after resynchronization %0d", cycle, released,
               seq_rounds);

      // Released with offsets 0, S and 2S by rank, kept by a core left in reset
      for (int c = seq_round_core + 1; c < int'(NumCores); c++)
        if (seq_restore_cycle[c] - seq_restore_cycle[seq_round_core] !=
            (c - seq_round_core) * int'(cfg.stagger))
          fail($sformatf("core %0d release after the resynchronization", c), $sformatf(
               "%0d cycles after core %0d", (c - seq_round_core) * cfg.stagger, seq_round_core),
               $sformatf("%0d", seq_restore_cycle[c] - seq_restore_cycle[seq_round_core]));
    end

    // Block reset a few cycles into the first state copy
    if (seq_reset_armed && core_sw_valid != '0 && reset_at < 0) begin
      reset_at = int'(cycle) + seq_reset_delay;
      $display("INFO cycle=%0d state copy under way, block reset at cycle %0d", cycle, reset_at);
    end

    // Collection unit ready again once the last resynchronization is done
    if (seq_overflow > 0 && fcu_hold && seq_rounds_logged == seq_overflow &&
        int'(cycle) >= seq_release_cycle + 100)
      fcu_hold = 0;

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
    wait (!leak_busy);
    seq_apb_busy = 1;
    reg_read(RegStatus, rdata);
    seq_apb_busy = 0;
    if (rdata != StatusRunning)
      fail($sformatf("STATUS %s", when), $sformatf("%h (three voting, none excluded)", StatusRunning),
           $sformatf("%h", rdata));
  endtask

  // After a block reset the block starts over: rounds, codes and the fault
  // point are counted afresh, the register file is back at its reset values,
  // and a register is read in the first cycle
  task automatic seq_after_reset();
    logic [31:0] rdata;
    seq_rounds = 0;
    seq_rounds_logged = 0;
    seq_release_cycle = -1;
    seq_round_core = -1;
    seq_round_k = -1;
    foreach (seq_seen[c]) begin
      seq_seen[c] = 0;
      seq_skipped[c] = 0;
      seq_restore_cycle[c] = -1;
      seq_ack_cycle[c] = -1;
      seq_halted_prev[c] = 0;
    end
    codes.delete();
    fault_inject_cycle = -1;
    signaled_code_cycle = -1;
    regs.reset();
    fork
      begin
        seq_apb_busy = 1;
        reg_read(RegLeakPeriod, rdata, 1);
        register_prologue();
        seq_apb_busy = 0;
      end
    join_none
  endtask

  task automatic seq_monitor();
    while (seq_release_cycle < 0 || int'(cycle) < seq_release_cycle + 200) @(posedge clk);
    seq_status_check("after the resynchronization");
    seq_status_done = 1;
  endtask

  always @(posedge clk) begin
    if (running && rst_n && seq_measure) begin
      if (m_ar_valid && m_ar_ready) seq_ar_accepted.push_back(cycle);
      if (m_r_valid && m_r_ready && m_r_last) seq_r_completed.push_back(cycle);
      if (m_aw_valid && m_aw_ready) seq_aw_accepted.push_back(cycle);
      if (m_b_valid && m_b_ready) seq_b_completed.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (running && rst_n && seq_trace) begin
      for (int l = 0; l < int'(Lanes); l++)
        if (mon_valid[l]) begin
          seq_voted_ret.push_back(mon_record(l));
          seq_voted_lane.push_back(l);
        end
      if (m_aw_valid && m_aw_ready) seq_voted_aw.push_back(voted_aw());
      if (m_w_valid && m_w_ready) seq_voted_w.push_back(voted_w());
      if (irq_ack_valid) seq_voted_iack.push_back(irq_ack_cause);
    end
  end

  // Transactions accepted up to and including cycle at, less those completed
  function automatic int seq_open_at(int unsigned accepted[$], int unsigned completed[$], int at);
    int open;
    open = 0;
    foreach (accepted[i]) if (int'(accepted[i]) <= at) open++;
    foreach (completed[i]) if (int'(completed[i]) <= at) open--;
    return open;
  endfunction

  // Last voted AR accepted up to the charge and first read completed after it
  function automatic void seq_read_margins(int charge);
    int last_accepted;
    int next_completed;
    last_accepted = -1;
    next_completed = -1;
    foreach (seq_ar_accepted[i])
      if (int'(seq_ar_accepted[i]) <= charge) last_accepted = int'(seq_ar_accepted[i]);
    foreach (seq_r_completed[i])
      if (int'(seq_r_completed[i]) > charge && next_completed < 0)
        next_completed = int'(seq_r_completed[i]);
    $display("INFO charge at cycle %0d, last voted AR accepted at cycle %0d, next read completed at cycle %0d",
             charge, last_accepted, next_completed);
  endfunction

  // ==========================================================================
  // End checks
  // ==========================================================================

  // Voted retire, AW, W and acknowledge streams of a trace run against a
  // model of the same trace without the fault. Reads are left to the
  // scoreboard, because the invalidate of the resynchronization fetches lines
  // again after the restore.
  function automatic void seq_trace_streams();
    tb_model clean;
    clean = new(cfg, prog);
    clean.predict();
    if (model.drop_record >= 0 || model.drop_aw >= 0 || model.w_check_limit || model.safe_expected)
      fail("prediction of one faulty core", "every slot forwarded", "slots dropped");

    // Retire records
    if (seq_voted_ret.size() != clean.exp_ret.size())
      fail("voted records", $sformatf("%0d of the fault-free trace", clean.exp_ret.size()),
           $sformatf("%0d", seq_voted_ret.size()));
    foreach (seq_voted_ret[i]) begin
      tb_ret_t expected;
      logic [63:0] counted;
      if (i >= clean.exp_ret.size()) break;
      expected = clean.exp_ret[i];
      if (seq_record_value(i, counted)) expected.rd_value = counted;
      expected.pc = expected.pc & cfg.xmask();
      expected.rd_value = expected.rd_value & cfg.xmask();
      expected.csr_value = expected.csr_value & cfg.xmask();
      if (seq_voted_ret[i] != expected || seq_voted_lane[i] != clean.exp_lane[i]) begin
        fail($sformatf("voted record %0d", i), $sformatf("%s lane %0d of the fault-free trace",
             hex_ret(expected), clean.exp_lane[i]), $sformatf("%s lane %0d", hex_ret(seq_voted_ret[i]),
             seq_voted_lane[i]));
        break;
      end
    end

    // Writes and acknowledges
    if (seq_voted_aw.size() != clean.exp_aw.size())
      fail("voted AW", $sformatf("%0d of the fault-free trace", clean.exp_aw.size()), $sformatf(
           "%0d", seq_voted_aw.size()));
    foreach (seq_voted_aw[i])
      if (i < clean.exp_aw.size() && seq_voted_aw[i] != clean.exp_aw[i]) begin
        fail($sformatf("voted AW %0d", i), hex_ax(clean.exp_aw[i]), hex_ax(seq_voted_aw[i]));
        break;
      end
    if (seq_voted_w.size() != clean.exp_w.size())
      fail("voted W", $sformatf("%0d of the fault-free trace", clean.exp_w.size()), $sformatf(
           "%0d", seq_voted_w.size()));
    foreach (seq_voted_w[i])
      if (i < clean.exp_w.size() && seq_voted_w[i] != clean.exp_w[i]) begin
        fail($sformatf("voted W %0d", i), hex_w(clean.exp_w[i]), hex_w(seq_voted_w[i]));
        break;
      end
    if (seq_voted_iack.size() != clean.exp_iack.size())
      fail("voted acknowledges", $sformatf("%0d of the fault-free trace", clean.exp_iack.size()),
           $sformatf("%0d", seq_voted_iack.size()));
    foreach (seq_voted_iack[i])
      if (i < clean.exp_iack.size() && seq_voted_iack[i] != clean.exp_iack[i]) begin
        fail($sformatf("voted acknowledge %0d", i), $sformatf("cause %0d", clean.exp_iack[i]),
             $sformatf("cause %0d", seq_voted_iack[i]));
        break;
      end
    $display("INFO voted streams against the fault-free trace: records=%0d aw=%0d w=%0d iack=%0d",
             seq_voted_ret.size(), seq_voted_aw.size(), seq_voted_w.size(), seq_voted_iack.size());
  endfunction

  // Lanes of a hang, once the hung core's state at the hang is known
  function automatic void seq_settle();
    if (faults.size() > 0 && faults[0].kind == FLT_HANG && !seq_pc1b)
      model.hang_settle(cores[faults[0].core].hang_pending);
    if (faults.size() > 0 && model.charge_known)
      hit($sformatf("charge.%s.predicted", fault_name(faults[0].kind)));
    else if (faults.size() > 0)
      hit($sformatf("charge.%s.open", fault_name(faults[0].kind)));
  endfunction

  function automatic int seq_charge_cycle();
    int record;
    int latest;
    if (faults.size() == 0 || seq_overflow > 0 || leak_test) return -1;

    // PC-1b: the first AR that core 1 transferred alone, plus the hang time
    if (seq_pc1b) begin
      int first;
      first = (ar_time[0].size() < ar_time[2].size()) ? ar_time[0].size() : ar_time[2].size();
      if (first >= ar_time[seq_core].size()) return -1;
      return int'(ar_time[seq_core][first]) + int'(cfg.hang_time);
    end
    if (faults[0].kind != FLT_FLIP_WB) return fault_inject_cycle;
    record = model.record_of_op(faults[0].at_op);
    latest = -1;
    for (int c = 0; c < int'(NumCores); c++) begin
      if (record >= ret_time[c].size()) return -1;
      if (int'(ret_time[c][record]) > latest) latest = int'(ret_time[c][record]);
    end
    return latest;
  endfunction

  // Fault at the core port: the wrong write-back of the faulty core, or
  // for PC-1b the lone AR of core 1
  function automatic int seq_fault_port();
    int record;
    if (faults.size() == 0) return -1;
    if (seq_pc1b) begin
      int first;
      first = (ar_time[0].size() < ar_time[2].size()) ? ar_time[0].size() : ar_time[2].size();
      return (first < ar_time[seq_core].size()) ? int'(ar_time[seq_core][first]) : -1;
    end
    record = model.record_of_op(faults[0].at_op);
    if (faults[0].kind != FLT_FLIP_WB || record >= ret_time[seq_core].size()) return -1;
    return int'(ret_time[seq_core][record]);
  endfunction

  // The safe state of a resynchronization that cannot end comes at most
  // 3,000 cycles after the fault at the core port. The ports show no
  // earlier point of the watchdog, so no lower bound is checked.
  function automatic void seq_watchdog_check(int charge);
    int fault;
    int value;
    fault = seq_fault_port();
    if (fault < 0) begin
      fail("watchdog safe state", "fault at the core port", "none");
      return;
    end
    if (!safe_seen) begin
      fail("watchdog safe state", $sformatf("by cycle %0d, %0d cycles after the fault at cycle %0d",
           fault + int'(ResyncBound), ResyncBound, fault), "none");
      return;
    end
    value = int'(safe_cycle) - fault;
    if (charge >= 0)
      $display("INFO watchdog safe state at cycle %0d, %0d cycles after the fault and %0d after the charge",
               safe_cycle, value, int'(safe_cycle) - charge);
    $display("MEASURE watchdog_cycles build=%s value=%0d target=<=%0d S=%0d from=fault at the core port",
             cfg.build_name, value, ResyncBound, cfg.stagger);
    if (value > int'(ResyncBound))
      fail("watchdog safe state", $sformatf("by cycle %0d, %0d cycles after the fault at cycle %0d",
           fault + int'(ResyncBound), ResyncBound, fault), $sformatf("cycle %0d (%0d cycles)",
           safe_cycle, value));
  endfunction

  task automatic seq_end_checks();
    int charge;
    charge = seq_charge_cycle();
    if (seq_trace) seq_trace_streams();
    if (seq_expected > 0) begin
      if (seq_rounds != seq_expected)
        fail("resynchronizations", $sformatf("%0d", seq_expected), $sformatf("%0d", seq_rounds));
      else if (seq_release_cycle < 0)
        fail("release after the resynchronization", "three cores released", "not all released");
      else begin
        // A trace is too short for the 10,000 cycles of the generated programs,
        // so its release must only come before its last record
        if (seq_trace) begin
          $display("INFO three cores voted %0d of %0d records in %0d cycles after the release",
                   int'(model.exp_ret.size()) - seq_release_record, model.exp_ret.size(),
                   int'(end_cycle) - seq_release_cycle);
          if (seq_release_record >= int'(model.exp_ret.size()))
            fail("three voting cores after the resynchronization", "release before the last record",
                 $sformatf("release after record %0d of %0d", seq_release_record,
                           model.exp_ret.size()));
        end else if (int'(end_cycle) - seq_release_cycle < int'(VotingAfter))
          fail("three voting cores after the resynchronization", $sformatf(
               "at least %0d cycles", VotingAfter), $sformatf("%0d", int'(end_cycle) - seq_release_cycle));
        if (!seq_status_done) fail("STATUS after the resynchronization", "read", "not read");
        seq_status_check("at the end");
        if (charge >= 0) begin
          int value;
          value = seq_release_cycle - charge;
          $display("INFO resynchronization from cycle %0d to %0d", charge, seq_release_cycle);
          if (seq_measure) begin
            int reads_open;
            int writes_open;
            reads_open = seq_open_at(seq_ar_accepted, seq_r_completed, charge);
            writes_open = seq_open_at(seq_aw_accepted, seq_b_completed, charge);
            seq_read_margins(charge);
            $display("MEASURE resync_cycles build=%s load=%s value=%0d target=<=%0d reads_open=%0d writes_open=%0d",
                     cfg.build_name, seq_load, value, ResyncBound, reads_open, writes_open);
            if (reads_open < int'(cfg.outstanding))
              fail("resynchronization load", $sformatf(
                   "%0d voted reads outstanding at the charging slot", cfg.outstanding),
                   $sformatf("%0d", reads_open));
          end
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
    if (seq_no_ack_core >= 0 || seq_pc1b) seq_watchdog_check(charge);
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
      $display("INFO core %0d halts=%0d acknowledged=%0d ack_delay=%0d restores=%0d invalidates=%0d refills=%0d stray_beats=%0d",
               c, cores[c].halts, seq_ack_cycle[c], cores[c].ack_delay, cores[c].restores,
               cores[c].invalidates, cores[c].refills, cores[c].stray_beats);
  endtask

  // Lane of a TRANSIENT or PERMANENT code: the lowest lane charged in the
  // cycle of the decision. Where the model leaves the deciding slot open,
  // the lowest lane of the disagreement codes naming the core stands in.
  function automatic int decision_lane(int core);
    int lowest;
    lowest = -1;
    if (model.charge_known && core == model.code_core) begin
      foreach (model.charge_lanes[i])
        if (lowest < 0 || int'(model.charge_lanes[i]) < lowest) lowest = int'(model.charge_lanes[i]);
      return lowest;
    end
    foreach (codes[i])
      if (codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE} &&
          int'(codes[i].core) == core && (lowest < 0 || int'(codes[i].lane) < lowest))
        lowest = int'(codes[i].lane);
    return lowest;
  endfunction

  // Disagreement codes of a core against the deciding slot of the model:
  // one code on every lane that disagrees there and none elsewhere
  function automatic void check_charge_codes(int core);
    if (!model.charge_known || core != model.code_core) return;
    for (int l = 0; l < int'(NumLanes); l++) begin
      int wanted;
      wanted = 0;
      foreach (model.charge_lanes[i]) if (int'(model.charge_lanes[i]) == l) wanted = 1;
      if (charge_codes(core, l) != wanted)
        code_fail($sformatf("%0d disagreement codes of core %0d on lane %0d", wanted, core, l),
                  $sformatf("%0d", charge_codes(core, l)));
    end
    foreach (codes[i]) begin
      int first_bit;
      if (!(codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE}) ||
          int'(codes[i].core) != core)
        continue;
      first_bit = 0;
      foreach (model.charge_lanes[k])
        if (codes[i].lane == model.charge_lanes[k] && model.charge_bits[k] >= 0)
          first_bit = model.charge_bits[k];
      if (codes[i].kind != model.charge_kind || int'(codes[i].first_bit) != first_bit)
        code_fail($sformatf("%s core %0d lane %0d bit %0d", model.charge_kind.name(), core,
                            codes[i].lane, first_bit), $sformatf("%s bit %0d",
                            codes[i].kind.name(), codes[i].first_bit));
    end
  endfunction

  // A single transient fault outside the sequence tests: one TRANSIENT on
  // the lane of its decision and one RESYNC_DONE, neither with a bit
  function automatic void check_decision_codes();
    int transient;
    int done;
    int lane;
    if (seq_test || seq_own_codes || model.faults.size() == 0 || model.faulty.size() != 1 ||
        model.safe_expected || !model.transient_expected)
      return;
    lane = decision_lane(model.code_core);
    transient = 0;
    done = 0;
    foreach (codes[i]) begin
      if (codes[i].kind == OPK_FAULT_TRANSIENT && int'(codes[i].core) == model.code_core) begin
        transient++;
        if (int'(codes[i].lane) != lane || codes[i].first_bit != 0)
          code_fail($sformatf("TRANSIENT core %0d lane %0d bit 0", model.code_core, lane), $sformatf(
                    "lane %0d bit %0d", codes[i].lane, codes[i].first_bit));
      end
      if (codes[i].kind == OPK_FAULT_RESYNC_DONE) begin
        done++;
        if (int'(codes[i].core) != model.code_core || codes[i].lane != 0 || codes[i].first_bit != 0)
          code_fail($sformatf("RESYNC_DONE core %0d lane 0 bit 0", model.code_core), $sformatf(
                    "core %0d lane %0d bit %0d", codes[i].core, codes[i].lane, codes[i].first_bit));
      end
    end
    if (transient != 1)
      code_fail($sformatf("one TRANSIENT code on core %0d", model.code_core), $sformatf("%0d", transient));
    if (done != 1) code_fail("one RESYNC_DONE code", $sformatf("%0d", done));
    check_charge_codes(model.code_core);
  endfunction

  // The FIFO keeps the 16 oldest codes, counts the rest in FAULT_LOST and
  // queues OVERFLOW once the collection unit takes codes again. A fault's
  // disagreement and decision may come in either order, its RESYNC_DONE last.
  task automatic check_overflow();
    logic [31:0] lost;
    logic [31:0] status;
    apb_result = "";
    reg_read(RegFaultLost, lost);
    reg_read(RegFaultStatus, status);
    if (lost != model.exp_lost)
      fail("FAULT_LOST", $sformatf("%0d", model.exp_lost), $sformatf("%0d", lost));
    if (!status[OPK_FAULT_OVERFLOW]) fail("FAULT_STATUS OVERFLOW", "1", "0");
    if (codes.size() != FifoDepth + 1)
      fail("fault codes after the hold", $sformatf("%0d oldest and OVERFLOW", FifoDepth), $sformatf(
           "%0d codes", codes.size()));
    for (int i = 0; i < codes.size() && i < int'(FifoDepth); i++) begin
      tb_fault_t fault;
      int lane;
      bit ok;
      string wanted;
      fault = faults[i / 3];
      lane = int'(model.value_lane(fault));
      if (i % 3 == 2) begin
        ok = codes[i].kind == OPK_FAULT_RESYNC_DONE && codes[i].lane == 0;
        wanted = $sformatf("RESYNC_DONE core %0d lane 0 bit 0", fault.core);
      end else begin
        if (codes[i].kind == OPK_FAULT_VALUE)
          ok = int'(codes[i].first_bit) == model.value_bit(fault);
        else ok = codes[i].kind == OPK_FAULT_TRANSIENT && codes[i].first_bit == 0;
        ok = ok && int'(codes[i].lane) == lane && !(i % 3 == 1 && codes[i].kind == codes[i-1].kind);
        wanted = $sformatf("VALUE core %0d lane %0d bit %0d and TRANSIENT core %0d lane %0d bit 0",
                           fault.core, lane, model.value_bit(fault), fault.core, lane);
      end
      if (!ok || int'(codes[i].core) != fault.core)
        fail($sformatf("fault code %0d", i), wanted, $sformatf("%s core %0d lane %0d bit %0d",
             codes[i].kind.name(), codes[i].core, codes[i].lane, codes[i].first_bit));
    end
    if (codes.size() > FifoDepth &&
        (codes[FifoDepth].kind != OPK_FAULT_OVERFLOW || codes[FifoDepth].core != OpkCoreNone ||
         codes[FifoDepth].lane != 0 || codes[FifoDepth].first_bit != 0))
      fail($sformatf("fault code %0d", FifoDepth), "OVERFLOW core 3 lane 0 bit 0", $sformatf(
           "%s core %0d lane %0d bit %0d", codes[FifoDepth].kind.name(), codes[FifoDepth].core,
           codes[FifoDepth].lane, codes[FifoDepth].first_bit));
  endtask

  // Codes of the sequence: one TRANSIENT and one RESYNC_DONE per
  // resynchronization on core m. A decision carries the lane of its
  // decision and no bit; RESYNC_DONE, WATCHDOG and a sequence COMMON_CAUSE
  // carry neither.
  function automatic void check_seq_codes();
    int transient;
    int done;
    int first;
    int lowest;
    bit common;
    bit watchdog;
    if (seq_overflow > 0 || leak_test) return;
    transient = 0;
    done = 0;
    first = -1;
    lowest = decision_lane(seq_core);
    common = 0;
    watchdog = 0;
    check_charge_codes(seq_core);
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
    if ((seq_no_ack_core >= 0 || seq_pc1b) && !watchdog) code_fail("WATCHDOG code", "none");
    if (seq_pc_diff && !common) code_fail("COMMON_CAUSE code for differing resume PCs", "none");
    if (seq_expected > 0)
      foreach (codes[i])
        if (!(codes[i].kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE,
                                    OPK_FAULT_TRANSIENT, OPK_FAULT_RESYNC_DONE}) ||
            int'(codes[i].core) != seq_core)
          code_fail($sformatf("codes of the fault and resynchronization of core %0d only", seq_core),
                    $sformatf("%s core %0d", codes[i].kind.name(), codes[i].core));
    if (!seq_own_codes) return;

    // Differing resume PCs and the watchdogs follow one disagreement of core m
    if (first < 0) begin
      code_fail($sformatf("%s code of core %0d", model.code_kinds[0].name(), seq_core), "none");
      return;
    end
    if (codes[first].kind != model.code_kinds[0] || int'(codes[first].core) != seq_core ||
        codes[first].lane != model.code_lanes[0] || int'(codes[first].first_bit) != model.code_bit)
      code_fail($sformatf("%s core %0d lane %0d bit %0d", model.code_kinds[0].name(), seq_core,
                          model.code_lanes[0], model.code_bit), $sformatf("%s core %0d lane %0d bit %0d",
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
