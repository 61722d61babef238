// ============================================================================
// opk_mode_pwr.sv  Mode, vote mask and core power manager
// ============================================================================

module opk_mode_pwr
  import opk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    input opk_mode_e                mode_req_i,
    input logic                     mode_wr_i,
    input logic      [StaggerW-1:0] stagger_i,
    input logic                     rejoin_on_qactive_i,

    // ------------------------------------------------------------------------
    // Q-Channels, inputs synchronized
    // ------------------------------------------------------------------------
    input  logic [NumCores-1:0] qacceptn_i,
    input  logic [NumCores-1:0] qdeny_i,
    input  logic [NumCores-1:0] qactive_i,
    output logic [NumCores-1:0] core_qreqn_o,
    output logic [NumCores-1:0] core_clk_en_o,

    // ------------------------------------------------------------------------
    // Fault classifier and rollback unit
    // ------------------------------------------------------------------------
    input logic                resync_req_i,
    input logic [CoreIdxW-1:0] resync_core_i,
    input logic                perm_req_i,
    input logic [CoreIdxW-1:0] perm_core_i,
    input logic                rollback_req_i,
    input logic [NumCores-1:0] excluded_i,
    input logic [NumCores-1:0] permanent_i,
    input logic                close_req_i,
    input logic                safe_i,
    input logic                safe_vote_i,

    // ------------------------------------------------------------------------
    // Sequence engine
    // ------------------------------------------------------------------------
    output logic                           seq_valid_o,
    output opk_seq_cmd_t                   seq_cmd_o,
    input  logic                           seq_ready_i,
    input  logic                           seq_done_i,
    input  opk_seq_result_e                seq_result_i,
    input  logic                           seq_busy_i,
    input  logic                           seq_copying_i,
    input  logic                           seq_rel_i,
    input  logic            [NumCores-1:0] seq_out_mask_i,
    output logic            [NumCores-1:0] seq_hold_o,
    output logic            [NumCores-1:0] seq_lost_o,

    // ------------------------------------------------------------------------
    // Mode, masks and status
    // ------------------------------------------------------------------------
    output opk_mode_e                                   mode_o,
    output logic                                        dual_mode_o,
    output logic            [NumCores-1:0]              vote_mask_o,
    output logic            [NumCores-1:0]              run_mask_o,
    output logic            [NumCores-1:0][OffsetW-1:0] offset_o,
    output logic            [NumCores-1:0]              readmit_o,
    output logic                                        pc_mismatch_o,
    output logic            [NumCores-1:0]              deny_o,
    output logic                                        resync_active_o,
    output logic                                        rollback_active_o,
    output logic                                        rejoin_active_o,
    output logic                                        seq_safe_o,
    output logic                                        seq_fault_valid_o,
    output opk_fault_code_t                             seq_fault_code_o
);

  localparam logic [CoreIdxW-1:0] DefaultDrop = CoreIdxW'(NumCores - 1);

  typedef logic [NumCores-1:0] core_mask_t;
  typedef logic [NumCores-1:0][OffsetW-1:0] offsets_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic core_mask_t core_bit(logic [CoreIdxW-1:0] core);
    core_mask_t mask;
    for (int c = 0; c < NumCores; c++) begin
      mask[c] = (core == CoreIdxW'(c));
    end
    return mask;
  endfunction

  function automatic logic [1:0] ones(core_mask_t mask);
    logic [1:0] count;
    count = '0;
    for (int c = 0; c < NumCores; c++) begin
      count = count + 2'(mask[c]);
    end
    return count;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic                        started_q;
  logic                        dual_q;
  logic         [CoreIdxW-1:0] dropped_q;
  core_mask_t                  mask_q;
  offsets_t                    offset_q;

  logic                        valid_q;
  opk_seq_cmd_t                cmd_q;
  logic                        run_q;
  opk_seq_cmd_t                run_cmd_q;

  logic                        mode_pend_q;
  opk_mode_e                   mode_val_q;
  logic                        rollback_pend_q;
  logic                        close_pend_q;

  // Next state
  logic                        started_d;
  logic                        dual_d;
  logic         [CoreIdxW-1:0] dropped_d;
  core_mask_t                  mask_d;
  offsets_t                    offset_d;
  opk_seq_cmd_t                cmd_d;
  logic                        run_d;
  opk_seq_cmd_t                run_cmd_d;
  opk_mode_e                   mode_val_d;
  logic                        rollback_pend_d;

  // Events of this cycle
  logic                        active;
  logic                        engine_free;
  logic                        take;
  logic                        done;
  opk_seq_op_e                 done_op;
  logic                        rb_running;
  logic                        rb_open;
  logic                        rb_want;
  logic                        rb_present;
  logic                        rb_held;
  logic                        rejoin_copying;
  opk_seq_cmd_t                rb_cmd;
  logic                        issue;
  opk_seq_cmd_t                issue_cmd;
  logic                        rejoin_go;
  logic                        rejoin_retry;
  logic                        rejoin_issue;
  logic                        entry_ok;
  logic                        close_busy;
  logic                        safe_set;
  logic                        safe_watchdog;
  logic                        resync_ok;
  logic                        rejoin_ok;
  logic                        pc_mismatch;
  core_mask_t                  pair;
  core_mask_t                  all_cores;
  core_mask_t                  run;
  core_mask_t                  deny_event;
  logic                        rejoin_idle;
  logic                        rejoin_wait;
  logic                        mode_taken;
  logic                        entry_req;
  logic                        flag_load;

  // Jobs, safe-state request and fault codes
  logic                        resync_due;
  logic                        entry_due;
  logic         [CoreIdxW-1:0] job_core;
  logic                        resync_job;
  logic                        job_busy;
  logic                        new_fault;
  logic                        safe_req;
  logic                        code_busy;

  assign all_cores = '1;
  assign pair = all_cores & ~core_bit(dropped_q);
  assign active = started_q && !safe_i && !safe_req;
  assign engine_free = !run_q && !valid_q && !seq_busy_i;
  assign take = seq_valid_o && seq_ready_i;
  assign done = seq_done_i && (seq_result_i != OPK_SEQ_ABORTED);
  assign done_op = run_cmd_q.op;
  assign close_busy  = (run_q && run_cmd_q.op == OPK_SEQ_CLOSE) ||
                       (valid_q && cmd_q.op == OPK_SEQ_CLOSE) || issue;

  // ==========================================================================
  // Commands
  // ==========================================================================

  // Sequences other than rollback, one at a time on a free engine
  logic cmd_free;
  logic close_due;

  assign cmd_free  = !safe_i && !safe_req && engine_free && !rb_want;
  assign close_due = close_pend_q;

  opk_mode_cmd u_mode_cmd (
      .stagger_i     (stagger_i),
      .free_i        (cmd_free),
      .started_i     (started_q),
      .dual_i        (dual_q),
      .resync_due_i  (resync_due),
      .entry_due_i   (entry_due),
      .job_core_i    (job_core),
      .run_i         (run),
      .rejoin_wait_i (rejoin_wait),
      .dropped_i     (dropped_q),
      .close_due_i   (close_due),
      .mask_i        (mask_q),
      .offset_i      (offset_q),
      .issue_o       (issue),
      .issue_cmd_o   (issue_cmd),
      .rollback_cmd_o(rb_cmd)
  );

  // --------------------------------------------------------------------------
  // Rollback, taken by the engine at once or after a halt-and-copy phase
  // --------------------------------------------------------------------------

  // The mismatch pulse itself raises the request, so the engine sees it in
  // the cycle the classifier reports it and cannot pass a close checkpoint
  // over it. A rollback not taken at once is held in the command register
  // like any other. Mismatches of the discarded epoch are ignored. A request
  // after the release comes from the resumed pair, so it is kept and taken
  // once the engine reports the running rollback done.
  logic rb_released_q;

  assign rb_running = run_q && (run_cmd_q.op == OPK_SEQ_ROLLBACK);
  assign rb_open = rb_running && !rb_released_q;
  assign rb_held = valid_q && (cmd_q.op == OPK_SEQ_ROLLBACK);

  // A rejoin past its checkpoint copies all three cores and ends in TMR mode,
  // so a request raised then is not presented and is dropped at its release
  assign rejoin_copying = run_q && (run_cmd_q.op == OPK_SEQ_REJOIN) && seq_copying_i;
  assign rb_want = active && dual_q && (rollback_req_i || rollback_pend_q) && !rb_running
                 && !rb_held && !rejoin_copying;
  assign rb_present = rb_want && !valid_q;

  assign seq_valid_o = valid_q || rb_present;
  assign seq_cmd_o = valid_q ? cmd_q : rb_cmd;

  // ==========================================================================
  // Run-state loss
  // ==========================================================================

  // A core whose domain leaves its run state while it votes, or while a
  // start or rejoin command is to release it, keeps no state that may run or
  // vote again. The engine keeps it in reset and it stays out of the vote
  // until the release of a command that restored it. A loss after that
  // command was taken holds it past the release, because the state written
  // to it may be gone.
  core_mask_t watch;
  core_mask_t lost;
  core_mask_t stale_q;
  core_mask_t held_q;
  core_mask_t vote_base_q;
  core_mask_t stale_d;
  core_mask_t held_d;
  logic       rejoin_cmd;

  assign rejoin_cmd = (valid_q && cmd_q.op == OPK_SEQ_REJOIN) ||
                      (run_q && run_cmd_q.op == OPK_SEQ_REJOIN);

  // A pair core lost in dual mode ends in the safe state, and is held there
  always_comb begin
    watch = '0;
    if (!dual_q && (started_q || valid_q || run_q)) begin
      watch = all_cores;
    end else if (dual_q) begin
      watch = mask_q | (rejoin_cmd ? core_bit(dropped_q) : '0);
    end
  end

  assign lost = watch & ~run;

  always_comb begin
    stale_d = stale_q;
    held_d  = held_q;
    if (take) begin
      stale_d = stale_d & ~seq_cmd_o.restore_set;
    end
    if (seq_rel_i) begin
      held_d = held_d & ~(run_cmd_q.restore_set & run_cmd_q.release_set & ~stale_q);
    end
    stale_d = stale_d | lost;
    held_d  = held_d | lost;
  end

  // The vote mask takes the release mask less the held cores from a flop,
  // so the run decode meets no deeper logic on its way to the voters. The
  // engine takes the next value, because a release that readmits a core
  // sets its run bit in the cycle of rel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q     <= '0;
      held_q      <= '0;
      vote_base_q <= '0;
    end else begin
      stale_q     <= stale_d;
      held_q      <= held_d;
      vote_base_q <= mask_d & ~held_d;
    end
  end

  assign seq_hold_o = held_d;
  assign seq_lost_o = stale_d;

  // ==========================================================================
  // Faults, jobs and sequence fault codes
  // ==========================================================================

  opk_mode_fault u_mode_fault (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (flag_load),
      .active_i         (active),
      .dual_i           (dual_q),
      .safe_i           (safe_i),
      .mask_i           (mask_q),
      .run_i            (run),
      .held_i           (held_q),
      .dropped_i        (dropped_q),
      .resync_req_i     (resync_req_i),
      .resync_core_i    (resync_core_i),
      .perm_req_i       (perm_req_i),
      .perm_core_i      (perm_core_i),
      .permanent_i      (permanent_i),
      .issue_i          (issue),
      .resync_done_i    (resync_ok),
      .entry_done_i     (entry_ok),
      .entry_req_i      (entry_req),
      .rejoin_done_i    (rejoin_ok),
      .deny_i           (deny_event),
      .safe_set_i       (safe_set),
      .watchdog_i       (safe_watchdog),
      .resync_due_o     (resync_due),
      .entry_due_o      (entry_due),
      .job_core_o       (job_core),
      .resync_job_o     (resync_job),
      .job_busy_o       (job_busy),
      .new_fault_o      (new_fault),
      .safe_req_o       (safe_req),
      .code_busy_o      (code_busy),
      .seq_fault_valid_o(seq_fault_valid_o),
      .seq_fault_code_o (seq_fault_code_o)
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_comb begin
    started_d       = started_q;
    dual_d          = dual_q;
    dropped_d       = dropped_q;
    mask_d          = mask_q;
    offset_d        = offset_q;
    cmd_d           = cmd_q;
    run_d           = run_q;
    run_cmd_d       = run_cmd_q;
    mode_val_d      = mode_val_q;
    rollback_pend_d = rollback_pend_q;
    safe_set        = 1'b0;
    safe_watchdog   = 1'b0;
    resync_ok       = 1'b0;
    rejoin_ok       = 1'b0;
    pc_mismatch     = 1'b0;
    rejoin_go       = 1'b0;
    rejoin_retry    = 1'b0;
    rejoin_issue    = 1'b0;
    entry_ok        = 1'b0;
    mode_taken      = 1'b0;
    entry_req       = 1'b0;

    // ------------------------------------------------------------------------
    // Engine handshake
    // ------------------------------------------------------------------------
    if (done) begin
      run_d = 1'b0;
    end

    if (take) begin
      run_d     = 1'b1;
      run_cmd_d = seq_cmd_o;
      if (seq_cmd_o.op == OPK_SEQ_ROLLBACK && run_q && run_cmd_q.op == OPK_SEQ_REJOIN) begin
        rejoin_retry = 1'b1;
      end
    end else if (rb_present) begin
      cmd_d = rb_cmd;
    end

    if (rb_present) begin
      rollback_pend_d = 1'b0;
    end

    if (issue) begin
      cmd_d = issue_cmd;
      if (issue_cmd.op == OPK_SEQ_REJOIN) begin
        rejoin_issue = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Release: mask, offsets and mode
    // ------------------------------------------------------------------------
    if (seq_rel_i) begin
      mask_d   = run_cmd_q.mask;
      offset_d = run_cmd_q.offset;
      if (run_cmd_q.op == OPK_SEQ_ENTRY) begin
        dual_d    = 1'b1;
        dropped_d = job_core;
      end else if (run_cmd_q.op == OPK_SEQ_REJOIN) begin
        dual_d          = 1'b0;
        rollback_pend_d = 1'b0;
      end
    end

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    if (done && !safe_i) begin
      case (seq_result_i)
        OPK_SEQ_OK: begin
          case (done_op)
            OPK_SEQ_START:  started_d = 1'b1;
            OPK_SEQ_RESYNC: resync_ok = 1'b1;
            OPK_SEQ_ENTRY:  entry_ok = 1'b1;
            OPK_SEQ_REJOIN: begin
              rejoin_ok = 1'b1;
            end
            default:        ;
          endcase
        end
        OPK_SEQ_PC_DIFF: begin
          // A close, or the close of a rejoin, rolls back to the previous
          // checkpoint and the classifier charges the mismatch. Elsewhere two
          // voting cores disagree.
          if (done_op == OPK_SEQ_CLOSE || done_op == OPK_SEQ_REJOIN) begin
            rollback_pend_d = !rb_present && !rb_held;
            pc_mismatch     = 1'b1;
            if (done_op == OPK_SEQ_REJOIN) begin
              rejoin_retry = 1'b1;
            end
          end else begin
            safe_set = 1'b1;
          end
        end
        default: begin
          safe_set      = 1'b1;
          safe_watchdog = 1'b1;
        end
      endcase
    end

    // ------------------------------------------------------------------------
    // Dual mode: a pair core lost, or permanently faulty after an entry that
    // dropped another core
    // ------------------------------------------------------------------------
    if (active && dual_q) begin
      if ((mask_q & ~run) != '0) begin
        safe_set = 1'b1;
      end
      if ((mask_q & permanent_i) != '0 && rejoin_idle && !permanent_i[dropped_q]) begin
        rejoin_go = 1'b1;
      end
    end

    if (active && ones(permanent_i) > 2'd1) begin
      safe_set = 1'b1;
    end

    // ------------------------------------------------------------------------
    // Mode writes, taken between sequences
    // ------------------------------------------------------------------------
    if (mode_wr_i) begin
      mode_val_d = mode_req_i;
    end else if (mode_pend_q && active) begin
      if (!dual_q) begin
        if (!job_busy && !new_fault && engine_free && !issue && mask_q == all_cores &&
            run == all_cores) begin
          mode_taken = 1'b1;
          entry_req  = mode_val_q == OPK_MODE_DUAL;
        end
      end else if (rejoin_idle && !rb_want && !run_q && !valid_q) begin
        mode_taken = 1'b1;
        if (mode_val_q == OPK_MODE_TMR && !permanent_i[dropped_q]) begin
          rejoin_go = 1'b1;
        end
      end
    end

    if (active && dual_q && rejoin_idle && rejoin_on_qactive_i &&
        qactive_i[dropped_q] && !permanent_i[dropped_q]) begin
      rejoin_go = 1'b1;
    end

    // ------------------------------------------------------------------------
    // Epoch close and rollback requests
    // ------------------------------------------------------------------------
    if (active && dual_q) begin
      if (rollback_req_i && !rb_open && !rb_held && !rb_present) begin
        rollback_pend_d = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Safe state: no further commands. One already presented stays until
    // the engine takes it, and the engine ends it at once.
    // ------------------------------------------------------------------------
    if (safe_i || safe_req) begin
      rollback_pend_d = 1'b0;
    end
  end

  // Offsets and commands, loaded in every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q  <= '0;
      cmd_q     <= '0;
      run_cmd_q <= '0;
    end else begin
      offset_q  <= offset_d;
      cmd_q     <= cmd_d;
      run_cmd_q <= run_cmd_d;
    end
  end

  // ==========================================================================
  // Dropped core and rejoin Q-Channel phase
  // ==========================================================================

  opk_mode_qch u_mode_qch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qacceptn_i    (qacceptn_i),
      .qdeny_i       (qdeny_i),
      .core_qreqn_o  (core_qreqn_o),
      .dropped_i     (dropped_q),
      .entry_done_i  (entry_ok),
      .rejoin_go_i   (rejoin_go),
      .rejoin_retry_i(rejoin_retry),
      .rejoin_issue_i(rejoin_issue),
      .rejoin_done_i (rejoin_ok),
      .issue_i       (issue),
      .run_o         (run),
      .deny_event_o  (deny_event),
      .deny_o        (deny_o),
      .clk_en_o      (core_clk_en_o),
      .rejoin_idle_o (rejoin_idle),
      .rejoin_wait_o (rejoin_wait)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic       [NumCores-1:0] readmit_q;
  logic       [NumCores-1:0] readmit_d;
  core_mask_t                vote_base;
  core_mask_t                vote_live;
  core_mask_t                safe_mask_q;

  // Exclusion clears in the cycle the mask loads at the release
  assign readmit_d = (seq_rel_i && run_cmd_q.op inside {OPK_SEQ_RESYNC, OPK_SEQ_ROLLBACK,
                                                        OPK_SEQ_REJOIN}) ? run_cmd_q.mask : '0;

  // The safe state keeps the vote of its last cycle before, so the W beats
  // still forwarded are voted by the same cores whatever the engine and the
  // classifier do after it.
  assign vote_base = vote_base_q & ~seq_out_mask_i & (dual_q ? all_cores : ~excluded_i);
  assign vote_live = vote_base & run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_mask_q <= '0;
    end else if (!safe_i) begin
      safe_mask_q <= vote_live;
    end else begin
      safe_mask_q <= safe_mask_q & ~held_d;
    end
  end

  // The PC difference is left unregistered, so the classifier's mismatch
  // reaches the device-read bracket no later than the discard of the
  // rollback that the difference starts
  assign pc_mismatch_o     = pc_mismatch;
  assign readmit_o         = readmit_q;
  assign mode_o            = safe_i ? OPK_MODE_SAFE : (dual_q ? OPK_MODE_DUAL : OPK_MODE_TMR);
  assign dual_mode_o       = dual_q;
  assign run_mask_o        = run;
  assign offset_o          = offset_q;
  assign resync_active_o   = resync_job && !safe_i;
  assign rollback_active_o = (rollback_pend_q || rb_held || rb_running) && !safe_i;
  assign seq_safe_o        = safe_req;

  // The rejoin status ends with dual mode at the release, a few cycles
  // before the engine reports the rejoin done
  assign rejoin_active_o   = !rejoin_idle && dual_q && !safe_i;

  // The run state and the safe state arrive late, so the vote mask decodes
  // the run state again and takes the safe-state select in a module of its
  // own that synthesis keeps. The decode is then the last gate of the mask,
  // and the run decode of the controllers does not drive the voters. Both
  // decodes must stay the same. The safe state of the mask comes from its own
  // flop in the error signaling, which drives nothing else.
  opk_vote_run u_vote_run (
      .qreqn_i    (core_qreqn_o),
      .qacceptn_i (qacceptn_i),
      .qdeny_i    (qdeny_i),
      .safe_i     (safe_vote_i),
      .safe_mask_i(safe_mask_q),
      .live_mask_i(vote_base),
      .vote_o     (vote_mask_o)
  );

  // ==========================================================================
  // Flag group
  // ==========================================================================

  // The flags and small registers, and those of the fault codes, share one
  // enable. Registers whose next
  // value can follow the run state take a wider term below that is free of
  // it, so no gate of the enable hangs on the run decode. Their next values
  // are written without a hold mux, which synthesis would otherwise turn
  // into an enable per register.
  logic flag_change;
  logic flag_may;
  logic issue_may;
  logic safe_may;
  logic close_clear;
  logic close_set;
  logic valid_next;
  logic mode_pend_next;
  logic close_pend_next;
  logic rb_released_d;

  // Next values
  assign valid_next = issue || (!take && (valid_q || rb_present));
  assign mode_pend_next = mode_wr_i || (mode_pend_q && !mode_taken);
  assign close_clear    = (take && seq_cmd_o.op == OPK_SEQ_ROLLBACK) ||
                          (issue && issue_cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN});
  assign close_set = active && dual_q && close_req_i && !close_busy;
  assign close_pend_next  = ((close_pend_q && !close_clear) || close_set) && dual_d && !safe_i
                         && !safe_req;
  assign rb_released_d = (rb_released_q || (seq_rel_i && rb_running)) && !take && !seq_done_i;

  // Terms free of the run state
  assign issue_may = cmd_free && (!started_q || resync_due || entry_due ||
                                  (dual_q && (rejoin_wait || close_due)));
  assign safe_may = seq_done_i || job_busy || (active && (dual_q || ones(permanent_i) > 2'd1));

  assign flag_change = (started_d != started_q) || (dual_d != dual_q) || (dropped_d != dropped_q)
                    || (mask_d != mask_q) || (run_d != run_q)
                    || (rollback_pend_d != rollback_pend_q) || (mode_val_d != mode_val_q)
                    || (readmit_d != readmit_q) || (rb_released_d != rb_released_q);
  assign flag_may = take || rb_present || issue_may || mode_wr_i || mode_pend_q || close_pend_q
                 || (active && dual_q && close_req_i) || safe_may || code_busy
                 || (deny_event != '0);
  assign flag_load = flag_change || flag_may;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      dual_q          <= 1'b0;
      dropped_q       <= DefaultDrop;
      mask_q          <= '0;
      valid_q         <= 1'b0;
      run_q           <= 1'b0;
      mode_pend_q     <= 1'b0;
      mode_val_q      <= OPK_MODE_TMR;
      rollback_pend_q <= 1'b0;
      close_pend_q    <= 1'b0;
      readmit_q       <= '0;
      rb_released_q   <= 1'b0;
    end else if (flag_load) begin
      started_q       <= started_d;
      dual_q          <= dual_d;
      dropped_q       <= dropped_d;
      mask_q          <= mask_d;
      valid_q         <= valid_next;
      run_q           <= run_d;
      mode_pend_q     <= mode_pend_next;
      mode_val_q      <= mode_val_d;
      rollback_pend_q <= rollback_pend_d;
      close_pend_q    <= close_pend_next;
      readmit_q       <= readmit_d;
      rb_released_q   <= rb_released_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  // A core outside its run state never votes
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_vote_i == safe_i)
  else $error("opk_mode_pwr: safe state of the vote mask differs from safe_i");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (vote_mask_o & ~run_mask_o) == '0)
  else $error("opk_mode_pwr: core in the vote mask without its Q-Channel in run");

  // Mask and offsets load only at a release
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_rel_i |=> $stable(
      mask_q
  ) && $stable(
      offset_q
  ))
  else $error("opk_mode_pwr: mask or offsets changed outside a release");

  // Quiescence is requested only of the dropped core, outside the mask
  for (genvar c = 0; c < NumCores; c++) begin : g_assert_qch
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        core_qreqn_o[c]
    ) |-> $past(
        dual_q && dropped_q == CoreIdxW'(c) && !mask_q[c]
    ))
    else $error("opk_mode_pwr: quiescence requested of a core that is not dropped");
  end

  // A presented command stays until the engine takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !seq_ready_i |=> valid_q && $stable(
      cmd_q
  ))
  else $error("opk_mode_pwr: command withdrawn before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_present && !seq_ready_i |=> rb_held)
  else $error("opk_mode_pwr: rollback withdrawn before it was taken");

  // Only a rollback is taken while another command runs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && seq_cmd_o.op != OPK_SEQ_ROLLBACK |-> !run_q)
  else $error("opk_mode_pwr: command taken while another runs");

  // The mode changes only at a release, apart from the safe state
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_rel_i |=> $stable(dual_q))
  else $error("opk_mode_pwr: mode changed outside a release");

  // No sequence reads as busy in the safe state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      safe_i |-> !resync_active_o && !rollback_active_o && !rejoin_active_o)
  else $error("opk_mode_pwr: sequence status set in the safe state");

  // The release flag of a rollback lasts until the engine ends it
  assert property (@(posedge clk_i) disable iff (!rst_ni) rb_released_q |-> rb_running)
  else $error("opk_mode_pwr: rollback release flag without a running rollback");

  // Dual mode runs a pair
  assert property (@(posedge clk_i) disable iff (!rst_ni) dual_q && !seq_rel_i |-> mask_q == pair)
  else $error("opk_mode_pwr: dual mode without its pair in the mask");

  // Run-state loss: cores that left their run state since the last take of
  // a command restoring them, and cores not restored since a loss
  core_mask_t loss_since_take_q;
  core_mask_t unrestored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_since_take_q <= '0;
      unrestored_q      <= '0;
    end else begin
      loss_since_take_q <= (loss_since_take_q & ~(take ? seq_cmd_o.restore_set : '0)) | lost;
      unrestored_q      <= (unrestored_q & ~(seq_rel_i ? run_cmd_q.restore_set &
                                              run_cmd_q.release_set & ~loss_since_take_q : '0))
                         | lost;
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_loss
    // A core that left its run state votes again only after a release that
    // restored it
    assert property (@(posedge clk_i) disable iff (!rst_ni) unrestored_q[c] |-> !vote_mask_o[c])
    else $error("opk_mode_pwr: core in the vote mask with the state it kept over a run-state loss");

    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        held_q[c]
    ) |-> $past(
        seq_rel_i && run_cmd_q.restore_set[c]
    ))
    else $error("opk_mode_pwr: lost core readmitted without a restore");
  end

  // No flag of the group changes while its enable is low
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flag_load |-> valid_next == valid_q && mode_pend_next == mode_pend_q
      && close_pend_next == close_pend_q)
  else $error("opk_mode_pwr: flag changed with its enable low");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
