// ============================================================================
// opk_tb_lone_wait.svh  Lone bus copies behind slots that wait
// ============================================================================

  // ==========================================================================
  // Test state
  // ==========================================================================

  localparam int LoneWaitCore   = 1;
  localparam int LoneWaitHold   = 600;
  localparam int LoneWaitQuiet  = 150;
  localparam int LoneWaitMargin = 40;
  localparam int LoneWaitRecord = LoneWaitHold + 400;

  // Report timing of a lone copy: it outlasts the hang time in the
  // (H + 1)-th cycle after its transfer, and the charge is taken three
  // cycles later (two on a retire lane in dual mode)
  localparam int LoneOutlast    = 1;
  localparam int LoneTakeBus    = 3;
  localparam int LoneTakeRetire = 2;

  // From the take to the safe state of a resynchronization that cannot end:
  // request and command take two cycles each (specification section 8), the
  // watchdog count 2,976 less HANG_TIME but at least 1,024, and safe_state_o
  // two cycles after seq_done (section 16.2)
  localparam int LoneToCommand  = 4;
  localparam int ResyncCount    = 2976;
  localparam int ResyncLeast    = 1024;
  localparam int SafeAfterDone  = 2;

  bit              lone_wait_test;
  string           lone_wait_kind;
  int              lone_wait_lane;
  int              lone_wait_op;
  int              lone_wait_requests;
  int              lone_wait_from;
  int              lone_wait_until;
  int unsigned     lone_wait_plant_until;
  bit              lone_wait_stopped;
  int unsigned     lone_wait_copy_at [NumCores][$];
  int              lone_wait_voted;
  int              lone_wait_r_done;
  bit              lone_wait_waiting [int];
  bit              lone_wait_shown   [int];
  int              lone_wait_accepted[int];
  int              lone_wait_r_at    [int];
  int              lone_wait_pair_low;
  int              lone_wait_code_at;
  opk_fault_code_t lone_wait_code;
  int              lone_wait_transient_at;

  // Least HANG_TIME of the run, for the window of every LONE code
  int              lone_hang_least;

  // ==========================================================================
  // Program and setup
  // ==========================================================================

  // Quiet bus, then the requests that wait and a stall in which core 1
  // sends its lone copy. The stall outlasts the hold, so the other cores
  // send nothing on the lane while the copy waits.
  function automatic tb_program lone_wait_program(int length);
    tb_gen gen;
    void'($urandom(cfg.seed));
    gen = new(cfg);
    special_op = -1;
    gen.prologue();
    gen.random_body(length / 3, 1);
    gen.stall_op(LoneWaitQuiet);
    lone_wait_op = gen.prog.ops.size();
    for (int i = 0; i < lone_wait_requests; i++)
      if (lone_wait_kind == "aw") gen.random_store();
      else gen.fill_op();
    special_op = gen.prog.ops.size();
    gen.stall_op(LoneWaitHold + 200);
    while (gen.open_fills.size() > 0) gen.use_op();
    gen.random_body(length, 1);
    gen.end_op();
    gen.prog.name = {"lone_wait_", lone_wait_kind};
    return gen.prog;
  endfunction

  // lone_wait_ar: two reads, the first waiting on ARREADY held low
  // lone_wait_aw: two stores, the first AW waiting on AWREADY held low
  // lone_wait_limit: the outstanding limit of reads in flight and one more
  //   read, with the read data held back
  // lone_wait_free: two reads and nothing held
  function automatic bit lone_wait_setup(string test, string words[$]);
    string kind;
    if (words.size() != 3 || words[0] != "lone" || words[1] != "wait") return 0;
    kind = words[2];
    if (kind != "ar" && kind != "aw" && kind != "limit" && kind != "free") return 0;
    lone_wait_test = 1;
    lone_wait_kind = kind;
    lone_wait_lane = (kind == "aw") ? int'(OPK_LANE_AW) : int'(OPK_LANE_AR);
    lone_wait_requests = (kind == "limit") ? int'(Cfg.outstanding) + 1 : 2;
    lone_wait_from = -1;
    lone_wait_until = -1;
    lone_wait_stopped = 0;
    lone_wait_voted = 0;
    lone_wait_r_done = 0;
    lone_wait_pair_low = -1;
    lone_wait_code_at = -1;
    lone_wait_transient_at = -1;
    prog = lone_wait_program(1500);
    add_fault(LoneWaitCore, (kind == "aw") ? FLT_SPURIOUS_AW : FLT_SPURIOUS_AR, special_op, 0);

    // The core contract sets no limit of its own, so the core models may
    // keep one read more in flight than the block forwards
    if (kind == "limit") cfg.outstanding = Cfg.outstanding + 2;
    add_result("timing");
    add_result("safe");
    $display("INFO lone wait test=%s lane=%0d requests=%0d hold op %0d lone op %0d", test,
             lone_wait_lane, lone_wait_requests, lone_wait_op, special_op);
    return 1;
  endfunction

  // ==========================================================================
  // Hold on the voted master
  // ==========================================================================

  // Runs after the plant has chosen its next readies and responses
  function automatic void lone_wait_after_plant();
    if (!lone_wait_test) return;
    if (lone_wait_from < 0 && cores[0].op_index >= lone_wait_op) begin
      lone_wait_from = int'(cycle);
      lone_wait_until = int'(cycle) + LoneWaitHold;
      lone_wait_plant_until = plant.now + LoneWaitHold;
      $display("INFO cycle=%0d lone wait window opens, %s held until cycle %0d", cycle,
               lone_wait_kind, lone_wait_until);

      // Cores 0 and 2 never acknowledge the halt, so the resynchronization
      // of core 1 cannot end and its watchdog places the safe state at a
      // cycle fixed by the take of the LONE charge. As in PC-1b, nothing is
      // forwarded after the stall.
      cores[0].never_ack = 1;
      cores[2].never_ack = 1;
      model.safe_expected = 1;
      model.min_records = model.record_of_op(special_op);
      model.status_must[OPK_FAULT_RESYNC_DONE] = 1'b0;
      model.status_may[OPK_FAULT_RESYNC_DONE] = 1'b0;
      model.status_must[OPK_FAULT_WATCHDOG] = 1'b1;
      model.status_may |= model.status_must;
      model.status_may[OPK_FAULT_COMMON_CAUSE] = 1'b1;
    end
    if (lone_wait_from < 0 || int'(cycle) >= lone_wait_until) return;
    case (lone_wait_kind)
      "ar": begin
        plant.ar_ready = 0;
        m_ar_ready <= 1'b0;
      end
      "aw": begin
        plant.aw_ready = 0;
        m_aw_ready <= 1'b0;
      end
      "limit":
      foreach (plant.r_queue[id])
        foreach (plant.r_queue[id][k])
          if (plant.r_queue[id][k].due < lone_wait_plant_until)
            plant.r_queue[id][k].due = lone_wait_plant_until;
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Port record
  // ==========================================================================

  always @(posedge clk) begin
    if (lone_wait_test && running && rst_n) begin
      if (!err_p && !err_n && lone_wait_pair_low < 0) lone_wait_pair_low = int'(cycle);
      if (fcu_valid && fcu_ready) begin
        opk_fault_code_t code;
        code = opk_fault_code_t'(fcu_code);
        if (code.kind == OPK_FAULT_LONE && lone_wait_code_at < 0) begin
          lone_wait_code_at = int'(cycle);
          lone_wait_code = code;
        end
        if (code.kind == OPK_FAULT_TRANSIENT && lone_wait_transient_at < 0)
          lone_wait_transient_at = int'(cycle);
      end

      // Copies until the first core reset, voted requests and read completions
      if (lone_wait_from >= 0 && core_rst_n != '1) lone_wait_stopped = 1;
      if (lone_wait_from >= 0 && !lone_wait_stopped)
        for (int c = 0; c < int'(NumCores); c++)
          if ((lone_wait_lane == int'(OPK_LANE_AW)) ? core_aw_valid[c] && core_aw_ready[c] :
              core_ar_valid[c] && core_ar_ready[c])
            lone_wait_copy_at[c].push_back(cycle);
      if (lone_wait_from >= 0 && int'(cycle) < lone_wait_from + LoneWaitRecord) begin
        bit shown;
        bit ready;
        shown = (lone_wait_lane == int'(OPK_LANE_AW)) ? m_aw_valid : m_ar_valid;
        ready = (lone_wait_lane == int'(OPK_LANE_AW)) ? m_aw_ready : m_ar_ready;
        lone_wait_shown[int'(cycle)] = shown;
        lone_wait_waiting[int'(cycle)] = shown && !ready;
        lone_wait_accepted[int'(cycle)] = lone_wait_voted;
        lone_wait_r_at[int'(cycle)] = lone_wait_r_done;
        if (shown && ready) lone_wait_voted++;
        if (m_r_valid && m_r_ready && m_r_last) lone_wait_r_done++;
      end
    end
  end

  // ==========================================================================
  // Checks of the directed runs
  // ==========================================================================

  function automatic bit lone_wait_record_has(int at);
    return lone_wait_shown.exists(at);
  endfunction

  function automatic void lone_wait_end_checks();
    int lone_index;
    int transfer;
    int hang;
    int outlast;
    int taken;
    int latest_older;
    int safe_due;
    if (!lone_wait_test) return;
    hang = int'(regs.read(RegHangTime));

    // Scenario: core 1 sent one copy more than the others, and the others
    // never sent theirs of that slot
    if (lone_wait_from < 0) begin
      fail("lone wait setup", "hold op reached by core 0", "never");
      return;
    end
    lone_index = lone_wait_copy_at[0].size();
    if (lone_index != lone_wait_requests || lone_wait_copy_at[2].size() != lone_index ||
        lone_wait_copy_at[LoneWaitCore].size() != lone_index + 1) begin
      fail("lone wait setup", $sformatf(
           "%0d copies of cores 0 and 2 and one more of core %0d before the first core reset",
           lone_wait_requests, LoneWaitCore), $sformatf(
           "%0d %0d %0d", lone_wait_copy_at[0].size(), lone_wait_copy_at[1].size(),
           lone_wait_copy_at[2].size()));
      return;
    end
    transfer = int'(lone_wait_copy_at[LoneWaitCore][lone_index]);
    outlast = transfer + hang + LoneOutlast;
    taken = outlast + LoneTakeBus;

    // Every older slot has all its copies in well before the hang time
    // ends. Its close then comes long before, or, for the slot that waits,
    // not before the hold ends, because an undecided slot does not close.
    // So no close of the lane delays the charge.
    latest_older = 0;
    for (int c = 0; c < int'(NumCores); c++)
      for (int n = 0; n < lone_index; n++)
        if (int'(lone_wait_copy_at[c][n]) > latest_older) latest_older = int'(lone_wait_copy_at[c][n]);
    $display("INFO lone copy of core %0d on lane %0d transferred in cycle %0d, older copies in by %0d, outlasts the hang time %0d in %0d, taken %0d",
             LoneWaitCore, lone_wait_lane, transfer, latest_older, hang, outlast, taken);
    if (latest_older + LoneWaitMargin > outlast) begin
      fail("lone wait setup", $sformatf("older copies in by cycle %0d", outlast - LoneWaitMargin),
           $sformatf("cycle %0d", latest_older));
      return;
    end
    if (!lone_wait_record_has(outlast) || !lone_wait_record_has(taken)) begin
      fail("lone wait setup", "master recorded over the hang time", "not recorded");
      return;
    end
    if (lone_wait_kind != "free" && taken + LoneWaitMargin > lone_wait_until) begin
      fail("lone wait setup", $sformatf("hold past cycle %0d", taken + LoneWaitMargin), $sformatf(
           "hold until %0d", lone_wait_until));
      return;
    end

    // What the older slots wait for over the whole hang time
    case (lone_wait_kind)
      "ar", "aw": begin
        for (int at = outlast - 1; at <= taken; at++)
          if (!lone_wait_waiting[at] || lone_wait_accepted[at] != 0) begin
            fail("lone wait setup", $sformatf(
                 "first voted request of the window waiting on the master in cycle %0d", at),
                 $sformatf("waiting %0d accepted %0d", lone_wait_waiting[at], lone_wait_accepted[at]));
            return;
          end
      end
      "limit": begin
        for (int at = outlast - 1; at <= taken; at++)
          if (lone_wait_accepted[at] != int'(Cfg.outstanding) || lone_wait_r_at[at] != 0 ||
              lone_wait_shown[at]) begin
            fail("lone wait setup", $sformatf(
                 "%0d reads in flight and the next one not presented in cycle %0d", Cfg.outstanding,
                 at), $sformatf("accepted %0d completed %0d presented %0d", lone_wait_accepted[at],
                 lone_wait_r_at[at], lone_wait_shown[at]));
            return;
          end
      end
      default: begin
        if (lone_wait_accepted[outlast] != lone_index || lone_wait_shown[outlast]) begin
          fail("lone wait setup", $sformatf("both reads accepted by cycle %0d", outlast), $sformatf(
               "%0d accepted, presented %0d", lone_wait_accepted[outlast], lone_wait_shown[outlast]));
          return;
        end
      end
    endcase
    hit({"lone_wait.", lone_wait_kind, ".waiting"});

    // The safe state of the watchdog is the exact check of the take. The
    // error pair and the codes follow the take by a latency that the
    // specification does not fix, so they are bounded below only.
    safe_due = taken + LoneToCommand + ((ResyncCount - hang > ResyncLeast) ? ResyncCount - hang :
        ResyncLeast) + SafeAfterDone;
    $display("MEASURE lone_wait build=%s kind=%s transfer=%0d taken=%0d safe_due=%0d safe=%0d late_by=%0d pair_low=%0d transient=%0d code=%0d",
             cfg.build_name, lone_wait_kind, transfer, taken, safe_due, safe_seen ? int'(safe_cycle) : -1,
             safe_seen ? int'(safe_cycle) - safe_due : -1, lone_wait_pair_low, lone_wait_transient_at,
             lone_wait_code_at);
    if (!safe_seen || int'(safe_cycle) != safe_due)
      sub_fail("timing", "safe state of the resynchronization watchdog", $sformatf(
               "in cycle %0d (lone transfer %0d + %0d)", safe_due, transfer, safe_due - transfer),
               safe_seen ? $sformatf("in cycle %0d", safe_cycle) : "never");
    if (lone_wait_pair_low >= 0 && lone_wait_pair_low <= taken)
      sub_fail("timing", "error pair low", $sformatf("after the take in cycle %0d", taken),
               $sformatf("in cycle %0d", lone_wait_pair_low));

    // The LONE code is raised in the cycle after the take, behind the
    // TRANSIENT decision raised with it, so it follows that code by one
    // cycle with FCU ready high
    if (lone_wait_code_at < 0) begin
      sub_fail("timing", "LONE code", $sformatf("core %0d lane %0d", LoneWaitCore, lone_wait_lane),
               "none");
      return;
    end
    if (int'(lone_wait_code.core) != LoneWaitCore || int'(lone_wait_code.lane) != lone_wait_lane ||
        lone_wait_code.first_bit != 0)
      sub_fail("timing", "LONE code", $sformatf("core %0d lane %0d bit 0", LoneWaitCore,
               lone_wait_lane), code_text(lone_wait_code));
    if (lone_wait_code_at < taken + 2)
      sub_fail("timing", "LONE code at the collection unit", $sformatf(
               "no earlier than cycle %0d", taken + 2), $sformatf("cycle %0d", lone_wait_code_at));
    if (lone_wait_transient_at < 0 || lone_wait_code_at != lone_wait_transient_at + 1)
      sub_fail("timing", "LONE code at the collection unit", $sformatf(
               "one cycle after TRANSIENT in cycle %0d", lone_wait_transient_at), $sformatf(
               "cycle %0d", lone_wait_code_at));
  endfunction

  // ==========================================================================
  // Window of every LONE code
  // ==========================================================================

  // A LONE code reaches the collection unit no earlier than the cycle after
  // the take of a copy that stayed alone for the hang time. In dual mode the
  // code can name either pair core, so copies of every core are candidates.
  // The spec gives no latency through the code queue and FIFO, and the
  // collection unit may hold its ready low, so no upper bound is checked.
  function automatic void lone_window_check(opk_fault_code_t code);
    bit dual;
    int lane;
    int take;
    int earliest;
    dual = (mode == OPK_MODE_DUAL);
    lane = int'(code.lane);
    take = (dual && (lane == int'(OPK_LANE_RET0) || lane == int'(OPK_LANE_RET1))) ? LoneTakeRetire :
        LoneTakeBus;
    earliest = -1;
    if (lane >= int'(NumLanes)) begin
      code_fail("LONE code on a voter lane", code_text(code));
      return;
    end
    for (int c = 0; c < int'(NumCores); c++) begin
      if (!dual && c != int'(code.core)) continue;
      foreach (lane_copies[c][lane][n]) begin
        int at;
        bit alone;
        at = int'(lane_copies[c][lane][n].at);
        alone = 1;
        for (int k = 0; k < int'(NumCores); k++)
          if (k != c && core_rst_n[k] && copy_release[k] <= at && n < lane_copies[k][lane].size() &&
              int'(lane_copies[k][lane][n].at) <= at + lone_hang_least)
            alone = 0;
        if (alone && (earliest < 0 || at + lone_hang_least + LoneOutlast + take + 1 < earliest))
          earliest = at + lone_hang_least + LoneOutlast + take + 1;
      end
    end
    if (earliest < 0)
      code_fail($sformatf("%s after a copy alone for the hang time", code_text(code)),
                $sformatf("none at the ports by cycle %0d", cycle));
    else if (int'(cycle) < earliest)
      code_fail($sformatf("%s no earlier than cycle %0d", code_text(code), earliest), $sformatf(
                "cycle %0d", cycle));
    else hit("lone_window.checked");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lone_hang_least = -1;
    end else if (running) begin
      int hang;
      opk_fault_code_t code;
      hang = int'(regs.read(RegHangTime));
      if (lone_hang_least < 0 || hang < lone_hang_least) lone_hang_least = hang;
      code = opk_fault_code_t'(fcu_code);
      if (fcu_valid && fcu_ready && code.kind == OPK_FAULT_LONE) lone_window_check(code);
    end
  end
