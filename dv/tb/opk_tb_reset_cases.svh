// ============================================================================
// opk_tb_reset_cases.svh  Resets in start and resync, exit deny, open slots
// ============================================================================

  // ==========================================================================
  // Reset during the start sequence
  // ==========================================================================

  task automatic reset_start_fail(string point);
    fail("setup", $sformatf("a block reset %s", point), $sformatf(
         "core_rst_no %b QACCEPTn %b", core_rst_n, core_qacceptn));
  endtask

  // Traffic, a reset in mid-traffic, then three resets inside the start
  // sequences that follow: while the channels are held, just after every
  // channel runs and between the releases of the leading and the last core
  task automatic reset_start_sequence(output bit ok);
    int start;
    ok = 1;
    wait_records(300, 20000, ok);
    if (!ok) return;
    block_reset("in mid-traffic before a start");

    // Channels held by the boot hold
    wait_cycles(20);
    if (core_rst_n != '0 || core_qacceptn == '1) begin
      reset_start_fail("while the channels are held");
      ok = 0;
      return;
    end
    hit("reset.start.held");
    block_reset("while the channels are held after reset");

    // Every channel in run, no core released
    start = cycle;
    while (!(core_qacceptn == '1 && core_qreqn == '1 && core_qdeny == '0) &&
           int'(cycle) - start < 400)
      @(posedge clk);
    wait_cycles(2);
    if (core_rst_n != '0 || core_qacceptn != '1) begin
      reset_start_fail("with every channel in run before the release");
      ok = 0;
      return;
    end
    hit("reset.start.issue");
    block_reset("with every channel in run before the release");

    // Leading core released, core 2 still in reset
    start = cycle;
    while (!core_rst_n[0] && int'(cycle) - start < 400) @(posedge clk);
    if (!core_rst_n[0] || core_rst_n[2]) begin
      reset_start_fail("between the releases of core 0 and core 2");
      ok = 0;
      return;
    end
    hit("reset.start.release");
    block_reset("between the releases of the start");

    // Start after the last reset
    wait_records(200, 20000, ok);
    if (ok) check_status("after the start that followed the resets");
  endtask

  // ==========================================================================
  // Reset during the resynchronization after a run-state loss
  // ==========================================================================

  // power_loss_reset_cN resets the block 3 cycles after the first halt of the
  // resynchronization, power_loss_reset_copy_cN 5 cycles after every core is
  // in reset for the state copy
  task automatic power_reset_sequence(output bit ok);
    int  core;
    int  start;
    bit  copy;
    core = power_core;
    copy = power_kind == "reset_copy";
    ok = 1;
    mode_test_wait_records(400, 20000, ok);
    if (ok && !dual_stop()) power_drop(core, 0, power_length);
    if (ok && !dual_stop())
      power_wait_phase(PhaseBack, int'(power_length) + 200, "domain back in run", ok);
    if (!ok || dual_stop()) return;

    start = cycle;
    if (copy) while (power_phase < PhaseReset && int'(cycle) - start < PowerResyncBound) @(posedge clk);
    else while (core_halt == '0 && int'(cycle) - start < PowerResyncBound) @(posedge clk);
    repeat (copy ? 5 : 3) @(posedge clk);
    // The lost core stays in reset until the release
    if ((copy && core_rst_n != '0) ||
        (!copy && (power_phase != PhaseBack || (core_rst_n | (3'b001 << core)) != '1))) begin
      fail("setup", $sformatf("a block reset in the %s step of the resynchronization",
           copy ? "copy" : "halt"), $sformatf("phase %0d core_rst_no %b", power_phase, core_rst_n));
      ok = 0;
      return;
    end

    power_start_run();
    block_reset(copy ? "in the copy step of a resynchronization after a run-state loss" :
                "in the halt step of a resynchronization after a run-state loss");
    mode_test_wait_records(300, 40000, ok);
    if (ok && !dual_stop()) check_status("after the start that followed the reset");
  endtask

  // ==========================================================================
  // QDENY in the exit handshake of a rejoin
  // ==========================================================================

  localparam int ExitDenyExit  = 200;
  localparam int ExitDenyAfter = 20;
  localparam int ExitDenyHold  = 400;

  // The dropped core's controller raises QDENY 20 cycles into a 200-cycle
  // exit handshake and holds it 400 cycles, past the rise of QACCEPTn. The
  // channel is not in run until QDENY falls, so the rejoin waits there, and
  // no deny bit or QCH_DENY code follows.
  task automatic mode_exit_deny_sequence(output bit ok);
    logic [31:0] rdata;
    int          fall;
    int          start;
    ok = 1;
    set_policy(2, PolicyAccept, 40, ExitDenyExit);
    mode_test_wait_records(200, 20000, ok);
    if (ok && !dual_stop()) mode_test_enter(ok);
    if (ok && !dual_stop()) mode_test_wait_qch(2, OPK_Q_STOPPED, 4000, "core 2 powered off", ok);
    if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
    if (!ok || dual_stop()) return;

    mark_event();
    dm.rejoin();
    mode_test_rejoin_start = cycle;
    mode_write(0);
    mode_test_wait_qch(2, OPK_Q_EXIT, 2000, "exit handshake of the rejoin", ok);
    if (!ok || dual_stop()) return;
    repeat (ExitDenyAfter) @(posedge clk);
    #1;
    if (qch_state(2) != OPK_Q_EXIT) begin
      fail("setup", "QDENY raised in the exit handshake", qch_state(2).name());
      ok = 0;
      return;
    end
    qch[2].exit_deny_cycles = ExitDenyHold;
    qch[2].cmd_exit_deny = 1;
    hit("mode.qch.exit_deny");
    $display("INFO cycle=%0d QDENY of core 2 raised in the exit handshake for %0d cycles", cycle,
             ExitDenyHold);

    // Continue: QACCEPTn high with QDENY still high
    mode_test_wait_qch(2, OPK_Q_CONTINUE, ExitDenyExit + 100, "continue after the exit", ok);
    if (!ok || dual_stop()) return;
    mode_test_wait_cycles(20);
    reg_read(RegStatus, rdata);
    if (rdata[1:0] != OPK_MODE_DUAL || rdata[7] || rdata[4] || rdata[20] || !rdata[17])
      fail("STATUS with QDENY of core 2 high after the exit", "dual mode, core 2 out of run and mask, rejoin bit, no deny bit",
           $sformatf("%h", rdata));
    if (core_rst_n[2]) fail("core 2 with QDENY high after the exit", "held in reset", "released");

    // The rejoin ends only after QDENY falls
    start = cycle;
    while (qch_state(2) != OPK_Q_RUN && int'(cycle) - start < ExitDenyHold + 100) begin
      if (mode != OPK_MODE_DUAL)
        fail("mode with QDENY of core 2 high", "dual until the channel runs", $sformatf("mode_o %0d", mode));
      @(posedge clk);
    end
    fall = cycle;
    if (qch_state(2) != OPK_Q_RUN) begin
      fail("core 2 Q-Channel", "run after QDENY falls", qch_state(2).name());
      ok = 0;
      return;
    end
    mode_test_wait_mode(OPK_MODE_TMR, 6000, "rejoin after QDENY fell", ok);
    if (ok) begin
      mode_test_rejoin_cycles.push_back(int'(cycle) - mode_test_rejoin_start);
      $display("INFO cycle=%0d rejoin ended %0d cycles after QDENY fell", cycle, int'(cycle) - fall);
    end
    if (ok && !dual_stop() && qch[2].exits != 1)
      fail("core 2 power-up at the rejoin", "one exit handshake", $sformatf("%0d", qch[2].exits));
    if (ok && !dual_stop()) mode_test_wait_cycles(20);
    if (ok && !dual_stop()) check_status("after the rejoin that followed QDENY in the exit");
    if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 300, 40000, ok);
    mode_test_deny_codes(0);
  endtask

  // ==========================================================================
  // Bus slots open across a vote-mask change
  // ==========================================================================

  // Lanes of the open-slot monitor
  localparam int OpenAw   = 0;
  localparam int OpenW    = 1;
  localparam int OpenAr   = 2;
  localparam int OpenIack = 3;

  // A copy is late in the ninth cycle after the second copy, and the block
  // sees the channel through two flops. The bound adds a margin of three
  // cycles to each, so the cover errs toward reporting a slot as open.
  localparam int OpenWindow = 9;
  localparam int OpenMargin = 3;

  localparam int OpenRounds = 8;
  localparam int OpenLoss   = 20;

  bit          open_on;
  int          open_xfer   [4][NumCores][$];
  int          open_shown  [4][$];
  bit          open_busy   [4];
  int          open_core;
  int          open_loss_at;
  int          open_at_leave;
  int          open_bound;
  bit          open_judged;
  int          open_rounds;

  function automatic string open_lane_name(int lane);
    case (lane)
      OpenAw:  return "aw";
      OpenW:   return "w";
      OpenAr:  return "ar";
      default: return "iack";
    endcase
  endfunction

  function automatic void open_setup();
    open_on = 1;
    open_rounds = 0;
    open_loss_at = -1;
    open_judged = 1;
    cover_hits["mask.open_slot_at_leave"] = 0;
    cover_hits["mask.return_open_slot"] = 0;
  endfunction

  function automatic void open_check_codes(int done);
    if (done != open_rounds)
      code_fail($sformatf("%0d RESYNC_DONE codes naming core %0d", open_rounds, open_core),
                $sformatf("%0d", done));
  endfunction

  function automatic bit open_core_xfer(int lane, int core);
    case (lane)
      OpenAw:  return core_aw_valid[core] && core_aw_ready[core];
      OpenW:   return core_w_valid[core] && core_w_ready[core];
      OpenAr:  return core_ar_valid[core] && core_ar_ready[core];
      default: return core_iack_valid[core];
    endcase
  endfunction

  // First cycle of each voted beat: valid with no beat waiting before it
  function automatic bit open_voted_new(int lane);
    case (lane)
      OpenAw:  return m_aw_valid && !open_busy[lane];
      OpenW:   return m_w_valid && !open_busy[lane];
      OpenAr:  return m_ar_valid && !open_busy[lane];
      default: return irq_ack_valid;
    endcase
  endfunction

  function automatic bit open_voted_waits(int lane);
    case (lane)
      OpenAw:  return m_aw_valid && !m_aw_ready;
      OpenW:   return m_w_valid && !m_w_ready;
      OpenAr:  return m_ar_valid && !m_ar_ready;
      default: return 1'b0;
    endcase
  endfunction

  // Slots decided before the leave whose copy of the leaving core was not in
  // and whose window had not ended. Slot n of a lane is the n-th copy of
  // each core since its last reset and the n-th voted beat since all cores
  // were last in reset.
  function automatic void open_judge_leave();
    int leave;
    open_at_leave = 0;
    open_bound = -1;
    leave = open_loss_at + 1;
    for (int lane = 0; lane < 4; lane++) begin
      foreach (open_shown[lane][n]) begin
        int second;
        int others;
        bit missing;
        if (open_shown[lane][n] > open_loss_at + OpenMargin) continue;
        missing = open_xfer[lane][open_core].size() <= n || open_xfer[lane][open_core][n] >= leave;
        if (!missing) continue;
        second = -1;
        others = 0;
        for (int c = 0; c < int'(NumCores); c++) begin
          if (c == open_core || open_xfer[lane][c].size() <= n) continue;
          others++;
          if (open_xfer[lane][c][n] > second) second = open_xfer[lane][c][n];
        end
        if (others < 2 || leave > second + OpenWindow + OpenMargin) continue;
        open_at_leave++;
        if (second + OpenWindow + OpenMargin > open_bound) open_bound = second + OpenWindow + OpenMargin;
        if (open_shown[lane][n] + OpenMargin > open_bound) open_bound = open_shown[lane][n] + OpenMargin;
        $display("INFO cycle=%0d %s slot %0d decided with core %0d's copy missing at the leave, voted at %0d, second copy at %0d",
                 cycle, open_lane_name(lane), n, open_core, open_shown[lane][n], second);
      end
    end
    if (open_at_leave > 0) hit("mask.open_slot_at_leave");
  endfunction

  always @(posedge clk) begin
    if (running && rst_n && open_on) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (open_voted_new(lane)) open_shown[lane].push_back(cycle);
        open_busy[lane] = open_voted_waits(lane);
        for (int c = 0; c < int'(NumCores); c++)
          if (core_rst_n[c] && open_core_xfer(lane, c)) open_xfer[lane][c].push_back(cycle);
      end
      for (int c = 0; c < int'(NumCores); c++)
        if (!core_rst_n[c]) for (int lane = 0; lane < 4; lane++) open_xfer[lane][c].delete();
      if (core_rst_n == '0) for (int lane = 0; lane < 4; lane++) open_shown[lane].delete();

      if (open_loss_at >= 0 && int'(cycle) == open_loss_at + OpenMargin) open_judge_leave();

      // The leaving core returns to the vote mask with the leading core's release
      if (!open_judged && int'(cycle) > open_loss_at + OpenMargin && core_rst_n[0] &&
          power_phase >= PhaseReset) begin
        open_judged = 1;
        $display("INFO cycle=%0d core %0d back in the vote mask %0d cycles after the loss, open slots at the leave %0d, bound %0d",
                 cycle, open_core, int'(cycle) - open_loss_at, open_at_leave, open_bound);
        if (open_at_leave > 0 && int'(cycle) <= open_bound) hit("mask.return_open_slot");
      end
    end
  end

  // Lead core handshake on the lane, within the limit
  task automatic open_wait_lead(int lane, int limit, output bit seen);
    int start;
    start = cycle;
    seen = 0;
    while (int'(cycle) - start < limit && !dual_stop()) begin
      @(posedge clk);
      if (core_rst_n[0] && open_core_xfer(lane, 0)) begin
        seen = 1;
        return;
      end
    end
  endtask

  // Eight run-state losses of core N, each right after a handshake of the
  // leading core on AW, AR, the acknowledge or W, so that the slot is
  // decided about when the lagging copy is dropped. Odd rounds drop
  // QACCEPTn one cycle later.
  task automatic power_open_sequence(output bit ok);
    int lanes[4];
    lanes = '{OpenAw, OpenAr, OpenIack, OpenW};
    open_core = power_core;
    ok = 1;
    mode_test_wait_records(400, 20000, ok);
    for (int round = 0; round < OpenRounds && ok && !dual_stop(); round++) begin
      int  lane;
      bit  seen;
      lane = lanes[round % 4];
      open_wait_lead(lane, 3000, seen);
      if (!seen) begin
        $display("INFO cycle=%0d no %s handshake of core 0 within 3000 cycles, round %0d skipped",
                 cycle, open_lane_name(lane), round);
        continue;
      end
      if (round % 2 == 1) @(posedge clk);
      power_start_run();
      open_judged = 0;
      power_drop(open_core, 0, OpenLoss);
      open_loss_at = power_lost_at;
      open_rounds++;
      hit($sformatf("mask.open_round.%s", open_lane_name(lane)));
      power_wait_phase(PhaseBack, OpenLoss + 200, "domain back in run", ok);
      if (ok && !dual_stop())
        power_wait_phase(PhaseReleased, PowerResyncBound, "resynchronization after the loss", ok);
      if (ok && !dual_stop()) mode_test_wait_records(int'(mon_count) + 150, 40000, ok);
      open_loss_at = -1;
    end
    if (ok && !dual_stop()) check_status("after the last resynchronization");
    $display("INFO open-slot rounds %0d", open_rounds);
  endtask
