// ============================================================================
// tb_mode_pwr.sv  Unit testbench of the mode and power manager
// ============================================================================

module tb_mode_pwr
  import opk_pkg::*;
#(
    parameter bit Small = 1'b0
);

  localparam string BuildName = Small ? "small" : "large";

  // Stimulus and engine events are spaced by this many cycles, so the
  // manager has settled on one event before the next arrives
  localparam int Gap = 5;
  localparam int SettleCycles = 2 * MaxStagger + 2;
  localparam int CodeWindow = 12;
  localparam int DrainCycles = 4000;

  typedef logic [NumCores-1:0] mask_t;
  typedef logic [NumCores-1:0][OffsetW-1:0] offsets_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  opk_mode_e                      mode_req;
  logic                           mode_wr;
  logic            [StaggerW-1:0] stagger;
  logic                           rejoin_on_qactive;
  logic            [NumCores-1:0] qacceptn;
  logic            [NumCores-1:0] qdeny;
  logic            [NumCores-1:0] qactive;
  logic            [NumCores-1:0] qreqn;
  logic            [NumCores-1:0] clk_en;
  logic                           resync_req;
  logic            [CoreIdxW-1:0] resync_core;
  logic                           perm_req;
  logic            [CoreIdxW-1:0] perm_core;
  logic                           rollback_req;
  logic                           mismatch_at_done;
  logic                           rollback_in;
  logic            [NumCores-1:0] excluded;
  logic            [NumCores-1:0] permanent;
  logic                           close_req;
  logic                           safe;
  logic                           seq_valid;
  opk_seq_cmd_t                   seq_cmd;
  logic                           seq_ready;
  logic                           seq_done;
  opk_seq_result_e                seq_result;
  logic                           seq_busy;
  logic                           seq_copying;
  logic                           seq_rel;
  logic            [NumCores-1:0] seq_out_mask;
  logic            [NumCores-1:0] seq_hold;
  opk_mode_e                      mode;
  logic                           dual_mode;
  logic            [NumCores-1:0] vote_mask;
  logic            [NumCores-1:0] run_mask;
  offsets_t                       offset;
  logic            [NumCores-1:0] readmit;
  logic                           pc_mismatch;
  logic            [NumCores-1:0] deny;
  logic                           resync_active;
  logic                           rollback_active;
  logic                           rejoin_active;
  logic                           seq_safe;
  logic                           seq_fault_valid;
  opk_fault_code_t                seq_fault_code;

  opk_mode_pwr u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .mode_req_i         (mode_req),
      .mode_wr_i          (mode_wr),
      .stagger_i          (stagger),
      .rejoin_on_qactive_i(rejoin_on_qactive),
      .qacceptn_i         (qacceptn),
      .qdeny_i            (qdeny),
      .qactive_i          (qactive),
      .core_qreqn_o       (qreqn),
      .core_clk_en_o      (clk_en),
      .resync_req_i       (resync_req),
      .resync_core_i      (resync_core),
      .perm_req_i         (perm_req),
      .perm_core_i        (perm_core),
      .rollback_req_i     (rollback_in),
      .excluded_i         (excluded),
      .permanent_i        (permanent),
      .close_req_i        (close_req),
      .safe_i             (safe),
      .safe_vote_i        (safe),
      .seq_valid_o        (seq_valid),
      .seq_cmd_o          (seq_cmd),
      .seq_ready_i        (seq_ready),
      .seq_done_i         (seq_done),
      .seq_result_i       (seq_result),
      .seq_busy_i         (seq_busy),
      .seq_copying_i      (seq_copying),
      .seq_rel_i          (seq_rel),
      .seq_out_mask_i     (seq_out_mask),
      .seq_hold_o         (seq_hold),
      .seq_lost_o         (),
      .mode_o             (mode),
      .dual_mode_o        (dual_mode),
      .vote_mask_o        (vote_mask),
      .run_mask_o         (run_mask),
      .offset_o           (offset),
      .readmit_o          (readmit),
      .pc_mismatch_o      (pc_mismatch),
      .deny_o             (deny),
      .resync_active_o    (resync_active),
      .rollback_active_o  (rollback_active),
      .rejoin_active_o    (rejoin_active),
      .seq_safe_o         (seq_safe),
      .seq_fault_valid_o  (seq_fault_valid),
      .seq_fault_code_o   (seq_fault_code)
  );

  always #1 clk = ~clk;

  // ==========================================================================
  // Run bookkeeping
  // ==========================================================================

  int          cycle;
  int          last_event;
  int          failures;
  int          case_errors;
  string       case_name;
  int unsigned seed;
  int          hits        [string];
  bit          trace;
  string       only;

  always @(posedge clk) cycle <= cycle + 1;

  // One stimulus or engine event per Gap cycles. Processes that fire at one
  // edge run one after the other, so the check and claim is atomic.
  function automatic bit claim();
    if (cycle - last_event < Gap) return 0;
    last_event = cycle;
    return 1;
  endfunction

  function automatic void fail(string what, string expected, string seen);
    case_errors++;
    if (case_errors <= 5)
      $display(
          "RESULT %s_%s FAIL %0d %0d %s expected %s seen %s",
          case_name,
          BuildName,
          seed,
          cycle,
          what,
          expected,
          seen
      );
  endfunction

  function automatic string policy_name(bit deny);
    string name;
    name = deny ? "deny" : "accept";
    return name;
  endfunction

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic string cmd_text(opk_seq_cmd_t cmd);
    return $sformatf(
        "%s halt %b wait %b restore %b copy %0d stop %b drop %b ckpt %b drain %b reset %b rel %b mask %b off %0d/%0d/%0d",
        cmd.op.name(),
        cmd.halt_set,
        cmd.wait_set,
        cmd.restore_set,
        cmd.copy,
        cmd.stop,
        cmd.drop_resp,
        cmd.checkpoint,
        cmd.drain_hold,
        cmd.reset_set,
        cmd.release_set,
        cmd.mask,
        cmd.offset[0],
        cmd.offset[1],
        cmd.offset[2]
    );
  endfunction

  // ==========================================================================
  // Power controller models (Q-Channel devices)
  // ==========================================================================

  typedef enum int {
    PC_ACCEPT,
    PC_DENY,
    PC_EITHER
  } pc_policy_e;

  pc_policy_e pc_policy   [NumCores];
  int         pc_delay_min[NumCores];
  int         pc_delay_max[NumCores];
  int         pc_wait     [NumCores];
  int         pc_boot     [NumCores];
  bit         pc_hold     [NumCores];
  int         pc_force    [NumCores];

  localparam int ForceRestore = 4;

  function automatic int pc_pick_delay(int c);
    return pc_delay_min[c] + int'($urandom_range(pc_delay_max[c] - pc_delay_min[c]));
  endfunction

  // Q-Channel state by its definition, used by the model. With QREQn high,
  // QACCEPTn low is an exit whatever QDENY is. With QREQn low, the first
  // answer to the request stands until QREQn rises.
  typedef enum int {
    ANSWER_NONE,
    ANSWER_ACCEPT,
    ANSWER_DENY
  } answer_e;

  answer_e answer[NumCores];

  function automatic opk_qch_state_e input_state(int c);
    case ({
      qreqn[c], qacceptn[c], qdeny[c]
    })
      3'b110:  return OPK_Q_RUN;
      3'b010:  return OPK_Q_REQUEST;
      3'b000:  return OPK_Q_STOPPED;
      3'b001:  return OPK_Q_STOPPED;
      3'b100:  return OPK_Q_EXIT;
      3'b101:  return OPK_Q_EXIT;
      3'b011:  return OPK_Q_DENIED;
      default: return OPK_Q_CONTINUE;
    endcase
  endfunction

  function automatic opk_qch_state_e qstate(int c);
    if (!qreqn[c] && answer[c] == ANSWER_ACCEPT) return OPK_Q_STOPPED;
    if (!qreqn[c] && answer[c] == ANSWER_DENY) return OPK_Q_DENIED;
    return input_state(c);
  endfunction

  // Nonblocking, so every process of one edge sees the answers of its cycle
  always @(posedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      if (!rst_n || qreqn[c]) answer[c] <= ANSWER_NONE;
      else if (answer[c] == ANSWER_NONE && input_state(c) == OPK_Q_STOPPED)
        answer[c] <= ANSWER_ACCEPT;
      else if (answer[c] == ANSWER_NONE && input_state(c) == OPK_Q_DENIED)
        answer[c] <= ANSWER_DENY;
    end
  end

  function automatic mask_t run_now();
    mask_t run;
    for (int c = 0; c < NumCores; c++) run[c] = (qstate(c) == OPK_Q_RUN);
    return run;
  endfunction

  // Each answer waits its own delay from the request, then an event slot
  for (genvar c = 0; c < NumCores; c++) begin : g_pc
    opk_qch_state_e pc_state_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        qacceptn[c] <= (pc_boot[c] == 0);
        qdeny[c]    <= 1'b0;
        pc_wait[c]  = pc_boot[c];
        pc_state_q  = OPK_Q_EXIT;
        pc_hold[c]  = 0;
        pc_force[c] = -1;
      end else if (pc_force[c] >= 0) begin
        if (claim()) begin
          case (pc_force[c])
            0: qacceptn[c] <= 1'b0;
            1: qdeny[c] <= 1'b1;
            2: qdeny[c] <= 1'b0;
            3: begin
              qacceptn[c] <= 1'b0;
              qdeny[c]    <= 1'b1;
            end
            default: begin
              qacceptn[c] <= 1'b1;
              qdeny[c]    <= 1'b0;
            end
          endcase
          if (pc_force[c] != ForceRestore)
            hit($sformatf("forbidden_%0d_%s", pc_force[c], qstate(c).name()));
          pc_hold[c]  = (pc_force[c] != ForceRestore);
          pc_force[c] = -1;
        end
        pc_state_q = qstate(c);
      end else if (pc_hold[c]) begin
        pc_state_q = qstate(c);
      end else begin
        opk_qch_state_e state;
        state = qstate(c);
        if (state != pc_state_q && state != OPK_Q_EXIT) pc_wait[c] = pc_pick_delay(c);
        if (state != pc_state_q && state == OPK_Q_EXIT && pc_state_q != OPK_Q_EXIT)
          pc_wait[c] = pc_pick_delay(c);
        pc_state_q = state;
        if (state inside {OPK_Q_REQUEST, OPK_Q_EXIT, OPK_Q_CONTINUE}) begin
          if (pc_wait[c] > 0) begin
            pc_wait[c]--;
          end else if (claim()) begin
            case (state)
              OPK_Q_REQUEST: begin
                if (pc_policy[c] == PC_ACCEPT || (pc_policy[c] == PC_EITHER && $urandom_range(
                        1
                    ) == 1))
                  qacceptn[c] <= 1'b0;
                else qdeny[c] <= 1'b1;
              end
              OPK_Q_EXIT: qacceptn[c] <= 1'b1;
              default: qdeny[c] <= 1'b0;
            endcase
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence engine model
  // ==========================================================================

  typedef enum int {
    ENG_IDLE,
    ENG_HALT,
    ENG_COPY,
    ENG_RELEASED
  } eng_phase_e;

  int              eng_pc_diff_pct;
  int              eng_timeout_pct;
  int              eng_len_min;
  int              eng_len_max;
  eng_phase_e      eng_phase;
  opk_seq_cmd_t    eng_cmd;
  int              eng_left;
  int              eng_copy_left;
  opk_seq_result_e eng_outcome;
  int              eng_abort_due;
  bit              eng_mismatch_at_pc_diff;
  bit              eng_mismatch_driven;
  bit              eng_run;

  function automatic opk_seq_result_e eng_pick(opk_seq_op_e op);
    int roll;
    roll = int'($urandom_range(99));
    if (op inside {OPK_SEQ_RESYNC, OPK_SEQ_ENTRY, OPK_SEQ_REJOIN, OPK_SEQ_CLOSE} &&
        roll < eng_pc_diff_pct)
      return OPK_SEQ_PC_DIFF;
    if (op inside {OPK_SEQ_RESYNC, OPK_SEQ_ENTRY, OPK_SEQ_REJOIN, OPK_SEQ_ROLLBACK} &&
        roll >= 100 - eng_timeout_pct)
      return OPK_SEQ_TIMEOUT;
    return OPK_SEQ_OK;
  endfunction

  function automatic int eng_length();
    return int'($urandom_range(eng_len_min, eng_len_max));
  endfunction

  assign eng_run = (eng_phase != ENG_IDLE);
  assign rollback_in = rollback_req || mismatch_at_done;
  assign seq_busy = eng_run;
  assign seq_copying = eng_phase inside {ENG_COPY, ENG_RELEASED};
  assign seq_out_mask = (eng_phase inside {ENG_HALT, ENG_COPY}) ?
      (eng_cmd.halt_set | eng_cmd.restore_set | eng_cmd.reset_set) : '0;

  // Halt step, then the halt-and-copy phase, the release and the end. A
  // rollback is taken during the halt step of a close or a rejoin, and the
  // preempted command ends with ABORTED a little later.
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_ready  <= 1'b0;
      seq_done   <= 1'b0;
      seq_rel    <= 1'b0;
      seq_result <= OPK_SEQ_OK;
      mismatch_at_done <= 1'b0;
      eng_phase     = ENG_IDLE;
      eng_abort_due = -1;
      eng_mismatch_driven = 0;
    end else begin
      bit take;
      take = seq_valid && seq_ready;
      seq_ready <= 1'b0;
      seq_done  <= 1'b0;
      seq_rel   <= 1'b0;
      if (eng_mismatch_driven) begin
        mismatch_at_done <= 1'b0;
        eng_mismatch_driven = 0;
      end

      // The safe state ends a running command, and one still presented is
      // taken and ended at once
      if (safe) begin
        if (eng_run || take) begin
          seq_done   <= 1'b1;
          seq_result <= OPK_SEQ_ABORTED;
        end
        seq_ready <= seq_valid && !take;
        eng_phase = ENG_IDLE;
        eng_abort_due = -1;
      end else if (take) begin
        if (eng_run) eng_abort_due = cycle + Gap + int'($urandom_range(3));
        eng_cmd       = seq_cmd;
        eng_phase     = ENG_HALT;
        eng_left      = eng_length();
        eng_copy_left = eng_length();
        eng_outcome   = (seq_cmd.op == OPK_SEQ_START) ? OPK_SEQ_OK : eng_pick(seq_cmd.op);
      end else if (eng_abort_due >= 0 && cycle >= eng_abort_due) begin
        if (claim()) begin
          seq_done   <= 1'b1;
          seq_result <= OPK_SEQ_ABORTED;
          eng_abort_due = -1;
        end
      end else begin
        case (eng_phase)
          ENG_HALT: begin
            if (eng_left > 0) begin
              eng_left--;
            end else if (seq_valid && seq_cmd.op == OPK_SEQ_ROLLBACK &&
                         eng_cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) begin
              // rollback arrived at the checkpoint, take it first
            end else if (claim()) begin
              if (eng_outcome == OPK_SEQ_OK) begin
                eng_phase = ENG_COPY;
              end else begin
                seq_done   <= 1'b1;
                seq_result <= eng_outcome;
                eng_phase = ENG_IDLE;
                // Mismatch reported in the cycle of the result
                if (eng_mismatch_at_pc_diff && eng_outcome == OPK_SEQ_PC_DIFF &&
                    eng_cmd.op == OPK_SEQ_CLOSE) begin
                  mismatch_at_done <= 1'b1;
                  eng_mismatch_driven = 1;
                end
              end
            end
          end
          ENG_COPY: begin
            if (eng_copy_left > 0) begin
              eng_copy_left--;
            end else if (claim()) begin
              seq_rel <= 1'b1;
              eng_phase = ENG_RELEASED;
            end
          end
          ENG_RELEASED: begin
            if (claim()) begin
              seq_done   <= 1'b1;
              seq_result <= OPK_SEQ_OK;
              eng_phase = ENG_IDLE;
            end
          end
          default: begin
            if (seq_valid && $urandom_range(3) != 0 && claim()) seq_ready <= 1'b1;
          end
        endcase
        if (eng_phase == ENG_HALT && eng_cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN} &&
            seq_valid && seq_cmd.op == OPK_SEQ_ROLLBACK && eng_abort_due < 0 && claim())
          seq_ready <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Classifier and safe state
  // ==========================================================================

  logic ext_safe;

  always @(posedge clk) begin
    if (!rst_n) begin
      excluded <= '0;
      permanent <= '0;
      safe <= 1'b0;
    end else begin
      excluded <= (excluded & ~(readmit & ~permanent)) |
          (resync_req ? mask_t'(1) << resync_core : '0) | (perm_req ? mask_t'(1) << perm_core : '0);
      permanent <= permanent | (perm_req ? mask_t'(1) << perm_core : '0);
      safe <= safe | seq_safe | ext_safe;
    end
  end

  // ==========================================================================
  // Reference model of the modes and sequences
  // ==========================================================================

  typedef enum int {
    M_JOB_NONE,
    M_JOB_RESYNC,
    M_JOB_ENTRY
  } m_job_e;

  typedef enum int {
    M_REJOIN_IDLE,
    M_REJOIN_QCH,
    M_REJOIN_WAIT,
    M_REJOIN_HALT
  } m_rejoin_e;

  typedef struct {
    bit           started;
    bit           dual;
    bit           safe_req;
    int           dropped;
    mask_t        mask;
    offsets_t     offset;
    bit           running;
    opk_seq_cmd_t run_cmd;
    m_job_e       job;
    int           job_core;
    bit           job_issued;
    bit           fault;
    int           fault_core;
    bit           mode_pend;
    opk_mode_e    mode_val;
    bit           rb_pend;
    bit           rb_released;
    bit           close_pend;
    m_rejoin_e    rejoin;
    int           rejoin_since;
    int           drop_done;
    bit           quiesce_expected;
    mask_t        deny;
    mask_t        stale;
    mask_t        held;
  } model_t;

  model_t          m;
  bit              valid_prev;
  bit              presented_any;
  opk_seq_cmd_t    presented_cmd;
  opk_fault_code_t code_expect          [$];
  int              code_due             [$];
  mask_t           readmit_expect;
  bit              pc_mismatch_expect;
  bit              stop_stimulus;

  function automatic void model_reset();
    m.started = 0;
    m.dual = 0;
    m.safe_req = 0;
    m.dropped = NumCores - 1;
    m.mask = '0;
    m.offset = '0;
    m.running = 0;
    m.run_cmd = '0;
    m.job = M_JOB_NONE;
    m.job_core = -1;
    m.job_issued = 0;
    m.fault = 0;
    m.fault_core = -1;
    m.mode_pend = 0;
    m.mode_val = OPK_MODE_TMR;
    m.rb_pend = 0;
    m.rb_released = 0;
    m.close_pend = 0;
    m.rejoin = M_REJOIN_IDLE;
    m.rejoin_since = 0;
    m.drop_done = -1;
    m.quiesce_expected = 0;
    m.deny = '0;
    m.stale = '0;
    m.held = '0;
  endfunction

  function automatic mask_t bit_of(int c);
    return mask_t'(1) << c;
  endfunction

  // Index of the rank-th core of a mask
  function automatic int lowest_of(mask_t mask, int rank);
    for (int c = 0; c < NumCores; c++) begin
      if (mask[c]) begin
        if (rank == 0) return c;
        rank--;
      end
    end
    return 0;
  endfunction

  function automatic offsets_t ranks(mask_t lead, logic [StaggerW-1:0] s);
    offsets_t off;
    int rank;
    rank = 0;
    for (int c = 0; c < NumCores; c++)
    if (lead[c]) begin
      off[c] = OffsetW'(rank * int'(s));
      rank++;
    end
    for (int c = 0; c < NumCores; c++)
    if (!lead[c]) begin
      off[c] = OffsetW'(rank * int'(s));
      rank++;
    end
    return off;
  endfunction

  function automatic void expect_code(opk_fault_e kind, int core);
    opk_fault_code_t code;
    code = '0;
    code.kind = kind;
    code.core = (core < 0) ? OpkCoreNone : CoreIdxW'(core);
    code_expect.push_back(code);
    code_due.push_back(cycle + CodeWindow);
  endfunction

  function automatic void model_safe(opk_fault_e kind, int core);
    if (m.safe_req || safe) return;
    m.safe_req = 1;
    expect_code(kind, core);
    hit($sformatf("safe_%s", kind.name()));
  endfunction

  // Command the manager must give next, from the model alone
  function automatic bit model_next(output opk_seq_cmd_t cmd);
    mask_t run;
    mask_t keep;
    run = run_now();
    cmd = '0;
    if (m.safe_req || safe) return 0;
    if (!m.started) begin
      if (run != '1) return 0;
      cmd.op = OPK_SEQ_START;
      cmd.release_set = '1;
      cmd.mask = '1;
      cmd.offset = ranks('1, stagger);
      return 1;
    end
    if (m.dual && m.rb_pend && !(m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK) &&
        !(m.running && m.run_cmd.op == OPK_SEQ_REJOIN && seq_copying)) begin
      cmd.op = OPK_SEQ_ROLLBACK;
      cmd.stop = 1;
      cmd.drop_resp = 1;
      cmd.restore_set = m.mask;
      cmd.copy = OPK_COPY_VERIFIED;
      cmd.release_set = m.mask;
      cmd.mask = m.mask;
      cmd.offset = ranks(m.mask, stagger);
      return 1;
    end
    if (m.running) return 0;
    if (!m.dual) begin
      if (m.job == M_JOB_RESYNC && !m.job_issued && run == '1) begin
        cmd.op = OPK_SEQ_RESYNC;
        cmd.stop = 1;
        cmd.halt_set = '1;
        cmd.wait_set = ~bit_of(m.job_core);
        cmd.restore_set = '1;
        cmd.copy = OPK_COPY_LIVE;
        cmd.release_set = '1;
        cmd.mask = '1;
        cmd.offset = ranks('1, stagger);
        return 1;
      end
      if (m.job == M_JOB_ENTRY && !m.job_issued) begin
        keep = ~bit_of(m.job_core);
        cmd.op = OPK_SEQ_ENTRY;
        cmd.stop = 1;
        cmd.halt_set = run;
        cmd.wait_set = keep;
        cmd.checkpoint = 1;
        cmd.reset_set = bit_of(m.job_core) & run;
        cmd.release_set = keep;
        cmd.mask = keep;
        cmd.offset = ranks(keep, stagger);
        return 1;
      end
      return 0;
    end
    keep = ~bit_of(m.dropped);
    if (m.rejoin == M_REJOIN_WAIT && run[m.dropped]) begin
      cmd.op = OPK_SEQ_REJOIN;
      cmd.stop = 1;
      cmd.halt_set = keep;
      cmd.wait_set = keep;
      cmd.checkpoint = 1;
      cmd.drain_hold = 1;
      cmd.restore_set = '1;
      cmd.copy = OPK_COPY_VERIFIED;
      cmd.release_set = '1;
      cmd.mask = '1;
      cmd.offset = ranks('1, stagger);
      return 1;
    end
    if (m.close_pend) begin
      cmd.op = OPK_SEQ_CLOSE;
      cmd.halt_set = m.mask;
      cmd.wait_set = m.mask;
      cmd.checkpoint = 1;
      cmd.release_set = m.mask;
      cmd.mask = m.mask;
      cmd.offset = m.offset;
      return 1;
    end
    return 0;
  endfunction

  // TMR fault on one core: the first is repaired, a second one is unsafe
  function automatic void model_fault(int c, bit perm);
    if (!m.started || m.dual || m.safe_req || safe) return;
    if (m.fault) begin
      if (c != m.fault_core) model_safe(OPK_FAULT_COMMON_CAUSE, -1);
      return;
    end
    m.fault = 1;
    m.fault_core = c;
    if (m.job == M_JOB_NONE) begin
      m.job = perm ? M_JOB_ENTRY : M_JOB_RESYNC;
      m.job_core = c;
      m.job_issued = 0;
    end else if (!m.job_issued) begin
      m.job_core = c;
      hit("fault_before_mode_entry");
    end else if (c != m.job_core) begin
      hit("pair_fault_during_entry");
      model_safe(OPK_FAULT_COMMON_CAUSE, -1);
    end
  endfunction

  function automatic void set_rollback();
    m.rb_pend = 1;
  endfunction

  function automatic void model_rejoin_start();
    if (m.rejoin != M_REJOIN_IDLE) return;
    m.rejoin = M_REJOIN_QCH;
    m.rejoin_since = cycle;
    if (m.quiesce_expected) quiesce_dropped_at = cycle;
    case (qstate(
        m.dropped
    ))
      OPK_Q_REQUEST: hit("rejoin_at_request");
      OPK_Q_STOPPED: hit("rejoin_at_stopped");
      OPK_Q_DENIED: hit("rejoin_at_denied");
      OPK_Q_RUN: hit(m.quiesce_expected ? "rejoin_before_request" : "rejoin_at_run");
      default: hit("rejoin_at_other");
    endcase
    m.quiesce_expected = 0;
  endfunction

  // Conditions that do not need an event of their own
  function automatic void model_settle();
    mask_t run;
    run = run_now();
    if (!m.started || m.safe_req || safe) return;
    if (!m.dual) begin
      for (int c = 0; c < NumCores; c++) begin
        if (m.mask[c] && (!run[c] || m.held[c] || permanent[c])) model_fault(c, permanent[c]);
      end
    end else begin
      if ((m.mask & ~run) != '0) model_safe(OPK_FAULT_COMMON_CAUSE, -1);
      if ((m.mask & permanent) != '0 && m.rejoin == M_REJOIN_IDLE && !permanent[m.dropped]) begin
        hit("rejoin_for_permanent_pair_core");
        model_rejoin_start();
      end
    end
    if ($countones(permanent) > 1) model_safe(OPK_FAULT_COMMON_CAUSE, -1);
    if (m.safe_req) return;

    if (m.mode_pend) begin
      if (!m.dual) begin
        if (m.job == M_JOB_NONE && !m.fault && !m.running && !seq_valid && m.mask == '1 &&
            run == '1) begin
          m.mode_pend = 0;
          if (m.mode_val == OPK_MODE_DUAL) begin
            m.job = M_JOB_ENTRY;
            m.job_core = NumCores - 1;
            m.job_issued = 0;
          end
        end
      end else if (m.rejoin == M_REJOIN_IDLE && !m.rb_pend && !m.running && !seq_valid) begin
        m.mode_pend = 0;
        if (m.mode_val == OPK_MODE_TMR && !permanent[m.dropped]) model_rejoin_start();
      end
    end

    if (m.dual && m.rejoin == M_REJOIN_IDLE && rejoin_on_qactive && qactive[m.dropped] &&
        !permanent[m.dropped]) begin
      hit("rejoin_on_qactive");
      model_rejoin_start();
    end

    if (m.rejoin == M_REJOIN_QCH && run[m.dropped] && cycle - m.rejoin_since >= 2) begin
      m.rejoin = M_REJOIN_WAIT;
    end else if (m.rejoin == M_REJOIN_WAIT && !run[m.dropped]) begin
      hit("rejoin_back_to_qch");
      m.rejoin = M_REJOIN_QCH;
      m.rejoin_since = cycle;
    end
  endfunction

  function automatic void model_take(opk_seq_cmd_t cmd);
    opk_seq_cmd_t expected;
    bit any;
    any = model_next(expected);
    // A command that was due when the manager presented it stays until it is
    // taken, so a later request (a rollback, a rejoin) comes after it
    if (cmd != expected && presented_any && cmd == presented_cmd) begin
      expected = presented_cmd;
      any = 1;
      hit("command_behind_presented_command");
    end
    if (!any) begin
      fail("command", "none", cmd_text(cmd));
      return;
    end
    if (cmd != expected) begin
      fail("command", cmd_text(expected), cmd_text(cmd));
      return;
    end
    hit($sformatf("take_%s", cmd.op.name()));
    if (cmd.op == OPK_SEQ_ROLLBACK) begin
      if (m.running) hit($sformatf("rollback_preempts_%s", m.run_cmd.op.name()));
      if (m.rejoin == M_REJOIN_QCH) hit("rollback_in_rejoin_qch");
      m.rb_pend = 0;
      m.close_pend = 0;
      if (m.running && m.run_cmd.op == OPK_SEQ_REJOIN) m.rejoin = M_REJOIN_WAIT;
    end else begin
      if (m.job != M_JOB_NONE) m.job_issued = 1;
      if (cmd.op == OPK_SEQ_REJOIN) m.rejoin = M_REJOIN_HALT;
      if (cmd.op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) m.close_pend = 0;
    end
    m.running = 1;
    m.run_cmd = cmd;
    m.rb_released = 0;
  endfunction

  function automatic void model_rel();
    if (!m.running) begin
      fail("release", "a running command", "none");
      return;
    end
    if (m.run_cmd.op == OPK_SEQ_ROLLBACK) begin
      m.rb_released = 1;
      if (m.offset != m.run_cmd.offset) hit("rollback_new_offsets");
    end
    m.mask   = m.run_cmd.mask;
    m.offset = m.run_cmd.offset;
    if (m.run_cmd.op == OPK_SEQ_ENTRY) begin
      m.dual = 1;
      m.dropped = m.job_core;
    end else if (m.run_cmd.op == OPK_SEQ_REJOIN) begin
      m.dual = 0;
      m.rb_pend = 0;
      m.close_pend = 0;
    end
    if (m.run_cmd.op inside {OPK_SEQ_RESYNC, OPK_SEQ_ROLLBACK, OPK_SEQ_REJOIN})
      readmit_expect = m.run_cmd.mask;
  endfunction

  function automatic void model_done(opk_seq_result_e result);
    opk_seq_op_e op;
    m.rb_released = 0;
    if (result == OPK_SEQ_ABORTED) return;
    op = m.run_cmd.op;
    m.running = 0;
    if (m.safe_req || safe) return;
    hit($sformatf("done_%s_%s", op.name(), result.name()));
    case (result)
      OPK_SEQ_OK: begin
        case (op)
          OPK_SEQ_START: m.started = 1;
          OPK_SEQ_RESYNC: begin
            expect_code(OPK_FAULT_RESYNC_DONE, m.job_core);
            m.job   = M_JOB_NONE;
            m.fault = 0;
          end
          OPK_SEQ_ENTRY: begin
            m.job = M_JOB_NONE;
            m.fault = 0;
            m.drop_done = cycle;
            m.quiesce_expected = (m.rejoin == M_REJOIN_IDLE);
          end
          OPK_SEQ_REJOIN: begin
            expect_code(OPK_FAULT_REJOIN_DONE, m.dropped);
            m.rejoin = M_REJOIN_IDLE;
            m.deny = '0;
            m.drop_done = -1;
          end
          default: ;
        endcase
      end
      OPK_SEQ_PC_DIFF: begin
        if (op inside {OPK_SEQ_CLOSE, OPK_SEQ_REJOIN}) begin
          set_rollback();
          pc_mismatch_expect = 1;
          hit($sformatf("pc_mismatch_%s", op.name()));
          if (op == OPK_SEQ_REJOIN) m.rejoin = M_REJOIN_WAIT;
        end else begin
          model_safe(OPK_FAULT_COMMON_CAUSE, -1);
        end
      end
      default: model_safe(OPK_FAULT_WATCHDOG, -1);
    endcase
  endfunction

  // ==========================================================================
  // Checks, one cycle at a time
  // ==========================================================================

  mask_t          run_prev;
  mask_t          safe_vote;
  int             drop_stopped_at;
  int             quiesce_dropped_at;
  opk_qch_state_e state_prev         [NumCores];
  int             qreqn_fell         [NumCores];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCores; c++) begin
        state_prev[c] = OPK_Q_RUN;
        qreqn_fell[c] = -1;
      end
    end else begin
      mask_t run;
      mask_t live_vote;
      mask_t expected_vote;
      mask_t watch;
      mask_t lost;
      mask_t stale_before;
      opk_mode_e expected_mode;
      run = run_now();

      // Cores whose run-state loss holds them in reset and out of the vote:
      // every core in TMR mode once the start is presented, the pair in dual
      // mode and the dropped core from the presentation of its rejoin command
      watch = '0;
      if (!m.dual && (m.started || m.running || seq_valid)) watch = '1;
      else if (m.dual)
        watch = m.mask | (((seq_valid && seq_cmd.op == OPK_SEQ_REJOIN) ||
                           (m.running && m.run_cmd.op == OPK_SEQ_REJOIN)) ? bit_of(m.dropped) : '0);
      lost = watch & ~run;
      stale_before = m.stale;

      // Outputs of this cycle against the state before its events. The safe
      // state keeps the vote of the cycle before it, less cores not running.
      live_vote = m.mask & ~m.held & run & ~seq_out_mask & (m.dual ? '1 : ~excluded);
      expected_vote = safe ? (safe_vote & run) : live_vote;
      if (vote_mask != expected_vote)
        fail("vote mask", $sformatf("%b", expected_vote), $sformatf("%b", vote_mask));
      if ((vote_mask & ~run_mask) != '0) fail("vote mask", "within run", "outside");
      if (run_mask != run) fail("run mask", $sformatf("%b", run), $sformatf("%b", run_mask));
      if (offset != m.offset)
        fail("offsets", $sformatf("%0d/%0d/%0d", m.offset[0], m.offset[1], m.offset[2]), $sformatf(
             "%0d/%0d/%0d", offset[0], offset[1], offset[2]));
      expected_mode = safe ? OPK_MODE_SAFE : (m.dual ? OPK_MODE_DUAL : OPK_MODE_TMR);
      if (mode != expected_mode) fail("mode", expected_mode.name(), mode.name());
      if (dual_mode != m.dual)
        fail("dual mode", $sformatf("%b", m.dual), $sformatf("%b", dual_mode));
      if (seq_safe != m.safe_req)
        fail("safe request", $sformatf("%b", m.safe_req), $sformatf("%b", seq_safe));
      if (readmit != readmit_expect)
        fail("readmit", $sformatf("%b", readmit_expect), $sformatf("%b", readmit));
      // Status bits follow requests that the manager registers first
      if (cycle - last_event >= 3 && !safe && !m.safe_req) begin
        if (deny != m.deny) fail("deny status", $sformatf("%b", m.deny), $sformatf("%b", deny));
        if (rejoin_active != (m.rejoin != M_REJOIN_IDLE && m.dual))
          fail("rejoin status", $sformatf("%0d", m.rejoin), $sformatf("%b", rejoin_active));
        if (resync_active != (m.job == M_JOB_RESYNC))
          fail("resync status", $sformatf("%0d", m.job), $sformatf("%b", resync_active));
        if (rollback_active != (m.rb_pend || (m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK)))
          fail("rollback status", $sformatf("%b", m.rb_pend), $sformatf("%b", rollback_active));
      end
      if (safe) begin
        if (resync_active || rollback_active || rejoin_active)
          fail("sequence status in the safe state", "000", $sformatf(
               "%b%b%b", rejoin_active, rollback_active, resync_active));
        if (cycle - last_event >= 3 && deny != m.deny)
          fail("deny status in the safe state", $sformatf("%b", m.deny), $sformatf("%b", deny));
        hit("safe_checked");
      end else begin
        safe_vote = live_vote;
      end
      if ((vote_mask & ~clk_en) != '0)
        fail("clock enable", "on for voting cores", $sformatf("%b", clk_en));
      if ((clk_en & ~run) != '0) fail("clock enable", "off outside run", $sformatf("%b", clk_en));
      readmit_expect = '0;

      // Quiescence only of the dropped core, its clock gated
      for (int c = 0; c < NumCores; c++) begin
        if (!qreqn[c] && run_prev[c] && qstate(
                c
            ) == OPK_Q_REQUEST && state_prev[c] == OPK_Q_RUN) begin
          qreqn_fell[c] = cycle;
          // A rejoin that starts as the settle time ends can meet the
          // request already on its way
          if (!m.dual || c != m.dropped || m.mask[c] ||
              !(m.quiesce_expected || cycle - quiesce_dropped_at <= 3))
            fail($sformatf("QREQn %0d", c), "only on the dropped core after entry", "fell");
          else if (cycle - m.drop_done < SettleCycles)
            fail($sformatf("QREQn %0d", c), $sformatf("%0d cycles after entry", SettleCycles),
                 $sformatf("%0d", cycle - m.drop_done));
          else m.quiesce_expected = 0;
        end
        if (!qreqn[c] && clk_en[c])
          fail($sformatf("clock enable %0d", c), "off while quiesced", "on");
        if (qstate(c) == OPK_Q_DENIED && state_prev[c] != OPK_Q_DENIED) begin
          m.deny[c] = 1;
          expect_code(OPK_FAULT_QCH_DENY, c);
          hit(m.rejoin != M_REJOIN_IDLE ? "deny_during_rejoin" : "deny_at_entry");
        end
        if (qstate(c) == OPK_Q_STOPPED && state_prev[c] == OPK_Q_REQUEST) hit("accept");
      end
      if (!run[m.dropped]) drop_stopped_at = cycle;
      // Losses of the run state without a request
      for (int c = 0; c < NumCores; c++) begin
        if (m.started && run_prev[c] && !run[c] && qreqn[c] && !safe) begin
          string mode_name;
          mode_name = m.dual ? "dual" : "tmr";
          hit($sformatf("run_lost_%s_%s_%s", mode_name, m.rejoin.name(), eng_phase.name()));
          hit($sformatf("run_lost_%s", mode_name));
        end
      end
      if (m.quiesce_expected && m.rejoin == M_REJOIN_IDLE && !safe && !m.safe_req &&
          cycle - m.drop_done > SettleCycles + 6 && cycle - drop_stopped_at > SettleCycles + 6)
        fail("quiescence", "requested after entry", "not requested");
      if (m.quiesce_expected && m.rejoin != M_REJOIN_IDLE) begin
        m.quiesce_expected = 0;
        quiesce_dropped_at = cycle;
      end

      // Fault codes
      if (seq_fault_valid) begin
        int index;
        index = -1;
        foreach (code_expect[i]) if (index < 0 && code_expect[i] == seq_fault_code) index = i;
        if (index < 0) begin
          fail("fault code", "none", $sformatf(
               "%s core %0d", seq_fault_code.kind.name(), seq_fault_code.core));
        end else begin
          code_expect.delete(index);
          code_due.delete(index);
        end
      end
      if (code_due.size() > 0 && cycle > code_due[0]) begin
        fail("fault code", $sformatf("%s core %0d", code_expect[0].kind.name(), code_expect[0].core
             ), "none");
        code_expect.delete(0);
        code_due.delete(0);
      end

      // Command due when the manager starts presenting, from the state it saw
      if (seq_valid && !valid_prev) begin
        presented_any = model_next(presented_cmd);
        if (presented_any && presented_cmd.op inside {OPK_SEQ_RESYNC, OPK_SEQ_ENTRY})
          m.job_issued = 1;
        if ((seq_cmd.halt_set | seq_cmd.restore_set | seq_cmd.reset_set | seq_cmd.release_set) &
            ~run)
          fail("command", "sets within powered cores", cmd_text(seq_cmd));
        if ((seq_cmd.restore_set | seq_cmd.release_set) & ~clk_en)
          fail("command", "clocks of restored and released cores on", $sformatf("%b", clk_en));
      end

      // Events of this cycle: stimulus first, then the engine
      if (resync_req) model_fault(int'(resync_core), 0);
      if (perm_req) model_fault(int'(perm_core), 1);
      // Requests of the discarded epoch are ignored, those of the resumed
      // pair after the release are kept
      if (rollback_in && m.dual && !m.safe_req && !safe &&
          !(m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK && !m.rb_released)) begin
        set_rollback();
        if (m.running && m.rb_released) hit("mismatch_after_rollback_release");
        if (m.rejoin == M_REJOIN_QCH) hit("mismatch_in_rejoin_qch");
        if (m.running) hit($sformatf("mismatch_during_%s", m.run_cmd.op.name()));
        // The mismatch pulse presents its rollback in the same cycle, and a
        // safe request before the take leaves it presented
        if (seq_valid && !valid_prev && seq_cmd.op == OPK_SEQ_ROLLBACK) begin
          presented_any = model_next(presented_cmd);
          hit("rollback_presented_at_mismatch");
        end
      end
      if (close_req && m.dual && !m.safe_req && !safe &&
          !(m.running && m.run_cmd.op == OPK_SEQ_CLOSE))
        m.close_pend = 1;
      if (mode_wr) begin
        m.mode_pend = 1;
        m.mode_val  = mode_req;
        if (m.job == M_JOB_RESYNC) hit("mode_write_during_resync");
        if (m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK) hit("mode_write_during_rollback");
        if (m.rejoin != M_REJOIN_IDLE) hit("mode_write_during_rejoin");
      end
      // Level rules see the state before the engine events, as the manager
      // does
      model_settle();
      if (seq_valid && seq_ready) model_take(seq_cmd);
      if (seq_rel) model_rel();
      if (seq_done) model_done(seq_result);

      // A loss after the take of the restoring command keeps the core out
      // past its release
      if (seq_valid && seq_ready) m.stale &= ~seq_cmd.restore_set;
      if (seq_rel) begin
        mask_t readmit_held;
        readmit_held = m.held & m.run_cmd.restore_set & m.run_cmd.release_set;
        if ((readmit_held & ~stale_before) != '0) hit("lost_core_readmitted");
        if ((readmit_held & stale_before) != '0) hit("lost_core_held_past_release");
        m.held &= ~(readmit_held & ~stale_before);
      end
      if ((lost & ~m.held) != '0) begin
        string mode_name;
        mode_name = m.dual ? "rejoin" : "tmr";
        hit($sformatf("lost_%s_%s", mode_name, eng_phase.name()));
      end
      m.stale |= lost;
      m.held |= lost;
      if (seq_hold != m.held)
        fail("cores held in reset", $sformatf("%b", m.held), $sformatf("%b", seq_hold));
      if (safe) safe_vote &= ~m.held;
      // The differing PCs of a close reach the classifier with the result
      if (pc_mismatch != pc_mismatch_expect && !m.safe_req && !safe)
        fail("PC mismatch", $sformatf("%b", pc_mismatch_expect), $sformatf("%b", pc_mismatch));
      pc_mismatch_expect = 0;
      if (trace && (resync_req || perm_req || rollback_in || close_req || mode_wr ||
                    (seq_valid && seq_ready) || seq_rel || seq_done || run != run_prev))
        $display(
            "%0d ev dec %b%b core %0d/%0d mm %b cl %b mw %b/%0d take %b %s rel %b done %b %s run %b q %b | model dual %b job %0d/%0d iss %b fault %b/%0d rb %b cl %b rj %0d mp %b run %b",
            cycle,
            resync_req,
            perm_req,
            resync_core,
            perm_core,
            rollback_in,
            close_req,
            mode_wr,
            mode_req,
            seq_valid && seq_ready,
            seq_valid ? seq_cmd.op.name() : "-",
            seq_rel,
            seq_done,
            seq_result.name(),
            run,
            qreqn,
            m.dual,
            m.job,
            m.job_core,
            m.job_issued,
            m.fault,
            m.fault_core,
            m.rb_pend,
            m.close_pend,
            m.rejoin,
            m.mode_pend,
            m.running
        );

      run_prev = run;
      for (int c = 0; c < NumCores; c++) state_prev[c] = qstate(c);
      valid_prev = seq_valid && !seq_ready;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Waits for an event slot and drives one cycle of stimulus through it
  task automatic wait_slot();
    do @(posedge clk); while (!claim());
  endtask

  task automatic decision(int c, bit perm);
    wait_slot();
    if (perm) begin
      perm_req  <= 1'b1;
      perm_core <= CoreIdxW'(c);
    end else begin
      resync_req  <= 1'b1;
      resync_core <= CoreIdxW'(c);
    end
    @(posedge clk);
    perm_req   <= 1'b0;
    resync_req <= 1'b0;
  endtask

  task automatic mismatch();
    wait_slot();
    rollback_req <= 1'b1;
    @(posedge clk);
    rollback_req <= 1'b0;
  endtask

  task automatic close_request();
    wait_slot();
    close_req <= 1'b1;
    @(posedge clk);
    close_req <= 1'b0;
  endtask

  task automatic mode_write(opk_mode_e value);
    wait_slot();
    mode_wr  <= 1'b1;
    mode_req <= value;
    @(posedge clk);
    mode_wr <= 1'b0;
  endtask

  task automatic set_qactive(int c, bit value);
    wait_slot();
    qactive[c] <= value;
  endtask

  task automatic wait_until(string what, int limit, ref bit flag);
    int start;
    step(3);
    start = cycle;
    while (!flag && cycle - start < limit) @(posedge clk);
    if (!flag) fail(what, $sformatf("within %0d cycles", limit), "not reached");
  endtask

  // Forbidden change of a power controller output, held for a while, then
  // both outputs back at their run values
  task automatic forbidden(int c, int kind, int hold);
    pc_force[c] = kind;
    while (pc_force[c] >= 0) @(posedge clk);
    step(hold);
    pc_force[c] = ForceRestore;
    while (pc_force[c] >= 0) @(posedge clk);
  endtask

  // Forbidden change held until the case lets the power controller answer
  // again, without restoring the run values
  task automatic force_inputs(int c, int kind);
    pc_force[c] = kind;
    while (pc_force[c] >= 0) @(posedge clk);
  endtask

  task automatic let_answer(int c);
    wait_slot();
    pc_hold[c] = 0;
  endtask

  bit flag_started;
  bit flag_dual;
  bit flag_tmr_idle;
  bit flag_dual_idle;
  bit flag_quiesced;
  bit flag_request;
  bit flag_idle;

  always @(posedge clk) begin
    flag_started = m.started;
    flag_dual = m.dual;
    flag_tmr_idle = m.started && !m.dual && !m.running && m.job == M_JOB_NONE && !m.mode_pend &&
        m.held == '0;
    flag_dual_idle = m.dual && !m.running && m.rejoin == M_REJOIN_IDLE && !m.rb_pend &&
        !m.mode_pend;
    flag_quiesced = m.dual && !m.quiesce_expected &&
        qstate(m.dropped) inside {OPK_Q_STOPPED, OPK_Q_DENIED};
    flag_request = m.dual && qstate(m.dropped) == OPK_Q_REQUEST;
    flag_idle      = m.safe_req || safe ||
        (m.started && !m.running && m.job == M_JOB_NONE && !m.rb_pend && !m.close_pend &&
         !m.mode_pend && m.rejoin == M_REJOIN_IDLE && !m.quiesce_expected && !eng_run &&
         !seq_valid && (m.held & m.mask) == '0);
  end

  // --------------------------------------------------------------------------
  // Random mix
  // --------------------------------------------------------------------------

  int weight_fault;
  int weight_perm;
  int weight_second;
  int weight_mismatch;
  int weight_close;
  int weight_mode;
  int weight_qactive;
  int weight_forbidden;

  task automatic random_mix(int actions);
    for (int i = 0; i < actions && !m.safe_req && !safe; i++) begin
      int total;
      int roll;
      step(int'($urandom_range(1, 120)));
      total = weight_fault + weight_perm + weight_second + weight_mismatch + weight_close +
          weight_mode + weight_qactive + weight_forbidden;
      roll = int'($urandom_range(total - 1));
      if (roll < weight_fault) begin
        if (m.started && !m.dual && !m.fault) decision(int'($urandom_range(2)), 0);
      end else if ((roll -= weight_fault) < weight_perm) begin
        if (m.started && !m.dual && !m.fault) decision(int'($urandom_range(2)), 1);
      end else if ((roll -= weight_perm) < weight_second) begin
        if (m.started && !m.dual) decision(int'($urandom_range(2)), $urandom_range(1));
      end else if ((roll -= weight_second) < weight_mismatch) begin
        if (m.dual) mismatch();
      end else if ((roll -= weight_mismatch) < weight_close) begin
        if (m.dual) close_request();
      end else if ((roll -= weight_close) < weight_mode) begin
        mode_write($urandom_range(1) ? OPK_MODE_DUAL : OPK_MODE_TMR);
      end else if ((roll -= weight_mode) < weight_qactive) begin
        set_qactive(int'($urandom_range(2)), $urandom_range(1));
      end else begin
        forbidden(int'($urandom_range(2)), int'($urandom_range(3)), int'($urandom_range(1, 60)));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Case setup and end
  // --------------------------------------------------------------------------

  task automatic start_case(string name, int unsigned case_seed);
    case_name = name;
    seed = case_seed;
    void'($urandom(case_seed));
    case_errors = 0;
    hits.delete();
    rst_n = 1'b0;
    mode_req = OPK_MODE_TMR;
    mode_wr = 1'b0;
    stagger = StaggerW'($urandom_range(MaxStagger));
    rejoin_on_qactive = 1'b0;
    qactive = '0;
    resync_req = 1'b0;
    resync_core = '0;
    perm_req = 1'b0;
    perm_core = '0;
    rollback_req = 1'b0;
    close_req = 1'b0;
    ext_safe <= 1'b0;
    eng_pc_diff_pct = 0;
    eng_timeout_pct = 0;
    eng_mismatch_at_pc_diff = 0;
    eng_len_min = 0;
    eng_len_max = 40;
    weight_fault = 0;
    weight_perm = 0;
    weight_second = 0;
    weight_mismatch = 0;
    weight_close = 0;
    weight_mode = 0;
    weight_qactive = 0;
    weight_forbidden = 0;
    for (int c = 0; c < NumCores; c++) begin
      pc_policy[c] = PC_EITHER;
      pc_delay_min[c] = 0;
      pc_delay_max[c] = 20;
      pc_boot[c] = int'($urandom_range(30));
    end
    model_reset();
    code_expect.delete();
    code_due.delete();
    readmit_expect = '0;
    pc_mismatch_expect = 0;
    run_prev = '0;
    drop_stopped_at = 0;
    quiesce_dropped_at = -100;
    last_event = -Gap;
    step(3);
    rst_n = 1'b1;
    wait_until("start", 500, flag_started);
  endtask

  // Stimulus stops, the engine and power controllers finish, and every
  // request must have been served
  task automatic end_case(string required_hits[]);
    wait_until("drain", DrainCycles, flag_idle);
    step(CodeWindow + 2);
    if (!flag_idle) fail("drain", "no pending request", "pending");
    foreach (code_expect[i])
      fail("fault code", $sformatf("%s core %0d", code_expect[i].kind.name(), code_expect[i].core),
           "none at end");
    foreach (required_hits[i])
      if (!hits.exists(required_hits[i])) fail("case", required_hits[i], "not reached");
    if (trace) foreach (hits[name]) $display("HIT %s %0d", name, hits[name]);
    if (case_errors == 0) $display("RESULT %s_%s PASS", case_name, BuildName);
    else failures++;
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic case_resync(int unsigned case_seed);
    start_case("resync_each_core", case_seed);
    for (int c = 0; c < NumCores; c++) begin
      decision(c, 0);
      wait_until("resync", 2000, flag_tmr_idle);
      step(20);
    end
    end_case('{"take_OPK_SEQ_RESYNC", "done_OPK_SEQ_RESYNC_OPK_SEQ_OK"});
  endtask

  task automatic case_permanent(int core, pc_policy_e policy, int unsigned case_seed);
    start_case($sformatf("permanent_c%0d_%s", core, policy_name(policy == PC_DENY)), case_seed);
    for (int c = 0; c < NumCores; c++) pc_policy[c] = policy;
    decision(core, 1);
    wait_until("entry", 2000, flag_dual);
    wait_until("quiescence", 2000, flag_quiesced);
    // A permanently faulty core never rejoins
    mode_write(OPK_MODE_TMR);
    rejoin_on_qactive = 1'b1;
    set_qactive(core, 1);
    step(200);
    if (!m.dual) fail("rejoin", "no rejoin of a permanent core", "rejoined");
    end_case('{"take_OPK_SEQ_ENTRY", policy == PC_DENY ? "deny_at_entry" : "accept"});
  endtask

  task automatic case_mode_dual_deny(int unsigned case_seed);
    start_case("mode_dual_deny", case_seed);
    for (int c = 0; c < NumCores; c++) pc_policy[c] = PC_DENY;
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    wait_until("deny", 2000, flag_quiesced);
    if (!deny[NumCores-1]) fail("deny status", "core 2 set", $sformatf("%b", deny));
    close_request();
    step(100);
    mode_write(OPK_MODE_TMR);
    wait_until("rejoin", 3000, flag_tmr_idle);
    end_case('{"deny_at_entry", "rejoin_at_denied", "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
  endtask

  task automatic case_second_fault(int first, int second, bit perm, int unsigned case_seed);
    string kind;
    kind = perm ? "permanent" : "transient";
    start_case($sformatf("second_fault_c%0d_c%0d_%s", first, second, kind), case_seed);
    eng_len_min = 60;
    eng_len_max = 120;
    decision(first, perm);
    step(int'($urandom_range(Gap, 30)));
    decision(second, $urandom_range(1));
    end_case('{"safe_OPK_FAULT_COMMON_CAUSE"});
  endtask

  // Rejoin requested at each point of the quiescence handshake, with accept
  // or deny
  task automatic case_rejoin_point(int point, pc_policy_e policy, int unsigned case_seed);
    string names  [4] = '{"before_request", "at_request", "after_answer", "slow_exit"};
    string target;
    start_case($sformatf("rejoin_%s_%s", names[point], policy_name(policy == PC_DENY)), case_seed);
    for (int c = 0; c < NumCores; c++) begin
      pc_policy[c] = policy;
      pc_delay_min[c] = (point == 1) ? 60 : 0;
      pc_delay_max[c] = (point == 1) ? 120 : (point == 3 ? 300 : 10);
    end
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    case (point)
      0: begin
        mode_write(OPK_MODE_TMR);
        target = "rejoin_before_request";
      end
      1: begin
        wait_until("request", 500, flag_request);
        mode_write(OPK_MODE_TMR);
        target = "rejoin_at_request";
      end
      default: begin
        wait_until("answer", 2000, flag_quiesced);
        mode_write(OPK_MODE_TMR);
        target = policy == PC_DENY ? "rejoin_at_denied" : "rejoin_at_stopped";
      end
    endcase
    wait_until("rejoin", 4000, flag_tmr_idle);
    end_case('{target, "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
  endtask

  task automatic case_mismatch_in_qch(int unsigned case_seed);
    start_case("mismatch_in_rejoin_qch", case_seed);
    for (int c = 0; c < NumCores; c++) begin
      pc_policy[c] = PC_ACCEPT;
      pc_delay_min[c] = 150;
      pc_delay_max[c] = 300;
    end
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    wait_until("quiescence", 2000, flag_quiesced);
    mode_write(OPK_MODE_TMR);
    step(10);
    mismatch();
    step(40);
    close_request();
    wait_until("rejoin", 4000, flag_tmr_idle);
    end_case('{"mismatch_in_rejoin_qch", "rollback_in_rejoin_qch", "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"
             });
  endtask

  task automatic case_mode_during(int unsigned case_seed);
    start_case("mode_write_during_sequences", case_seed);
    eng_len_min = 40;
    eng_len_max = 150;
    decision(1, 0);
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 3000, flag_dual);
    step(30);
    mismatch();
    step(3 * Gap);
    mode_write(OPK_MODE_TMR);
    wait_until("rejoin", 4000, flag_tmr_idle);
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 3000, flag_dual);
    mode_write(OPK_MODE_TMR);
    step(20);
    mode_write(OPK_MODE_DUAL);
    step(20);
    mode_write(OPK_MODE_TMR);
    end_case('{"mode_write_during_resync", "mode_write_during_rollback", "mode_write_during_rejoin"
             });
  endtask

  task automatic case_preempt(int unsigned case_seed);
    start_case("rollback_preempts_close_and_rejoin", case_seed);
    eng_len_min = 30;
    eng_len_max = 200;
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    for (int i = 0; i < 6; i++) begin
      close_request();
      step(int'($urandom_range(Gap, 20)));
      mismatch();
      wait_until("dual idle", 3000, flag_dual_idle);
    end
    rejoin_on_qactive = 1'b1;
    set_qactive(NumCores - 1, 1);
    for (
        int i = 0; i < 400 && m.dual && !hits.exists("rollback_preempts_OPK_SEQ_REJOIN"); i++
    ) begin
      step(1);
      if (m.rejoin == M_REJOIN_HALT && eng_phase == ENG_HALT && eng_left > 4 * Gap) begin
        close_request();
        mismatch();
      end
    end
    wait_until("rejoin", 6000, flag_tmr_idle);
    end_case('{"rollback_preempts_OPK_SEQ_CLOSE", "rollback_preempts_OPK_SEQ_REJOIN"});
  endtask

  task automatic case_entry_fault(int unsigned case_seed);
    start_case("fault_during_mode_entry", case_seed);
    eng_len_max = 150;
    mode_write(OPK_MODE_DUAL);
    step(Gap + 4);
    decision(0, 0);
    end_case('{"pair_fault_during_entry", "safe_OPK_FAULT_COMMON_CAUSE"});
  endtask

  // Differing resume PCs at a close and at the close of a rejoin roll back
  // and are reported to the classifier
  task automatic case_pc_diff(int unsigned case_seed);
    start_case("pc_diff_at_close", case_seed);
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    eng_pc_diff_pct = 100;
    close_request();
    for (int i = 0; i < 2000 && !hits.exists("pc_mismatch_OPK_SEQ_CLOSE"); i++) step(1);
    eng_pc_diff_pct = 0;
    wait_until("dual idle", 3000, flag_dual_idle);
    mode_write(OPK_MODE_TMR);
    eng_pc_diff_pct = 100;
    for (int i = 0; i < 4000 && !hits.exists("pc_mismatch_OPK_SEQ_REJOIN"); i++) step(1);
    eng_pc_diff_pct = 0;
    wait_until("rejoin", 4000, flag_tmr_idle);
    end_case('{"pc_mismatch_OPK_SEQ_CLOSE", "pc_mismatch_OPK_SEQ_REJOIN",
               "done_OPK_SEQ_ROLLBACK_OPK_SEQ_OK", "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
  endtask

  // A mismatch in the cycle a close ends with differing PCs asks for the
  // same rollback, so exactly one rollback follows
  task automatic case_pc_diff_mismatch(int unsigned case_seed);
    start_case("pc_diff_with_mismatch", case_seed);
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    eng_pc_diff_pct = 100;
    eng_mismatch_at_pc_diff = 1;
    close_request();
    for (int i = 0; i < 2000 && !hits.exists("pc_mismatch_OPK_SEQ_CLOSE"); i++) step(1);
    eng_pc_diff_pct = 0;
    eng_mismatch_at_pc_diff = 0;
    wait_until("dual idle", 3000, flag_dual_idle);
    end_case('{"pc_mismatch_OPK_SEQ_CLOSE", "mismatch_during_OPK_SEQ_CLOSE",
               "done_OPK_SEQ_ROLLBACK_OPK_SEQ_OK"});
  endtask

  // A mismatch of the resumed pair between the release of a rollback and its
  // end starts a second rollback once the engine is free
  task automatic case_mismatch_after_release(int unsigned case_seed);
    int takes;
    start_case("mismatch_after_rollback_release", case_seed);
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    for (int i = 0; i < 4; i++) begin
      mismatch();
      while (!(eng_phase == ENG_RELEASED && eng_cmd.op == OPK_SEQ_ROLLBACK)) step(1);
      step(1 + int'($urandom_range(Gap - 3)));
      rollback_req <= 1'b1;
      step(1);
      rollback_req <= 1'b0;
      wait_until("dual idle", 3000, flag_dual_idle);
    end
    takes = hits.exists("take_OPK_SEQ_ROLLBACK") ? hits["take_OPK_SEQ_ROLLBACK"] : 0;
    if (takes != 8) fail("rollbacks taken", "8", $sformatf("%0d", takes));
    end_case('{"mismatch_after_rollback_release"});
  endtask

  // A rollback releases the pair with the offsets of the stagger at its
  // issue, also when STAGGER is written while it runs, and a close keeps the
  // offsets it has. Entry by a
  // MODE write drops core 2, a permanent decision on core 0 drops core 0.
  task automatic case_rollback_stagger(int drop, int unsigned case_seed);
    logic [StaggerW-1:0] previous;
    logic [StaggerW-1:0] next;
    int                  lead;
    int                  second;
    start_case($sformatf("rollback_stagger_drop%0d", drop), case_seed);
    if (drop == NumCores - 1) mode_write(OPK_MODE_DUAL);
    else decision(drop, 1);
    wait_until("entry", 2000, flag_dual);
    lead = lowest_of(~bit_of(drop), 0);
    second = lowest_of(~bit_of(drop), 1);
    previous = stagger;
    for (int i = 0; i < 4; i++) begin
      next = StaggerW'((int'(previous) + 1 + $urandom_range(MaxStagger - 1)) % (MaxStagger + 1));
      stagger = next;
      step(int'($urandom_range(Gap, 30)));
      close_request();
      while (!(m.running && m.run_cmd.op == OPK_SEQ_CLOSE)) step(1);
      wait_until("dual idle", 3000, flag_dual_idle);
      if (offset[lead] != '0 || offset[second] != OffsetW'(previous))
        fail("offsets after a close", $sformatf("0 and %0d", previous), $sformatf(
             "%0d and %0d", offset[lead], offset[second]));
      mismatch();
      while (!(m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK)) step(1);

      // A write while the rollback runs waits for the next command
      step(int'($urandom_range(2, 8)));
      if (!(m.running && m.run_cmd.op == OPK_SEQ_ROLLBACK))
        fail("rollback at the STAGGER write", "still running", "ended");
      stagger = StaggerW'((int'(next) + 1 + $urandom_range(MaxStagger - 1)) % (MaxStagger + 1));
      wait_until("dual idle", 3000, flag_dual_idle);
      if (offset[lead] != '0 || offset[second] != OffsetW'(next))
        fail("offsets after a rollback", $sformatf("0 and %0d", next), $sformatf(
             "%0d and %0d", offset[lead], offset[second]));
      previous = next;
    end
    end_case('{"rollback_new_offsets", "take_OPK_SEQ_CLOSE", "done_OPK_SEQ_ROLLBACK_OPK_SEQ_OK"});
  endtask

  task automatic case_forbidden(int unsigned case_seed);
    start_case("forbidden_inputs", case_seed);
    weight_fault = 2;
    weight_mismatch = 2;
    weight_close = 2;
    weight_mode = 3;
    weight_qactive = 1;
    weight_forbidden = 4;
    rejoin_on_qactive = $urandom_range(1);
    random_mix(60);
    end_case('{});
  endtask

  task automatic case_random(int index, int unsigned case_seed);
    start_case($sformatf("random_%0d", index), case_seed);
    weight_fault = 3;
    weight_perm = 1;
    weight_second = (index % 2 == 0) ? 1 : 0;
    weight_mismatch = 4;
    weight_close = 4;
    weight_mode = 4;
    weight_qactive = 2;
    eng_pc_diff_pct = 5;
    eng_timeout_pct = (index % 3 == 0) ? 2 : 0;
    eng_len_max = 20 + 40 * (index % 4);
    rejoin_on_qactive = $urandom_range(1);
    for (int c = 0; c < NumCores; c++) begin
      pc_delay_max[c] = 5 + 60 * (index % 3);
    end
    random_mix(150);
    end_case('{});
  endtask


  // ==========================================================================
  // Q-Channel answers that change while QREQn is low
  // ==========================================================================

  // A deny after the accept is ignored, and so is the accept withdrawn later.
  // The rejoin raises QREQn on the first answer and waits for the run state.
  task automatic case_deny_after_accept(bit keep_deny, int unsigned case_seed);
    string variant;
    variant = keep_deny ? "held" : "withdrawn";
    start_case($sformatf("deny_after_accept_%s", variant), case_seed);
    for (int c = 0; c < NumCores; c++) pc_policy[c] = PC_ACCEPT;
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    wait_until("accept", 2000, flag_quiesced);
    force_inputs(NumCores - 1, 1);
    step(40);
    if (!keep_deny) begin
      force_inputs(NumCores - 1, ForceRestore);
      step(40);
    end
    if (deny != '0) fail("deny status", "none after an accept", $sformatf("%b", deny));
    if (qreqn[NumCores-1]) fail("QREQn 2", "low until a rejoin", "high");
    if (clk_en[NumCores-1]) fail("clock enable 2", "off", "on");
    let_answer(NumCores - 1);
    mode_write(OPK_MODE_TMR);
    wait_until("rejoin", 4000, flag_tmr_idle);
    end_case('{"forbidden_1_OPK_Q_STOPPED", "rejoin_at_stopped", "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
  endtask

  // An accept after the deny, the deny withdrawn and both inputs back at
  // their run values leave the channel denied with one QCH_DENY code
  task automatic case_accept_after_deny(int unsigned case_seed);
    start_case("accept_after_deny", case_seed);
    for (int c = 0; c < NumCores; c++) pc_policy[c] = PC_DENY;
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    wait_until("deny", 2000, flag_quiesced);
    force_inputs(NumCores - 1, 0);
    step(30);
    force_inputs(NumCores - 1, 2);
    step(30);
    force_inputs(NumCores - 1, ForceRestore);
    step(30);
    if (deny != mask_t'(1) << (NumCores - 1))
      fail("deny status", "core 2 only", $sformatf("%b", deny));
    if (qreqn[NumCores-1]) fail("QREQn 2", "low until a rejoin", "high");
    let_answer(NumCores - 1);
    step(100);
    mode_write(OPK_MODE_TMR);
    wait_until("rejoin", 4000, flag_tmr_idle);
    end_case('{"forbidden_0_OPK_Q_DENIED", "forbidden_2_OPK_Q_DENIED", "rejoin_at_denied",
               "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
  endtask

  // ==========================================================================
  // Loss of the dropped core's run state during a rejoin
  // ==========================================================================

  // Point 0 waits for the command behind a close, 1 to 3 are the halt and copy
  // phases and the release of the rejoin, 4 is after the rejoin in TMR mode.
  // Point 5 is a loss in the copy phase that ends before the release.
  // Before the issue the rejoin waits for the run state again. From the issue
  // on it completes, and the core is resynchronized once its domain runs.
  task automatic case_rejoin_loss(int point, int unsigned case_seed);
    string names[6] = '{"waiting", "halt", "copy", "release", "after", "copy_return"};
    string target;
    int hold;
    start_case($sformatf("rejoin_loss_%s", names[point]), case_seed);
    for (int c = 0; c < NumCores; c++) pc_policy[c] = PC_ACCEPT;
    eng_len_min = (point == 5) ? 120 : 40;
    eng_len_max = (point == 5) ? 160 : 80;
    hold = 400;
    mode_write(OPK_MODE_DUAL);
    wait_until("entry", 2000, flag_dual);
    wait_until("accept", 2000, flag_quiesced);
    if (point == 0) begin
      eng_len_min = 300;
      eng_len_max = 300;
      close_request();
      while (!(eng_phase == ENG_HALT && eng_cmd.op == OPK_SEQ_CLOSE)) step(1);
    end
    mode_write(OPK_MODE_TMR);
    case (point)
      0: begin
        while (m.rejoin != M_REJOIN_WAIT) step(1);
        target = "rejoin_back_to_qch";
      end
      1: begin
        while (!(eng_phase == ENG_HALT && eng_cmd.op == OPK_SEQ_REJOIN && eng_left > 2 * Gap))
          step(1);
        target = "run_lost_dual_M_REJOIN_HALT_ENG_HALT";
      end
      2: begin
        while (!(eng_phase == ENG_COPY && eng_cmd.op == OPK_SEQ_REJOIN && eng_copy_left > 2 * Gap))
          step(1);
        target = "run_lost_dual_M_REJOIN_HALT_ENG_COPY";
      end
      3: begin
        while (!(eng_phase == ENG_RELEASED && eng_cmd.op == OPK_SEQ_REJOIN)) step(1);
        target = "run_lost_tmr";
      end
      5: begin
        while (!(eng_phase == ENG_COPY && eng_cmd.op == OPK_SEQ_REJOIN && eng_copy_left > 60))
          step(1);
        target = "lost_core_held_past_release";
        hold = 10;
      end
      default: begin
        wait_until("rejoin", 4000, flag_tmr_idle);
        target = "run_lost_tmr_M_REJOIN_IDLE_ENG_IDLE";
      end
    endcase
    eng_len_min = 40;
    eng_len_max = 80;
    // Held past the release of the rejoin, so that the core is still lost
    // when the block enters TMR mode, or for a few cycles of the copy phase
    forbidden(NumCores - 1, 1, hold);
    if (point == 5 && !(eng_phase == ENG_COPY && eng_cmd.op == OPK_SEQ_REJOIN))
      fail("loss", "returned within the copy phase", eng_phase.name());
    wait_until("TMR with three cores", 6000, flag_tmr_idle);
    if (vote_mask != '1) fail("vote mask", "111", $sformatf("%b", vote_mask));
    if (point == 0)
      end_case('{target, "done_OPK_SEQ_REJOIN_OPK_SEQ_OK"});
    else
      end_case('{target, "done_OPK_SEQ_REJOIN_OPK_SEQ_OK", "done_OPK_SEQ_RESYNC_OPK_SEQ_OK"});
  endtask

  // ==========================================================================
  // Loss of a run state in TMR mode
  // ==========================================================================

  // Point 0 is a loss on an idle block, 1 a loss during the core's own
  // resynchronization that returns before its release, and 2 a loss during
  // the resynchronization of another core, which is a second fault. The core
  // must not vote from the loss until the release of a resynchronization
  // taken after the loss, and the model checks this every cycle.
  task automatic case_tmr_loss(int core, int point, int unsigned case_seed);
    string names[3] = '{"idle", "own_resync", "other_resync"};
    int kinds[3] = '{0, 1, 3};
    int other;
    start_case($sformatf("tmr_loss_c%0d_%s", core, names[point]), case_seed);
    other = (core + 1) % NumCores;
    eng_len_min = 60;
    eng_len_max = 120;
    if (point == 1) begin
      decision(core, 0);
      while (!(eng_phase == ENG_COPY && eng_cmd.op == OPK_SEQ_RESYNC && eng_copy_left > 40))
        step(1);
    end else if (point == 2) begin
      decision(other, 0);
      while (!(eng_phase == ENG_HALT && eng_cmd.op == OPK_SEQ_RESYNC && eng_left > 20)) step(1);
    end
    forbidden(core, kinds[$urandom_range(2)], (point == 1) ? 10 : int'($urandom_range(20, 200)));
    if (point == 2) begin
      end_case('{"safe_OPK_FAULT_COMMON_CAUSE"});
      return;
    end
    wait_until("TMR with three cores", 6000, flag_tmr_idle);
    if (vote_mask != '1) fail("vote mask", "111", $sformatf("%b", vote_mask));
    if (point == 1 && hits["done_OPK_SEQ_RESYNC_OPK_SEQ_OK"] != 2)
      fail("resynchronizations", "2", $sformatf("%0d", hits["done_OPK_SEQ_RESYNC_OPK_SEQ_OK"]));
    if (point == 1)
      end_case('{"lost_tmr_ENG_COPY", "lost_core_held_past_release", "lost_core_readmitted"});
    else end_case('{"lost_tmr_ENG_IDLE", "lost_core_readmitted", "done_OPK_SEQ_RESYNC_OPK_SEQ_OK"});
  endtask

  // ==========================================================================
  // STATUS in the safe state
  // ==========================================================================

  // The safe state arrives from outside the manager at one point of a
  // sequence. Point 0 is a resynchronization, 1 a rollback, 2 the Q-Channel
  // phase of a rejoin, 3 a pending quiescence request that is then denied and
  // 4 the settle time after an entry, whose quiescence is still requested.
  task automatic case_safe_status(int point, int unsigned case_seed);
    string names[5] = '{"resync", "rollback", "rejoin_qch", "deny", "settle"};
    start_case($sformatf("safe_status_%s", names[point]), case_seed);
    eng_len_min = 60;
    eng_len_max = 100;
    for (int c = 0; c < NumCores; c++) begin
      pc_policy[c] = (point == 3) ? PC_DENY : PC_ACCEPT;
      pc_delay_min[c] = (point inside {2, 3}) ? 200 : 0;
      pc_delay_max[c] = (point inside {2, 3}) ? 300 : 10;
    end
    if (point == 0) begin
      decision(1, 0);
      while (!(eng_phase == ENG_COPY && eng_cmd.op == OPK_SEQ_RESYNC)) step(1);
    end else begin
      mode_write(OPK_MODE_DUAL);
      if (point == 4) begin
        while (!(m.dual && m.quiesce_expected && cycle - m.drop_done < 2)) step(1);
      end else begin
        wait_until("entry", 2000, flag_dual);
        if (point == 3) wait_until("request", 2000, flag_request);
      end
      if (point == 1) begin
        mismatch();
        while (!(eng_phase == ENG_HALT && eng_cmd.op == OPK_SEQ_ROLLBACK)) step(1);
      end
      if (point == 2) begin
        wait_until("accept", 2000, flag_quiesced);
        mode_write(OPK_MODE_TMR);
        while (qreqn[NumCores-1] == 1'b0) step(1);
      end
    end
    wait_slot();
    ext_safe <= 1'b1;
    step(600);
    if (mode != OPK_MODE_SAFE) fail("mode", "safe", mode.name());
    if (point == 2 && run_mask[NumCores-1] != 1'b1)
      fail("core 2 after a rejoin power-up in the safe state", "running", "not running");
    if (point == 3 && !deny[NumCores-1])
      fail("deny status", "set by a deny in the safe state", $sformatf("%b", deny));
    if (point == 4 && qreqn[NumCores-1])
      fail("QREQn 2", "quiescence requested in the safe state", "high");
    end_case('{"safe_checked"});
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int unsigned base;
    if (!$value$plusargs("seed=%d", base)) base = 1;
    trace = $test$plusargs("trace");
    base = base + (Small ? 1000 : 0);
    failures = 0;
    cycle = 0;

    case_resync(base);
    for (int c = 0; c < NumCores; c++) begin
      case_permanent(c, PC_ACCEPT, base + 10 + c);
      case_permanent(c, PC_DENY, base + 20 + c);
    end
    case_mode_dual_deny(base + 30);
    case_second_fault(0, 1, 1, base + 40);
    case_second_fault(2, 0, 1, base + 41);
    case_second_fault(1, 2, 0, base + 42);
    for (int p = 0; p < 4; p++) begin
      case_rejoin_point(p, PC_ACCEPT, base + 50 + p);
      case_rejoin_point(p, PC_DENY, base + 60 + p);
    end
    case_mismatch_in_qch(base + 70);
    case_mode_during(base + 71);
    case_preempt(base + 72);
    case_entry_fault(base + 73);
    case_forbidden(base + 74);
    case_pc_diff(base + 75);
    for (int i = 0; i < 12; i++) case_random(i, base + 100 + i);
    case_pc_diff_mismatch(base + 76);
    case_mismatch_after_release(base + 77);
    for (int c = 0; c < NumCores; c++) case_rollback_stagger(c, base + 140 + c);
    case_deny_after_accept(0, base + 80);
    case_deny_after_accept(1, base + 81);
    case_accept_after_deny(base + 82);
    for (int p = 0; p < 6; p++) case_rejoin_loss(p, base + 83 + p);
    for (int c = 0; c < NumCores; c++)
      for (int p = 0; p < 3; p++) case_tmr_loss(c, p, base + 120 + 3 * c + p);
    for (int p = 0; p < 5; p++) case_safe_status(p, base + 90 + p);

    if (failures != 0) $fatal(1, "mode and power manager unit test failed");
    $finish;
  end

  initial begin
    #4000000;
    $display("RESULT %s_%s FAIL %0d %0d cycle limit", case_name, BuildName, seed, cycle);
    $fatal(1, "cycle limit");
  end

endmodule
