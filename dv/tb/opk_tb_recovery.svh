// ============================================================================
// opk_tb_recovery.svh  Resynchronization and rollback bounds of every run
// ============================================================================

  // ==========================================================================
  // Settings and state
  // ==========================================================================

  localparam int RecoveryResyncBound   = 3000;
  localparam int RecoveryRollbackBound = 400;
  localparam int RecoveryWindow        = 8;
  localparam int RecoverySlotDepth     = 16;
  localparam int RecoveryMaxStagger    = 3;

  // A later detection may still find an earlier fault cycle, as a missing
  // copy is seen only at the end of its window
  localparam int RecoverySettle        = RecoveryWindow + 2;

  // Port streams of each core, counted from its release like the voter slots
  localparam int RcvRet    = 0;
  localparam int RcvAw     = 1;
  localparam int RcvW      = 2;
  localparam int RcvAr     = 3;
  localparam int RcvIack   = 4;
  localparam int RcvR      = 5;
  localparam int RcvB      = 6;
  localparam int RcvAck    = 7;
  localparam int RcvStreams = 8;

  typedef struct {
    int          at;
    logic [63:0] digest;
  } rcv_copy_t;

  rcv_copy_t       rcv_copies      [NumCores] [RcvStreams] [$];
  bit              rcv_rst_prev    [NumCores];
  bit              rcv_halted_prev [NumCores];
  int              rcv_release     [NumCores];
  bit              rcv_stopped;

  // Open recovery
  bit              rcv_open;
  bit              rcv_dual;
  int              rcv_core;
  int              rcv_origin;
  int              rcv_opened;
  int              rcv_bound;
  string           rcv_cause;
  bit              rcv_member      [NumCores];
  bit              rcv_reset_seen  [NumCores];
  int              rcv_rise        [NumCores];

  // Run totals, index 0 resynchronization and 1 rollback
  int              rcv_count       [2] = '{0, 0};
  int              rcv_worst       [2] = '{-1, -1};

  function automatic string rcv_stream_name(int stream);
    case (stream)
      RcvRet:  return "retire";
      RcvAw:   return "AW";
      RcvW:    return "W";
      RcvAr:   return "AR";
      RcvIack: return "acknowledge";
      RcvR:    return "R take";
      RcvB:    return "B take";
      default: return "halt acknowledge";
    endcase
  endfunction

  // Cores with a fault of the testbench applied, or a mismatch it armed
  function automatic bit rcv_armed(int core);
    if (cores[core] != null && cores[core].fault_done.size() > 0) return 1;
    if (dual_on && mismatch_pending && mismatch_core == core) return 1;
    if (dual_on && pc_flip_armed && pc_flip_core == core) return 1;
    return 0;
  endfunction

  function automatic string rcv_kind();
    return rcv_dual ? string'("rollback") : string'("resynchronization");
  endfunction

  function automatic string rcv_end_name();
    return rcv_dual ? string'("both pair cores restarted") : string'("three cores voting");
  endfunction

  // Failures report to NAME_recovery, so that the run goes on to its own
  // checks of the safe state
  function automatic void rcv_fail(string seen);
    sub_fail("recovery", $sformatf("%s after the %s of core %0d at cycle %0d", rcv_kind(), rcv_cause,
             rcv_core, rcv_origin), $sformatf("%s or the safe state by cycle %0d (%0d cycles)",
             rcv_end_name(), rcv_origin + rcv_bound, rcv_bound), seen);
  endfunction

  function automatic bit rcv_domain_runs(int core);
    return core_qreqn[core] && core_qacceptn[core] && !core_qdeny[core];
  endfunction

  function automatic void rcv_clear_core(int core);
    for (int s = 0; s < RcvStreams; s++) rcv_copies[core][s].delete();
  endfunction

  // ==========================================================================
  // Copies at the ports
  // ==========================================================================

  function automatic logic [63:0] rcv_fold(logic [63:0] digest, logic [63:0] value);
    return mix(digest, value, 64'h5851_F42D_4C95_7F2D);
  endfunction

  function automatic logic [63:0] rcv_ret_digest(int core);
    logic [63:0] digest;
    digest = '0;
    for (int l = 0; l < int'(Lanes); l++) begin
      digest = rcv_fold(digest, {core_ret_valid[core][l], core_ret_rd_valid[core][l],
                                 core_ret_rd_fp[core][l], core_ret_csr_valid[core][l],
                                 core_ret_trap_valid[core][l]});
      if (!core_ret_valid[core][l]) continue;
      digest = rcv_fold(digest, 64'(core_ret_pc[core][l]));
      digest = rcv_fold(digest, {core_ret_rd_idx[core][l], core_ret_csr_addr[core][l],
                                 core_ret_trap_cause[core][l]});
      digest = rcv_fold(digest, 64'(core_ret_rd_value[core][l]));
      digest = rcv_fold(digest, 64'(core_ret_csr_value[core][l]));
    end
    return digest;
  endfunction

  function automatic logic [63:0] rcv_aw_digest(int core);
    logic [63:0] digest;
    digest = rcv_fold('0, 64'(core_aw_addr[core]));
    return rcv_fold(digest, {core_aw_id[core], core_aw_len[core], core_aw_size[core],
                             core_aw_burst[core], core_aw_lock[core], core_aw_cache[core],
                             core_aw_prot[core], core_aw_qos[core]});
  endfunction

  function automatic logic [63:0] rcv_ar_digest(int core);
    logic [63:0] digest;
    digest = rcv_fold('0, 64'(core_ar_addr[core]));
    return rcv_fold(digest, {core_ar_id[core], core_ar_len[core], core_ar_size[core],
                             core_ar_burst[core], core_ar_lock[core], core_ar_cache[core],
                             core_ar_prot[core], core_ar_qos[core]});
  endfunction

  function automatic logic [63:0] rcv_w_digest(int core);
    logic [127:0] data;
    logic [63:0]  digest;
    data = 128'(core_w_data[core]);
    digest = rcv_fold('0, data[63:0]);
    digest = rcv_fold(digest, data[127:64]);
    return rcv_fold(digest, {core_w_strb[core], core_w_last[core]});
  endfunction

  function automatic void rcv_push(int core, int stream, logic [63:0] digest);
    rcv_copy_t copy;
    copy.at = int'(cycle);
    copy.digest = digest;
    rcv_copies[core][stream].push_back(copy);
  endfunction

  function automatic void rcv_record(int core);
    if (core_ret_valid[core][0]) rcv_push(core, RcvRet, rcv_ret_digest(core));
    if (core_aw_valid[core] && core_aw_ready[core]) rcv_push(core, RcvAw, rcv_aw_digest(core));
    if (core_w_valid[core] && core_w_ready[core]) rcv_push(core, RcvW, rcv_w_digest(core));
    if (core_ar_valid[core] && core_ar_ready[core]) rcv_push(core, RcvAr, rcv_ar_digest(core));
    if (core_iack_valid[core]) rcv_push(core, RcvIack, 64'(core_iack_cause[core]));
    if (core_r_valid[core] && core_r_ready[core]) rcv_push(core, RcvR, 64'(core_r_id[core]));
    if (core_b_valid[core] && core_b_ready[core]) rcv_push(core, RcvB, 64'(core_b_id[core]));
    if (core_halted[core] && !rcv_halted_prev[core])
      rcv_push(core, RcvAck, rcv_fold(64'(core_resume_pc[core]), 64'(core_resume_priv[core])));
  endfunction

  // ==========================================================================
  // Fault cycle at the core ports
  // ==========================================================================

  // First detection opens the recovery, and detections in the next few
  // cycles may only move its fault cycle earlier
  function automatic void rcv_found(bit dual, int core, int origin, string cause);
    if (rcv_open) begin
      if (int'(cycle) - rcv_opened <= RecoverySettle && origin < rcv_origin &&
          (dual || core == rcv_core)) begin
        rcv_origin = origin;
        rcv_cause = cause;
      end
      return;
    end
    rcv_open = 1;
    rcv_dual = dual;
    rcv_core = core;
    rcv_origin = origin;
    rcv_opened = cycle;
    rcv_bound = dual ? RecoveryRollbackBound : RecoveryResyncBound;
    rcv_cause = cause;
    for (int c = 0; c < int'(NumCores); c++) begin
      rcv_member[c] = dual ? core_rst_n[c] : 1'b1;
      rcv_reset_seen[c] = 0;
      rcv_rise[c] = -1;
    end
    hit(dual ? string'("recovery.rollback") : string'("recovery.resync"));
    $display("INFO cycle=%0d %s of core %0d opened, %s at cycle %0d", cycle, rcv_kind(), core,
             cause, origin);
  endfunction

  // Three voting cores. A minority copy that differs, comes late past the
  // window, runs ahead of the window or stays alone marks a fault of its
  // core, if the testbench injected one there.
  function automatic void rcv_compare_tmr(int stream);
    int offset [NumCores];
    int low;
    low = rcv_release[0];
    for (int c = 1; c < int'(NumCores); c++) if (rcv_release[c] < low) low = rcv_release[c];
    for (int c = 0; c < int'(NumCores); c++) offset[c] = rcv_release[c] - low;

    // Copies of one slot
    while (rcv_copies[0][stream].size() > 0 && rcv_copies[1][stream].size() > 0 &&
           rcv_copies[2][stream].size() > 0) begin
      rcv_copy_t head [NumCores];
      for (int c = 0; c < int'(NumCores); c++) head[c] = rcv_copies[c][stream].pop_front();
      for (int m = 0; m < int'(NumCores); m++) begin
        int first;
        int second;
        int latest;
        int own_latest;
        int own_earliest;
        first = (m == 0) ? 1 : 0;
        second = (m == 2) ? 1 : 2;
        if (!rcv_armed(m)) continue;
        latest = (head[first].at > head[second].at) ? head[first].at : head[second].at;
        own_latest = (head[first].at - offset[first] > head[second].at - offset[second]) ?
            head[first].at - offset[first] : head[second].at - offset[second];
        own_earliest = (head[first].at - offset[first] < head[second].at - offset[second]) ?
            head[first].at - offset[first] : head[second].at - offset[second];
        if (head[first].digest == head[second].digest && head[m].digest != head[first].digest)
          rcv_found(0, m, head[m].at, $sformatf("wrong %s copy", rcv_stream_name(stream)));
        else if (head[m].digest != head[first].digest || head[m].digest != head[second].digest)
          continue;
        else if (stream inside {RcvR, RcvB} && head[m].at - offset[m] > own_latest + RecoveryWindow)
          rcv_found(0, m, latest, $sformatf("late %s", rcv_stream_name(stream)));
        else if (!(stream inside {RcvR, RcvB, RcvAck}) && head[m].at > latest + RecoveryWindow)
          rcv_found(0, m, latest, $sformatf("late %s copy", rcv_stream_name(stream)));
        else if (!(stream inside {RcvR, RcvB, RcvAck}) &&
                 head[m].at - offset[m] + RecoveryWindow < own_earliest)
          rcv_found(0, m, head[m].at, $sformatf("early %s copy", rcv_stream_name(stream)));
      end
    end

    // A copy missing past the window, or one alone past the window and stagger
    if (stream == RcvAck) return;
    for (int m = 0; m < int'(NumCores); m++) begin
      int first;
      int second;
      if (!rcv_armed(m)) continue;
      first = (m == 0) ? 1 : 0;
      second = (m == 2) ? 1 : 2;
      if (rcv_copies[m][stream].size() == 0 && rcv_copies[first][stream].size() > 0 &&
          rcv_copies[second][stream].size() > 0) begin
        int latest;
        int own_latest;
        latest = rcv_copies[first][stream][0].at;
        if (rcv_copies[second][stream][0].at > latest) latest = rcv_copies[second][stream][0].at;
        own_latest = rcv_copies[first][stream][0].at - offset[first];
        if (rcv_copies[second][stream][0].at - offset[second] > own_latest)
          own_latest = rcv_copies[second][stream][0].at - offset[second];
        if ((stream inside {RcvR, RcvB}) ? int'(cycle) - offset[m] > own_latest + RecoveryWindow :
            int'(cycle) > latest + RecoveryWindow)
          rcv_found(0, m, latest, $sformatf("missing %s copy", rcv_stream_name(stream)));
      end
      if (!(stream inside {RcvR, RcvB}) && rcv_copies[m][stream].size() > 0 &&
          rcv_copies[first][stream].size() == 0 && rcv_copies[second][stream].size() == 0 &&
          int'(cycle) > rcv_copies[m][stream][0].at + 2 * RecoveryMaxStagger + RecoveryWindow)
        rcv_found(0, m, rcv_copies[m][stream][0].at, $sformatf("%s copy alone",
                  rcv_stream_name(stream)));
    end
  endfunction

  // A voter stream of the pair with copies of one core alone
  function automatic bit rcv_dual_alone(int lead, int partner);
    for (int s = RcvRet; s <= RcvIack; s++)
      if ((rcv_copies[lead][s].size() == 0) != (rcv_copies[partner][s].size() == 0)) return 1;
    return 0;
  endfunction

  // The pair. Differing copies are a mismatch at the injected core's copy.
  // A copy left alone becomes a mismatch when it outlasts the hang time, or
  // when its core runs the slot depth ahead.
  function automatic void rcv_compare_dual(int lead, int partner, int stream);
    int hang;
    if (stream inside {RcvR, RcvB}) return;
    if (!rcv_armed(lead) && !rcv_armed(partner)) begin
      while (rcv_copies[lead][stream].size() > 0 && rcv_copies[partner][stream].size() > 0) begin
        void'(rcv_copies[lead][stream].pop_front());
        void'(rcv_copies[partner][stream].pop_front());
      end
      return;
    end
    while (rcv_copies[lead][stream].size() > 0 && rcv_copies[partner][stream].size() > 0) begin
      rcv_copy_t first;
      rcv_copy_t second;
      first = rcv_copies[lead][stream].pop_front();
      second = rcv_copies[partner][stream].pop_front();

      // Pair cores halted at different records leave copies alone, and the
      // close compares no resume PC before those copies are decided, so the
      // lone copy and not the acknowledge gives the mismatch
      if (stream == RcvAck && rcv_dual_alone(lead, partner)) continue;
      if (first.digest != second.digest) begin
        int at;
        int core;
        core = rcv_armed(lead) ? lead : partner;
        at = (core == lead) ? first.at : second.at;
        if (rcv_armed(lead) && rcv_armed(partner) && second.at < at) begin
          at = second.at;
          core = partner;
        end
        rcv_found(1, core, at, $sformatf("differing %s copy", rcv_stream_name(stream)));
      end
    end
    if (stream == RcvAck) return;
    hang = int'(regs.read(RegHangTime));
    for (int i = 0; i < 2; i++) begin
      int core;
      int other;
      core = (i == 0) ? lead : partner;
      other = (i == 0) ? partner : lead;
      if (rcv_copies[core][stream].size() == 0 || rcv_copies[other][stream].size() != 0) continue;
      if (rcv_copies[core][stream].size() > RecoverySlotDepth)
        rcv_found(1, core, rcv_copies[core][stream][RecoverySlotDepth].at, $sformatf(
                  "%s copies of core %0d ahead by the slot depth", rcv_stream_name(stream), core));
      if (int'(cycle) > rcv_copies[core][stream][0].at + hang)
        rcv_found(1, core, rcv_copies[core][stream][0].at + hang + 1, $sformatf(
                  "%s copy of core %0d alone past the hang time", rcv_stream_name(stream), core));
    end
  endfunction

  function automatic void rcv_compare();
    int pair [$];
    if (safe_state) return;
    if (mode == OPK_MODE_TMR && core_rst_n == '1) begin
      for (int s = 0; s < RcvStreams; s++) rcv_compare_tmr(s);
      return;
    end
    if (mode != OPK_MODE_DUAL) return;
    for (int c = 0; c < int'(NumCores); c++) if (core_rst_n[c]) pair.push_back(c);
    if (pair.size() != 2) return;
    for (int s = 0; s < RcvStreams; s++) rcv_compare_dual(pair[0], pair[1], s);
  endfunction

  // ==========================================================================
  // End of a recovery
  // ==========================================================================

  function automatic void rcv_close(int at, string what);
    int kind;
    int value;
    kind = rcv_dual ? 1 : 0;
    value = at - rcv_origin;
    rcv_open = 0;
    rcv_count[kind]++;
    if (value > rcv_worst[kind]) rcv_worst[kind] = value;
    $display("INFO cycle=%0d %s of core %0d: %s at cycle %0d, %0d cycles after the fault at cycle %0d",
             cycle, rcv_kind(), rcv_core, what, at, value, rcv_origin);
    if (value > rcv_bound) rcv_fail($sformatf("%s at cycle %0d (%0d cycles)", what, at, value));
  endfunction

  // Resynchronization: every core reset, then the release that returns the
  // faulty core to the vote, which is that of the leading core of the set.
  // A core whose domain is out stays in reset, so the release of the other
  // two ends its sequence. Rollback: both pair cores reset and released.
  function automatic void rcv_end_check();
    int first;
    int last;
    bit all;
    if (!rcv_dual && mode == OPK_MODE_DUAL) begin
      $display("INFO cycle=%0d fault of core %0d at cycle %0d ended in a dual-mode entry", cycle,
               rcv_core, rcv_origin);
      hit("recovery.entry");
      rcv_open = 0;
      return;
    end
    all = 1;
    first = -1;
    last = -1;
    for (int c = 0; c < int'(NumCores); c++) begin
      if (!rcv_member[c]) continue;
      if (!rcv_dual && c == rcv_core && !rcv_domain_runs(c) && rcv_rise[c] < 0) continue;
      if (rcv_rise[c] < 0) all = 0;
      else begin
        if (first < 0 || rcv_rise[c] < first) first = rcv_rise[c];
        if (rcv_rise[c] > last) last = rcv_rise[c];
      end
    end
    if (!all) return;
    if (rcv_dual) rcv_close(last, "both pair cores released");
    else if (rcv_rise[rcv_core] < 0) rcv_close(first, "released without the core, its domain out");
    else rcv_close(first, "three cores released");
  endfunction

  // ==========================================================================
  // Every cycle
  // ==========================================================================

  function automatic void rcv_reset();
    if (rcv_open)
      $display("INFO cycle=%0d %s of core %0d from cycle %0d ended by a block reset", cycle,
               rcv_kind(), rcv_core, rcv_origin);
    rcv_open = 0;
    rcv_stopped = 0;
    for (int c = 0; c < int'(NumCores); c++) begin
      rcv_clear_core(c);
      rcv_rst_prev[c] = 0;
      rcv_halted_prev[c] = 0;
      rcv_release[c] = 0;
    end
  endfunction

  function automatic void rcv_cycle();
    if (safe_state && !rcv_stopped) begin
      if (rcv_open) rcv_close(cycle, "safe state");
      rcv_stopped = 1;
    end

    // Resets and releases of the cores
    for (int c = 0; c < int'(NumCores); c++) begin
      if (!core_rst_n[c]) begin
        rcv_clear_core(c);
        if (rcv_open) rcv_reset_seen[c] = 1;
      end else if (!rcv_rst_prev[c]) begin
        rcv_release[c] = cycle;
        if (rcv_open && rcv_reset_seen[c]) rcv_rise[c] = cycle;
      end
      rcv_rst_prev[c] = core_rst_n[c];
    end
    if (rcv_open && int'(cycle) - rcv_opened > RecoverySettle) rcv_end_check();

    // Neither end nor safe state long after the bound
    if (rcv_open && int'(cycle) > rcv_origin + 2 * rcv_bound) begin
      rcv_fail($sformatf("none by cycle %0d", cycle));
      rcv_open = 0;
      rcv_stopped = 1;
    end

    for (int c = 0; c < int'(NumCores); c++) begin
      if (core_rst_n[c]) rcv_record(c);
      rcv_halted_prev[c] = core_halted[c] && core_rst_n[c];
    end
    if (!rcv_stopped && (!rcv_open || int'(cycle) - rcv_opened <= RecoverySettle)) rcv_compare();
  endfunction

  always @(posedge clk) begin
    if (!running || !rst_n) rcv_reset();
    else rcv_cycle();
  end

  // A recovery still open at the end of the run is undecided
  function automatic void recovery_end_of_run();
    if (rcv_open) begin
      if (fail_count == 0) rcv_fail($sformatf("none by the end of the run at cycle %0d", cycle));
      else
        $display("INFO %s of core %0d from cycle %0d open at the end of the run", rcv_kind(),
                 rcv_core, rcv_origin);
    end
    if (rcv_count[0] > 0)
      $display("MEASURE recovery_resync build=%s worst=%0d target=<=%0d count=%0d S=%0d",
               cfg.build_name, rcv_worst[0], RecoveryResyncBound, rcv_count[0], cfg.stagger);
    if (rcv_count[1] > 0)
      $display("MEASURE recovery_rollback build=%s worst=%0d target=<=%0d count=%0d S=%0d",
               cfg.build_name, rcv_worst[1], RecoveryRollbackBound, rcv_count[1],
               dual_on ? dual_s : int'(cfg.stagger));
  endfunction
