// ============================================================================
// opk_tb_dual_top.svh  Dual-mode, rejoin and rollback tests of the top bench
// ============================================================================

  import opk_tb_dual_pkg::*;

  // ==========================================================================
  // Test state
  // ==========================================================================

  bit              dual_on;
  bit              dual_seq_busy;
  string           dual_test;
  int              dual_s;
  bit              dual_reset_test;
  bit              dual_latency_check;
  bit              dual_safe_expected;
  bit              dual_counters;
  bit              dual_measure_run;
  bit              obs_frozen;
  tb_mode_model    dm;
  tb_dual_plant    dplant;

  // STATUS sequence bits against the sequences of the model
  int              stat_polls;
  bit              stat_rejoin_prev;
  bit              stat_rejoin_seen;
  int              stat_rejoin_polls;
  int              stat_rejoins_judged;
  int              stat_rejoin_from;
  int              stat_rejoin_closed;
  bit              stat_rollback_open;
  int              stat_rollback_from;
  int              stat_rollback_closed;
  int              stat_rollback_polls;
  bit              stat_rollback_high;
  int              stat_rollbacks_judged;
  bit              stat_resync_open;
  int              stat_resync_from;
  int              stat_resync_polls;
  bit              stat_resync_high;
  int              stat_resyncs_judged;
  int              stat_fired_prev;

  // Pair holds seen at the ports, for STATUS reads that meet a close
  localparam logic [31:0] VoteMaskField   = 32'h0000_001C;
  localparam int          StatusHoldGrace = 4;
  localparam int          StatusHoldTries = 4;
  logic [2:0]      pair_halt_open;
  int              pair_hold_last;

  // Plant settings applied at every start of the program
  bit              knob_defer;
  int unsigned     knob_r_latency;
  int unsigned     knob_b_latency;
  int unsigned     knob_aw_period;
  int unsigned     knob_aw_open;
  logic [63:0]     knob_slow_word;
  int unsigned     knob_slow_delay;
  int unsigned     knob_slow_count;
  logic [63:0]     knob_error_word;

  typedef struct {
    logic [1:0]  target;
    logic [11:0] index;
    logic [63:0] value;
    logic        priv;
  } mode_sw_t;

  // Port observer: absolute record position of each core
  int              obs_pos            [NumCores];
  bit              obs_rst_prev       [NumCores];
  bit              obs_halted_prev    [NumCores];
  bit              obs_qreqn_prev     [NumCores];
  bit              obs_rollback_kind  [NumCores];
  int              obs_release_time   [NumCores];
  int              obs_verified;
  int              obs_bracket;
  int              obs_candidate;
  bit              port_trace;
  mode_sw_t        obs_sw             [NumCores] [$];
  int              port_time          [NumCores] [int];
  int              run_out_cycles     [NumCores];
  int              power_off_cycles   [NumCores];
  opk_mode_e       mode_prev;
  int unsigned     qch_deny_seen      [NumCores];
  bit              qch_error_reported [NumCores];

  // Injected mismatch and rollback measurement. A mismatch of lane
  // LaneOpen may be decided on any lane, and its codes are checked by kind.
  localparam int   LaneOpen = -2;
  localparam int   RollbackBound = 400;
  localparam int   QchSyncCycles = 2;
  localparam int   RollbackLoad = int'(Cfg.outstanding) / 2;
  int              watch_core;
  int unsigned     watch_count;
  int              watch_op;
  tb_fault_t       watch_fault;
  bit              watch_mismatch;
  bit              watch_on_record;
  bit              watch_fired;
  bit              mismatch_pending;
  int              mismatch_record;
  int              mismatch_core;
  int              mismatch_fire;
  int              mismatch_cycle;
  int              rollback_resets;
  int              rollback_releases;
  int              rollback_cycles    [$];
  int              rollback_reads     [$];
  int              load_reads;
  bit              load_sampled;
  int              load_peak;
  int              ret_rewind;
  int              ret_rewind_slack;
  bit              iack_flip_armed;
  int              iack_flip_core;
  bit              pc_flip_armed;
  int              pc_flip_core;

  // Epoch rules at the leading pair core's port
  int              ep_retires;
  int              ep_writes;
  int              ep_dev_write;
  int              ep_dev_read;
  int              ep_idle;
  bit              ep_halt_sent;
  int              ep_max_retires;
  int              ep_max_writes;
  int              ep_closes;

  // Voted master in dual mode
  int unsigned     dual_aw_count;
  logic [63:0]     wr_open_word       [int]      [$];
  int              wr_open_total;
  bit              dev_ar_done        [int];

  // Dual-mode latency from the leading pair core
  bit              lat_on;
  int              lat_ret_time       [int];
  int unsigned     lat_ar_time        [$];
  int              lat_ret_max;
  int              lat_ar_max;
  bit              lat_ar_shown;

  int              dual_events;

  // ==========================================================================
  // Hooks called from the harness
  // ==========================================================================

  function automatic bit dual_active();
    return dual_on;
  endfunction

  function automatic bit dual_busy();
    return dual_on && dual_seq_busy;
  endfunction

  // The rollback latency run keeps its sequence going after a failure, so
  // that its figure is measured whatever failed before it
  function automatic bit dual_keep_going();
    return dual_busy() && dual_measure_run;
  endfunction

  function automatic bit dual_stop();
    return fail_count != 0 && !dual_measure_run;
  endfunction

  function automatic void mark_event();
    if (fault_inject_cycle < 0) fault_inject_cycle = cycle;
  endfunction

  function automatic bit same_record(tb_ret_t seen, tb_ret_t expected);
    expected.pc = expected.pc & cfg.xmask();
    expected.rd_value = expected.rd_value & cfg.xmask();
    expected.csr_value = expected.csr_value & cfg.xmask();
    return seen == expected;
  endfunction

  // Rewind of the monitor stream after a rollback, and the skip of the
  // group of a mismatched slot while its rollback is pending
  function automatic void dual_ret_seen(tb_ret_t seen);
    int size;
    bit seen_rewound;
    if (!dual_on) return;
    size = model.exp_ret.size();
    // A rewind may pass over the records of a slot that is not forwarded,
    // up to ret_rewind_slack of them
    for (int k = 0; k <= ret_rewind_slack && ret_rewind >= 0; k++) begin
      if (ret_rewind + k < size && same_record(seen, model.exp_ret[ret_rewind+k])) begin
        mon_count = ret_rewind + k;
        ret_rewind = -1;
        seen_rewound = 1;
      end
    end
    if (!seen_rewound && mismatch_pending && mon_count < size &&
                 !same_record(seen, model.exp_ret[mon_count])) begin
      for (int k = 1; k <= dual_fault_skip(); k++) begin
        if (mon_count + k < size && same_record(seen, model.exp_ret[mon_count+k])) begin
          mon_count += k;
          break;
        end
      end
    end
    if (lat_on && lat_ret_time.exists(int'(mon_count))) begin
      int latency;
      latency = int'(cycle) - lat_ret_time[int'(mon_count)];
      if (latency > lat_ret_max) lat_ret_max = latency;
    end
  endfunction

  // Bytes outside the strobes carry no data, and the store-hold drain need
  // not reproduce them
  function automatic bit dual_w_equal(tb_w_t seen, tb_w_t expected);
    if (!dual_on) return seen == expected;
    for (int b = 0; b < 16; b++) begin
      if (!expected.strb[b]) begin
        seen.data[8*b+:8] = '0;
        expected.data[8*b+:8] = '0;
      end
    end
    return seen == expected;
  endfunction

  // The read stream is not rewound at a rollback. Reads of the discarded
  // epoch did reach the chip, and each restore appends the reads of the
  // replay, refills included, after those already issued.
  function automatic void dual_ar_seen(tb_ax_t ax);
    if (!dual_on) return;
    if (mismatch_pending && ar_count + 1 < model.exp_ar.size() &&
                 ax != model.exp_ar[ar_count] && ax == model.exp_ar[ar_count+1]) begin
      ar_count++;
    end
    if (ar_count < model.exp_ar.size() && is_device(64'(model.exp_ar[ar_count].addr))) begin
      if (dev_ar_done.exists(int'(ar_count)))
        fail($sformatf("device read %0d on the voted master", ar_count), "issued once",
             "issued again");
      dev_ar_done[int'(ar_count)] = 1;
      // Write responses are counted by the port observer, which stops with the run
      if (mode == OPK_MODE_DUAL && !obs_frozen && wr_open_total != 0)
        fail("device read in dual mode", "after every older write response", $sformatf(
             "%0d writes unanswered", wr_open_total));
    end
  endfunction

  function automatic logic [4:0] dual_iack_flip(int core, bit valid);
    if (!dual_on || !iack_flip_armed || core != iack_flip_core || !valid) return '0;
    iack_flip_armed = 0;
    mismatch_pending = 1;
    mismatch_core = core;
    mismatch_fire = cycle;
    mismatch_cycle = cycle + 1 + ((core == dm.lead()) ? dm.stagger : 0);
    mismatch_record = -1;
    hit("dual.mismatch.iack");
    return 5'b00001;
  endfunction

  function automatic logic [63:0] dual_resume_pc_flip(int core);
    if (!dual_on || !pc_flip_armed || core != pc_flip_core) return '0;
    return 64'h10;
  endfunction

  function automatic bit dual_pair_may_fall();
    logic [31:0] mask;
    mask = signal_mask();
    if (dm.safe) return 1;
    for (int k = 0; k < int'(NumFaultKinds); k++) if (dm.allow_kind[k] && mask[k]) return 1;
    return 0;
  endfunction

  function automatic bit dual_pair_must_fall();
    logic [31:0] mask;
    mask = signal_mask();
    if (dm.safe) return 1;
    foreach (dm.needs[i]) if (mask[dm.needs[i].kind]) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Reference state at a record position
  // ==========================================================================

  function automatic logic [63:0] ref_register(int position, bit fp, int index);
    logic [63:0] value;
    value = '0;
    for (int r = 0; r < position && r < model.exp_ret.size(); r++) begin
      tb_ret_t rec;
      rec = model.exp_ret[r];
      if (rec.rd_valid && !rec.trap_valid && rec.rd_fp == fp && int'(rec.rd_idx) == index)
        value = rec.rd_value;
    end
    return fp ? value : (value & cfg.xmask());
  endfunction

  // Retires before a record position, trap records not counted
  function automatic logic [63:0] ref_minstret(int position);
    logic [63:0] count;
    count = '0;
    for (int r = 0; r < position && r < model.exp_ret.size(); r++)
      if (!model.exp_ret[r].trap_valid) count++;
    return count & cfg.xmask();
  endfunction

  // Restored state must be that of the voted stream at the restore point.
  // A core held in reset may take two copies without a falling reset between
  // them (a loss in the rejoin copy, then the resynchronization), and a later
  // write replaces an earlier one, so only the last write of each register,
  // CSR and the PC is checked, and each of them must be present.
  function automatic void check_state_writes(int core, int position);
    mode_sw_t    final_write [int];
    logic [11:0] csrs        [$];
    string       missing;

    // Last write of each target and index
    foreach (obs_sw[core][i]) begin
      logic [11:0] index;
      index = (obs_sw[core][i].target == 2'd3) ? 12'd0 : obs_sw[core][i].index;
      final_write[{obs_sw[core][i].target, index}] = obs_sw[core][i];
    end

    // Final values
    foreach (final_write[key]) begin
      mode_sw_t item;
      item = final_write[key];
      case (item.target)
        2'd0, 2'd1: begin
          logic [63:0] expected;
          if (item.target == 2'd0 && item.index == 0) continue;
          expected = ref_register(position, item.target == 2'd1, int'(item.index));
          if (item.target == 2'd0) item.value = item.value & cfg.xmask();
          if (item.value != expected)
            fail($sformatf("core %0d state write %s%0d at record %0d", core,
                           (item.target == 2'd1) ? "f" : "x", item.index, position), $sformatf(
                 "%h", expected), $sformatf("%h", item.value));
        end
        2'd2: begin
          if (item.index == CsrMinstret && (item.value & cfg.xmask()) != ref_minstret(position))
            fail($sformatf("core %0d restored minstret at record %0d", core, position), $sformatf(
                 "%0d", ref_minstret(position)), $sformatf("%0d", item.value & cfg.xmask()));
          if (item.index == CsrMinstret) mode_test_minstret_written(core, position, item.value);
        end
        2'd3: begin
          if (position < model.exp_ret.size() &&
              (item.value & cfg.xmask()) != (model.exp_ret[position].pc & cfg.xmask()))
            fail($sformatf("core %0d restored PC at record %0d", core, position), $sformatf(
                 "%h", model.exp_ret[position].pc & cfg.xmask()), $sformatf("%h", item.value));
          if (item.priv !== 1'b1)
            fail($sformatf("core %0d restored privilege", core), "machine", "user");
        end
        default: ;
      endcase
    end

    // Complete restore
    missing = "";
    for (int r = 1; r < 32; r++)
      if (!final_write.exists({2'd0, 12'(r)})) missing = {missing, $sformatf(" x%0d", r)};
    if (cfg.has_fp)
      for (int r = 0; r < 32; r++)
        if (!final_write.exists({2'd1, 12'(r)})) missing = {missing, $sformatf(" f%0d", r)};
    restored_csrs(cfg, csrs);
    csrs.push_back(CsrMcycle);
    csrs.push_back(CsrMinstret);
    foreach (csrs[i])
      if (!final_write.exists({2'd2, csrs[i]})) missing = {missing, $sformatf(" csr %h", csrs[i])};
    if (!final_write.exists({2'd3, 12'd0})) missing = {missing, " PC"};
    if (missing != "")
      fail($sformatf("core %0d state writes at record %0d", core, position),
           "every register, CSR and the PC", {"released without", missing});
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  function automatic void dual_defaults();
    dual_on = 1;
    dual_seq_busy = 1;
    dual_reset_test = 0;
    dual_latency_check = 0;
    dual_safe_expected = 0;
    dual_measure_run = 0;
    knob_defer = 0;
    knob_r_latency = cfg.latency;
    knob_b_latency = cfg.latency;
    knob_aw_period = 0;
    knob_aw_open = 0;
    knob_slow_word = '1;
    knob_slow_delay = 0;
    knob_slow_count = 0;
    knob_error_word = '1;
    watch_core = -1;
    iack_flip_armed = 0;
    pc_flip_armed = 0;
    rollback_cycles.delete();
    rollback_reads.delete();
    load_peak = 0;
    dual_events = 0;
    lat_ret_max = -1;
    lat_ar_max = -1;
    ep_max_retires = 0;
    ep_max_writes = 0;
    ep_closes = 0;
    cfg.max_cycles = 400000;
  endfunction

  function automatic void static_fault(int core, tb_fault_kind_e kind, int at, int bit_index,
                                       bit is_mismatch);
    tb_fault_t fault;
    if (at < 0) begin
      fail("setup", "fault position", "none in program");
      return;
    end
    fault.core = core;
    fault.kind = kind;
    fault.at_op = at;
    fault.bit_index = bit_index;
    fault.reg_index = 0;
    fault.delay = 20;
    core_faults.push_back(fault);
    if (!is_mismatch) dm.tmr_charge(fault);
    watch_core = core;
    watch_count = 0;
    watch_op = at;
    watch_fault = fault;
    watch_mismatch = is_mismatch;
    watch_fired = 0;
    watch_on_record = kind != FLT_WRONG_ADDR || prog.ops[at].mem == MEM_STORE;
    hit($sformatf("fault.c%0d.%s", core, fault_name(kind)));
  endfunction

  // Directed words lie above the regions of the random loads and stores
  localparam logic [63:0] DirectedBase = 64'h8003_0000;

  // Random program with a directed piece placed after the dual-mode entry
  function automatic tb_program dual_program(string piece, int length);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(length / 3, 1);
    special_op = gen.prog.ops.size();
    for (int k = 0; k < 6; k++) begin
      logic [63:0] word;
      word = DirectedBase + 64'(k * 256);
      case (piece)
        "two_writes": two_writes_one_word(gen, word);
        "gate": gate_write_read(gen);
        "store_load_close": begin
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'h77, 6));
          gen.device_write(GateAddr, mix(word, 64'h99, 7));
          ref_load(gen, word, int'(Xlen / 8));
        end
        "same_word_ids": begin
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'hA1, 8));
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'hB2, 9));
          gen.alu_burst(20);
          gen.device_write(GateAddr, mix(word, 64'hC3, 10));
          gen.alu_burst(6);
          ref_load(gen, word, int'(Xlen / 8));
        end
        "stores_device_load": stores_then_device_load(gen, word);
        "store_run": if (k == 0) store_run(gen, word, 120);
        "store_close": begin
          value_store(gen, word, int'(Xlen / 8), mix(word, 64'hD4, 11));
          gen.device_write(GateAddr, mix(word, 64'hE5, 12));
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

  // Op of a piece position in the program, from the directed part
  function automatic int piece_op(int from, int which);
    for (int i = from; i < prog.ops.size(); i++) begin
      tb_op_t op;
      op = prog.ops[i];
      case (which)
        // Store just before a device write
        0: if (op.mem == MEM_STORE && !is_device(op.addr) && i + 1 < prog.ops.size() &&
               prog.ops[i+1].mem == MEM_STORE && is_device(prog.ops[i+1].addr)) return i;
        // Store just before a torque read
        1: if (op.mem == MEM_STORE && !is_device(op.addr) && i + 1 < prog.ops.size() &&
               prog.ops[i+1].mem == MEM_LOAD && is_device(prog.ops[i+1].addr)) return i;
        // Plain record right after a device write
        2: if (i > 0 && prog.ops[i-1].mem == MEM_STORE && is_device(prog.ops[i-1].addr) &&
               op.kind == OP_REC && op.mem == MEM_NONE && op.rec.rd_valid && !op.rec.trap_valid)
          return i;
        default: return i;
      endcase
    end
    return -1;
  endfunction

  function automatic int stagger_of(string words[$]);
    string last;
    last = words[words.size()-1];
    if (last.len() == 2 && last[0] == "s" && last[1] >= "0" && last[1] <= "3") return last[1] - "0";
    return 2;
  endfunction

  function automatic bit dual_setup(string test, string words[$]);
    string base;
    int length;
    bit known;
    base = words[0];
    if (dual_fault_setup(test, words)) return 1;
    if (power_loss_setup(test, words)) return 1;
    if (!(base inside {"dual", "perm", "rollback", "mode", "pc2", "pc4", "pc5", "pc7", "pc7b",
                       "pc8", "pc8b", "pc9", "pc10", "pc11", "pc12", "pc12b", "pc13", "pc14"}) &&
        !(base == "reset" && words.size() == 2 && words[1] inside {"dual", "entry", "rollback",
                                                                  "rejoin", "resync", "close",
                                                                  "start"}))
      return 0;
    dual_defaults();
    dual_s = stagger_of(words);
    if (rollback_test_name(test)) dual_s = RollbackStagger;
    dual_test = test;
    if (words.size() > 1 && words[words.size()-1].len() == 2 && words[words.size()-1][0] == "s" &&
        words[words.size()-1][1] >= "0" && words[words.size()-1][1] <= "3")
      dual_test = test.substr(0, test.len() - 4);
    dual_reset_test = base == "reset";
    length = 3000;
    known = 1;
    dm = new(dual_s);
    dm.bucket_inc = 16;
    dm.pair_threshold = 64;
    if (dual_s != 2) begin
      cfg.stagger = dual_s;
      prologue(RegStagger, dual_s);
      hold_domains(40, 55, 47);
    end
    prologue(RegLeakPeriod, 32'hFFFF);

    case (dual_test)
      "dual_entry", "dual_exit", "dual_rejoin_qactive", "dual_deny_entry", "dual_deny_edge",
      "dual_qch_random", "mode_rejoin", "reset_dual", "reset_entry", "reset_rejoin", "pc7",
      "pc7b": prog = make_random(length, "", 0);
      "dual_two_writes": prog = dual_program("two_writes", length);
      "dual_dev_load": prog = dual_program("gate", length);
      "pc9": prog = dual_program("same_word_ids", length);
      "pc10", "pc11": prog = dual_program("store_load_close", length);
      "pc12": prog = dual_program("gate", length);
      "pc12b": prog = dual_program("stores_device_load", length);
      "pc13": prog = dual_program("store_run", length);
      "pc14", "pc4", "dual_bus_error": prog = dual_program("store_close", length);
      "rollback_latency", "rollback_latency_no_bp": prog = rollback_program(RollbackLength);
      "rollback_watchdog": prog = make_random(length, "fills", 0);
      default: begin
        if (base == "perm" || base == "dual" || base == "mode" || base == "reset" ||
            base == "pc2" || base == "pc5" || base == "pc8" || base == "pc8b")
          prog = make_random(length, "fills", 0);
        else known = 0;
      end
    endcase
    if (!known) begin
      fail("setup", "known dual-mode test", test);
      prog = new();
      return 1;
    end

    // Per-test settings before the run
    if (dual_test == "perm_second") begin
      prologue(RegBucketThreshold, 32'h10);
      prologue(RegPairThreshold, 32'h10);
      dm.pair_threshold = 16;
      dual_safe_expected = 1;
      static_fault(0, FLT_FLIP_WB, find_op(prog.ops.size() / 6, 0), int'($urandom % Xlen), 0);
    end else if (base == "perm" && words.size() >= 2) begin
      int core;
      core = words[1].substr(1, 1).atoi();
      prologue(RegBucketThreshold, 32'h10);
      static_fault(core, FLT_FLIP_WB, find_op(prog.ops.size() / 6, 0), int'($urandom % Xlen), 0);
      dual_latency_check = 1;
    end
    if (base == "dual" || base == "rollback" || base == "mode") begin
      prologue(RegPairThreshold, 32'h100);
      dm.pair_threshold = 256;
    end
    case (dual_test)
      "pc2": begin
        int at;
        prologue(RegBucketThreshold, 32'h10);
        at = find_op(prog.ops.size() / 6, 0);
        static_fault(0, FLT_FLIP_WB, at, int'($urandom % Xlen), 0);
        begin
          tb_fault_t second;
          second.core = 1;
          second.kind = FLT_FLIP_WB;
          second.at_op = find_op(at + 3, 0);
          second.bit_index = int'($urandom % Xlen);
          second.reg_index = 0;
          second.delay = 20;
          core_faults.push_back(second);
          dm.tmr_charge(second);
        end
        dual_safe_expected = 1;
      end
      "dual_rejoin_qactive": prologue(RegControl, 32'h1);
      "reset_start": hold_domains(40, 55, 47);
      "rollback_latency": begin
        bursty = 1;
        dual_measure_run = 1;
      end
      "rollback_latency_no_bp": dual_measure_run = 1;
      "pc9": begin
        knob_defer = 1;
        knob_slow_word = StoreBase + 64'h8000;
        knob_slow_delay = 50;
        knob_slow_count = 1;
      end
      "pc10": begin
        knob_defer = 1;
        knob_b_latency = 20;
        knob_r_latency = 60;
      end
      "pc11": begin
        knob_defer = 1;
        knob_aw_period = 64;
        knob_aw_open = 4;
      end
      "pc12": knob_b_latency = 50;
      "pc12b": static_fault(1, FLT_FLIP_WB, piece_op(special_op, 1), int'($urandom % Xlen), 1);
      "pc14": static_fault(1, FLT_FLIP_W, piece_op(special_op, 0), 3, 1);
      "pc4": static_fault(1, FLT_FLIP_WB, piece_op(special_op, 2), int'($urandom % Xlen), 1);
      "dual_bus_error": knob_error_word = DirectedBase;
      "rollback_watchdog": dual_safe_expected = 1;
      default: ;
    endcase
    mode_power_setup();
    dual_counters = 1;
    add_result("counters");
    add_result("status");

    // Epoch rules report apart, so that a close in the wrong place does not
    // hide the rest of the run
    add_result("epoch");
    return 1;
  endfunction

  function automatic void dual_start_run();
    if (!dual_on) return;
    model.safe_expected = dual_safe_expected;
    model.min_records = 0;
    dplant = new(cfg, prog);
    dplant.defer_writes = knob_defer;
    dplant.r_latency = knob_r_latency;
    dplant.b_latency = knob_b_latency;
    dplant.aw_period = knob_aw_period;
    dplant.aw_open = knob_aw_open;
    dplant.slow_word = knob_slow_word;
    dplant.slow_delay = knob_slow_delay;
    dplant.slow_left = knob_slow_count;
    dplant.error_word = knob_error_word;
    dplant.error_left = (knob_error_word != '1) ? 1 : 0;
    plant = dplant;
    for (int c = 0; c < int'(NumCores); c++) begin
      obs_pos[c] = 0;
      obs_rst_prev[c] = 0;
      obs_halted_prev[c] = 0;
      obs_qreqn_prev[c] = 1;
      obs_rollback_kind[c] = 0;
      obs_release_time[c] = -1000;
      obs_sw[c].delete();
      port_time[c].delete();
      run_out_cycles[c] = 0;
      power_off_cycles[c] = 0;
      qch_deny_seen[c] = qch_denies(c);
      qch_error_reported[c] = 0;
    end
    obs_verified = 0;
    obs_frozen = 0;
    obs_bracket = -1;
    obs_candidate = -1;
    port_trace = $test$plusargs("port_trace");
    mismatch_pending = 0;
    mismatch_cycle = -1;
    load_sampled = 0;
    rollback_resets = 0;
    rollback_releases = 0;
    ret_rewind = -1;
    ret_rewind_slack = 0;
    ep_retires = 0;
    ep_writes = 0;
    ep_dev_write = -1;
    ep_dev_read = -1;
    ep_idle = 0;
    ep_halt_sent = 0;
    dual_aw_count = 0;
    dual_fault_start_run();
    wr_open_word.delete();
    wr_open_total = 0;
    dev_ar_done.delete();
    lat_on = 0;
    lat_ret_time.delete();
    lat_ar_time.delete();
    lat_ar_shown = 0;
    epoch_rate_start();
    mode_prev = OPK_MODE_TMR;
    if (dm != null) dm.reset();
    status_track_start();
  endfunction

  // ==========================================================================
  // Port observer and checks, every cycle
  // ==========================================================================

  function automatic bit qch_powered(int core);
    case (core)
      0: return qch[0].powered;
      1: return qch[1].powered;
      default: return qch[2].powered;
    endcase
  endfunction

  function automatic bit qch_lost(int core);
    case (core)
      0: return qch[0].forbidden;
      1: return qch[1].forbidden;
      default: return qch[2].forbidden;
    endcase
  endfunction

  function automatic opk_qch_state_e qch_state(int core);
    case (core)
      0: return qch[0].state;
      1: return qch[1].state;
      default: return qch[2].state;
    endcase
  endfunction

  function automatic int unsigned qch_denies(int core);
    case (core)
      0: return qch[0].denies;
      1: return qch[1].denies;
      default: return qch[2].denies;
    endcase
  endfunction

  function automatic string qch_error(int core);
    case (core)
      0: return (qch[0].errors != 0) ? qch[0].error_text : "";
      1: return (qch[1].errors != 0) ? qch[1].error_text : "";
      default: return (qch[2].errors != 0) ? qch[2].error_text : "";
    endcase
  endfunction

  function automatic bit in_dual();
    return dm.mode == OPK_MODE_DUAL && mode == OPK_MODE_DUAL;
  endfunction

  // Classify the record at a position for the epoch rules
  function automatic void epoch_record(int position);
    tb_op_t op;
    if (position < 0 || position >= model.exp_ret_op.size()) return;
    op = prog.ops[model.exp_ret_op[position]];
    ep_retires++;
    if (op.mem == MEM_STORE) begin
      ep_writes++;
      if (is_device(op.addr) && ep_dev_write < 0) ep_dev_write = position;
    end
    if (op.kind == OP_IRQ && ep_dev_write < 0) ep_dev_write = position;
    if (op.mem == MEM_LOAD && is_device(op.addr)) ep_dev_read = position;
  endfunction

  function automatic void epoch_boundary(int boundary);
    int length;
    length = int'(regs.read(RegEpochLen));
    ep_closes++;
    if (ep_retires > ep_max_retires) ep_max_retires = ep_retires;
    if (ep_writes > ep_max_writes) ep_max_writes = ep_writes;
    if (ep_retires > length)
      sub_fail("epoch", $sformatf("epoch ending at record %0d", boundary), $sformatf("at most %0d retires",
           length), $sformatf("%0d", ep_retires));
    if (ep_writes > int'(Cfg.hold_entries))
      sub_fail("epoch", $sformatf("epoch ending at record %0d", boundary), $sformatf(
           "at most %0d held writes", Cfg.hold_entries), $sformatf("%0d", ep_writes));
    if (ep_dev_read >= 0 && boundary != ep_dev_read + 1)
      sub_fail("epoch", $sformatf("epoch with the device read of record %0d", ep_dev_read),
           "closed right after the read", $sformatf("closed at record %0d", boundary));
    if (ep_dev_write >= 0 && boundary - ep_dev_write > 64)
      sub_fail("epoch", $sformatf("epoch with the device write or acknowledge of record %0d", ep_dev_write),
           "closed within 64 retires", $sformatf("closed at record %0d", boundary));
  endfunction

  function automatic void epoch_restart();
    ep_retires = 0;
    ep_writes = 0;
    ep_dev_write = -1;
    ep_dev_read = -1;
    ep_idle = 0;
    ep_halt_sent = 0;
  endfunction

  // A release of a core at its offset after the leading core
  function automatic void note_release(int core);
    int lead;
    lead = dm.lead();
    obs_release_time[core] = cycle;
    if (dm.mode == OPK_MODE_SAFE) return;
    if (!dm.mask[core] && !(dm.rejoin_open && core == dm.dropped) && dm.mode != OPK_MODE_TMR)
      fail($sformatf("core %0d release", core), "only cores of the vote mask", $sformatf(
           "mask %b", dm.mask));
    if (core != lead && dm.mask[core] && int'(cycle) - obs_release_time[lead] <= 2 * dual_s + 2 &&
        int'(cycle) - obs_release_time[lead] != dm.offset(core))
      fail($sformatf("core %0d release offset", core), $sformatf("%0d", dm.offset(core)),
           $sformatf("%0d", int'(cycle) - obs_release_time[lead]));
  endfunction

  function automatic void dual_observe();
    int lead;
    lead = dm.lead();
    dual_fault_observe();

    // Mode changes against the prediction
    if (!dm.allowed_modes[mode])
      fail("mode_o", $sformatf("one of %b", dm.allowed_modes), $sformatf("%0d", mode));
    if (mode != mode_prev) begin
      $display("INFO cycle=%0d mode_o %0d", cycle, mode);
      if (mode == OPK_MODE_DUAL && dm.entry_open) begin
        dm.entered();
        cores[dm.dropped].left_behind = 1;
        lead = dm.lead();
        lat_on = 1;
        lat_ret_time.delete();
        lat_ar_time.delete();
        obs_verified = obs_pos[lead];
        epoch_restart();
        hit("dual.entered");
      end
      if (mode == OPK_MODE_TMR && dm.rejoin_open) begin
        dm.rejoined();
        lat_on = 0;
        hit("dual.rejoined");
      end
      if (mode == OPK_MODE_SAFE) dm.safe_reached();
    end
    mode_prev = mode;
    status_track();

    // The error response of the bus error test is its fault event
    if (knob_error_word != '1 && dplant.error_left == 0) mark_event();

    // Write responses free words before new writes are judged
    if (m_b_valid && m_b_ready && wr_open_word.exists(int'(m_b_id)) &&
        wr_open_word[int'(m_b_id)].size() > 0) begin
      void'(wr_open_word[int'(m_b_id)].pop_front());
      wr_open_total--;
    end

    // Voted writes: verified epochs only, word order and device order
    if (m_aw_valid && m_aw_ready) begin
      logic [63:0] word;
      int index;
      word = 64'(m_aw_addr) & ~64'(Xlen / 8 - 1);
      index = int'(dual_aw_count);
      if (in_dual() && index < model.exp_aw.size()) begin
        int record;
        int allowed;
        record = model.record_of_op(model.exp_aw_op[index]);
        allowed = (obs_bracket > obs_verified) ? obs_bracket : obs_verified;
        if (obs_candidate > allowed) allowed = obs_candidate;
        if (record >= allowed)
          fail($sformatf("voted write %0d of record %0d", index, record), $sformatf(
               "from a closed epoch (below record %0d)", allowed), "unverified");
        if (is_device(word) && wr_open_total != 0)
          fail($sformatf("device write %0d", index), "after every older write response",
               $sformatf("%0d unanswered", wr_open_total));
        foreach (wr_open_word[id]) foreach (wr_open_word[id][k])
          if (wr_open_word[id][k] == word)
            fail($sformatf("voted write %0d to word %h", index, word),
                 "after the response of the older write to the word", "issued before it");
      end
      wr_open_word[int'(m_aw_id)].push_back(word);
      wr_open_total++;
      dual_aw_count++;
    end

    // Normal read latency in dual mode, device reads are held
    if (m_ar_valid && !lat_ar_shown) begin
      lat_ar_shown = 1;
      if (lat_on && !is_device(64'(m_ar_addr)) && lat_ar_time.size() > 0) begin
        int latency;
        latency = int'(cycle) - int'(lat_ar_time.pop_front());
        if (latency > lat_ar_max) lat_ar_max = latency;
      end
    end
    if (m_ar_valid && m_ar_ready) lat_ar_shown = 0;

    for (int c = 0; c < int'(NumCores); c++) begin
      bit run;
      int lanes;
      run = core_qreqn[c] && core_qacceptn[c] && !core_qdeny[c];

      // Q-Channel rules of the block
      if (qch_error(c) != "" && !qch_error_reported[c]) begin
        qch_error_reported[c] = 1;
        fail($sformatf("core %0d Q-Channel", c), "AMBA Low Power Interface handshake",
             qch_error(c));
      end
      if (obs_qreqn_prev[c] && !core_qreqn[c] && core_rst_n[c])
        fail($sformatf("core %0d quiescence request", c), "after its reset took effect",
             "core out of reset");
      run_out_cycles[c] = run ? 0 : run_out_cycles[c] + 1;
      // A loss of the run state without a request may meet a core the
      // block has released (a rejoin past its command issue)
      if (core_rst_n[c] && run_out_cycles[c] > 4 && !qch_lost(c))
        fail($sformatf("core %0d", c), "held in reset while its Q-Channel is not in run",
             "out of reset");
      // The block sees QACCEPTn through its two-flop synchronizer, so a
      // command may still leave in the cycle of the fall and the two after it
      power_off_cycles[c] = qch_powered(c) ? 0 : power_off_cycles[c] + 1;
      if (power_off_cycles[c] > QchSyncCycles + 1 &&
          (core_halt[c] || core_resume[c] || core_sw_valid[c] || core_inv[c]))
        fail($sformatf("core %0d commands", c), "none while powered off", "command sent");
      if (qch_denies(c) != qch_deny_seen[c]) begin
        qch_deny_seen[c] = qch_denies(c);
        dm.deny[c] = 1'b1;
        dm.need(OPK_FAULT_QCH_DENY, c);
        mark_event();
      end
      obs_qreqn_prev[c] = core_qreqn[c];

      // Reset, state writes and release
      if (port_trace && (obs_rst_prev[c] != core_rst_n[c] || core_halt[c] || core_resume[c] ||
                         core_inv[c]))
        $display("TRACE cycle=%0d core %0d rst_n=%b halt=%b resume=%b inv=%b writes=%0d pos=%0d",
                 cycle, c, core_rst_n[c], core_halt[c], core_resume[c], core_inv[c],
                 obs_sw[c].size(), obs_pos[c]);
      if (obs_rst_prev[c] && !core_rst_n[c]) begin
        obs_sw[c].delete();
        obs_candidate = -1;
        obs_rollback_kind[c] = mismatch_pending && dm.mode == OPK_MODE_DUAL;
        if (obs_rollback_kind[c]) rollback_resets++;
      end
      if (core_sw_valid[c]) begin
        mode_sw_t item;
        item.target = core_sw_target[c];
        item.index = core_sw_index[c];
        item.value = 64'(core_sw_value[c]);
        item.priv = core_sw_priv[c];
        obs_sw[c].push_back(item);
      end
      if (!obs_rst_prev[c] && core_rst_n[c]) note_release(c);
      if (!obs_rst_prev[c] && core_rst_n[c] && obs_sw[c].size() > 0) begin
        int position;
        position = obs_rollback_kind[c] ? obs_verified : int'(mon_count);
        check_state_writes(c, position);
        obs_pos[c] = position;
        if (c == lead) begin
          obs_verified = position;
          epoch_restart();
          lat_ret_time.delete();
        end
        if (obs_rollback_kind[c]) begin
          rollback_releases++;
          if (rollback_releases >= 2) begin
            ret_rewind = position;
            if (mismatch_cycle >= 0 && !dual_fault_no_figure()) begin
              rollback_cycles.push_back(int'(cycle) - mismatch_cycle);
              rollback_reads.push_back(load_sampled ? load_reads : -1);
              $display("INFO cycle=%0d rollback restart %0d cycles after the mismatch", cycle,
                       int'(cycle) - mismatch_cycle);
            end
            mismatch_pending = 0;
            load_sampled = 0;
            rollback_releases = 0;
            hit("dual.rollback");
          end
        end
      end
      obs_rst_prev[c] = core_rst_n[c];

      // Resume after a halt: the close passed at the halt boundary
      if (core_resume[c] && core_rst_n[c]) begin
        note_release(c);
        if (c == lead) begin
          if (in_dual() && obs_halted_prev[c]) obs_verified = obs_pos[c];
          obs_bracket = -1;
          epoch_restart();
        end
      end
      if (core_halt[c] && c == lead) ep_halt_sent = 1;

      // Retires of the core, with port times per record
      lanes = 0;
      if (core_rst_n[c]) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          if (core_ret_valid[c][l]) begin
            port_time[c][obs_pos[c] + lanes] = cycle;
            mode_test_ret_seen(c, l, obs_pos[c] + lanes);
            if (port_trace)
              $display("TRACE cycle=%0d core %0d lane %0d record %0d pc %h", cycle, c, l,
                       obs_pos[c] + lanes, core_ret_pc[c][l]);
            if (c == lead && in_dual()) begin
              epoch_record(obs_pos[c] + lanes);
              if (lat_on) lat_ret_time[obs_pos[c] + lanes] = cycle;
            end
            lanes++;
          end
        end
        // The counters stand still while the acknowledge is high, so no
        // retire may share a cycle with it, the cycle of its rise included
        if (core_halted[c] && lanes > 0)
          fail($sformatf("core %0d retire", c), "none while halted, the cycle of the acknowledge's rise included",
               $sformatf("%0d lanes", lanes));
        obs_pos[c] += lanes;

        // Device read bracket releases older writes without a close
        if (c == lead && in_dual() && core_ar_valid[c] && core_ar_ready[c] &&
            is_device(64'(core_ar_addr[c]))) begin
          obs_bracket = obs_pos[c];
          ep_writes = 0;
        end
        if (c == lead && lat_on && core_ar_valid[c] && core_ar_ready[c] &&
            !is_device(64'(core_ar_addr[c])))
          lat_ar_time.push_back(cycle);
      end
      // No close can be made from the mismatch that starts a rollback until
      // the restart, so the idle count starts over there and in reset
      if (c == lead && in_dual()) begin
        if (lanes > 0 || !core_rst_n[c] ||
            (mismatch_pending && mismatch_cycle >= 0 && int'(cycle) >= mismatch_cycle))
          ep_idle = 0;
        else if (ep_writes > 0 && !ep_halt_sent) begin
          ep_idle++;
          if (ep_idle == 64 + 2 * dual_s + 16)
            sub_fail("epoch", "idle epoch close", $sformatf("halt within %0d idle retire cycles with writes held",
                 64 + 2 * dual_s + 16), "none");
        end
      end

      // Halt acknowledge at the boundary. With both pair cores halted at one
      // boundary the close may release the held writes before the resume.
      if (core_halted[c] && !obs_halted_prev[c] && c == lead && in_dual())
        epoch_boundary(obs_pos[c]);
      if (port_trace && core_halted[c] != obs_halted_prev[c])
        $display("TRACE cycle=%0d core %0d halted=%b at record %0d", cycle, c, core_halted[c],
                 obs_pos[c]);
      obs_halted_prev[c] = core_halted[c];
    end

    if (in_dual() && core_halted[dm.lead()] && core_halted[dm.partner()] &&
        obs_pos[dm.lead()] == obs_pos[dm.partner()])
      obs_candidate = obs_pos[dm.lead()];
    epoch_rate_observe();

    // Injected fault fired on its core: the mismatch is complete once both
    // pair copies of the record are at the ports
    if (watch_core >= 0 && cores[watch_core].fault_done.size() > watch_count) begin
      watch_count = cores[watch_core].fault_done.size();
      watch_fired = 1;
      if (watch_mismatch) begin
        mismatch_pending = 1;
        mismatch_core = watch_core;
        mismatch_fire = cycle;
        mismatch_record = watch_on_record ? model.record_of_op(watch_op) : -1;
        mismatch_cycle = watch_on_record ? -1 : int'(cycle) + 1 + dual_s;
        lat_on = 0;
      end
      mark_event();
    end
    // Voted reads in flight at the cycle the mismatch is complete
    if (dplant != null && dplant.reads_open() > load_peak) load_peak = dplant.reads_open();
    if (mismatch_pending && mismatch_cycle >= 0 && !load_sampled && int'(cycle) >= mismatch_cycle &&
        dplant != null) begin
      load_sampled = 1;
      load_reads = reads_in_flight();
    end
    if (mismatch_pending && mismatch_cycle < 0 && mismatch_record >= 0) begin
      int other;
      other = (dm.lead() == mismatch_core) ? dm.partner() : dm.lead();
      if (port_time[mismatch_core].exists(mismatch_record) &&
          port_time[other].exists(mismatch_record) &&
          port_time[mismatch_core][mismatch_record] >= mismatch_fire &&
          port_time[other][mismatch_record] >= obs_release_time[other]) begin
        mismatch_cycle = port_time[mismatch_core][mismatch_record];
        if (port_time[other][mismatch_record] > mismatch_cycle)
          mismatch_cycle = port_time[other][mismatch_record];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (running && rst_n && dual_on && dm != null && !obs_frozen) dual_observe();
  end

  // Pair held at the ports: a halt sent and not yet resumed, or a reset
  always @(posedge clk) begin
    if (!rst_n || dm == null) begin
      pair_halt_open = '0;
      pair_hold_last = -1000;
    end else begin
      for (int c = 0; c < int'(NumCores); c++) begin
        if (core_halt[c]) pair_halt_open[c] = 1'b1;
        if (core_resume[c] || !core_rst_n[c]) pair_halt_open[c] = 1'b0;
      end
      if (((pair_halt_open | ~core_rst_n) & dm.mask) != '0) pair_hold_last = int'(cycle);
    end
  end

  // ==========================================================================
  // Sequence steps
  // ==========================================================================

  task automatic wait_records(int count, int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (int'(mon_count) < count) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail("traffic", $sformatf("%0d records within %0d cycles", count, limit), $sformatf(
               "%0d", mon_count));
        ok = 0;
        return;
      end
    end
  endtask

  task automatic wait_mode(opk_mode_e target, int limit, string what, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (mode != target) begin
      status_poll();
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail(what, $sformatf("mode_o %0d within %0d cycles", target, limit), $sformatf(
               "%0d", mode));
        ok = 0;
        return;
      end
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Dropped core's channel settled: stopped, or denied and held
  task automatic wait_dropped_settled(int limit, output bit ok);
    int start;
    int drop;
    start = cycle;
    ok = 1;
    drop = (dm.dropped >= 0) ? dm.dropped : dm.next_drop;
    while (!(qch_state(drop) inside {OPK_Q_STOPPED, OPK_Q_DENIED})) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail($sformatf("core %0d quiescence", drop), $sformatf(
               "stopped or denied within %0d cycles", limit), $sformatf("state %s", qch_state(
               drop).name()));
        ok = 0;
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_request(int core, int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (qch_state(core) != OPK_Q_REQUEST) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail($sformatf("core %0d quiescence request", core), $sformatf("pending within %0d cycles",
               limit), qch_state(core).name());
        ok = 0;
        return;
      end
    end
  endtask

  // A close keeps the pair out of the vote mask from its boundary until the
  // release reaches the leading core. A STATUS read that meets a hold of the
  // pair at the ports is checked without the vote mask and made again once
  // the pair runs. A vote mask of 000 outside such a hold still fails.
  task automatic check_status(string when);
    logic [31:0] rdata;
    logic [31:0] care;
    logic [31:0] expected;
    int          start;
    care = dm.status_care();
    for (int tries = 0; tries < StatusHoldTries; tries++) begin
      start = int'(cycle);
      reg_read(RegStatus, rdata);
      expected = dm.status_value();
      if (!(dm.mode == OPK_MODE_DUAL && expected[4:2] != 3'b000 && care[4:2] == 3'b111 &&
            rdata[4:2] == 3'b000 && pair_hold_last >= start - StatusHoldGrace))
        break;
      if ((rdata & care & ~VoteMaskField) != (expected & care & ~VoteMaskField)) break;
      hit("dual.status_in_close");
      start = int'(cycle);
      while (int'(cycle) - pair_hold_last <= StatusHoldGrace && int'(cycle) - start < 4000)
        @(posedge clk);
      if (int'(cycle) - start >= 4000) break;
    end
    if ((rdata & care) != (expected & care))
      fail($sformatf("STATUS %s", when), $sformatf("%h under mask %h", expected & care, care),
           $sformatf("%h", rdata));
  endtask

  task automatic check_dropped_held(string when);
    if (dm.dropped < 0) return;
    if (core_rst_n[dm.dropped])
      fail($sformatf("core %0d %s", dm.dropped, when), "held in reset", "running");
    if (dm.deny[dm.dropped] && core_clk_en[dm.dropped])
      fail($sformatf("core %0d %s", dm.dropped, when), "clock-gated after the deny",
           "clock enabled");
  endtask

  task automatic mode_write(logic [31:0] value);
    reg_write(RegMode, value);
    $display("INFO cycle=%0d MODE written %0d", cycle, value);
  endtask

  // Entry by a MODE write, settled and checked. With +tmr_only the run
  // stays in TMR mode, which checks the program and the memory model alone.
  task automatic enter_by_register(int at_records, output bit ok);
    wait_records(at_records, 20000, ok);
    if (!ok) return;
    if ($test$plusargs("tmr_only")) begin
      ok = 0;
      return;
    end
    dm.enter_dual(2);
    mode_write(1);
    wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
    if (!ok) return;
    wait_dropped_settled(6000, ok);
    if (!ok) return;
    check_status("after dual-mode entry");
    check_dropped_held("after dual-mode entry");
  endtask

  task automatic rejoin_by_register(int limit, output bit ok);
    mark_event();
    dm.rejoin();
    mode_write(0);
    wait_mode(OPK_MODE_TMR, limit, "rejoin", ok);
    if (!ok) return;
    wait_cycles(20);
    check_status("after the rejoin");
  endtask

  task automatic set_policy(int core, int policy, int unsigned delay, int unsigned exit_delay);
    case (core)
      0: qch[0].configure(policy, delay, exit_delay, cfg.seed);
      1: qch[1].configure(policy, delay, exit_delay, cfg.seed + 1);
      default: qch[2].configure(policy, delay, exit_delay, cfg.seed + 2);
    endcase
  endtask

  localparam int PolicyRun = 0;
  localparam int PolicyAccept = 1;
  localparam int PolicyDeny = 2;
  localparam int PolicyRandom = 4;

  // Mismatch on one pair core in one voter lane, from the next fitting op
  task automatic inject_mismatch(int core, string lane, int ahead, output bit ok);
    inject(core, lane, ahead, 1, ok);
  endtask

  task automatic inject(int core, string lane, int ahead, bit is_mismatch, output bit ok);
    int from;
    int at;
    tb_fault_t fault;
    ok = 1;
    from = cores[core].op_index + ahead;
    fault.core = core;
    fault.reg_index = 0;
    fault.delay = 20;
    fault.bit_index = int'($urandom % Xlen);
    at = -1;
    case (lane)
      "ret0": begin
        fault.kind = FLT_FLIP_WB;
        at = find_op(from, 6);
        while (at >= 0 && !(prog.ops[at].rec.rd_valid)) at = find_op(at + 1, 6);
      end
      "ret1": begin
        fault.kind = FLT_FLIP_WB;
        for (int i = from; i < prog.ops.size() && at < 0; i++)
          if (i > 0 && prog.ops[i-1].pair && prog.ops[i].kind == OP_REC &&
              prog.ops[i].mem == MEM_NONE && prog.ops[i].rec.rd_valid && !prog.ops[i].rec.trap_valid)
            at = i;
      end
      "aw": begin
        fault.kind = FLT_WRONG_ADDR;
        fault.bit_index = 6;
        at = find_op(from, 1);
      end
      "w": begin
        fault.kind = FLT_FLIP_W;
        at = find_op(from, 1);
        if (at >= 0)
          fault.bit_index = 8 * int'(prog.ops[at].addr % cfg.bus_bytes) + int'($urandom % 8);
      end
      "ar": begin
        fault.kind = FLT_WRONG_ADDR;
        fault.bit_index = 6;
        at = find_op(from, 2);
      end
      "iack": begin
        iack_flip_core = core;
        iack_flip_armed = 1;
        if (is_mismatch) dm.mismatch(fault, 0, int'(OPK_LANE_IACK), 0);
        mark_event();
        return;
      end
      default: ;
    endcase
    if (at < 0) begin
      fail("setup", $sformatf("an op for a %s mismatch after op %0d", lane, from), "none");
      ok = 0;
      return;
    end
    fault.at_op = at;
    cores[core].faults.push_back(fault);
    watch_core = core;
    watch_count = cores[core].fault_done.size();
    watch_op = at;
    watch_fault = fault;
    watch_mismatch = is_mismatch;
    watch_fired = 0;
    watch_on_record = lane != "ar";
    if (is_mismatch) dm.mismatch(fault, 1);
    else dm.tmr_charge(fault);
    hit($sformatf("dual.mismatch.c%0d.%s", core, lane));
    $display("INFO cycle=%0d mismatch armed on core %0d lane %s op %0d", cycle, core, lane, at);
  endtask

  // Mismatch in the rejoin halt. The rejoin drains the pair before it
  // halts, so no record retires after the halt, and the mismatch is the
  // resume PC of the given core at the close. Halts during the Q-Channel
  // phase are epoch closes and are passed over.
  task automatic inject_in_halt(int core, int limit, output bit ok);
    int start;
    tb_fault_t none;
    start = cycle;
    ok = 0;
    while (int'(cycle) - start < limit && mode == OPK_MODE_DUAL) begin
      @(posedge clk);
      if (core_halt[0] && qch_state(2) == OPK_Q_RUN) begin
        ok = 1;
        break;
      end
    end
    if (!ok) begin
      fail("setup", "a rejoin halt in dual mode", "none");
      return;
    end
    none.core = core;
    none.kind = FLT_FLIP_PC;
    none.at_op = -1;
    none.bit_index = 4;
    none.reg_index = 0;
    none.delay = 0;
    pc_flip_core = core;
    pc_flip_armed = 1;
    mismatch_pending = 1;
    mismatch_core = core;
    mismatch_fire = cycle;
    mismatch_cycle = -1;
    mismatch_record = -1;
    dm.mismatch(none, 0);
    mark_event();
    hit("pc8.mismatch_in_rejoin_halt");
    $display("INFO cycle=%0d resume PC of core %0d flipped in the rejoin halt", cycle, core);

    // The mismatch is complete once both acknowledges are up
    start = cycle;
    while (!(core_halted[0] && core_halted[core]) && int'(cycle) - start < limit) @(posedge clk);
    if (!(core_halted[0] && core_halted[core])) begin
      fail("PC-8", "both pair cores acknowledging the rejoin halt", "none");
      pc_flip_armed = 0;
      ok = 0;
      return;
    end
    mismatch_cycle = cycle;
    while (core_halted[core] && int'(cycle) - start < limit) @(posedge clk);
    pc_flip_armed = 0;
  endtask

  task automatic wait_rollback(int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (mismatch_pending || iack_flip_armed || (watch_mismatch && !watch_fired)) begin
      status_poll();
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0)
          fail("rollback", $sformatf("both pair cores restarted within %0d cycles", limit),
               mismatch_pending ? "still pending" : "mismatch never raised");
        ok = 0;
        return;
      end
    end
  endtask

  task automatic wait_halt_any(int limit, output bit ok);
    int start;
    start = cycle;
    ok = 1;
    while (core_halt == 0) begin
      @(posedge clk);
      if (int'(cycle) - start > limit || dual_stop()) begin
        if (fail_count == 0) fail("halt", $sformatf("a halt command within %0d cycles", limit), "none");
        ok = 0;
        return;
      end
    end
  endtask

  function automatic bit same_fault(tb_fault_t first, tb_fault_t second);
    return first.core == second.core && first.kind == second.kind &&
           first.at_op == second.at_op && first.bit_index == second.bit_index;
  endfunction

  // The reset clears the counters, and the restarted program arms only the
  // faults of its setup again, so only their charges are kept
  function automatic void reset_charges();
    tb_charge_t kept[$];
    foreach (dm.tmr_charges[i]) begin
      bit armed;
      armed = 0;
      foreach (core_faults[f]) if (same_fault(core_faults[f], dm.tmr_charges[i].fault)) armed = 1;
      foreach (faults[f]) if (same_fault(faults[f], dm.tmr_charges[i].fault)) armed = 1;
      if (armed) kept.push_back(dm.tmr_charges[i]);
    end
    dm.tmr_charges = kept;
  endfunction

  // Block and plant reset, then a register access in the first cycle
  task automatic block_reset(string when);
    logic [31:0] rdata;
    logic [31:0] care;
    $display("INFO cycle=%0d block reset %s", cycle, when);
    hit($sformatf("dual.reset.%s", when));
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    reset_charges();
    start_run();
    regs.reset();
    dm.needs.delete();
    signaled_code_cycle = -1;
    rst_n = 1'b1;
    reg_read(RegStatus, rdata, 1);
    care = 32'h3 | (32'h7 << 11) | (32'h1F << 14);
    if ((rdata & care) != 0)
      fail($sformatf("STATUS in the first cycle after a reset %s", when), "TMR, no sequence",
           $sformatf("%h", rdata));
  endtask

  // ==========================================================================
  // STATUS sequence bits
  // ==========================================================================

  // A rollback ends at the release of the pair, a few cycles before the
  // harness sees both cores restart
  localparam int StatusEndCycles = 8;

  // Polls inside a window that must include one with the bit set
  localparam int StatusMinPolls = 8;

  function automatic void status_track_start();
    stat_polls = 0;
    stat_rollbacks_judged = 0;
    stat_resyncs_judged = 0;
    stat_rejoin_prev = 0;
    stat_rejoin_seen = 0;
    stat_rejoin_polls = 0;
    stat_rejoins_judged = 0;
    stat_rejoin_from = -1;
    stat_rejoin_closed = -1000;
    stat_rollback_open = 0;
    stat_rollback_from = -1;
    stat_rollback_closed = -1000;
    stat_resync_open = 0;
    stat_fired_prev = 0;
  endfunction

  // Windows of the sequences, opened and closed from the model and the
  // harness's own port observation
  function automatic void status_track();
    if (dm.rejoin_open && !stat_rejoin_prev) begin
      stat_rejoin_from = cycle;
      stat_rejoin_seen = 0;
      stat_rejoin_polls = 0;
    end
    if (!dm.rejoin_open && stat_rejoin_prev) begin
      stat_rejoin_closed = cycle;
      if (!dm.safe && stat_rejoin_polls >= StatusMinPolls) begin
        stat_rejoins_judged++;
        if (!stat_rejoin_seen)
          sub_fail("status", $sformatf("STATUS rejoin bit during the rejoin from cycle %0d",
                   stat_rejoin_from), $sformatf("set in one of %0d reads", stat_rejoin_polls),
                   "never set");
      end
    end
    stat_rejoin_prev = dm.rejoin_open;

    // Rollback: from the mismatch to the restart of the pair
    if (mismatch_pending && !stat_rollback_open && dm.mode == OPK_MODE_DUAL) begin
      stat_rollback_open = 1;
      stat_rollback_from = cycle;
      stat_rollback_polls = 0;
      stat_rollback_high = 0;
    end
    if (stat_rollback_open && !mismatch_pending) begin
      stat_rollback_open = 0;
      stat_rollback_closed = cycle;
      if (!dm.safe && stat_rollback_polls >= StatusMinPolls) begin
        stat_rollbacks_judged++;
        hit("status.rollback_polled");
        if (!stat_rollback_high)
          sub_fail("status", $sformatf("STATUS rollback bit during the rollback from cycle %0d",
                   stat_rollback_from), $sformatf("set in one of %0d reads", stat_rollback_polls),
                   "never set");
      end
    end

    // Resynchronization: from a transient TMR charge to the release of all
    // three cores
    if (watch_fired && !stat_fired_prev && !watch_mismatch && dm.mode == OPK_MODE_TMR &&
        !dm.permanent[watch_core]) begin
      stat_resync_open = 1;
      stat_resync_from = cycle;
      stat_resync_polls = 0;
      stat_resync_high = 0;
    end
    stat_fired_prev = watch_fired;
    if (stat_resync_open && obs_release_time[0] > stat_resync_from &&
        obs_release_time[1] > stat_resync_from && obs_release_time[2] > stat_resync_from) begin
      stat_resync_open = 0;
      if (!dm.safe && stat_resync_polls >= StatusMinPolls) begin
        stat_resyncs_judged++;
        hit("status.resync_polled");
        if (!stat_resync_high)
          sub_fail("status", $sformatf("STATUS resynchronization bit during the resynchronization from cycle %0d",
                   stat_resync_from), $sformatf("set in one of %0d reads", stat_resync_polls),
                   "never set");
      end
    end
  endfunction

  // One STATUS read judged against the open windows. The read returns the
  // state of its setup cycle, which lies between the call and the return.
  task automatic status_poll();
    logic [31:0] rdata;
    int read_from;
    read_from = cycle;
    reg_read(RegStatus, rdata);
    status_judge(rdata, read_from);
  endtask

  function automatic void status_judge(logic [31:0] rdata, int read_from);
    stat_polls++;
    if (rdata[1:0] == OPK_MODE_SAFE || dm.safe) return;

    // Rollback bit: set during a rollback, clear outside one
    if (stat_rollback_open && read_from > stat_rollback_from) begin
      stat_rollback_polls++;
      if (rdata[16]) stat_rollback_high = 1;
    end
    if (rdata[16] && !stat_rollback_open && read_from > stat_rollback_closed + StatusEndCycles)
      sub_fail("status", "STATUS rollback bit", "clear with no rollback in progress", $sformatf(
               "set, last rollback ended at cycle %0d", stat_rollback_closed));

    // Resynchronization bit
    if (stat_resync_open && read_from > stat_resync_from) begin
      stat_resync_polls++;
      if (rdata[15]) stat_resync_high = 1;
    end

    // Rejoin bit: once set, it stays set until the release into TMR mode,
    // which also changes the mode field. A request that waits for a close
    // to end may be taken late, so the bit is only required to rise during
    // the rejoin. A refused request (permanent dropped core) is no rejoin.
    if (rdata[1:0] == OPK_MODE_DUAL) begin
      if (dm.rejoin_open && stat_rejoin_from >= 0 && read_from > stat_rejoin_from) begin
        stat_rejoin_polls++;
        if (stat_rejoin_seen && !rdata[17])
          sub_fail("status", "STATUS rejoin bit", $sformatf(
                   "set until the release into TMR mode, once set in the rejoin from cycle %0d",
                   stat_rejoin_from), "clear");
        if (rdata[17]) stat_rejoin_seen = 1;
      end
      if (!dm.rejoin_open && rdata[17] && read_from > stat_rejoin_closed + StatusEndCycles)
        sub_fail("status", "STATUS rejoin bit", "clear with no rejoin requested", "set");
      if (dm.rejoin_open && rdata[17]) hit("status.rejoin_seen");
    end
    if (rdata[16]) hit("status.rollback_seen");
    if (rdata[15]) hit("status.resync_seen");
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic dual_sequence();
    bit ok;
    int start;
    dual_seq_busy = 1;
    while (prologue_busy) @(posedge clk);
    ok = 1;

    case (dual_test)
      "dual_entry": begin
        set_policy(2, PolicyAccept, 50, 10);
        enter_by_register(200, ok);
      end

      "dual_exit": begin
        set_policy(2, PolicyAccept, 50, 30);
        enter_by_register(200, ok);
        if (ok) wait_records(int'(mon_count) + 800, 40000, ok);
        if (ok) rejoin_by_register(6000, ok);
      end

      "dual_rejoin_qactive": begin
        set_policy(2, PolicyAccept, 50, 30);
        enter_by_register(200, ok);
        if (ok) wait_records(int'(mon_count) + 600, 40000, ok);
        if (ok) begin
          mark_event();
          dm.rejoin();
          qch[2].qactive_level = 1;
          wait_mode(OPK_MODE_TMR, 6000, "rejoin on QACTIVE", ok);
          if (ok) check_status("after the rejoin on QACTIVE");
        end
      end

      // Deny at entry, the rejoin later finds the channel denied
      "dual_deny_entry": begin
        set_policy(2, PolicyDeny, 40, 25);
        wait_records(200, 20000, ok);
        if (ok) begin
          mark_event();
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
        end
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) begin
          check_status("after a denied entry");
          check_dropped_held("after a denied entry");
          wait_records(int'(mon_count) + 600, 40000, ok);
        end
        if (ok) rejoin_by_register(6000, ok);
      end

      // Deny arriving a few cycles after the rejoin request
      "dual_deny_edge": begin
        set_policy(2, PolicyDeny, 120, 10);
        wait_records(200, 20000, ok);
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
        end
        if (ok) wait_request(2, 2000, ok);
        if (ok) begin
          while (qch[2].count + 4 < qch[2].delay && qch_state(2) == OPK_Q_REQUEST) @(posedge clk);
          if (qch_state(2) != OPK_Q_REQUEST) hit("dual.deny_edge.missed");
          rejoin_by_register(6000, ok);
        end
      end

      // Repeated entries and rejoins with random answers and delays
      "dual_qch_random": begin
        set_policy(2, PolicyRandom, 0, 0);
        qch[2].random_max = 300;
        for (int round = 0; round < 3 && ok; round++) begin
          wait_records(int'(mon_count) + 300, 40000, ok);
          if (!ok) break;
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
          if (!ok) break;
          wait_cycles(int'($urandom % 400));
          rejoin_by_register(8000, ok);
        end
      end

      // PC-7: deny during the rejoin, QDENY held 200 cycles
      "pc7": begin
        set_policy(2, PolicyDeny, 600, 200);
        wait_records(200, 20000, ok);
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
        end
        if (ok) wait_request(2, 500, ok);
        if (ok) begin
          rejoin_by_register(8000, ok);
          if (qch[2].accepts != 0)
            fail("PC-7 core 2 power", "no power-down after the deny", "accepted");
        end
      end

      // PC-7b: accept after the rejoin starts, exit answered 500 cycles late
      "pc7b": begin
        set_policy(2, PolicyAccept, 400, 500);
        wait_records(200, 20000, ok);
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
        end
        if (ok) wait_request(2, 350, ok);
        if (ok) begin
          rejoin_by_register(8000, ok);
          if (qch[2].accepts == 0 || qch[2].exits == 0)
            fail("PC-7b core 2 power", "powered off and up again", $sformatf(
                 "%0d accepts %0d exits", qch[2].accepts, qch[2].exits));
        end
      end

      // PC-8: mismatch right after the Q-Channel phase of a rejoin
      "pc8": begin
        set_policy(2, PolicyAccept, 20, 20);
        enter_by_register(200, ok);
        if (ok) wait_records(int'(mon_count) + 400, 40000, ok);
        if (ok) begin
          dm.rejoin();
          mark_event();
          mode_write(0);
          inject_in_halt(1, 4000, ok);
        end
        if (ok) wait_rollback(3000, ok);
        if (ok) wait_mode(OPK_MODE_TMR, 6000, "rejoin after the rollback", ok);
        if (ok) check_status("after the rejoin");
      end

      // PC-8b: mismatch while the quiescence request is still pending
      "pc8b": begin
        set_policy(2, PolicyAccept, 1500, 300);
        wait_records(200, 20000, ok);
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 3000, "dual-mode entry", ok);
        end
        if (ok) wait_request(2, 1000, ok);
        if (ok) begin
          dm.rejoin();
          mark_event();
          mode_write(0);
          wait_cycles(20);
          inject_mismatch(0, "ret0", 2, ok);
        end
        if (ok) wait_rollback(3000, ok);
        if (ok && !(qch_state(2) inside {OPK_Q_REQUEST})) hit("pc8b.rollback_after_request");
        if (ok) wait_mode(OPK_MODE_TMR, 8000, "rejoin after the rollback", ok);
        if (ok) check_status("after the rejoin");
      end

      // Mismatch in dual mode on one pair core and lane, or at a close (PC-4,
      // PC-12b, PC-14) where the program placed it
      "pc4", "pc12b", "pc14", "dual_two_writes", "dual_dev_load", "pc9", "pc10", "pc11", "pc12",
      "pc13", "dual_bus_error": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);

        // PC-4: core 0 acknowledges the close's halt after the mismatch
        if (dual_test == "pc4") cores[0].ack_delay = 24 + 2 * dual_s;
        if (ok && int'(mon_count) > model.record_of_op(special_op))
          fail("setup", "dual mode before the directed part", $sformatf(
               "entered at record %0d", mon_count));
        if (ok && watch_mismatch) begin
          dm.mismatch(watch_fault, 1);
          wait_rollback(40000, ok);
        end
        if (ok && dual_test == "dual_bus_error") dm.need(OPK_FAULT_BUS_ERROR, -1);
      end

      // Mismatches with reads in flight at the plant's 40-cycle latency
      "rollback_latency", "rollback_latency_no_bp": rollback_sequence(ok);

      "rollback_watchdog": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);
        if (ok) begin
          start = cycle;
          while (dplant.read_beats_open() < 8 && int'(cycle) - start < 20000) @(posedge clk);
          inject_mismatch(dm.lead(), "ret0", 1, ok);
        end
        if (ok) begin
          // Responses held back so the drain of the rollback cannot end
          start = cycle;
          while (!watch_fired && int'(cycle) - start < 4000) @(posedge clk);
          dplant.stall_left = 550;
          dm.request_safe();
          dm.needs.delete();
          dm.need(OPK_FAULT_WATCHDOG, -1);
          dm.allow(OPK_FAULT_COMMON_CAUSE);
          start = cycle;
          while (!safe_seen && int'(cycle) - start < 2000) @(posedge clk);
        end
      end

      "perm_second": begin
        set_policy(0, PolicyAccept, 30, 10);
        dm.need(OPK_FAULT_VALUE, 0);
        dm.permanent_fault(0);
        dm.enter_dual(0);
        wait_mode(OPK_MODE_DUAL, 40000, "dual-mode entry on the permanent fault", ok);
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) inject_mismatch(1, "ret0", 4, ok);
        if (ok) begin
          start = cycle;
          while (!safe_seen && int'(cycle) - start < 4000) @(posedge clk);
        end
      end

      "mode_resync": begin
        set_policy(2, PolicyAccept, 30, 10);
        wait_records(300, 20000, ok);
        if (ok) begin
          inject(2, "ret0", 2, 0, ok);
          dm.need(OPK_FAULT_TRANSIENT, 2);
          dm.need(OPK_FAULT_RESYNC_DONE, 2);
          dm.allow(OPK_FAULT_VALUE);
          wait_halt_any(4000, ok);
        end
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_mode(OPK_MODE_DUAL, 8000, "dual-mode entry after the resynchronization", ok);
        end
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) check_status("after the entry that followed a resynchronization");
      end

      "mode_rollback": begin
        set_policy(2, PolicyAccept, 30, 20);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) inject_mismatch(0, "ret0", 2, ok);
        if (ok) begin
          start = cycle;
          while (rollback_resets == 0 && mismatch_pending && int'(cycle) - start < 3000)
            @(posedge clk);
          dm.rejoin();
          mode_write(0);
          wait_rollback(3000, ok);
        end
        if (ok) wait_mode(OPK_MODE_TMR, 8000, "rejoin after the rollback", ok);
        if (ok) check_status("after the rejoin that followed a rollback");
      end

      "mode_rejoin": begin
        set_policy(2, PolicyAccept, 30, 400);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 300, 40000, ok);
        if (ok) begin
          dm.rejoin();
          mark_event();
          mode_write(0);
          wait_cycles(60);
          mode_write(1);
          wait_mode(OPK_MODE_TMR, 8000, "rejoin", ok);
        end
        if (ok) begin
          dm.enter_dual(2);
          wait_mode(OPK_MODE_DUAL, 6000, "dual-mode entry requested during the rejoin", ok);
        end
        if (ok) wait_dropped_settled(4000, ok);
        if (ok) check_status("after the entry requested during the rejoin");
      end

      // PC-2: a second fault on core 1 while core 0's entry halt is open
      "pc2": begin
        bit halted;
        halted = 0;
        dm.need(OPK_FAULT_VALUE, 0);
        dm.need(OPK_FAULT_COMMON_CAUSE, 3);
        dm.allow(OPK_FAULT_PERMANENT);
        dm.allow(OPK_FAULT_NO_MAJORITY);
        dm.allow(OPK_FAULT_TRANSIENT);
        dm.request_safe();
        start = cycle;
        while (!safe_seen && int'(cycle) - start < 40000) begin
          @(posedge clk);
          if (core_halt != 0 && !halted && cores[1].fault_done.size() == 0) begin
            halted = 1;
            hit("pc2.second_fault_after_halt");
          end
        end
      end

      // PC-5: resume PC of core 0 corrupted at a close
      "pc5": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          start = cycle;
          while (!core_halted[0] && int'(cycle) - start < 20000) @(posedge clk);
          if (!core_halted[0]) begin
            fail("PC-5", "an epoch close halting core 0", "none");
            ok = 0;
          end
        end
        if (ok) begin
          pc_flip_core = 0;
          pc_flip_armed = 1;
          mismatch_pending = 1;
          mismatch_core = 0;
          mismatch_fire = cycle;
          mismatch_cycle = cycle;
          mismatch_record = -1;
          dm.mismatch(watch_fault, 0);
          mark_event();
          while (core_halted[0]) @(posedge clk);
          pc_flip_armed = 0;
          wait_rollback(3000, ok);
        end
      end

      "reset_dual": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) block_reset("in dual mode");
      end

      "reset_entry": begin
        set_policy(2, PolicyAccept, 30, 10);
        wait_records(200, 20000, ok);
        if (ok) begin
          dm.enter_dual(2);
          mode_write(1);
          wait_halt_any(3000, ok);
        end
        if (ok) begin
          wait_cycles(3);
          block_reset("during the dual-mode entry");
        end
      end

      "reset_rollback": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) inject_mismatch(1, "ret0", 2, ok);
        if (ok) begin
          start = cycle;
          while (rollback_resets == 0 && int'(cycle) - start < 3000) @(posedge clk);
          if (rollback_resets == 0) fail("rollback", "pair reset after the mismatch", "none");
          else block_reset("during a rollback");
        end
      end

      "reset_rejoin": begin
        set_policy(2, PolicyAccept, 30, 300);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          dm.rejoin();
          mark_event();
          mode_write(0);
          start = cycle;
          while (!core_qreqn[2] && int'(cycle) - start < 3000) @(posedge clk);
          wait_cycles(20);
          block_reset("during a rejoin");
        end
      end

      // Reset two cycles after an epoch close has halted the leading pair core
      "reset_close": begin
        set_policy(2, PolicyAccept, 30, 10);
        enter_by_register(150, ok);
        if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
        if (ok) begin
          start = cycle;
          while (!core_halted[dm.lead()] && int'(cycle) - start < 20000) @(posedge clk);
          if (!core_halted[dm.lead()]) begin
            fail("epoch close", "halt of the leading pair core", "none");
          end else begin
            wait_cycles(2);
            block_reset("during an epoch close");
          end
        end
      end

      "reset_start": reset_start_sequence(ok);

      "reset_resync": begin
        wait_records(300, 20000, ok);
        if (ok) begin
          inject(1, "ret0", 2, 0, ok);
          dm.allow(OPK_FAULT_TRANSIENT);
          dm.allow(OPK_FAULT_RESYNC_DONE);
          dm.allow(OPK_FAULT_VALUE);
          wait_halt_any(4000, ok);
        end
        if (ok) block_reset("during a resynchronization");
      end

      default: begin
        // Lane sweep dual_mismatch_cC_LANE and the permanent-fault runs
        string words[$];
        string part;
        part = "";
        for (int i = 0; i < dual_test.len(); i++) begin
          if (dual_test[i] == "_") begin
            words.push_back(part);
            part = "";
          end else part = {part, string'(dual_test[i])};
        end
        words.push_back(part);
        if (dual_fault_on) begin
          bit known;
          dual_fault_sequence(known, ok);
        end else if (power_on) begin
          power_loss_sequence(ok);
        end else if (words[0] == "dual" && words[1] == "mismatch" && words.size() == 4) begin
          int core;
          core = words[2].substr(1, 1).atoi();
          set_policy(2, PolicyAccept, 30, 10);
          enter_by_register(150, ok);
          if (ok) wait_records(int'(mon_count) + 200, 40000, ok);
          if (ok) inject_mismatch(core, words[3], 8, ok);
          if (ok) wait_rollback(40000, ok);
        end else if (words[0] == "perm") begin
          int core;
          core = words[1].substr(1, 1).atoi();
          set_policy(core, PolicyAccept, 30, 10);
          dm.need(OPK_FAULT_VALUE, core);
          dm.permanent_fault(core);
          dm.enter_dual(core);
          wait_mode(OPK_MODE_DUAL, 40000, "dual-mode entry on the permanent fault", ok);
          if (ok) wait_dropped_settled(4000, ok);
          if (ok) check_status("after the entry on a permanent fault");
          if (ok) wait_records(int'(mon_count) + 800, 60000, ok);

          // A permanently faulty core does not rejoin before the next reset
          if (ok) begin
            mode_write(0);
            wait_cycles(3000);
            if (mode != OPK_MODE_DUAL)
              fail($sformatf("MODE write of TMR with core %0d permanent", core),
                   "dual mode kept", $sformatf("mode_o %0d", mode));
            check_status("after a MODE write with a permanent core");
          end
        end else begin
          bit known;
          mode_power_sequence(known);
          if (!known) fail("setup", "dual-mode test sequence", dual_test);
        end
      end
    endcase

    if (ok && !dm.safe) check_dropped_held("at the end of the sequence");
    dual_seq_busy = 0;
  endtask

  // ==========================================================================
  // End of run
  // ==========================================================================

  // Lane and lowest differing bit of a disagreement. A retire-stream
  // no-majority charge is reported on RET0, and a value difference on the
  // lane where it occurs, so a dual-mode mismatch of a lane 1 record may
  // name either retire lane.
  function automatic void charge_fields(tb_charge_t item, bit dual, output int lane,
                                        output int alt_lane, output int first_bit);
    lane = item.lane;
    first_bit = item.first_bit;
    if (item.has_fault) begin
      lane = int'(model.value_lane(item.fault));
      first_bit = model.value_bit(item.fault);
    end
    alt_lane = (dual && lane == int'(OPK_LANE_RET1)) ? int'(OPK_LANE_RET0) : -1;
  endfunction

  function automatic string lane_text(int lane, int alt_lane);
    if (alt_lane < 0) return $sformatf("lane %0d", lane);
    return $sformatf("lane %0d or %0d", lane, alt_lane);
  endfunction

  function automatic void dual_check_codes();
    int lane_items[$];
    int no_majority;
    int rollback;
    bit open_lanes;

    // Fields every code carries by its kind
    check_code_fields();
    foreach (codes[i])
      if (!dm.allow_kind[codes[i].kind])
        code_fail("codes of the predicted kinds only", code_text(codes[i]));

    // Every mismatch with a lane gives one NO_MAJORITY code with the lowest
    // bit the two copies differ in, and every rollback one ROLLBACK code on
    // the lane of its mismatch (0 for a resume PC difference). Codes from
    // before a block reset stay in the list, so reset tests skip the order.
    open_lanes = 0;
    foreach (dm.mismatches[m]) begin
      if (dm.mismatches[m].has_fault || dm.mismatches[m].lane >= 0) lane_items.push_back(m);
      if (dm.mismatches[m].lane == LaneOpen) open_lanes = 1;
    end
    no_majority = 0;
    rollback = 0;
    if (!dual_reset_test) foreach (codes[i]) begin
      int lane;
      int alt_lane;
      int first_bit;
      if (codes[i].kind == OPK_FAULT_NO_MAJORITY) begin
        if (no_majority >= lane_items.size() && !open_lanes)
          code_fail($sformatf("%0d NO_MAJORITY codes, one per injected mismatch", lane_items.size()),
                    {"a further ", code_text(codes[i])});
        else if (no_majority < lane_items.size()) begin
          charge_fields(dm.mismatches[lane_items[no_majority]], 1, lane, alt_lane, first_bit);
          if ((int'(codes[i].lane) != lane && int'(codes[i].lane) != alt_lane) ||
              (first_bit >= 0 && int'(codes[i].first_bit) != first_bit))
            code_fail($sformatf("NO_MAJORITY %0d on %s bit %0d", no_majority, lane_text(lane,
                      alt_lane), first_bit), code_text(codes[i]));
        end
        no_majority++;
      end
      if (codes[i].kind == OPK_FAULT_ROLLBACK) begin
        if (rollback >= dm.mismatches.size())
          code_fail($sformatf("%0d ROLLBACK codes, one per mismatch", dm.mismatches.size()),
                    {"a further ", code_text(codes[i])});
        else begin
          charge_fields(dm.mismatches[rollback], 1, lane, alt_lane, first_bit);
          if (lane < 0 && lane != LaneOpen) lane = 0;
          if (lane != LaneOpen && int'(codes[i].lane) != lane && int'(codes[i].lane) != alt_lane)
            code_fail($sformatf("ROLLBACK %0d on %s", rollback, lane_text(lane, alt_lane)),
                      code_text(codes[i]));
        end
        rollback++;
      end

      // The pair bucket's common cause names the lane of its mismatch
      if (codes[i].kind == OPK_FAULT_COMMON_CAUSE && dm.pair_safe_at >= 0) begin
        charge_fields(dm.mismatches[dm.pair_safe_at], 1, lane, alt_lane, first_bit);
        if (lane < 0) lane = 0;
        if (int'(codes[i].lane) != lane && int'(codes[i].lane) != alt_lane)
          code_fail($sformatf("COMMON_CAUSE of the pair bucket on %s", lane_text(lane, alt_lane)),
                    code_text(codes[i]));
      end
    end
    if (!dm.safe && !dual_reset_test && no_majority < lane_items.size())
      code_fail($sformatf("%0d NO_MAJORITY codes, one per injected mismatch", lane_items.size()),
                $sformatf("%0d", no_majority));
    if (!dm.safe && !dual_reset_test && rollback < dm.mismatches.size())
      code_fail($sformatf("%0d ROLLBACK codes, one per mismatch", dm.mismatches.size()),
                $sformatf("%0d", rollback));

    foreach (dm.needs[n]) begin
      int count;
      count = 0;
      foreach (codes[i])
        if (codes[i].kind == dm.needs[n].kind &&
            (dm.needs[n].core < 0 || int'(codes[i].core) == dm.needs[n].core))
          count++;
      if (count < dm.needs[n].count)
        code_fail($sformatf("%s code%s", dm.needs[n].kind.name(), (dm.needs[n].core < 0) ? "" :
                  $sformatf(" naming core %0d", dm.needs[n].core)), "none");
    end
    dual_fault_check_codes();
    power_check_codes();
  endfunction

  // Counters of the run. A single fault in TMR mode charges its core on its
  // lane, a dual-mode mismatch charges both pair cores on its lane, and a
  // core out of the vote mask is never charged. A resume PC difference has
  // no lane and moves no counter. A mismatch of a lane 1 record may be
  // reported on either retire lane, so the two retire counters are held to
  // their sum. A mismatch whose lane depends on timing charges both pair
  // cores once on every lane whose report the port transfers place in the
  // cycle of its first charge, whatever the kind of the report. The core
  // buckets hold the TMR-mode charges only, a slot without a majority
  // included, because dual mode charges the pair bucket.
  task automatic dual_check_counters();
    int          expected      [NumCores][NumLanes];
    int          open_total    [NumCores];
    int          either        [NumCores];
    int          bucket_charges[NumCores];
    int          seen          [NumCores][NumLanes];
    int          placed;
    logic [31:0] rdata;
    logic [31:0] increment;
    increment = regs.read(RegBucketInc);
    for (int c = 0; c < int'(NumCores); c++) begin
      either[c] = 0;
      open_total[c] = 0;
      bucket_charges[c] = 0;
      for (int l = 0; l < int'(NumLanes); l++) expected[c][l] = 0;
    end
    foreach (dm.tmr_charges[i]) begin
      int lane;
      int alt_lane;
      int first_bit;
      charge_fields(dm.tmr_charges[i], 0, lane, alt_lane, first_bit);
      expected[dm.tmr_charges[i].fault.core][lane]++;
      bucket_charges[dm.tmr_charges[i].fault.core]++;
    end

    // A TMR-mode slot without a majority adds to the bucket of each voting core
    foreach (dm.tmr_shared[i])
      for (int c = 0; c < int'(NumCores); c++) if (dm.tmr_shared[i].mask[c]) bucket_charges[c]++;

    // Mismatches with a lane, each against the pair reset that followed it
    placed = 0;
    foreach (dm.mismatches[i]) begin
      int lane;
      int alt_lane;
      int first_bit;
      charge_fields(dm.mismatches[i], 1, lane, alt_lane, first_bit);
      if (lane < 0 && lane != LaneOpen) continue;
      if (lane == LaneOpen && placed >= pair_charges.size())
        check_fail($sformatf("first charge of mismatch %0d", i), "found in the port transfers", "none");
      for (int c = 0; c < int'(NumCores); c++) begin
        if (!dm.mismatches[i].mask[c]) continue;
        if (lane == LaneOpen) begin
          if (placed < pair_charges.size())
            for (int l = 0; l < int'(NumLanes); l++) if (pair_charges[placed].named[l] != '0) open_total[c]++;
        end
        else if (alt_lane >= 0) either[c]++;
        else expected[c][lane]++;
      end
      placed++;
    end

    for (int c = 0; c < int'(NumCores); c++) begin
      int open_seen;
      open_seen = 0;
      for (int l = 0; l < int'(NumLanes); l++) begin
        seen[c][l] = 0;
        if (!opk_lane_present(Cfg, l)) continue;
        reg_read(counter_addr(c, l), rdata);
        seen[c][l] = int'(rdata);
        if (either[c] > 0 && l inside {OPK_LANE_RET0, OPK_LANE_RET1}) continue;
        if (open_total[c] > 0) begin
          if (seen[c][l] < expected[c][l])
            check_fail($sformatf("COUNTER[%0d][%0d]", c, l), $sformatf(
                       "at least %0d", expected[c][l]), $sformatf("%0d", seen[c][l]));
          else open_seen += seen[c][l] - expected[c][l];
          continue;
        end
        if (seen[c][l] != expected[c][l])
          check_fail($sformatf("COUNTER[%0d][%0d]", c, l), $sformatf("%0d", expected[c][l]),
                     $sformatf("%0d", seen[c][l]));
      end
      if (either[c] > 0) begin
        int total;
        int extra;
        total = expected[c][OPK_LANE_RET0] + expected[c][OPK_LANE_RET1] + either[c];
        extra = seen[c][OPK_LANE_RET0] + seen[c][OPK_LANE_RET1] - total;
        if (open_total[c] > 0 && extra > 0) begin
          open_seen += extra;
          total += extra;
        end
        if (seen[c][OPK_LANE_RET0] + seen[c][OPK_LANE_RET1] != total ||
            seen[c][OPK_LANE_RET0] < expected[c][OPK_LANE_RET0] ||
            seen[c][OPK_LANE_RET1] < expected[c][OPK_LANE_RET1])
          check_fail($sformatf("COUNTER[%0d][RET0] + COUNTER[%0d][RET1]", c, c), $sformatf(
                     "%0d", total), $sformatf("%0d + %0d", seen[c][OPK_LANE_RET0],
                     seen[c][OPK_LANE_RET1]));
      end
      if (open_seen != open_total[c])
        check_fail($sformatf("counters of core %0d moved by mismatches of open lane", c), $sformatf(
                   "%0d, one per lane reported in the first charge cycle", open_total[c]), $sformatf(
                   "%0d", open_seen));

      // No bucket drains in a run shorter than the leak period of 65535
      // cycles that every dual-mode run sets
      reg_read(RegBucket0 + 12'(4 * c), rdata);
      if (int'(cycle) >= 65535)
        check_fail($sformatf("BUCKET%0d", c), "a run shorter than one leak period of 65535 cycles",
                   $sformatf("cycle %0d", cycle));
      else if (int'(rdata) != bucket_charges[c] * int'(increment))
        check_fail($sformatf("BUCKET%0d", c), $sformatf("%0d", bucket_charges[c] * int'(increment)),
                   $sformatf("%0d", rdata));
    end
  endtask

  task automatic dual_end_checks();
    logic [31:0] rdata;
    logic [31:0] kinds;
    string text;
    apb_result = "";

    // The cycle count stops with the run, so the port observer stops too
    obs_frozen = 1;

    // Memory and the gate register against sequential execution, for a
    // program that ran to its end
    if (!dm.safe && stream_done()) begin
      text = final_memory_error(cfg, prog, plant);
      if (text != "") fail("final memory", "that of the fault-free program", text);
      if (plant.device_regs.exists(GateAddr) &&
          (plant.device_regs[GateAddr] & cfg.xmask()) !=
          (ref_device(cfg, prog, GateAddr, prog.ops.size()) & cfg.xmask()))
        fail("gate register at the end", $sformatf("%h", ref_device(cfg, prog, GateAddr,
             prog.ops.size())), $sformatf("%h", plant.device_regs[GateAddr]));
      check_status("at the end");
    end

    // Pair bucket against the model. LEAK_PERIOD is at its largest, so the
    // bucket cannot drain in a run shorter than one period; a longer run has
    // no exact prediction and fails here.
    reg_read(RegPairBucket, rdata);
    if (int'(cycle) >= 65535)
      fail("PAIR_BUCKET", "a run shorter than one leak period of 65535 cycles", $sformatf(
           "cycle %0d", cycle));
    else if (int'(rdata) != dm.pair_bucket)
      fail("PAIR_BUCKET", $sformatf("%0d", dm.pair_bucket), $sformatf("%0d", rdata));
    kinds = '0;
    foreach (codes[i]) kinds[codes[i].kind] = 1'b1;
    reg_read(RegFaultStatus, rdata);
    if (!dual_reset_test && (rdata & FaultKindMask) != kinds)
      fail("FAULT_STATUS", $sformatf("%h, the kinds received", kinds), $sformatf("%h", rdata));

    if (dual_counters) begin
      apb_result = "counters";
      dual_check_counters();
      apb_result = "";
    end
    dual_fault_end_checks();
  endtask

  // Voted reads issued to the plant or waiting at its ready
  function automatic int reads_in_flight();
    return int'(dplant.reads_open()) + ((m_ar_valid && !m_ar_ready) ? 1 : 0);
  endfunction

  function automatic bit rollback_measure_test();
    return dual_test inside {"rollback_latency", "rollback_latency_no_bp"};
  endfunction

  // Figures of the run, printed whether or not the end checks completed
  function automatic void dual_report_measures();
    foreach (rollback_cycles[i]) begin
      $display("MEASURE rollback_cycles build=%s value=%0d target=<=%0d S=%0d reads_open=%0d latency=%0d backpressure=%s",
               cfg.build_name, rollback_cycles[i], RollbackBound, dual_s, rollback_reads[i],
               knob_r_latency, (cfg.mem_ready_off > 0) ? string'("on") : string'("off"));
      if (rollback_cycles[i] > RollbackBound)
        fail("rollback latency", $sformatf(
             "at most %0d cycles from the mismatch to both cores restarted", RollbackBound),
             $sformatf("%0d", rollback_cycles[i]));
      if (rollback_measure_test() && rollback_reads[i] < RollbackLoad)
        fail("rollback load", $sformatf("at least %0d reads in flight at the mismatch", RollbackLoad),
             $sformatf("%0d", rollback_reads[i]));
    end
    if (rollback_measure_test())
      $display("INFO most reads in flight at the plant %0d of %0d", load_peak, Cfg.outstanding);
    $display("MEASURE status_sequence_polls build=%s polls=%0d rejoins_judged=%0d rollbacks_judged=%0d resyncs_judged=%0d",
             cfg.build_name, stat_polls, stat_rejoins_judged, stat_rollbacks_judged,
             stat_resyncs_judged);
    rollback_report();
    if (dm.rollbacks > 0 && rollback_cycles.size() == 0 && !dual_reset_test && !dual_fault_no_figure() &&
        (!dm.safe || rollback_measure_test())) begin
      $display("MEASURE rollback_cycles build=%s value=none target=<=%0d S=%0d", cfg.build_name,
               RollbackBound, dual_s);
      fail("rollback latency", "measured", "no rollback restart seen");
    end
    epoch_open_check();
    $display("MEASURE epoch_retires build=%s max=%0d target=<=%0d closes=%0d", cfg.build_name,
             ep_max_retires, regs.read(RegEpochLen), ep_closes);
    $display("MEASURE epoch_held_writes build=%s max=%0d target=<=%0d", cfg.build_name,
             ep_max_writes, Cfg.hold_entries);
    if (dual_latency_check) begin
      $display("MEASURE dual_retire_latency build=%s max=%s target=S+2 S=%0d", cfg.build_name,
               figure(lat_ret_max), dual_s);
      $display("MEASURE dual_ar_latency build=%s max=%s target=S+2 S=%0d", cfg.build_name,
               figure(lat_ar_max), dual_s);
      if (lat_ret_max < 0) fail("dual-mode retire latency", "measured", "no sample");
      else if (lat_ret_max > dual_s + 2)
        fail("dual-mode retire latency", $sformatf("<= %0d", dual_s + 2), $sformatf("%0d",
             lat_ret_max));
      if (lat_ar_max > dual_s + 2)
        fail("dual-mode read address latency", $sformatf("<= %0d", dual_s + 2), $sformatf("%0d",
             lat_ar_max));
    end
  endfunction
