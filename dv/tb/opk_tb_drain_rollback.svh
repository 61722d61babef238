// ============================================================================
// opk_tb_drain_rollback.svh  Rollback with a voted AW and AR held off
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int DrainHoldCycles   = 100;
  localparam int DrainWaitingAfter = 4;
  localparam int DrainMismatchCore = 1;

  bit          drain_on;
  int          drain_piece_op;
  int          drain_fill_op;
  int          drain_fault_op;
  logic [63:0] drain_verified_word;
  logic [63:0] drain_open_word;
  int          drain_aw_from;
  int          drain_ar_from;
  int          drain_until;
  bit          drain_aw_waiting [int];
  bit          drain_ar_waiting [int];
  int          drain_aw_index   [int];
  int          drain_ar_index   [int];
  int          drain_b_count;
  int          drain_r_last;
  int          drain_reset_cycle;
  int          drain_aw_at_reset;
  int          drain_b_at_reset;
  int          drain_ar_at_reset;
  int          drain_r_last_at_reset;
  bit          drain_pending_prev;
  int          drain_restart_cycle;
  int          drain_open_writes_early;
  int          drain_open_writes;
  int          drain_verified_writes;

  function automatic void drain_clear();
    drain_on = 0;
    drain_piece_op = -1;
    drain_fill_op = -1;
    drain_fault_op = -1;
    drain_aw_from = -1;
    drain_ar_from = -1;
    drain_until = -1;
    drain_aw_waiting.delete();
    drain_ar_waiting.delete();
    drain_aw_index.delete();
    drain_ar_index.delete();
    drain_b_count = 0;
    drain_r_last = 0;
    drain_reset_cycle = -1;
    drain_aw_at_reset = -1;
    drain_b_at_reset = -1;
    drain_ar_at_reset = -1;
    drain_r_last_at_reset = -1;
    drain_pending_prev = 0;
    drain_restart_cycle = -1;
    drain_open_writes_early = 0;
    drain_open_writes = 0;
    drain_verified_writes = 0;
  endfunction

  // ==========================================================================
  // Program
  // ==========================================================================

  // After the entry: a store and a device write, whose close releases the
  // store onto the held master, then a line fill issued into the held
  // master, a store of the new epoch and the mismatch on a plain record.
  // The 40 ALU ops keep the fill behind the halt boundary of the close,
  // which a halt may let up to 16 instructions pass.
  function automatic tb_program drain_program(int length);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    gen.prologue();
    gen.random_body(length / 3, 1);
    while (gen.open_fills.size() > 0) gen.use_op();
    drain_piece_op = gen.prog.ops.size();
    gen.alu_burst(4);
    value_store(gen, drain_verified_word, int'(Xlen / 8), mix(drain_verified_word, 64'h5A, 13));
    gen.device_write(GateAddr, mix(drain_verified_word, 64'h6B, 14));
    gen.alu_burst(40);
    drain_fill_op = gen.prog.ops.size();
    gen.fill_op();
    gen.alu_burst(2);
    value_store(gen, drain_open_word, int'(Xlen / 8), mix(drain_open_word, 64'h7C, 15));
    drain_fault_op = gen.prog.ops.size();
    gen.alu_burst(12);
    while (gen.open_fills.size() > 0) gen.use_op();
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = "dual_drain_hold";
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup, from the mode and power setup
  // ==========================================================================

  // dual_drain_hold_sS: mismatch in dual mode while a released write's AW
  // and a line fill's AR wait on the voted master for their readies
  function automatic bit drain_setup();
    drain_clear();
    if (dual_test != "dual_drain_hold") return 0;
    drain_on = 1;
    drain_verified_word = DirectedBase + 64'h40;
    drain_open_word = DirectedBase + 64'h140;
    prog = drain_program(3000);
    static_fault(DrainMismatchCore, FLT_FLIP_WB, find_op(drain_fault_op + 2, 0), int'($urandom % Xlen), 1);
    add_result("drain");
    $display("INFO drain hold S=%0d piece op %0d fill op %0d mismatch op %0d", dual_s, drain_piece_op,
             drain_fill_op, watch_op);
    return 1;
  endfunction

  // ==========================================================================
  // Run-time hooks
  // ==========================================================================

  // AW held off from the piece on, AR from the fill on, both released
  // DrainHoldCycles after the fill
  function automatic void drain_after_cores();
    int lead;
    master_hold_aw_off = 0;
    master_hold_ar_off = 0;
    if (!drain_on || dm == null) return;
    lead = dm.lead();
    if (drain_aw_from < 0 && dm.mode == OPK_MODE_DUAL && cores[lead].op_index >= drain_piece_op &&
        cores[lead].op_index < drain_fill_op) begin
      drain_aw_from = int'(cycle);
      $display("INFO cycle=%0d voted AW held off", cycle);
    end
    if (drain_aw_from >= 0 && drain_ar_from < 0 && cores[lead].op_index >= drain_fill_op) begin
      drain_ar_from = int'(cycle);
      drain_until = int'(cycle) + DrainHoldCycles;
      $display("INFO cycle=%0d voted AR held off, both until cycle %0d", cycle, drain_until);
    end
    if (drain_aw_from >= 0 && (drain_until < 0 || int'(cycle) < drain_until)) master_hold_aw_off = 1;
    if (drain_ar_from >= 0 && int'(cycle) < drain_until) master_hold_ar_off = 1;

    // Master state of every held cycle, for the check at the mismatch
    if (drain_aw_from >= 0 && (drain_until < 0 || int'(cycle) < drain_until + 20)) begin
      drain_aw_waiting[int'(cycle)] = m_aw_valid && !m_aw_ready;
      drain_ar_waiting[int'(cycle)] = m_ar_valid && !m_ar_ready;
      drain_aw_index[int'(cycle)] = int'(aw_count);
      drain_ar_index[int'(cycle)] = int'(ar_count);
    end
  endfunction

  // Voted writes to the two directed words, the first pair reset after the
  // mismatch and the restart of the pair
  always @(posedge clk) begin
    if (running && rst_n && dual_on && drain_on && !obs_frozen) begin
      if (m_b_valid && m_b_ready) drain_b_count++;
      if (m_r_valid && m_r_ready && m_r_last) drain_r_last++;
      if (m_aw_valid && m_aw_ready) begin
        logic [63:0] word;
        word = 64'(m_aw_addr) & ~64'(Xlen / 8 - 1);
        if (word == drain_verified_word) drain_verified_writes++;
        if (word == drain_open_word) begin
          drain_open_writes++;
          if (drain_restart_cycle < 0) drain_open_writes_early++;
        end
      end
      if (mismatch_pending && drain_reset_cycle < 0 && (core_rst_n & dm.mask) != dm.mask) begin
        drain_reset_cycle = int'(cycle);
        drain_aw_at_reset = int'(aw_count);
        drain_b_at_reset = drain_b_count;
        drain_ar_at_reset = int'(ar_count);
        drain_r_last_at_reset = drain_r_last;
        $display("INFO cycle=%0d pair reset of the rollback, voted aw=%0d b=%0d ar=%0d r_last=%0d", cycle,
                 aw_count, drain_b_count, ar_count, drain_r_last);
      end
      if (drain_pending_prev && !mismatch_pending && drain_restart_cycle < 0) begin
        drain_restart_cycle = int'(cycle);
        $display("INFO cycle=%0d pair restarted after the rollback", cycle);
      end
      drain_pending_prev = mismatch_pending;
    end
  end

  // ==========================================================================
  // Sequence and end checks
  // ==========================================================================

  task automatic drain_sequence(output bit ok);
    set_policy(2, PolicyAccept, 30, 10);
    enter_by_register(150, ok);
    if (ok && int'(mon_count) > model.record_of_op(drain_piece_op))
      fail("setup", "dual mode before the directed part", $sformatf("entered at record %0d", mon_count));
    if (ok) begin
      dm.mismatch(watch_fault, 1);
      wait_rollback(40000, ok);
    end
    if (ok) wait_records(int'(mon_count) + 300, 40000, ok);
    drain_end_checks();
  endtask

  // The AW and AR that waited on the master when the mismatch was complete
  // are accepted and answered before the pair is reset, and the store of
  // the discarded epoch reaches the master only from the replay
  function automatic void drain_end_checks();
    int aw_index;
    int ar_index;
    if (!drain_on) return;
    if (mismatch_cycle < 0 || drain_ar_from < 0) begin
      sub_fail("drain", "setup", "mismatch with the master held off", $sformatf(
               "mismatch cycle %0d, AR hold from %0d", mismatch_cycle, drain_ar_from));
      return;
    end
    for (int t = mismatch_cycle; t <= mismatch_cycle + DrainWaitingAfter; t++)
      if (!drain_aw_waiting.exists(t) || !drain_aw_waiting[t] || !drain_ar_waiting.exists(t) ||
          !drain_ar_waiting[t]) begin
        sub_fail("drain", "setup", $sformatf(
                 "voted AW and AR waiting on the master from the mismatch at cycle %0d to %0d",
                 mismatch_cycle, mismatch_cycle + DrainWaitingAfter), $sformatf(
                 "cycle %0d aw %0d ar %0d, AW held from %0d, AR from %0d, both until %0d", t,
                 drain_aw_waiting.exists(t) ? drain_aw_waiting[t] : 0,
                 drain_ar_waiting.exists(t) ? drain_ar_waiting[t] : 0, drain_aw_from, drain_ar_from,
                 drain_until));
        return;
      end
    aw_index = drain_aw_index[mismatch_cycle];
    ar_index = drain_ar_index[mismatch_cycle];
    $display("INFO voted AW %0d and AR %0d waiting at the mismatch in cycle %0d, pair reset %0d",
             aw_index, ar_index, mismatch_cycle, drain_reset_cycle);
    if (drain_reset_cycle < 0) begin
      sub_fail("drain", "pair reset of the rollback", "seen", "none");
      return;
    end
    if (drain_aw_at_reset <= aw_index || drain_b_at_reset <= aw_index)
      sub_fail("drain", "voted AW waiting at the mismatch", $sformatf(
               "AW %0d accepted and its B delivered before the pair reset", aw_index), $sformatf(
               "reset at cycle %0d with %0d AW accepted and %0d B", drain_reset_cycle,
               drain_aw_at_reset, drain_b_at_reset));
    if (drain_ar_at_reset <= ar_index || drain_r_last_at_reset <= ar_index)
      sub_fail("drain", "voted AR waiting at the mismatch", $sformatf(
               "AR %0d accepted and its last R beat delivered before the pair reset", ar_index),
               $sformatf("reset at cycle %0d with %0d AR accepted and %0d last beats",
               drain_reset_cycle, drain_ar_at_reset, drain_r_last_at_reset));
    if (drain_open_writes_early != 0)
      sub_fail("drain", $sformatf("write to %h, a store of the discarded epoch", drain_open_word),
               "none before the restart", $sformatf("%0d", drain_open_writes_early));
    if (drain_open_writes != 1 || drain_verified_writes != 1)
      sub_fail("drain", "voted writes to the two directed words", "one each", $sformatf(
               "%0d of the verified store, %0d of the replayed store", drain_verified_writes,
               drain_open_writes));
  endfunction
