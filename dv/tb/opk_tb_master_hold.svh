// ============================================================================
// opk_tb_master_hold.svh  Sequences with the voted master held off
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int unsigned MasterHoldCycles   = 150;
  localparam int unsigned WaitingAfterCharge = 4;

  bit master_hold_test;
  int master_hold_op;
  int master_hold_from;
  int master_hold_until;
  int master_hold_halt_cycle;
  int master_hold_aw_at_halt;
  int master_hold_ar_at_halt;
  int master_hold_b_at_halt;
  int master_hold_r_last_at_halt;
  bit master_hold_ar_valid_at_halt;
  int master_hold_r_last;
  bit master_hold_aw_waiting       [int];
  bit master_hold_ar_waiting       [int];
  int master_hold_aw_index         [int];
  int master_hold_ar_index         [int];

  // Readies held off by the dual-mode drain test
  bit master_hold_aw_off;
  bit master_hold_ar_off;

  function automatic void master_hold_clear();
    master_hold_test = 0;
    master_hold_op = -1;
    master_hold_from = -1;
    master_hold_until = -1;
    master_hold_halt_cycle = -1;
    master_hold_aw_at_halt = -1;
    master_hold_ar_at_halt = -1;
    master_hold_b_at_halt = -1;
    master_hold_r_last_at_halt = -1;
    master_hold_ar_valid_at_halt = 0;
    master_hold_r_last = 0;
    master_hold_aw_waiting.delete();
    master_hold_ar_waiting.delete();
    master_hold_aw_index.delete();
    master_hold_ar_index.delete();
    master_hold_aw_off = 0;
    master_hold_ar_off = 0;
  endfunction

  // ==========================================================================
  // Program
  // ==========================================================================

  // Warm lines, then one store and one line fill just ahead of the fault, so
  // that their voted AW and AR are decided while the plant holds the master
  // off and the fault is charged behind them
  function automatic tb_program make_hold_program(int length, output int fault_op);
    tb_seq_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    special_op = -1;
    gen.prologue();
    gen.random_body(300, 1);
    gen.warm_up(4);
    gen.seq_body(length / 5, 0);
    master_hold_op = gen.prog.ops.size();
    gen.alu_burst(4);
    gen.random_store();
    gen.fill_op();
    gen.alu_burst(3);
    special_op = gen.prog.ops.size();
    gen.alu_burst(12);
    while (gen.open_fills.size() > 0) gen.use_op();
    for (int i = 0; i < 4; i++) gen.use_line(i);
    gen.seq_body(length, 0);
    gen.end_op();
    gen.prog.name = "drain_hold";
    fault_op = special_op;
    return gen.prog;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================

  // drain_hold_sS: transient fault of core 2 while a voted AW and a voted AR
  // wait on the master for its AWREADY and ARREADY
  function automatic bit master_hold_setup(string test, string words[$]);
    int fault_op;
    master_hold_clear();
    if (!(words.size() == 3 && words[0] == "drain" && words[1] == "hold" && words[2].len() == 2 &&
          words[2][0] == "s"))
      return 0;
    seq_clear();
    cfg.stagger = words[2].substr(1, 1).atoi();
    prologue(RegStagger, cfg.stagger);
    hold_domains(40, 55, 47);
    prog = make_hold_program(8000, fault_op);
    seq_core = 2;
    add_fault(seq_core, FLT_FLIP_WB, find_op(fault_op, 0), int'($urandom % Xlen));
    seq_expected = 1;
    seq_test = 1;
    master_hold_test = 1;
    cfg.max_cycles = 60000;
    $display("INFO master hold test=%s core=%0d hold from op %0d for %0d cycles", test, seq_core,
             master_hold_op, MasterHoldCycles);
    return 1;
  endfunction

  // ==========================================================================
  // Run-time hooks
  // ==========================================================================

  // Master readies held low from the leading core's hold point on
  function automatic void master_hold_after_cores();
    drain_after_cores();
    if (!master_hold_test) return;
    if (master_hold_from < 0 && master_hold_op >= 0 && cores[0].op_index >= master_hold_op) begin
      master_hold_from = int'(cycle);
      master_hold_until = int'(cycle) + int'(MasterHoldCycles);
      $display("INFO cycle=%0d voted AW and AR held off until cycle %0d", cycle, master_hold_until);
    end

    // Master state of every held cycle, for the check at the charge
    if (master_hold_from >= 0 && int'(cycle) < master_hold_until + 20) begin
      master_hold_aw_waiting[int'(cycle)] = m_aw_valid && !m_aw_ready;
      master_hold_ar_waiting[int'(cycle)] = m_ar_valid && !m_ar_ready;
      master_hold_aw_index[int'(cycle)] = int'(aw_count);
      master_hold_ar_index[int'(cycle)] = int'(ar_count);
    end
    if (m_r_valid && m_r_ready && m_r_last) master_hold_r_last++;

    // First halt of the resynchronization
    if (master_hold_halt_cycle < 0)
      for (int c = 0; c < int'(NumCores); c++)
        if (cores[c].halts > 0 && master_hold_halt_cycle < 0) begin
          master_hold_halt_cycle = int'(cycle);
          master_hold_aw_at_halt = int'(aw_count);
          master_hold_ar_at_halt = int'(ar_count);
          master_hold_b_at_halt = m_b_time.size();
          master_hold_r_last_at_halt = master_hold_r_last;
          master_hold_ar_valid_at_halt = m_ar_valid;
          $display("INFO cycle=%0d first halt, voted aw=%0d b=%0d ar=%0d r_last=%0d", cycle,
                   aw_count, m_b_time.size(), ar_count, master_hold_r_last);
        end
  endfunction

  // Runs after the plant has chosen its next readies
  function automatic void master_hold_after_plant();
    if (master_hold_aw_off) begin
      plant.aw_ready = 0;
      m_aw_ready <= 1'b0;
    end
    if (master_hold_ar_off) begin
      plant.ar_ready = 0;
      m_ar_ready <= 1'b0;
    end
    if (!master_hold_test || master_hold_from < 0 || int'(cycle) >= master_hold_until) return;
    plant.aw_ready = 0;
    plant.ar_ready = 0;
    m_aw_ready <= 1'b0;
    m_ar_ready <= 1'b0;
  endfunction

  // ==========================================================================
  // End checks
  // ==========================================================================

  // The AW and AR that waited on the master when the fault was charged are
  // accepted and answered before the first halt
  function automatic void master_hold_end_checks();
    int charge;
    int aw_index;
    int ar_index;
    if (!master_hold_test) return;
    charge = seq_charge_cycle();
    if (charge < 0) begin
      fail("drain hold setup", "charge cycle of the fault", "none");
      return;
    end
    for (int t = charge; t <= charge + int'(WaitingAfterCharge); t++)
      if (!master_hold_aw_waiting.exists(t) || !master_hold_aw_waiting[t] || !master_hold_ar_waiting.exists(t) ||
          !master_hold_ar_waiting[t]) begin
        fail("drain hold setup", $sformatf(
             "voted AW and AR waiting on the master from the charge at cycle %0d to %0d", charge,
             charge + WaitingAfterCharge), $sformatf(
             "cycle %0d aw %0d ar %0d, hold from %0d to %0d", t,
             master_hold_aw_waiting.exists(t) ? master_hold_aw_waiting[t] : 0,
             master_hold_ar_waiting.exists(t) ? master_hold_ar_waiting[t] : 0, master_hold_from,
             master_hold_until));
        return;
      end
    aw_index = master_hold_aw_index[charge];
    ar_index = master_hold_ar_index[charge];
    $display("INFO voted AW %0d and AR %0d waiting at the charge in cycle %0d, first halt %0d",
             aw_index, ar_index, charge, master_hold_halt_cycle);
    if (master_hold_halt_cycle < 0) begin
      fail("halt after the drain", "a halt", "none");
      return;
    end
    if (master_hold_aw_at_halt <= aw_index || master_hold_b_at_halt <= aw_index)
      fail("voted AW waiting at the sequence start", $sformatf(
           "AW %0d accepted and its B delivered before the halt", aw_index), $sformatf(
           "halt at cycle %0d with %0d AW accepted and %0d B", master_hold_halt_cycle,
           master_hold_aw_at_halt, master_hold_b_at_halt));
    if (master_hold_ar_at_halt <= ar_index || master_hold_r_last_at_halt <= ar_index)
      fail("voted AR waiting at the sequence start", $sformatf(
           "AR %0d accepted and its last R beat delivered before the halt", ar_index), $sformatf(
           "halt at cycle %0d with %0d AR accepted and %0d last beats", master_hold_halt_cycle,
           master_hold_ar_at_halt, master_hold_r_last_at_halt));
    if (master_hold_ar_valid_at_halt)
      fail("voted AR at the halt", "none waiting on the master", "AR valid");
  endfunction
