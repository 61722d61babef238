// ============================================================================
// opk_tb_safe_dual.svh  Dual-mode safe state and write limit tests
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  bit          safe_dual_on;
  string       safe_dual_kind;
  int          safe_dual_core;
  bit          safe_dual_armed;
  bit          safe_dual_fire;
  bit          safe_dual_hold;
  int          safe_dual_hold_from;
  int          safe_dual_fire_at;
  int          safe_dual_rise;
  int          safe_dual_tries;

  // Copies at the pair core ports and handshakes on the voted master since
  // reset. A copy of AR keeps its cycle and the number of AW copies its core
  // had sent.
  logic [63:0] safe_dual_ar_addr     [2][$];
  int          safe_dual_ar_at       [2][$];
  int          safe_dual_ar_aw_before[2][$];
  int          safe_dual_aw_copies   [2];
  int          safe_dual_ar_taken;
  int          safe_dual_aw_taken;
  int          safe_dual_dev_slot;
  int          safe_dual_skip_slot;

  // What the block holds in the rise cycle, and what appears later
  bit          safe_dual_rise_ar_shown;
  bit          safe_dual_rise_aw_shown;
  int          safe_dual_rise_ar_behind;
  int          safe_dual_rise_aw_behind;
  bit          safe_dual_rise_dev_held;
  bit          safe_dual_rise_dev_open;
  int          safe_dual_rise_decided;
  bit          safe_dual_ar_wait;
  bit          safe_dual_aw_wait;
  int          safe_dual_new_ar;
  int          safe_dual_new_aw;

  localparam int SafeDualHoldAfter = 24;
  localparam int SafeDualHoldLimit = 200;
  localparam int SafeDualTries     = 20;

  function automatic bit safe_dual_active();
    return safe_dual_on;
  endfunction

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Random part for the TMR phase and the entry, then six pieces of two
  // stores, a device load and a normal load right behind it
  function automatic tb_program safe_dual_bracket_program(int length);
    tb_gen gen;
    int full;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    full = int'(Xlen / 8);
    gen.prologue();
    gen.random_body(length / 3, 1);
    special_op = gen.prog.ops.size();
    for (int k = 0; k < 6; k++) begin
      logic [63:0] word;
      word = DirectedBase + 64'(k * 256);
      stores_then_device_load(gen, word);
      ref_load(gen, word + 64'(2 * full), full);
      gen.alu_burst(gen.rand_range(20, 60));
      gen.random_body(gen.prog.ops.size() + 150, 1);
    end
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = "dual_read_behind_device";
    return gen.prog;
  endfunction

  // Random part for the TMR phase and the entry, then about 40 % stores
  function automatic tb_program safe_dual_store_program(int length);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(length / 3, 1);
    special_op = gen.prog.ops.size();
    while (gen.prog.ops.size() < length) begin
      int pick;
      pick = int'($urandom % 100);
      if (pick < 40) gen.random_store();
      else if (pick < 46) gen.load_op();
      else gen.alu_burst(1);
    end
    gen.end_op();
    gen.prog.name = "dual_store_rate";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // safe_dual_held_ar_sS: a normal read waits behind a device read whose
  //   data the chip holds back
  // safe_dual_held_dev_sS: a device read waits in its bracket behind
  //   released writes held on m_aw
  // dual_write_limit: store-heavy program with slow write responses
  function automatic bit safe_dual_setup(string test, string words[$]);
    safe_dual_on = 0;
    if (test == "dual_write_limit") safe_dual_kind = "limit";
    else if (words.size() == 5 && words[0] == "safe" && words[1] == "dual" && words[2] == "held" &&
             words[3] inside {"ar", "dev"} && words[4] inside {"s0", "s3"})
      safe_dual_kind = words[3];
    else return 0;
    safe_dual_on = 1;
    safe_dual_armed = 0;
    safe_dual_fire = 0;
    safe_dual_hold = 0;
    safe_dual_hold_from = -1;
    safe_dual_fire_at = -1;
    safe_dual_rise = -1;
    safe_dual_tries = 0;
    for (int c = 0; c < 2; c++) begin
      safe_dual_ar_addr[c].delete();
      safe_dual_ar_at[c].delete();
      safe_dual_ar_aw_before[c].delete();
      safe_dual_aw_copies[c] = 0;
    end
    safe_dual_ar_taken = 0;
    safe_dual_aw_taken = 0;
    safe_dual_dev_slot = -1;
    safe_dual_skip_slot = -1;
    safe_dual_new_ar = 0;
    safe_dual_new_aw = 0;

    dual_defaults();
    dual_s = (safe_dual_kind == "limit") ? 2 : stagger_of(words);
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
    mode_power_setup();

    if (safe_dual_kind == "limit") begin
      prog = safe_dual_store_program(3000);
      knob_b_latency = 35;
    end else begin
      prog = (safe_dual_kind == "dev") ? dual_fault_program("stores_device_load", 3000) :
          safe_dual_bracket_program(3000);
      cfg.load_behind_device = safe_dual_kind == "ar";
      knob_r_latency = 8;
      knob_b_latency = 8;

      // Loss of the run state of a pair core, as in power_loss_dual
      safe_dual_core = (safe_dual_kind == "dev") ? 0 : 1;
      power_on = 1;
      power_kind = "dual";
      power_core = safe_dual_core;
      power_other = -1;
      power_length = 400;
      dual_safe_expected = 1;
      mode_test_on = 1;
      add_result("ports");
      power_start_run();
      add_result("held");
    end
    dual_counters = 1;
    add_result("counters");
    add_result("status");
    add_result("epoch");
    $display("INFO safe dual test=%s kind=%s stagger=%0d ops=%0d", test, safe_dual_kind, dual_s,
             prog.ops.size());
    return 1;
  endfunction

  // ==========================================================================
  // Port record and plant holds
  // ==========================================================================

  // Cycle in which the later pair copy of an AR slot was transferred
  function automatic int safe_dual_copies_at(int slot);
    return (safe_dual_ar_at[0][slot] > safe_dual_ar_at[1][slot]) ? safe_dual_ar_at[0][slot] :
        safe_dual_ar_at[1][slot];
  endfunction

  function automatic int safe_dual_slots();
    int first;
    int second;
    first = safe_dual_ar_addr[0].size();
    second = safe_dual_ar_addr[1].size();
    return (first < second) ? first : second;
  endfunction

  // The "ar" hold withholds new read beats only, because a beat already
  // shown must stay valid until its handshake
  function automatic void safe_dual_hold_off();
    if (safe_dual_kind == "ar") begin
      if (!(m_r_valid && !m_r_ready)) begin
        plant.r_valid = 0;
        m_r_valid <= 1'b0;
      end
    end else begin
      plant.aw_ready = 0;
      m_aw_ready <= 1'b0;
    end
  endfunction

  // Runs after the plant has chosen its next readies and responses
  function automatic void safe_dual_after_plant();
    int slots;
    if (!safe_dual_on) return;

    // Write responses 30 to 40 cycles after the W beat, reads and writes
    // of the held tests 4 to 12 cycles
    if (safe_dual_kind == "limit") begin
      dplant.b_latency = 30 + ($urandom % 11);
      return;
    end
    dplant.r_latency = 4 + ($urandom % 9);
    dplant.b_latency = 4 + ($urandom % 9);

    for (int c = 0; c < 2; c++) begin
      if (!core_rst_n[c]) continue;
      if (core_ar_valid[c] && core_ar_ready[c]) begin
        safe_dual_ar_addr[c].push_back(64'(core_ar_addr[c]));
        safe_dual_ar_at[c].push_back(cycle);
        safe_dual_ar_aw_before[c].push_back(safe_dual_aw_copies[c]);
      end
      if (core_aw_valid[c] && core_aw_ready[c]) safe_dual_aw_copies[c]++;
    end
    if (m_ar_valid && m_ar_ready) safe_dual_ar_taken++;
    if (m_aw_valid && m_aw_ready) safe_dual_aw_taken++;
    slots = safe_dual_slots();

    // Rise of the safe state: record what waits, then judge every address
    // presented later
    if (safe_state && safe_dual_rise < 0) begin
      safe_dual_rise = cycle;
      safe_dual_rise_ar_shown = m_ar_valid;
      safe_dual_rise_aw_shown = m_aw_valid;
      safe_dual_rise_ar_behind = slots - safe_dual_ar_taken - int'(m_ar_valid);
      safe_dual_rise_aw_behind = -1;
      safe_dual_rise_dev_held = 0;
      safe_dual_rise_dev_open = 0;
      safe_dual_rise_decided = 0;
      if (safe_dual_dev_slot >= 0) begin
        safe_dual_rise_dev_held = safe_dual_ar_taken + int'(m_ar_valid) <= safe_dual_dev_slot;
        safe_dual_rise_aw_behind = safe_dual_ar_aw_before[0][safe_dual_dev_slot] -
            safe_dual_aw_taken - int'(m_aw_valid);
      end
      // Device read taken by the chip, its data held, and normal reads
      // behind it that the voted master would have shown by now
      if (safe_dual_kind == "ar" && safe_dual_dev_slot >= 0 && safe_dual_hold &&
          safe_dual_ar_taken > safe_dual_dev_slot) begin
        safe_dual_rise_dev_open = 1;
        safe_dual_rise_ar_behind = slots - safe_dual_ar_taken - int'(m_ar_valid);
        for (int s = safe_dual_ar_taken + int'(m_ar_valid); s < slots; s++)
          if (!is_device(safe_dual_ar_addr[0][s]) && safe_dual_copies_at(s) + dual_s + 2 <= int'(cycle))
            safe_dual_rise_decided++;
      end
      $display("INFO cycle=%0d safe state rises, m_ar %0d with %0d reads behind, m_aw %0d with %0d older writes behind, device read held %0d, device read out with its data held %0d, normal reads due on the voted master behind it %0d",
               cycle, m_ar_valid, safe_dual_rise_ar_behind, m_aw_valid, safe_dual_rise_aw_behind,
               safe_dual_rise_dev_held, safe_dual_rise_dev_open, safe_dual_rise_decided);
    end else if (safe_dual_rise >= 0) begin
      if (m_ar_valid && !safe_dual_ar_wait) begin
        if (safe_dual_new_ar == 0)
          sub_fail("held", "no voted AR after the rise of safe_state_o", $sformatf(
                   "%0d reads held in cycle %0d never presented", safe_dual_rise_ar_behind,
                   safe_dual_rise), $sformatf("%s %h", is_device(64'(m_ar_addr)) ? "device read" :
                   "normal read", m_ar_addr));
        safe_dual_new_ar++;
      end
      if (m_aw_valid && !safe_dual_aw_wait) begin
        if (safe_dual_new_aw == 0)
          sub_fail("held", "no voted AW after the rise of safe_state_o", $sformatf(
                   "writes held in cycle %0d never presented", safe_dual_rise), $sformatf(
                   "write %h", m_aw_addr));
        safe_dual_new_aw++;
      end
    end
    safe_dual_ar_wait = m_ar_valid && !m_ar_ready;
    safe_dual_aw_wait = m_aw_valid && !m_aw_ready;

    // Hold released some cycles after the rise, or after a try that did
    // not reach the state
    if (safe_dual_hold) begin
      if ((safe_dual_rise >= 0 && int'(cycle) >= safe_dual_rise + SafeDualHoldAfter) ||
          (!safe_dual_fire && int'(cycle) >= safe_dual_hold_from + SafeDualHoldLimit) ||
          (safe_dual_fire && int'(cycle) >= safe_dual_fire_at + SafeDualHoldLimit) ||
          (!safe_dual_fire && safe_dual_kind == "ar" && safe_dual_ar_taken > safe_dual_dev_slot + 1)) begin
        safe_dual_hold = 0;
        if (!safe_dual_fire) begin
          safe_dual_skip_slot = safe_dual_dev_slot;
          safe_dual_dev_slot = -1;
          $display("INFO cycle=%0d hold released without the state", cycle);
        end
      end
    end
    if (!safe_dual_armed || safe_dual_fire) begin
      if (safe_dual_hold) safe_dual_hold_off();
      return;
    end

    // A device read of the pair in and not presented, and the channel held
    // from then on that keeps its bracket open
    if (!safe_dual_hold && safe_dual_dev_slot < 0 && safe_dual_tries < SafeDualTries)
      for (int s = safe_dual_ar_taken + int'(m_ar_valid); s < safe_dual_ar_addr[0].size(); s++)
        if (s != safe_dual_skip_slot && is_device(safe_dual_ar_addr[0][s])) begin
          safe_dual_dev_slot = s;
          safe_dual_hold = 1;
          safe_dual_hold_from = cycle;
          safe_dual_tries++;
          break;
        end
    if (!safe_dual_hold && safe_dual_dev_slot >= 0 && safe_dual_ar_taken > safe_dual_dev_slot)
      safe_dual_dev_slot = -1;

    case (safe_dual_kind)
      // Read data held, so the bracket stays open once the device read is
      // taken, and both copies of the normal read behind it in for S + 2
      // cycles, within which the voted master would show it without the
      // bracket
      "ar": begin
        if (safe_dual_hold && slots > safe_dual_dev_slot + 1 &&
            safe_dual_ar_taken == safe_dual_dev_slot + 1 && !m_ar_valid &&
            !is_device(safe_dual_ar_addr[0][safe_dual_dev_slot + 1]) &&
            safe_dual_copies_at(safe_dual_dev_slot + 1) + dual_s + 2 <= int'(cycle)) begin
          safe_dual_fire = 1;
          safe_dual_fire_at = cycle;
        end
      end

      // AW held, so that the writes the device read releases wait
      "dev": begin
        if (safe_dual_hold && slots > safe_dual_dev_slot && m_aw_valid &&
            safe_dual_ar_taken + int'(m_ar_valid) <= safe_dual_dev_slot &&
            safe_dual_ar_aw_before[0][safe_dual_dev_slot] - safe_dual_aw_taken - 1 >= 1) begin
          safe_dual_fire = 1;
          safe_dual_fire_at = cycle;
        end
      end
      default: ;
    endcase
    if (safe_dual_fire)
      $display("INFO cycle=%0d held state reached, AR slots in %0d taken %0d, AW taken %0d, device slot %0d",
               cycle, slots, safe_dual_ar_taken, safe_dual_aw_taken, safe_dual_dev_slot);
    if (safe_dual_hold) safe_dual_hold_off();
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic safe_dual_sequence();
    bit ok;
    int start;
    dual_seq_busy = 1;
    while (prologue_busy) @(posedge clk);
    ok = 1;
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok && int'(mon_count) > model.record_of_op(special_op)) begin
      fail("setup", "dual mode before the directed part", $sformatf("entered at record %0d",
           mon_count));
      ok = 0;
    end
    if (safe_dual_kind == "limit") begin
      if (ok) wait_records(model.record_of_op(prog.ops.size() - 1), 200000, ok);
    end else begin
      if (ok) wait_records(int'(mon_count) + 100, 40000, ok);
      if (ok) begin
        safe_dual_armed = 1;
        start = cycle;
        while (!safe_dual_fire && int'(cycle) - start < 40000 && !dual_stop()) @(posedge clk);
        if (!safe_dual_fire) begin
          fail("setup", {"held state of ", safe_dual_kind}, $sformatf("not reached in %0d tries",
               safe_dual_tries));
          ok = 0;
        end
      end
      if (ok) begin
        mark_event();
        power_drop(safe_dual_core, 0, power_length);
      end
      if (ok) power_wait_safe(300, "loss of a pair core", ok);
      if (ok) begin
        mode_test_wait_cycles(SafeDualHoldAfter + 40);
        power_status("in the safe state during the loss", 3'b111);
      end
    end
    if (ok && !dm.safe) check_dropped_held("at the end of the sequence");
    dual_seq_busy = 0;
  endtask

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic void safe_dual_end_checks();
    if (!safe_dual_on) return;
    if (safe_dual_kind == "limit") begin
      $display("MEASURE dual_write_limit build=%s writes_peak=%0d reads_peak=%0d limit=%0d",
               cfg.build_name, master_writes_peak, master_reads_peak, Cfg.outstanding);
      if (master_writes_peak < int'(Cfg.outstanding))
        fail("setup", "voted writes in flight reaching the outstanding limit", $sformatf(
             "at most %0d of %0d", master_writes_peak, Cfg.outstanding));
      return;
    end
    $display("MEASURE safe_dual_held build=%s kind=%s fire=%0d rise=%0d ar_behind=%0d aw_behind=%0d dev_held=%0d dev_open=%0d reads_due=%0d loads_behind_device=%0d new_ar=%0d new_aw=%0d",
             cfg.build_name, safe_dual_kind, safe_dual_fire_at, safe_dual_rise,
             safe_dual_rise_ar_behind, safe_dual_rise_aw_behind, safe_dual_rise_dev_held,
             safe_dual_rise_dev_open, safe_dual_rise_decided, cores[0].ahead_loads + cores[1].ahead_loads, safe_dual_new_ar,
             safe_dual_new_aw);
    if (safe_dual_rise < 0) return;

    // The state must stand in the rise cycle itself
    case (safe_dual_kind)
      "ar":
      if (!safe_dual_rise_dev_open || safe_dual_rise_decided < 1)
        fail("setup", "device read out with its data held and a normal read of the pair behind it for S + 2 cycles at the rise",
             $sformatf("device read out %0d, %0d reads behind, %0d of them due", safe_dual_rise_dev_open,
             safe_dual_rise_ar_behind, safe_dual_rise_decided));
      else hit("safe_dual.read_behind_bracket");
      "dev":
      if (!safe_dual_rise_dev_held || !safe_dual_rise_aw_shown || safe_dual_rise_aw_behind < 1)
        fail("setup", "device read in its bracket and older writes waiting behind m_aw at the rise",
             $sformatf("device read held %0d, m_aw %0d, %0d behind", safe_dual_rise_dev_held,
             safe_dual_rise_aw_shown, safe_dual_rise_aw_behind));
      default: ;
    endcase
  endfunction
