// ============================================================================
// tb_resync.sv  Unit testbench of the sequence engine
// ============================================================================

module tb_resync
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  // ==========================================================================
  // Build and limits
  // ==========================================================================

  localparam opk_cfg_t Cfg = Small ? OpkCfgSmall : OpkCfgLarge;
  localparam int unsigned Xlen = Cfg.xlen;
  localparam string BuildName = Small ? "small" : "large";
  localparam int LineDepth = 2 * MaxStagger;
  localparam int BusLagMax = LineDepth + Cfg.window;
  localparam int InvLatencyMax = 128;
  localparam int CaseCycles = 60000;
  localparam int StartRelease = 4;
  localparam int ResetHold = LineDepth + 1;
  localparam int Never = -(1 << 30);

  typedef logic [63:0] word_t;
  typedef logic [NumCores-1:0] cores_t;
  typedef logic [NumCores-1:0][OffsetW-1:0] offsets_t;

  localparam word_t ValueMask = (Xlen == 64) ? '1 : word_t'((64'd1 << Xlen) - 1);

  typedef struct {
    int    target;
    int    index;
    word_t value;
    bit    priv;
  } item_t;

  typedef enum {
    CoreHeld,
    CoreRunning,
    CoreHalting,
    CoreHalted
  } core_state_e;

  // Tracked CSR addresses in slot order, written here from the architecture
  // rather than taken from the package
  int csr_addr_tb[NumTrackedCsrs] = '{
      'h300, 'h304, 'h305, 'h340, 'h341, 'h342, 'h343, 'h003, 'hB00, 'hB02
  };

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic                               seq_valid;
  opk_seq_cmd_t                       seq_cmd;
  logic                               seq_ready;
  logic                               seq_done;
  opk_seq_result_e                    seq_result;
  opk_seq_op_e                        seq_op;
  logic                               seq_busy;
  logic                               seq_copying;
  logic                               rel;
  logic                               safe;

  // Hang time below the floor in the large build, above it in the small one
  localparam logic [11:0] HangTime = Small ? 12'd3500 : 12'd256;
  logic                               settled;
  logic                               wr_outstanding;
  logic                               rd_outstanding;
  logic                               resp_idle;
  logic                               hold_empty;
  logic                               hold_release;
  logic                               hold_discard;
  logic                               stop_aw;
  logic                               stop_ar;
  cores_t                             halt;
  cores_t                             resume;
  cores_t                             run;
  cores_t                             out_mask;
  cores_t                             hold;
  cores_t                             lost_since_take;
  cores_t                             core_halted;
  logic   [NumCores-1:0][    Xlen-1:0] core_resume_pc;
  cores_t                             core_resume_priv;
  cores_t                             core_sw_valid;
  logic   [NumCores-1:0][         1:0] core_sw_target;
  logic   [NumCores-1:0][CsrAddrW-1:0] core_sw_index;
  logic   [NumCores-1:0][    Xlen-1:0] core_sw_value;
  cores_t                             core_sw_priv;
  cores_t                             core_inv;
  cores_t                             core_inv_done;
  logic                               sh_capture;
  logic   [    Xlen-1:0]               sh_pc;
  logic                               sh_priv;
  logic                               sh_close;
  logic                               sh_rollback;
  logic                               rs_req;
  opk_copy_e                          rs_copy;
  opk_restore_kind_e                  rs_kind;
  logic   [         5:0]               rs_index;
  logic                               rs_valid;
  logic   [    Xlen-1:0]               rs_data;
  logic                               rs_priv;
  logic                               count_cycle;

  opk_resync #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_valid_i       (seq_valid),
      .seq_cmd_i         (seq_cmd),
      .seq_ready_o       (seq_ready),
      .seq_done_o        (seq_done),
      .seq_result_o      (seq_result),
      .seq_op_o          (seq_op),
      .seq_busy_o        (seq_busy),
      .seq_copying_o     (seq_copying),
      .rel_o             (rel),
      .safe_i            (safe),
      .hang_time_i       (HangTime),
      .settled_i         (settled),
      .wr_outstanding_i  (wr_outstanding),
      .rd_outstanding_i  (rd_outstanding),
      .resp_idle_i       (resp_idle),
      .hold_empty_i      (hold_empty),
      .hold_release_o    (hold_release),
      .hold_discard_o    (hold_discard),
      .stop_aw_o         (stop_aw),
      .stop_ar_o         (stop_ar),
      .halt_o            (halt),
      .resume_o          (resume),
      .run_o             (run),
      .out_mask_o        (out_mask),
      .hold_i            (hold),
      .lost_i            (lost_since_take),
      .core_halted_i     (core_halted),
      .core_resume_pc_i  (core_resume_pc),
      .core_resume_priv_i(core_resume_priv),
      .core_sw_valid_o   (core_sw_valid),
      .core_sw_target_o  (core_sw_target),
      .core_sw_index_o   (core_sw_index),
      .core_sw_value_o   (core_sw_value),
      .core_sw_priv_o    (core_sw_priv),
      .core_inv_o        (core_inv),
      .core_inv_done_i   (core_inv_done),
      .sh_capture_o      (sh_capture),
      .sh_pc_o           (sh_pc),
      .sh_priv_o         (sh_priv),
      .sh_close_o        (sh_close),
      .sh_rollback_o     (sh_rollback),
      .rs_req_o          (rs_req),
      .rs_copy_o         (rs_copy),
      .rs_kind_o         (rs_kind),
      .rs_index_o        (rs_index),
      .rs_valid_i        (rs_valid),
      .rs_data_i         (rs_data),
      .rs_priv_i         (rs_priv),
      .count_cycle_o     (count_cycle)
  );

  always #5 clk_i = ~clk_i;

  // ==========================================================================
  // Case bookkeeping
  // ==========================================================================

  int unsigned seed;
  int          failures;
  string       case_name;
  bit          case_failed;
  int          cycle;

  function automatic void fail(input string expected, input string seen);
    if (!case_failed) begin
      $display("RESULT %s_%s FAIL %0d %0d expected %s seen %s", case_name, BuildName, seed, cycle,
               expected, seen);
    end
    case_failed = 1'b1;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return (high <= low) ? low : low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic word_t random_word();
    return {$urandom, $urandom} & ValueMask;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Leading-timeline histories and the offsets in force, indexed by cycle
  cores_t      halt_hist      [$];
  cores_t      resume_hist    [$];
  cores_t      run_hist       [$];
  bit          stop_aw_hist   [$];
  bit          stop_ar_hist   [$];
  cores_t      halted_hist    [$];
  bit          settled_hist   [$];
  bit          drained_hist   [$];
  bit          outstanding_hist[$];
  cores_t      hold_hist      [$];
  cores_t      lost_hist      [$];
  int          off_hist       [NumCores][$];
  int          offset_now     [NumCores];
  cores_t      mask_now;

  // Core models
  core_state_e cst            [NumCores];
  bit          fresh          [NumCores];
  int          halt_left      [NumCores];
  int          halt_delay     [NumCores];
  word_t       rpc            [NumCores];
  bit          rpriv          [NumCores];
  item_t       wlog           [NumCores][$];
  bit          inv_pending    [NumCores];
  bit          inv_complete   [NumCores];
  int          inv_due        [NumCores];
  bit          inv_never      [NumCores];
  int          inv_latency    [NumCores];
  int          inv_latency_max;
  bit          rst_seen       [NumCores];
  int          ack_cycle      [NumCores];
  int          run_start      [NumCores];
  int          run_cycles     [NumCores];
  int          count_since    [NumCores];
  int          count_total;

  // Run-state losses as the manager reports them. A lost core is held until
  // the release of a command taken after its loss. A powered-off core drops
  // every invalidate, also one it had already taken.
  int          loss_at        [NumCores];
  int          write_take     [NumCores];
  int          loss_take      [NumCores];
  cores_t      lost;
  cores_t      stale;
  bit          powered_off    [NumCores];
  bit          loss_off       [NumCores];

  // Shadow restore model, index 0 the live copy and 1 the verified copy
  word_t       sh_int         [2][32];
  word_t       sh_fp          [2][32];
  word_t       sh_csr         [2][NumTrackedCsrs];
  word_t       sh_pcv         [2];
  bit          sh_privv       [2];
  bit          rs_due_valid   [int];
  word_t       rs_due_data    [int];
  bit          rs_due_priv    [int];

  // Bus, settle and store-hold stimulus
  int          wr_due         [$];
  int          rd_due         [$];
  int          resp_busy_until;
  int          bus_rate;
  int          bus_lag;
  int          settle_tail;
  int          settled_until;
  bit          hold_pending;
  int          hold_empty_at;
  bit          store_waiting;
  int          hold_chance;

  // Safe state and manager
  int          safe_at;
  bit          mgr_valid;
  opk_seq_cmd_t mgr_cmd;
  int          took_at;
  cores_t      halt_open;

  // Command under way, as seen from the ports
  typedef struct {
    bit              active;
    opk_seq_cmd_t    cmd;
    int              take;
    int              halt;
    bit              halt_expected;
    int              capture;
    int              close;
    bit              hold_ok;
    int              reset;
    int              inv;
    int              writes;
    int              last_write;
    int              rel;
    int              done;
    opk_seq_result_e result;
    int              last_ack;
    int              drain_cycle;
    int              discard;
    bit              read;
  } ctx_t;

  ctx_t        ctx;
  ctx_t        pre;
  bit          pre_pending;
  item_t       expect_items   [$];
  bit          expect_built;
  opk_seq_result_e pre_result;
  int          pre_done;

  // Copy phase measurements of restoring sequences
  int          copy_phase     [$];

  function automatic ctx_t new_ctx();
    ctx_t fresh_ctx;
    fresh_ctx.active        = 1'b0;
    fresh_ctx.cmd           = '0;
    fresh_ctx.take          = Never;
    fresh_ctx.halt          = Never;
    fresh_ctx.halt_expected = 1'b0;
    fresh_ctx.capture       = Never;
    fresh_ctx.close         = Never;
    fresh_ctx.hold_ok       = 1'b0;
    fresh_ctx.reset         = Never;
    fresh_ctx.inv           = Never;
    fresh_ctx.writes        = 0;
    fresh_ctx.last_write    = Never;
    fresh_ctx.rel           = Never;
    fresh_ctx.done          = Never;
    fresh_ctx.result        = OPK_SEQ_OK;
    fresh_ctx.last_ack      = Never;
    fresh_ctx.drain_cycle   = Never;
    fresh_ctx.discard       = Never;
    fresh_ctx.read          = 1'b0;
    return fresh_ctx;
  endfunction

  // ==========================================================================
  // Shadow model
  // ==========================================================================

  function automatic void shadow_randomize(input bit both);
    for (int copy = 0; copy < 2; copy++) begin
      if (copy == 1 && !both) continue;
      for (int i = 0; i < 32; i++) begin
        sh_int[copy][i] = random_word();
        sh_fp[copy][i]  = random_word();
      end
      for (int i = 0; i < NumTrackedCsrs; i++) sh_csr[copy][i] = random_word();
      sh_pcv[copy]   = random_word();
      sh_privv[copy] = chance(50);
    end
  endfunction

  // Retires while the cores run move the live copy, and in TMR mode the
  // verified copy follows it
  function automatic void shadow_retire(input bit dual);
    shadow_randomize(1'b0);
    if (!dual) shadow_copy(0, 1);
  endfunction

  function automatic void shadow_copy(input int from, input int to);
    sh_int[to]   = sh_int[from];
    sh_fp[to]    = sh_fp[from];
    sh_csr[to]   = sh_csr[from];
    sh_pcv[to]   = sh_pcv[from];
    sh_privv[to] = sh_privv[from];
  endfunction

  function automatic void shadow_read(input int copy, input opk_restore_kind_e kind,
                                      input int index, output word_t value, output bit priv);
    value = '0;
    priv  = 1'b0;
    case (kind)
      OPK_RESTORE_INT: begin
        if (index < 32) value = sh_int[copy][index];
        else fail("integer index below 32", $sformatf("%0d", index));
      end
      OPK_RESTORE_FP: begin
        if (Small) fail("no FP read in the small build", "FP read");
        else if (index < 32) value = sh_fp[copy][index];
        else fail("FP index below 32", $sformatf("%0d", index));
      end
      OPK_RESTORE_CSR: begin
        if (index >= NumTrackedCsrs) fail("tracked CSR slot", $sformatf("%0d", index));
        else if (Small && index == 7) fail("no fcsr read in the small build", "fcsr read");
        else value = sh_csr[copy][index];
      end
      default: begin
        value = sh_pcv[copy];
        priv  = sh_privv[copy];
      end
    endcase
  endfunction

  // The expected write sequence of one restore, in architectural order
  function automatic void build_expect(input int copy);
    expect_items.delete();
    for (int i = 0; i < 32; i++) expect_items.push_back('{0, i, sh_int[copy][i], 1'b0});
    if (!Small) begin
      for (int i = 0; i < 32; i++) expect_items.push_back('{1, i, sh_fp[copy][i], 1'b0});
    end
    for (int slot = 0; slot < NumTrackedCsrs; slot++) begin
      if (Small && slot == 7) continue;
      expect_items.push_back('{2, csr_addr_tb[slot], sh_csr[copy][slot], 1'b0});
    end
    expect_items.push_back('{3, 0, sh_pcv[copy], sh_privv[copy]});
    expect_built = 1'b1;
  endfunction

  // ==========================================================================
  // Reset of the bench
  // ==========================================================================

  function automatic void clear_models();
    halt_hist.delete();
    resume_hist.delete();
    run_hist.delete();
    stop_aw_hist.delete();
    stop_ar_hist.delete();
    halted_hist.delete();
    settled_hist.delete();
    drained_hist.delete();
    outstanding_hist.delete();
    hold_hist.delete();
    lost_hist.delete();
    for (int c = 0; c < NumCores; c++) begin
      off_hist[c].delete();
      offset_now[c]   = 0;
      cst[c]          = CoreHeld;
      fresh[c]        = 1'b1;
      halt_left[c]    = 0;
      halt_delay[c]   = 4;
      rpc[c]          = '0;
      rpriv[c]        = 1'b1;
      wlog[c].delete();
      inv_pending[c]  = 1'b0;
      inv_complete[c] = 1'b0;
      inv_due[c]      = Never;
      inv_never[c]    = 1'b0;
      inv_latency[c]  = Never;
      loss_at[c]      = Never;
      write_take[c]   = Never;
      loss_take[c]    = Never;
      powered_off[c]  = 1'b0;
      loss_off[c]     = 1'b0;
      rst_seen[c]     = 1'b0;
      ack_cycle[c]    = Never;
      run_start[c]    = Never;
      run_cycles[c]   = 0;
      count_since[c]  = Never;
    end
    count_total = 0;
    mask_now = '0;
    lost     = '0;
    stale    = '0;
    rs_due_valid.delete();
    rs_due_data.delete();
    rs_due_priv.delete();
    wr_due.delete();
    rd_due.delete();
    resp_busy_until = 0;
    bus_rate        = 20;
    bus_lag         = 0;
    settle_tail     = 6;
    settled_until   = 0;
    hold_pending    = 1'b0;
    hold_empty_at   = 0;
    store_waiting   = 1'b0;
    hold_chance     = 60;
    inv_latency_max = InvLatencyMax;
    safe_at         = Never;
    mgr_valid       = 1'b0;
    mgr_cmd         = '0;
    took_at         = Never;
    halt_open       = '0;
    ctx             = new_ctx();
    pre             = new_ctx();
    pre_pending     = 1'b0;
    pre_done        = Never;
    expect_built    = 1'b0;
    shadow_randomize(1'b1);
    shadow_copy(0, 1);
  endfunction

  // ==========================================================================
  // Cycle driver
  // ==========================================================================

  task automatic drive();
    int t;
    t = cycle;
    seq_valid = mgr_valid;
    seq_cmd   = mgr_cmd;
    for (int c = 0; c < NumCores; c++) begin
      if (t == loss_at[c]) begin
        lost[c]        = 1'b1;
        stale[c]       = 1'b1;
        loss_take[c]   = ctx.take;
        powered_off[c] = loss_off[c];
      end
      if (lost[c] && rel && t > loss_at[c] && ctx.take > loss_at[c]) lost[c] = 1'b0;
    end
    hold      = lost;
    lost_since_take = stale;
    safe      = (safe_at != Never) && (t >= safe_at);
    settled   = (t > settled_until) && !chance(2);
    wr_outstanding = (wr_due.size() != 0);
    rd_outstanding = (rd_due.size() != 0);
    resp_idle = (t >= resp_busy_until);
    hold_empty = !hold_pending || (t >= hold_empty_at);
    for (int c = 0; c < NumCores; c++) begin
      core_halted[c] = (cst[c] == CoreHalted);
      core_resume_pc[c] = core_halted[c] ? Xlen'(rpc[c]) : Xlen'(random_word());
      core_resume_priv[c] = core_halted[c] ? rpriv[c] : chance(50);
      core_inv_done[c] = (inv_due[c] == t);
    end
    rs_valid = rs_due_valid.exists(t);
    rs_data  = rs_valid ? Xlen'(rs_due_data[t]) : Xlen'(random_word());
    rs_priv  = rs_valid ? rs_due_priv[t] : chance(50);
  endtask

  // The per-cycle code runs in these two processes only, so that it is
  // compiled once. Scenarios advance by waiting for the observation event.
  bit   bench_on = 1'b0;
  bit   trace_on = 1'b0;
  event observed;

  always @(posedge clk_i) begin
    #1;
    if (bench_on) begin
      cycle++;
      drive();
    end
  end

  always @(negedge clk_i) begin
    if (bench_on) begin
      observe();
      if (cycle > CaseCycles) begin
        fail("case within its cycle limit", "bench watchdog");
      end
      ->observed;
    end
  end

  task automatic step();
    @(observed);
  endtask

  task automatic cycles(input int count);
    repeat (count) step();
  endtask

  // ==========================================================================
  // Observation, checks and model update of one cycle
  // ==========================================================================

  // Counts from the take: the bounds at the ports less the lead of the fault
  // and the tail after the expiry, at S = 3
  function automatic int limit_of(input opk_seq_op_e op);
    case (op)
      OPK_SEQ_RESYNC: return ((3000 - 17 - 7 - int'(HangTime)) > 1024) ? 3000 - 17 - 7 - int'(HangTime) : 1024;
      OPK_SEQ_ENTRY, OPK_SEQ_REJOIN: return 3000;
      OPK_SEQ_ROLLBACK: return 400 - 7 - 4;
      default: return Never;
    endcase
  endfunction

  function automatic cores_t halted_at(input int t);
    return (t >= 0 && t < halted_hist.size()) ? halted_hist[t] : '0;
  endfunction

  function automatic cores_t hold_at(input int t);
    return (t >= 0 && t < hold_hist.size()) ? hold_hist[t] : '0;
  endfunction

  function automatic cores_t lost_at(input int t);
    return (t >= 0 && t < lost_hist.size()) ? lost_hist[t] : '0;
  endfunction

  function automatic bit safe_by(input int t);
    return (safe_at != Never) && (t >= safe_at);
  endfunction

  function automatic bit ctx_running(input int t);
    return ctx.active && (ctx.done == Never || ctx.done > t);
  endfunction

  task automatic observe();
    int     t;
    cores_t run_prev;
    bit     offsets_change;
    t = cycle;
    run_prev = (t > 0 && run_hist.size() >= t) ? run_hist[t-1] : '0;

    halt_hist.push_back(halt);
    resume_hist.push_back(resume);
    run_hist.push_back(run);
    stop_aw_hist.push_back(stop_aw);
    stop_ar_hist.push_back(stop_ar);
    halted_hist.push_back(core_halted);
    settled_hist.push_back(settled);
    drained_hist.push_back(!wr_outstanding && !rd_outstanding && resp_idle);
    outstanding_hist.push_back(wr_outstanding || rd_outstanding);
    hold_hist.push_back(hold);
    lost_hist.push_back(lost_since_take);

    // Offsets in force, checked against a quiet delay line when they move
    offsets_change = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (off_hist[c].size() != 0 && off_hist[c][$] != offset_now[c]) offsets_change = 1'b1;
      off_hist[c].push_back(offset_now[c]);
    end
    if (offsets_change) begin
      for (int k = 1; k <= LineDepth && t - k >= 0; k++) begin
        for (int c = 0; c < NumCores; c++) begin
          if (halt_hist[t-k][c] || resume_hist[t-k][c] || run_hist[t-k][c] != run_hist[t-1][c]) begin
            fail("quiet delay line when the offsets change", $sformatf(
                 "core %0d command %0d cycles before", c, k));
          end
        end
      end
    end

    if (trace_on) begin
      $display("%0d %s t=%0d v%0d r%0d take%0d done%0d rel%0d run%b halt%b res%b out%b sw%b inv%b halted%b busy%0d ctxrel%0d stop%0d%0d wr%0d rd%0d st%0d cnt%0d",
               $time, case_name, t, seq_valid, seq_ready, took_at, seq_done, rel, run, halt, resume, out_mask, core_sw_valid,
               core_inv, core_halted, seq_busy, ctx.rel, stop_aw, stop_ar, wr_outstanding, rd_outstanding, u_dut.state_q,
               count_cycle);
    end
    observe_command(t, run_prev);
    observe_cores(t);
    observe_shadow(t);
    observe_bus(t);
    observe_vote(t);
    observe_count(t);

    if (rel) begin
      mask_now = ctx.cmd.mask;
      for (int c = 0; c < NumCores; c++) offset_now[c] = int'(ctx.cmd.offset[c]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence steps seen at the engine ports
  // --------------------------------------------------------------------------

  task automatic observe_command(input int t, input cores_t run_prev);
    cores_t running_prev;
    cores_t fall;
    cores_t resume_exp;
    cores_t held_prev;
    cores_t fall_cmd;
    held_prev    = hold_at(t - 1);
    running_prev = run_prev & ~halt_open & ~held_prev;

    // Results, which belong to the command before a take in the same cycle
    if (seq_done) begin
      if (pre_pending && t == took_at + 1) begin
        pre_pending = 1'b0;
        pre_done    = t;
        pre_result  = seq_result;
        if (seq_result != OPK_SEQ_ABORTED || seq_op != pre.cmd.op) begin
          fail("preempted command ends ABORTED", $sformatf("%s %s", seq_result.name(),
                                                             seq_op.name()));
        end
      end else if (!ctx.active || ctx.done != Never) begin
        fail("one result per command", "done");
      end else begin
        ctx.done   = t;
        ctx.result = seq_result;
        if (seq_op != ctx.cmd.op) fail($sformatf("op %s", ctx.cmd.op.name()), seq_op.name());
        check_result(t);
      end
    end else if (pre_pending && t == took_at + 1) begin
      fail("preempted command ends in the cycle after the take", "no result");
    end

    // Take and preemption
    if (seq_valid && seq_ready) begin
      if (ctx_running(t) && !safe_by(t)) begin
        if (!(ctx.cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) || ctx.capture != Never
            || seq_cmd.op != OPK_SEQ_ROLLBACK) begin
          fail("command taken only when idle or preemptable", $sformatf(
               "%s taken during %s", seq_cmd.op.name(), ctx.cmd.op.name()));
        end
        pre         = ctx;
        pre_pending = 1'b1;
      end
      took_at      = t;
      ctx          = new_ctx();
      ctx.active   = 1'b1;
      ctx.cmd      = seq_cmd;
      ctx.take     = t;
      ctx.read     = 1'b0;
      if (seq_cmd.wait_set != '0) mask_now &= seq_cmd.wait_set;
      stale &= ~seq_cmd.restore_set;
      ctx.halt_expected = ((seq_cmd.halt_set & running_prev) != '0);
      if (seq_cmd.checkpoint && chance(hold_chance)) begin
        hold_pending  = 1'b1;
        hold_empty_at = 1 << 30;
      end
    end else if (seq_ready && ctx_running(t) && !safe_by(t)) begin
      if (!(ctx.cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) || ctx.capture != Never) begin
        fail("ready only when idle or preemptable", $sformatf("ready during %s",
                                                               ctx.cmd.op.name()));
      end
    end

    // Halt
    if (halt != '0) begin
      if (safe_by(t - 1)) begin
        if (t != safe_at + 1) fail("one safe-state halt", "second halt");
        else if (halt != running_prev) begin
          fail($sformatf("safe-state halt %b", running_prev), $sformatf("%b", halt));
        end
      end else if (!ctx.active || ctx.halt != Never || t <= ctx.take) begin
        fail("halt once per command", $sformatf("halt %b", halt));
      end else begin
        ctx.halt = t;
        if (halt != (ctx.cmd.halt_set & running_prev)) begin
          fail($sformatf("halt %b", ctx.cmd.halt_set & running_prev), $sformatf("%b", halt));
        end
        if (ctx.cmd.stop && !(drained_hist[t-1] || (ctx.cmd.drop_resp && !outstanding_hist[t-1]))) begin
          fail("drain before the halt", "transactions or responses outstanding");
        end
        if (ctx.cmd.stop) ctx.drain_cycle = t;
        store_waiting = voting_running() && chance(50);
      end
      halt_open |= halt;
    end else if (safe_at != Never && t == safe_at + 1 && running_prev != '0) begin
      fail($sformatf("safe-state halt %b", running_prev), "none");
    end

    // Capture of the resume PC
    if (sh_capture) begin
      int first;
      first = Never;
      for (int c = NumCores - 1; c >= 0; c--) if (ctx.cmd.wait_set[c]) first = c;
      if (!ctx_running(t) || ctx.capture != Never || first == Never) begin
        fail("capture once in a command with awaited cores", "capture");
      end else begin
        ctx.capture = t;
        if ((halted_at(t - 1) & ctx.cmd.wait_set) != ctx.cmd.wait_set) begin
          fail("every awaited core halted before the capture", $sformatf("%b", halted_at(t - 1)));
        end
        if (!settled_hist[t-1]) fail("settled before the capture", "not settled");
        for (int c = 0; c < NumCores; c++) begin
          if (ctx.cmd.wait_set[c] && (rpc[c] != rpc[first] || rpriv[c] != rpriv[first])) begin
            fail("capture only with equal resume PCs", "differing PCs captured");
          end
        end
        if (word_t'(sh_pc) != rpc[first] || sh_priv != rpriv[first]) begin
          fail($sformatf("captured PC %h priv %0d", rpc[first], rpriv[first]), $sformatf(
               "%h %0d", sh_pc, sh_priv));
        end
      end
    end

    // Checkpoint
    if (sh_close || hold_release) begin
      if (sh_close != hold_release) fail("close and hold release together", "one alone");
      if (!ctx_running(t) || !ctx.cmd.checkpoint || ctx.close != Never) begin
        fail("one checkpoint in a checkpoint command", "checkpoint");
      end else if (ctx.cmd.wait_set != '0 && ctx.capture != t - 1) begin
        fail("checkpoint in the cycle after the capture", $sformatf("capture %0d", ctx.capture));
      end
      ctx.close = t;
      if (hold_pending) hold_empty_at = t + rand_range(1, 40);
    end
    if (ctx.active && ctx.close != Never && t > ctx.close && hold_empty) ctx.hold_ok = 1'b1;

    // Rollback flip at the take and at the release
    if (sh_rollback) begin
      if (!ctx.active || ctx.cmd.op != OPK_SEQ_ROLLBACK || !(t == ctx.take + 1 || rel)) begin
        fail("rollback flip at the take or the release of a rollback", "flip");
      end
    end

    // Discard once, after the stop step, when no voted write of the
    // discarded epoch can still appear
    if (hold_discard) begin
      if (!ctx_running(t) || ctx.cmd.op != OPK_SEQ_ROLLBACK || ctx.discard != Never) begin
        fail("one discard in a rollback", "discard");
      end else if (!ctx.cmd.stop && t != ctx.take + 1) begin
        fail("discard at the take of a rollback without stop", $sformatf("%0d cycles after",
                                                                         t - ctx.take));
      end else if (ctx.cmd.stop && (t - 1 < ctx.take + BusLagMax || outstanding_hist[t-1])) begin
        fail("discard after the stop step", $sformatf("%0d cycles after the take, outstanding %0d",
                                                      t - ctx.take, outstanding_hist[t-1]));
      end
      ctx.discard = t;
    end

    // Reset, of a held core at once and of the others in the reset step
    fall     = run_prev & ~run;
    fall_cmd = fall & ~held_prev;
    if ((run & held_prev) != '0) fail("held core in reset", $sformatf("run %b", run));
    if ((out_mask & held_prev) != held_prev) begin
      fail("held core out of the vote", $sformatf("out_mask %b", out_mask));
    end
    if (fall_cmd != '0) begin
      if (!ctx_running(t) || ctx.reset != Never) begin
        fail("reset once inside a command", $sformatf("reset %b", fall));
      end else begin
        ctx.reset = t;
        if (fall_cmd != (run_prev & ~held_prev & (ctx.cmd.restore_set | ctx.cmd.reset_set))) begin
          fail($sformatf("reset %b", ctx.cmd.restore_set | ctx.cmd.reset_set), $sformatf(
               "%b", fall));
        end
        if (ctx.cmd.checkpoint && ctx.close == Never) fail("checkpoint before the reset", "none");
        if (ctx.cmd.op == OPK_SEQ_ROLLBACK && ctx.discard == Never) begin
          fail("discard before the reset", "none");
        end
        if (ctx.cmd.drain_hold && !ctx.hold_ok) fail("store hold empty before the reset", "held");
        if (ctx.cmd.wait_set != '0 && ctx.capture == Never) fail("capture before the reset", "none");
        if (ctx.cmd.stop && !(drained_hist[t-1] || (ctx.cmd.drop_resp && !outstanding_hist[t-1]))) begin
          fail("drain before the reset", "transactions or responses outstanding");
        end
        if (ctx.cmd.stop && ctx.drain_cycle == Never) ctx.drain_cycle = t;
      end
      halt_open &= ~fall;
    end

    // Invalidate and state writes
    if (core_inv != '0) begin
      if (safe_by(t - 1)) fail("no invalidate in the safe state", "invalidate");
      if (!ctx_running(t) || ctx.inv != Never || ctx.reset == Never
          || core_inv != (ctx.cmd.restore_set & ~lost_at(t - 1))) begin
        fail($sformatf("one invalidate %b after the reset", ctx.cmd.restore_set & ~lost_at(t - 1)),
             $sformatf("%b", core_inv));
      end
      ctx.inv = t;
    end
    if (core_sw_valid != '0) begin
      // A core lost since the take gets no write from the cycle its loss is
      // reported
      if (!ctx_running(t) || core_sw_valid != (ctx.cmd.restore_set & ~lost_at(t))) begin
        fail($sformatf("writes to %b", ctx.cmd.restore_set & ~lost_at(t)), $sformatf(
             "%b", core_sw_valid));
      end
      if (ctx.writes != 0 && ctx.last_write != t - 1) begin
        fail("one state write per cycle", $sformatf("gap after cycle %0d", ctx.last_write));
      end
      if (safe_by(t - 1)) fail("no state write in the safe state", "write");
      ctx.writes++;
      ctx.last_write = t;
    end

    // Release
    if (rel) begin
      cores_t resumable;
      cores_t halted_now;
      resumable  = ctx.cmd.release_set & run & halt_open;
      halted_now = halted_at(t);
      if (!ctx_running(t) || ctx.rel != Never || ctx.cmd.release_set == '0) begin
        fail("one release per releasing command", "rel");
      end else begin
        ctx.rel = t;
        if (ctx.cmd.restore_set != '0) begin
          if (!ctx.read || ctx.writes != expect_items.size()) begin
            fail($sformatf("%0d state writes before the release", expect_items.size()), $sformatf(
                 "%0d", ctx.writes));
          end
          for (int c = 0; c < NumCores; c++) begin
            if (ctx.cmd.restore_set[c] && !lost_since_take[c] && !inv_complete[c]) begin
              fail("invalidate complete before the release", $sformatf("core %0d pending", c));
            end
          end
        end
        if (ctx.cmd.stop && outstanding_hist[t-1]) fail("drained before the release", "outstanding");
        for (int c = 0; c < NumCores; c++) begin
          if (resumable[c] && !halted_now[c]) begin
            fail("resumed core halted at the release", $sformatf("core %0d running", c));
          end
        end
        if (safe_by(t - 1)) fail("no release in the safe state", "rel");
        if (ctx.last_ack != Never && ctx.cmd.restore_set != '0) begin
          copy_phase.push_back(t - ctx.last_ack);
        end
      end
    end

    // Run and resume only in the cycle after rel
    resume_exp = '0;
    if (ctx.active && ctx.rel == t - 1) begin
      resume_exp = ctx.cmd.release_set & run_prev & halt_open & ~held_prev;
      if (run != ((run_prev | ctx.cmd.release_set) & ~held_prev)) begin
        fail($sformatf("run %b after rel", (run_prev | ctx.cmd.release_set) & ~held_prev),
             $sformatf("%b", run));
      end
    end else if ((run & ~run_prev) != '0) begin
      fail("run raised only after rel", $sformatf("%b", run));
    end
    if (resume != resume_exp) fail($sformatf("resume %b", resume_exp), $sformatf("%b", resume));
    halt_open &= ~resume;

    // Stops of the leading readies
    if (safe_by(t)) begin
      if (!stop_aw || !stop_ar) fail("AW and AR stopped in the safe state", "ready open");
    end else if (ctx.active && t > ctx.take) begin
      bit stop_exp;
      bit waiting;
      stop_exp = ctx.cmd.stop && (ctx.rel == Never || t <= ctx.rel);
      waiting  = ctx.halt != Never && t >= ctx.halt && ctx.capture == Never && ctx_running(t)
              && (t == ctx.halt || (halted_at(t - 1) & ctx.cmd.wait_set) != ctx.cmd.wait_set);
      if (stop_ar != stop_exp) fail($sformatf("stop_ar %0d", stop_exp), $sformatf("%0d", stop_ar));
      if (stop_aw != (stop_exp && !waiting)) begin
        fail($sformatf("stop_aw %0d, open only while an awaited acknowledge is missing",
                       stop_exp && !waiting), $sformatf("%0d", stop_aw));
      end
    end

    // Copying flag of a close or rejoin
    if (ctx_running(t) && ctx.cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) begin
      if (seq_copying != (ctx.capture != Never && t >= ctx.capture)) begin
        fail("copying from the passed boundary", $sformatf("%0d", seq_copying));
      end
    end
  endtask

  function automatic void check_result(input int t);
    int limit;
    limit = limit_of(ctx.cmd.op);
    case (ctx.result)
      OPK_SEQ_OK: begin
        if (ctx.cmd.release_set != '0 && ctx.rel == Never) fail("release before OK", "no rel");
      end
      OPK_SEQ_TIMEOUT: begin
        if (limit == Never || t != ctx.take + limit) begin
          fail($sformatf("TIMEOUT at cycle %0d", ctx.take + limit), $sformatf("%0d", t));
        end
      end
      OPK_SEQ_ABORTED: begin
        if (!safe_by(t - 1)) fail("ABORTED only in the safe state", "ABORTED");
      end
      default: begin
        bit differ;
        int first;
        differ = 1'b0;
        first  = Never;
        for (int c = NumCores - 1; c >= 0; c--) if (ctx.cmd.wait_set[c]) first = c;
        for (int c = 0; c < NumCores; c++) begin
          if (ctx.cmd.wait_set[c] && (rpc[c] != rpc[first] || rpriv[c] != rpriv[first])) begin
            differ = 1'b1;
          end
        end
        if (!differ) fail("PC_DIFF only with differing resume PCs", "PC_DIFF");
        if (ctx.capture != Never) fail("no capture before PC_DIFF", "capture");
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Core models
  // --------------------------------------------------------------------------

  task automatic observe_cores(input int t);
    for (int c = 0; c < NumCores; c++) begin
      int  offset;
      int  offset_prev;
      bit  rst_n;
      bit  halt_in;
      bit  resume_in;
      offset      = off_hist[c][t];
      offset_prev = (t > 0) ? off_hist[c][t-1] : 0;
      rst_n       = (t - 1 - offset_prev >= 0) ? run_hist[t-1-offset_prev][c] : 1'b0;
      halt_in     = rst_n && (t - offset >= 0) && halt_hist[t-offset][c];
      resume_in   = rst_n && (t - offset >= 0) && resume_hist[t-offset][c];
      rst_seen[c] = rst_n;

      // Reset and release
      if (!rst_n) begin
        if (cst[c] != CoreHeld) begin
          cst[c] = CoreHeld;
          wlog[c].delete();
          inv_complete[c] = 1'b0;
        end
      end else if (cst[c] == CoreHeld) begin
        release_check(c);
        cst[c]       = CoreRunning;
        run_start[c] = t;
      end

      // A core without power keeps no state and answers nothing
      if (powered_off[c]) begin
        wlog[c].delete();
        inv_pending[c]  = 1'b0;
        inv_complete[c] = 1'b0;
        inv_due[c]      = Never;
      end

      // State port
      if (core_sw_valid[c]) begin
        if (!(cst[c] inside {CoreHeld, CoreHalted})) begin
          fail($sformatf("state write to core %0d halted or held", c), cst[c].name());
        end
        // The writes of one command form one restore
        if (write_take[c] != ctx.take) wlog[c].delete();
        write_take[c] = ctx.take;
        if (!powered_off[c]) begin
          wlog[c].push_back('{int'(core_sw_target[c]), int'(core_sw_index[c]),
                              word_t'(core_sw_value[c]), core_sw_priv[c]});
        end
      end
      if (core_inv[c]) begin
        if (!(cst[c] inside {CoreHeld, CoreHalted})) begin
          fail($sformatf("invalidate of core %0d halted or held", c), cst[c].name());
        end
        if (inv_pending[c]) fail("one invalidate at a time", "second invalidate");
        if (!powered_off[c]) begin
          inv_pending[c]  = 1'b1;
          inv_complete[c] = 1'b0;
          if (inv_never[c]) inv_due[c] = Never;
          else if (inv_latency[c] != Never) inv_due[c] = t + inv_latency[c];
          else inv_due[c] = t + rand_range(1, inv_latency_max);
        end
      end
      if (inv_due[c] == t) begin
        inv_pending[c]  = 1'b0;
        inv_complete[c] = 1'b1;
      end

      // Halt and resume
      if (halt_in) begin
        if (cst[c] != CoreRunning) fail($sformatf("halt to running core %0d", c), cst[c].name());
        else begin
          cst[c]       = CoreHalting;
          halt_left[c] = halt_delay[c];
        end
      end
      if (resume_in) begin
        if (cst[c] != CoreHalted) fail($sformatf("resume to halted core %0d", c), cst[c].name());
        else begin
          cst[c]       = CoreRunning;
          run_start[c] = t + 1;
        end
      end

      // A halt takes effect at a retire boundary once the core's writes are
      // answered
      if (cst[c] == CoreHalting && !halt_in && halt_left[c] != Never) begin
        if (halt_left[c] > 0) halt_left[c]--;
        else if (wr_due.size() == 0 && !store_waiting) begin
          cst[c]       = CoreHalted;
          ack_cycle[c] = t + 1;
          if (ctx_running(t) && ctx.cmd.wait_set[c]) ctx.last_ack = t + 1;
        end
      end
    end
  endtask

  function automatic void release_check(input int c);
    if (fresh[c]) begin
      fresh[c] = 1'b0;
      if (wlog[c].size() != 0) fail("no state write before the first start", "writes");
      return;
    end
    if (wlog[c].size() == 0) begin
      fail($sformatf("core %0d released with state", c), "no state written");
      return;
    end
    if (!inv_complete[c]) fail($sformatf("core %0d invalidated before release", c), "pending");
    if (!expect_built) begin
      fail("restore read before the release", "no read");
      return;
    end
    if (wlog[c].size() != expect_items.size()) begin
      fail($sformatf("%0d writes to core %0d", expect_items.size(), c), $sformatf(
           "%0d", wlog[c].size()));
    end
    for (int i = 0; i < wlog[c].size() && i < expect_items.size(); i++) begin
      item_t seen;
      item_t want;
      seen = wlog[c][i];
      want = expect_items[i];
      if (seen.target != want.target || (want.target != 3 && seen.index != want.index)
          || seen.value != want.value || (want.target == 3 && seen.priv != want.priv)) begin
        fail($sformatf("write %0d to core %0d: target %0d index %h value %h priv %0d", i, c,
                       want.target, want.index, want.value, want.priv), $sformatf(
             "target %0d index %h value %h priv %0d", seen.target, seen.index, seen.value,
             seen.priv));
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Shadow restore port
  // --------------------------------------------------------------------------

  task automatic observe_shadow(input int t);
    if (rs_req) begin
      word_t value;
      bit    priv;
      if (!ctx_running(t) || ctx.reset == Never) fail("restore reads after the reset", "read");
      if (rs_copy != ctx.cmd.copy) fail($sformatf("copy %s", ctx.cmd.copy.name()), rs_copy.name());
      if (!ctx.read) build_expect(int'(ctx.cmd.copy));
      ctx.read = 1'b1;
      shadow_read(int'(rs_copy), rs_kind, int'(rs_index), value, priv);
      rs_due_valid[t+2] = 1'b1;
      rs_due_data[t+2]  = value;
      rs_due_priv[t+2]  = priv;
    end
    if (sh_capture) begin
      sh_pcv[0]   = word_t'(sh_pc);
      sh_privv[0] = sh_priv;
    end
    if (sh_close) shadow_copy(0, 1);
    if (sh_rollback) shadow_copy(1, 0);
  endtask

  // --------------------------------------------------------------------------
  // Voted bus, settle and store-hold stimulus
  // --------------------------------------------------------------------------

  function automatic bit voting_busy();
    for (int c = 0; c < NumCores; c++) begin
      if (mask_now[c] && !out_mask[c] && (cst[c] inside {CoreRunning, CoreHalting})) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit voting_running();
    for (int c = 0; c < NumCores; c++) begin
      if (mask_now[c] && !out_mask[c] && cst[c] == CoreRunning) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic observe_bus(input int t);
    bit busy;
    while (wr_due.size() != 0 && wr_due[0] <= t) begin
      void'(wr_due.pop_front());
      resp_busy_until = (t + rand_range(1, 8) > resp_busy_until) ? t + rand_range(1, 8)
                                                                 : resp_busy_until;
    end
    while (rd_due.size() != 0 && rd_due[0] <= t) begin
      void'(rd_due.pop_front());
      resp_busy_until = (t + rand_range(1, 8) > resp_busy_until) ? t + rand_range(1, 8)
                                                                 : resp_busy_until;
    end

    // Voted transactions appear while a voting core runs. Decisions of
    // lagging copies still appear up to bus_lag cycles after a stop. A store
    // that retired before the halt waits for the AW ready to open.
    busy = voting_busy();
    if (t - bus_lag >= 0) begin
      if (voting_running() && bus_rate > 0 && !stop_aw_hist[t-bus_lag] && chance(bus_rate)) begin
        wr_due.push_back(t + rand_range(3, 30));
        wr_due.sort();
      end
      if (store_waiting && !stop_aw_hist[t-bus_lag]) begin
        wr_due.push_back(t + rand_range(3, 30));
        wr_due.sort();
        store_waiting = 1'b0;
      end
      if (voting_running() && bus_rate > 0 && !stop_ar_hist[t-bus_lag] && chance(bus_rate)) begin
        rd_due.push_back(t + rand_range(3, 30));
        rd_due.sort();
        if (ctx_running(t) && ctx.cmd.stop && ctx.drain_cycle != Never && ctx.rel == Never) begin
          fail("no voted read after the drain", "read");
        end
      end
    end

    if (busy) settled_until = t + 1 + rand_range(0, settle_tail);
  endtask

  // --------------------------------------------------------------------------
  // Vote exclusion
  // --------------------------------------------------------------------------

  // Core of the release set with the smallest new offset, the lowest index
  // among equals
  function automatic int release_lead();
    int lead;
    lead = Never;
    for (int c = NumCores - 1; c >= 0; c--) begin
      if (ctx.cmd.release_set[c]
          && (lead == Never || int'(ctx.cmd.offset[c]) <= int'(ctx.cmd.offset[lead]))) begin
        lead = c;
      end
    end
    return lead;
  endfunction

  task automatic observe_vote(input int t);
    int  lead;
    bit  lead_running;
    bit  in_release;
    lead = release_lead();
    in_release = ctx.active && ctx.rel != Never && t >= ctx.rel && lead != Never
              && (ctx.done == Never || t <= ctx.done) && !safe_by(t);
    // A held leading core stays in reset, and the release still reaches its
    // timeline its offset plus two cycles after rel
    if (in_release && hold_at(ctx.rel)[lead]) begin
      lead_running = (t >= ctx.rel + 2 + int'(ctx.cmd.offset[lead]));
    end else begin
      lead_running = in_release && (run_start[lead] != Never) && (run_start[lead] > ctx.rel)
                  && (t >= run_start[lead]);
    end
    for (int c = 0; c < NumCores; c++) begin
      // A lagging core of a release votes from the leading core's start
      if (mask_now[c] && !out_mask[c] && !rst_seen[c] && !(lead_running && ctx.cmd.release_set[c]))
      begin
        fail($sformatf("core %0d out of the vote while in reset", c), "voting");
      end
      if (!run[c] && !out_mask[c]) fail($sformatf("core %0d out of the vote when reset", c), "in");
      if (in_release && ctx.cmd.release_set[c] && !hold_at(t - 1)[c]
          && (out_mask[c] == lead_running)) begin
        fail($sformatf("core %0d back in the vote exactly when core %0d of the release runs", c,
                       lead), $sformatf("out_mask %0d", out_mask[c]));
      end
    end
    if (run == '0 && t > 0 && run_hist[t-1] == '0 && count_cycle) begin
      fail("no cycle count while every core is held", "count");
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle count
  // --------------------------------------------------------------------------

  // Each core counts its cycles from its start to its halt acknowledge, the
  // acknowledge cycle included. At a capture the engine's count since the
  // release must equal that of the leading awaited core, whatever its offset.
  task automatic observe_count(input int t);
    int lead;
    if (rel) begin
      for (int c = 0; c < NumCores; c++) begin
        count_since[c] = ctx.cmd.release_set[c] ? count_total : Never;
        run_cycles[c]  = 0;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      if (cst[c] inside {CoreRunning, CoreHalting} && run_start[c] != Never && t >= run_start[c]) begin
        run_cycles[c]++;
      end else if (cst[c] == CoreHalted && ack_cycle[c] == t + 1) begin
        run_cycles[c]++;
      end
    end
    if (sh_capture && !safe_by(t) && ctx.halt != Never && ctx.cmd.op != OPK_SEQ_ROLLBACK) begin
      lead = Never;
      for (int c = NumCores - 1; c >= 0; c--) if (ctx.cmd.wait_set[c]) lead = c;
      if (lead != Never && count_since[lead] != Never && ctx.cmd.halt_set[lead]) begin
        if (count_total - count_since[lead] != run_cycles[lead]) begin
          fail($sformatf("cycle count %0d of core %0d from its release to its acknowledge",
                         run_cycles[lead], lead), $sformatf("%0d", count_total - count_since[lead]));
        end
      end
    end
    count_total += int'(count_cycle);
  endtask

  // ==========================================================================
  // Manager actions
  // ==========================================================================

  task automatic present(input opk_seq_cmd_t cmd);
    int start;
    mgr_cmd   = cmd;
    mgr_valid = 1'b1;
    start     = cycle;
    while (took_at < start + 1 && !case_failed && cycle < start + 5000) step();
    mgr_valid = 1'b0;
    if (took_at < start + 1) fail($sformatf("%s taken", cmd.op.name()), "not taken");
  endtask

  task automatic await_done(input int limit);
    int start;
    start = cycle;
    while (ctx.done == Never && !case_failed && cycle < start + limit) step();
    if (ctx.done == Never) fail($sformatf("%s finished", ctx.cmd.op.name()), "still running");
  endtask

  task automatic run_cmd(input opk_seq_cmd_t cmd, input opk_seq_result_e expected);
    present(cmd);
    await_done(5000);
    if (!case_failed && ctx.result != expected) begin
      fail($sformatf("%s ends %s", cmd.op.name(), expected.name()), ctx.result.name());
    end
    cycles(rand_range(2, 12));
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================

  function automatic offsets_t rank_offsets(input cores_t mask, input int stagger);
    offsets_t offsets;
    int rank;
    rank = 0;
    for (int c = 0; c < NumCores; c++) begin
      offsets[c] = OffsetW'(offset_now[c]);
      if (mask[c]) begin
        offsets[c] = OffsetW'(rank * stagger);
        rank++;
      end
    end
    return offsets;
  endfunction

  function automatic opk_seq_cmd_t base_cmd(input opk_seq_op_e op);
    opk_seq_cmd_t cmd;
    cmd    = '0;
    cmd.op = op;
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_start();
    opk_seq_cmd_t cmd;
    cmd             = base_cmd(OPK_SEQ_START);
    cmd.release_set = 3'b111;
    cmd.mask        = 3'b111;
    cmd.offset      = rank_offsets(3'b111, rand_range(0, MaxStagger));
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_resync(input int m);
    opk_seq_cmd_t cmd;
    cmd             = base_cmd(OPK_SEQ_RESYNC);
    cmd.stop        = 1'b1;
    cmd.halt_set    = 3'b111;
    cmd.wait_set    = 3'b111 & ~(3'b001 << m);
    cmd.restore_set = 3'b111;
    cmd.copy        = OPK_COPY_LIVE;
    cmd.release_set = 3'b111;
    cmd.mask        = 3'b111;
    cmd.offset      = rank_offsets(3'b111, rand_range(0, MaxStagger));
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_entry(input int dropped, input cores_t voting);
    opk_seq_cmd_t cmd;
    cores_t pair;
    pair            = 3'b111 & ~(3'b001 << dropped);
    cmd             = base_cmd(OPK_SEQ_ENTRY);
    cmd.stop        = chance(50);
    cmd.halt_set    = 3'b111;
    cmd.wait_set    = voting;
    cmd.checkpoint  = 1'b1;
    cmd.reset_set   = 3'b001 << dropped;
    cmd.release_set = pair;
    cmd.mask        = pair;
    cmd.offset      = rank_offsets(pair, rand_range(0, MaxStagger));
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_close(input cores_t pair);
    opk_seq_cmd_t cmd;
    cmd             = base_cmd(OPK_SEQ_CLOSE);
    cmd.stop        = chance(25);
    cmd.halt_set    = pair;
    cmd.wait_set    = pair;
    cmd.checkpoint  = 1'b1;
    cmd.release_set = pair;
    cmd.mask        = pair;
    cmd.offset      = rank_offsets(pair, stagger_of(pair));
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_rollback(input cores_t pair);
    opk_seq_cmd_t cmd;
    cmd             = base_cmd(OPK_SEQ_ROLLBACK);
    cmd.stop        = 1'b1;
    cmd.drop_resp   = 1'b1;
    cmd.restore_set = pair;
    cmd.copy        = OPK_COPY_VERIFIED;
    cmd.release_set = pair;
    cmd.mask        = pair;
    cmd.offset      = rank_offsets(pair, rand_range(0, MaxStagger));
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_rejoin(input cores_t pair);
    opk_seq_cmd_t cmd;
    cmd             = base_cmd(OPK_SEQ_REJOIN);
    cmd.stop        = chance(50);
    cmd.halt_set    = pair;
    cmd.wait_set    = pair;
    cmd.checkpoint  = 1'b1;
    cmd.drain_hold  = 1'b1;
    cmd.restore_set = 3'b111;
    cmd.copy        = OPK_COPY_LIVE;
    cmd.release_set = 3'b111;
    cmd.mask        = 3'b111;
    cmd.offset      = rank_offsets(3'b111, rand_range(0, MaxStagger));
    return cmd;
  endfunction

  // A close keeps the stagger of the running pair
  function automatic int stagger_of(input cores_t pair);
    int first;
    first = Never;
    for (int c = 0; c < NumCores; c++) begin
      if (pair[c]) begin
        if (first == Never) first = c;
        else return offset_now[c] - offset_now[first];
      end
    end
    return 0;
  endfunction

  // Per-command behaviour of the cores
  function automatic void cores_setup(input bit differ);
    word_t pc;
    bit    priv;
    pc   = random_word();
    priv = chance(50);
    for (int c = 0; c < NumCores; c++) begin
      rpc[c]        = pc;
      rpriv[c]      = priv;
      halt_delay[c] = rand_range(0, 24);
      inv_never[c]  = 1'b0;
    end
    bus_lag = rand_range(0, BusLagMax);
    if (differ) rpc[rand_range(0, NumCores - 1)] ^= word_t'(1) << rand_range(0, Xlen - 1);
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic begin_case(input string name);
    bench_on    = 1'b0;
    case_name   = name;
    case_failed = 1'b0;
    rst_ni      = 1'b0;
    clear_models();
    cycle = 0;
    drive();
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    cycle  = -1;
    @(negedge clk_i);
    #1;
    bench_on = 1'b1;
  endtask

  task automatic end_case();
    cycles(20);
    for (int c = 0; c < NumCores; c++) begin
      if (!case_failed && cst[c] == CoreHalting && halt_left[c] != Never && ctx.result == OPK_SEQ_OK
          && !safe_by(cycle)) begin
        fail("no core left halting", $sformatf("core %0d", c));
      end
    end
    if (!case_failed) $display("RESULT %s_%s PASS", case_name, BuildName);
    else failures++;
  endtask

  task automatic start_all();
    cores_setup(1'b0);
    run_cmd(cmd_start(), OPK_SEQ_OK);
    cycles(rand_range(20, 60));
  endtask

  // Dual mode after an entry that drops core d, with every core voting
  task automatic enter_dual(input int d);
    cores_setup(1'b0);
    shadow_retire(1'b0);
    run_cmd(cmd_entry(d, 3'b111), OPK_SEQ_OK);
    cycles(rand_range(10, 40));
  endtask

  task automatic case_start();
    begin_case("start");
    start_all();
    end_case();
  endtask

  task automatic case_resync(input int index);
    int m;
    begin_case($sformatf("resync_%0d", index));
    start_all();
    for (int k = 0; k < 3 && !case_failed; k++) begin
      m = rand_range(0, NumCores - 1);
      cores_setup(1'b0);
      bus_rate = rand_range(5, 40);
      if (index % 2 == 1) halt_delay[m] = Never;
      rpc[m] = random_word();
      shadow_retire(1'b0);
      run_cmd(cmd_resync(m), OPK_SEQ_OK);
      cycles(rand_range(5, 50));
    end
    end_case();
  endtask

  task automatic case_entry();
    begin_case("entry");
    start_all();
    cores_setup(1'b0);
    halt_delay[2] = Never;
    shadow_retire(1'b0);
    run_cmd(cmd_entry(2, 3'b011), OPK_SEQ_OK);
    cycles(30);
    end_case();
  endtask

  task automatic case_dual_ops(input string name, input int closes, input bit with_rollback,
                               input bit with_rejoin);
    int d;
    cores_t pair;
    begin_case(name);
    start_all();
    d    = rand_range(0, NumCores - 1);
    pair = 3'b111 & ~(3'b001 << d);
    enter_dual(d);
    for (int k = 0; k < closes && !case_failed; k++) begin
      cores_setup(1'b0);
      shadow_retire(1'b1);
      run_cmd(cmd_close(pair), OPK_SEQ_OK);
    end
    if (with_rollback) begin
      cores_setup(1'b0);
      shadow_retire(1'b1);
      run_cmd(cmd_rollback(pair), OPK_SEQ_OK);
    end
    if (with_rejoin) begin
      cores_setup(1'b0);
      shadow_retire(1'b1);
      run_cmd(cmd_rejoin(pair), OPK_SEQ_OK);
      cores_setup(1'b0);
      shadow_retire(1'b0);
      run_cmd(cmd_resync(rand_range(0, NumCores - 1)), OPK_SEQ_OK);
    end
    end_case();
  endtask

  // Rollback taken while a close or rejoin waits for a slow acknowledge
  task automatic case_preempt(input opk_seq_op_e op, input bit ack_late);
    int d;
    int slow;
    cores_t pair;
    opk_seq_cmd_t first;
    string which;
    string ack;
    which = (op == OPK_SEQ_CLOSE) ? "close" : "rejoin";
    ack   = ack_late ? "late_ack" : "no_ack";
    begin_case({"preempt_", which, "_", ack});
    start_all();
    d    = rand_range(0, NumCores - 1);
    pair = 3'b111 & ~(3'b001 << d);
    enter_dual(d);
    cores_setup(1'b0);
    shadow_retire(1'b1);
    slow = (d == 0) ? 1 : 0;
    halt_delay[slow] = ack_late ? 45 : Never;
    first = (op == OPK_SEQ_CLOSE) ? cmd_close(pair) : cmd_rejoin(pair);
    present(first);
    while (ctx.halt == Never && !case_failed) step();
    cycles(rand_range(2, 10));
    if (ctx.capture != Never) fail("boundary still open before the rollback", "captured");
    begin
      int presented;
      presented = cycle;
      present(cmd_rollback(pair));
      if (took_at != presented + 1) fail("rollback taken at once", "delayed");
    end
    await_done(2000);
    if (pre_done != took_at + 1) fail("preempted command ended after the take", "no result");
    if (ctx.result != OPK_SEQ_OK) fail("rollback OK", ctx.result.name());
    if (ack_late && ack_cycle[slow] == Never) fail("late acknowledge of the preempted halt", "none");
    cycles(20);
    cores_setup(1'b0);
    shadow_retire(1'b1);
    run_cmd((op == OPK_SEQ_CLOSE) ? cmd_close(pair) : cmd_rejoin(pair), OPK_SEQ_OK);
    end_case();
  endtask

  // A rollback presented after the boundary of a close has passed waits
  task automatic case_no_preempt();
    int d;
    cores_t pair;
    begin_case("no_preempt_after_boundary");
    start_all();
    d    = rand_range(0, NumCores - 1);
    pair = 3'b111 & ~(3'b001 << d);
    enter_dual(d);
    cores_setup(1'b0);
    shadow_retire(1'b1);
    present(cmd_rejoin(pair));
    while (ctx.close == Never && ctx.done == Never && !case_failed) step();
    mgr_cmd   = cmd_rollback(pair);
    mgr_valid = 1'b1;
    while (ctx.cmd.op == OPK_SEQ_REJOIN && !case_failed && cycle < ctx.take + 4000) begin
      if (ctx.done != Never && ctx.result != OPK_SEQ_OK) fail("rejoin OK", ctx.result.name());
      step();
    end
    mgr_valid = 1'b0;
    if (pre_done != Never) fail("rejoin not preempted", "preempted");
    if (took_at < 0 || ctx.cmd.op != OPK_SEQ_ROLLBACK) fail("rollback taken after the rejoin", "none");
    await_done(2000);
    if (ctx.result != OPK_SEQ_OK) fail("rollback OK", ctx.result.name());
    end_case();
  endtask

  task automatic case_pc_diff(input bit priv_only);
    int d;
    cores_t pair;
    begin_case(priv_only ? "priv_diff_resync" : "pc_diff_close");
    start_all();
    if (priv_only) begin
      cores_setup(1'b0);
      rpriv[1] = !rpriv[0];
      shadow_retire(1'b0);
      run_cmd(cmd_resync(2), OPK_SEQ_PC_DIFF);
    end else begin
      d    = rand_range(0, NumCores - 1);
      pair = 3'b111 & ~(3'b001 << d);
      enter_dual(d);
      cores_setup(1'b0);
      for (int c = 0; c < NumCores; c++) if (pair[c]) rpc[c] = random_word();
      shadow_retire(1'b1);
      run_cmd(cmd_close(pair), OPK_SEQ_PC_DIFF);
      cores_setup(1'b0);
      run_cmd(cmd_rollback(pair), OPK_SEQ_OK);
      cores_setup(1'b0);
      shadow_retire(1'b1);
      run_cmd(cmd_close(pair), OPK_SEQ_OK);
    end
    end_case();
  endtask

  task automatic case_watchdog(input string name);
    int d;
    cores_t pair;
    begin_case($sformatf("watchdog_%s", name));
    start_all();
    cores_setup(1'b0);
    case (name)
      "resync_ack": begin
        halt_delay[1] = Never;
        run_cmd(cmd_resync(0), OPK_SEQ_TIMEOUT);
      end
      "resync_inv": begin
        inv_never[2] = 1'b1;
        run_cmd(cmd_resync(0), OPK_SEQ_TIMEOUT);
      end
      "entry_ack": begin
        halt_delay[0] = Never;
        run_cmd(cmd_entry(2, 3'b111), OPK_SEQ_TIMEOUT);
      end
      default: begin
        d    = 2;
        pair = 3'b011;
        enter_dual(d);
        cores_setup(1'b0);
        if (name == "rejoin_inv") begin
          inv_never[d] = 1'b1;
          run_cmd(cmd_rejoin(pair), OPK_SEQ_TIMEOUT);
        end else begin
          inv_never[0] = 1'b1;
          run_cmd(cmd_rollback(pair), OPK_SEQ_TIMEOUT);
        end
      end
    endcase
    cycles(200);
    end_case();
  endtask

  // The safe state in the middle of a sequence
  task automatic case_safe(input string name);
    int d;
    cores_t pair;
    begin_case($sformatf("safe_%s", name));
    start_all();
    cores_setup(1'b0);
    case (name)
      "copy": begin
        inv_latency_max = 8;
        present(cmd_resync(1));
        while (ctx.writes < 20 && !case_failed && ctx.done == Never) step();
        safe_at = cycle + 1;
      end
      "stop": begin
        bus_rate = 60;
        present(cmd_resync(2));
        cycles(3);
        safe_at = cycle + 1;
      end
      "halt": begin
        d    = 0;
        pair = 3'b110;
        enter_dual(d);
        cores_setup(1'b0);
        halt_delay[1] = Never;
        present(cmd_close(pair));
        while (ctx.halt == Never && !case_failed) step();
        cycles(5);
        safe_at = cycle + 1;
      end
      default: begin
        cycles(10);
        safe_at = cycle + 1;
      end
    endcase
    await_done(100);
    if (name != "idle" && ctx.result != OPK_SEQ_ABORTED) fail("ABORTED", ctx.result.name());
    if (name != "idle" && ctx.done != safe_at + 1) fail("result in the cycle after safe", "later");
    cycles(50);
    run_cmd(cmd_resync(0), OPK_SEQ_ABORTED);
    if (ctx.done != ctx.take + 1) fail("command in the safe state ends at once", "later");
    cycles(50);
    end_case();
  endtask

  // Run-state loss of the core that the command restores but does not
  // await, core m of a resynchronization or the dropped core of a rejoin.
  // The command completes with that core held, and a resynchronization
  // taken after the loss releases it.
  task automatic case_loss(input string op, input string step_name);
    int d;
    int m;
    cores_t pair;
    bit keep_power;
    begin_case($sformatf("loss_%s_%s", op, step_name));
    start_all();
    cores_setup(1'b0);
    keep_power = (step_name inside {"answer", "stale"});
    if (op == "rejoin") begin
      d    = rand_range(0, NumCores - 1);
      pair = 3'b111 & ~(3'b001 << d);
      enter_dual(d);
      cores_setup(1'b0);
      shadow_retire(1'b1);
      m = d;
      present(cmd_rejoin(pair));
    end else begin
      m = rand_range(0, NumCores - 1);
      shadow_retire(1'b0);
      present(cmd_resync(m));
    end
    loss_off[m] = !keep_power;
    if (step_name == "stale") begin
      bus_rate        = 0;
      settle_tail     = 0;
      hold_chance     = 0;
      inv_latency[m]  = InvLatencyMax;
      for (int c = 0; c < NumCores; c++) halt_delay[c] = 0;
    end
    case (step_name)
      "stop": loss_at[m] = cycle + 1;
      "halt": begin
        while (ctx.halt == Never && ctx.done == Never && !case_failed) step();
        loss_at[m] = cycle + rand_range(1, 4);
      end
      "send": begin
        while (ctx.reset == Never && ctx.done == Never && !case_failed) step();
        loss_at[m] = ctx.reset + ResetHold - 1;
      end
      "answer": begin
        inv_latency[m] = rand_range(2, 40);
        while (ctx.inv == Never && ctx.done == Never && !case_failed) step();
        loss_at[m] = ctx.inv + inv_latency[m];
      end
      "release": begin
        while (ctx.writes == 0 && ctx.done == Never && !case_failed) step();
        while (ctx.last_write == cycle && !case_failed) step();
        loss_at[m] = cycle + rand_range(1, LineDepth + 2);
      end
      default: begin
        if (step_name != "stale") inv_latency[m] = rand_range(20, InvLatencyMax);
        while (ctx.inv == Never && ctx.done == Never && !case_failed) step();
        loss_at[m] = cycle + rand_range(1, 8);
        if (step_name == "return") begin
          while (cycle < loss_at[m] + 3 && ctx.done == Never && !case_failed) step();
          powered_off[m] = 1'b0;
        end
      end
    endcase
    await_done(5000);
    if (!case_failed && ctx.result != OPK_SEQ_OK) begin
      fail($sformatf("%s ends OK", ctx.cmd.op.name()), ctx.result.name());
    end
    if (!case_failed && loss_at[m] > ctx.done) fail("loss inside the command", "after the result");
    if (!case_failed && step_name == "send" && ctx.inv != loss_at[m] + 1) begin
      fail("invalidate in the cycle after the loss", $sformatf("%0d cycles after",
                                                               ctx.inv - loss_at[m]));
    end
    if (!case_failed && step_name == "answer" && inv_due[m] != loss_at[m]) begin
      fail("answer in the cycle of the loss", "moved");
    end
    cycles(rand_range(2, 12));
    if (!case_failed && (!lost[m] || run[m] || !out_mask[m])) begin
      fail($sformatf("core %0d held and out of the vote after the release", m), $sformatf(
           "run %b out_mask %b", run, out_mask));
    end

    // The domain runs again and the core is resynchronized at once
    powered_off[m] = 1'b0;
    if (step_name != "stale") cores_setup(1'b0);
    shadow_retire(1'b0);
    run_cmd(cmd_resync(m), OPK_SEQ_OK);
    if (!case_failed && (lost[m] || !run[m])) begin
      fail($sformatf("core %0d released by its own resynchronization", m), $sformatf(
           "run %b", run));
    end
    cycles(rand_range(20, 60));
    end_case();
  endtask

  // Copy phase with fast invalidate and settle, measured per sequence
  task automatic case_measure();
    int d;
    cores_t pair;
    int phase_resync;
    int phase_rejoin;
    begin_case("measure_copy_phase");
    start_all();
    cores_setup(1'b0);
    inv_latency_max = 1;
    settle_tail     = 0;
    bus_rate        = 0;
    hold_chance     = 0;
    copy_phase.delete();
    run_cmd(cmd_resync(1), OPK_SEQ_OK);
    phase_resync = (copy_phase.size() != 0) ? copy_phase[0] : Never;
    d    = 2;
    pair = 3'b011;
    enter_dual(d);
    cores_setup(1'b0);
    inv_latency_max = 1;
    shadow_retire(1'b1);
    run_cmd(cmd_rejoin(pair), OPK_SEQ_OK);
    phase_rejoin = (copy_phase.size() > 1) ? copy_phase[1] : Never;
    $display("MEASURE copy_phase_resync_%s cycles %0d items %0d", BuildName, phase_resync,
             expect_items.size());
    $display("MEASURE copy_phase_rejoin_%s cycles %0d items %0d", BuildName, phase_rejoin,
             expect_items.size());
    if (phase_resync == Never || phase_rejoin == Never) fail("copy phase measured", "none");
    end_case();
  endtask

  // A start taken on a quiet delay line has no step before its release.
  // The bound allows the take, the release pulse and two cycles of margin,
  // which is less than the reset hold that an empty reset step would add.
  task automatic case_start_quiet();
    begin_case("start_quiet");
    cycles(LineDepth + 40);
    cores_setup(1'b0);
    run_cmd(cmd_start(), OPK_SEQ_OK);
    if (!case_failed && ctx.rel > ctx.take + StartRelease) begin
      fail($sformatf("start released within %0d cycles of the take", StartRelease), $sformatf(
           "%0d cycles", ctx.rel - ctx.take));
    end
    end_case();
  endtask

  // A close that awaits core 2 alone captures the resume PC of core 2
  task automatic case_close_single();
    begin_case("close_single");
    start_all();
    cores_setup(1'b0);
    for (int c = 0; c < NumCores; c++) rpc[c] = random_word();
    shadow_retire(1'b1);
    run_cmd(cmd_close(3'b100), OPK_SEQ_OK);
    end_case();
  endtask

  // Random walk over the legal sequences of both modes
  task automatic case_random(input int index, input int ops);
    bit dual;
    int d;
    cores_t pair;
    begin_case($sformatf("random_%0d", index));
    inv_latency_max = InvLatencyMax;
    start_all();
    dual = 1'b0;
    d    = 2;
    pair = 3'b011;
    for (int k = 0; k < ops && !case_failed; k++) begin
      cores_setup(1'b0);
      bus_rate    = rand_range(0, 40);
      settle_tail = rand_range(0, 16);
      inv_latency_max = chance(50) ? InvLatencyMax : 16;
      shadow_retire(dual);
      if (!dual) begin
        if (chance(60)) begin
          int m;
          m = rand_range(0, NumCores - 1);
          if (chance(30)) halt_delay[m] = Never;
          run_cmd(cmd_resync(m), OPK_SEQ_OK);
        end else begin
          cores_t voting;
          d      = rand_range(0, NumCores - 1);
          pair   = 3'b111 & ~(3'b001 << d);
          voting = chance(50) ? 3'b111 : pair;
          if (voting == pair && chance(50)) halt_delay[d] = Never;
          run_cmd(cmd_entry(d, voting), OPK_SEQ_OK);
          dual = 1'b1;
        end
      end else begin
        int pick;
        pick = rand_range(0, 99);
        if (pick < 40) begin
          run_cmd(cmd_close(pair), OPK_SEQ_OK);
        end else if (pick < 60) begin
          run_cmd(cmd_rollback(pair), OPK_SEQ_OK);
        end else if (pick < 80) begin
          opk_seq_cmd_t first;
          int slow;
          first = chance(50) ? cmd_close(pair) : cmd_rejoin(pair);
          slow  = (d == 0) ? rand_range(1, 2) : 0;
          halt_delay[slow] = chance(50) ? rand_range(30, 60) : Never;
          present(first);
          while (ctx.halt == Never && !case_failed) step();
          cycles(rand_range(1, 12));
          cores_setup(1'b0);
          present(cmd_rollback(pair));
          await_done(2000);
          if (ctx.result != OPK_SEQ_OK) fail("rollback OK", ctx.result.name());
          if (pre_done != took_at + 1) fail("preempted command ended at the take", "no result");
          cycles(rand_range(5, 20));
        end else begin
          run_cmd(cmd_rejoin(pair), OPK_SEQ_OK);
          dual = 1'b0;
        end
      end
    end
    end_case();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  localparam string LossSteps[8] = '{
      "stop", "halt", "send", "copy", "answer", "return", "release", "stale"
  };

  initial begin
    int min_phase;
    int max_phase;
    int sum_phase;
    failures = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    seq_valid = 1'b0;
    seq_cmd   = '0;

    case_start();
    for (int i = 0; i < 4; i++) case_resync(i);
    case_entry();
    case_dual_ops("close", 3, 1'b0, 1'b0);
    case_dual_ops("rollback", 1, 1'b1, 1'b0);
    case_dual_ops("rejoin", 1, 1'b0, 1'b1);
    case_preempt(OPK_SEQ_CLOSE, 1'b1);
    case_preempt(OPK_SEQ_CLOSE, 1'b0);
    case_preempt(OPK_SEQ_REJOIN, 1'b1);
    case_preempt(OPK_SEQ_REJOIN, 1'b0);
    case_no_preempt();
    case_pc_diff(1'b0);
    case_pc_diff(1'b1);
    case_watchdog("resync_ack");
    case_watchdog("resync_inv");
    case_watchdog("entry_ack");
    case_watchdog("rejoin_inv");
    case_watchdog("rollback_inv");
    case_safe("copy");
    case_safe("stop");
    case_safe("halt");
    case_safe("idle");
    case_measure();
    copy_phase.delete();
    for (int i = 0; i < 4; i++) case_random(i, 40);

    if (copy_phase.size() != 0) begin
      min_phase = copy_phase[0];
      max_phase = copy_phase[0];
      sum_phase = 0;
      foreach (copy_phase[i]) begin
        if (copy_phase[i] < min_phase) min_phase = copy_phase[i];
        if (copy_phase[i] > max_phase) max_phase = copy_phase[i];
        sum_phase += copy_phase[i];
      end
      $display("MEASURE copy_phase_random_%s count %0d min %0d max %0d mean %0d", BuildName,
               copy_phase.size(), min_phase, max_phase, sum_phase / copy_phase.size());
    end
    case_start_quiet();
    case_close_single();
    foreach (LossSteps[i]) case_loss("resync", LossSteps[i]);
    foreach (LossSteps[i]) case_loss("rejoin", LossSteps[i]);

    $display("SUMMARY %s failures %0d", BuildName, failures);
    if (failures != 0) $fatal(1, "sequence engine unit test failed");
    $finish;
  end

endmodule
