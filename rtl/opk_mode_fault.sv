// ============================================================================
// opk_mode_fault.sv  TMR faults, sequence jobs and fault codes
// ============================================================================

module opk_mode_fault
  import opk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,

    // ------------------------------------------------------------------------
    // Mode and cores
    // ------------------------------------------------------------------------
    input logic                active_i,
    input logic                dual_i,
    input logic                safe_i,
    input logic [NumCores-1:0] mask_i,
    input logic [NumCores-1:0] run_i,
    input logic [NumCores-1:0] held_i,
    input logic [CoreIdxW-1:0] dropped_i,

    // ------------------------------------------------------------------------
    // Fault classifier
    // ------------------------------------------------------------------------
    input logic                resync_req_i,
    input logic [CoreIdxW-1:0] resync_core_i,
    input logic                perm_req_i,
    input logic [CoreIdxW-1:0] perm_core_i,
    input logic [NumCores-1:0] permanent_i,

    // ------------------------------------------------------------------------
    // Manager events
    // ------------------------------------------------------------------------
    input logic                issue_i,
    input logic                resync_done_i,
    input logic                entry_done_i,
    input logic                entry_req_i,
    input logic                rejoin_done_i,
    input logic [NumCores-1:0] deny_i,
    input logic                safe_set_i,
    input logic                watchdog_i,

    // ------------------------------------------------------------------------
    // Jobs
    // ------------------------------------------------------------------------
    output logic                resync_due_o,
    output logic                entry_due_o,
    output logic [CoreIdxW-1:0] job_core_o,
    output logic                resync_job_o,
    output logic                job_busy_o,
    output logic                new_fault_o,

    // ------------------------------------------------------------------------
    // Safe-state request and sequence fault codes
    // ------------------------------------------------------------------------
    output logic            safe_req_o,
    output logic            code_busy_o,
    output logic            seq_fault_valid_o,
    output opk_fault_code_t seq_fault_code_o
);

  localparam logic [CoreIdxW-1:0] DefaultDrop = CoreIdxW'(NumCores - 1);

  typedef enum logic [1:0] {
    JOB_NONE   = 2'd0,
    JOB_RESYNC = 2'd1,
    JOB_ENTRY  = 2'd2
  } job_e;

  // Sequence fault code sources, highest priority first
  localparam int unsigned CodeCommon = 0;
  localparam int unsigned CodeWatchdog = 1;
  localparam int unsigned CodeDeny = 2;
  localparam int unsigned CodeResync = CodeDeny + NumCores;
  localparam int unsigned CodeRejoin = CodeResync + 1;
  localparam int unsigned NumCodes = CodeRejoin + 1;

  function automatic opk_fault_code_t seq_code(opk_fault_e kind, logic [CoreIdxW-1:0] core);
    opk_fault_code_t code;
    code      = '0;
    code.kind = kind;
    code.core = core;
    return code;
  endfunction

  // ==========================================================================
  // Faults in TMR mode
  // ==========================================================================

  logic                new_fault;
  logic [CoreIdxW-1:0] new_fault_core;
  logic                new_fault_perm;

  // A classifier decision, a core whose domain left its run state and has
  // not been restored since, or a permanently faulty core back in the mask
  // after a rejoin
  always_comb begin
    new_fault      = 1'b0;
    new_fault_core = OpkCoreNone;
    new_fault_perm = 1'b0;
    if (active_i && !dual_i) begin
      if (perm_req_i) begin
        new_fault      = 1'b1;
        new_fault_core = perm_core_i;
        new_fault_perm = 1'b1;
      end else if (resync_req_i) begin
        new_fault      = 1'b1;
        new_fault_core = resync_core_i;
      end else begin
        for (int c = NumCores - 1; c >= 0; c--) begin
          if (mask_i[c] && (!run_i[c] || held_i[c] || permanent_i[c])) begin
            new_fault      = 1'b1;
            new_fault_core = CoreIdxW'(c);
            new_fault_perm = permanent_i[c];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  job_e                job_q;
  logic [CoreIdxW-1:0] job_core_q;
  logic                job_issued_q;
  logic                fault_q;
  logic [CoreIdxW-1:0] fault_core_q;

  job_e                job_d;
  logic [CoreIdxW-1:0] job_core_d;
  logic                job_issued_d;
  logic                fault_d;
  logic [CoreIdxW-1:0] fault_core_d;
  logic                conflict;

  always_comb begin
    job_d        = job_q;
    job_core_d   = job_core_q;
    job_issued_d = job_issued_q;
    fault_d      = fault_q;
    fault_core_d = fault_core_q;
    conflict     = 1'b0;

    if (issue_i) begin
      job_issued_d = job_q != JOB_NONE;
    end

    if (resync_done_i || entry_done_i) begin
      job_d   = JOB_NONE;
      fault_d = 1'b0;
    end

    // One faulty core at a time
    if (new_fault) begin
      if (fault_q) begin
        if (new_fault_core != fault_core_q) begin
          conflict = 1'b1;
        end
      end else begin
        fault_d      = 1'b1;
        fault_core_d = new_fault_core;
        if (job_q == JOB_NONE) begin
          job_d        = new_fault_perm ? JOB_ENTRY : JOB_RESYNC;
          job_core_d   = new_fault_core;
          job_issued_d = 1'b0;
        end else if (!job_issued_q && !issue_i) begin
          job_core_d = new_fault_core;
        end else if (new_fault_core != job_core_q) begin
          // The entry command already drops core 2, so a fault on a pair core
          // leaves one good core
          conflict = 1'b1;
        end
      end
    end

    if (entry_req_i) begin
      job_d        = JOB_ENTRY;
      job_core_d   = DefaultDrop;
      job_issued_d = 1'b0;
    end
  end

  // The job and fault registers follow a run-state loss in the same cycle.
  // They are loaded in every cycle, because an enable would take the run
  // decode of the Q-Channel controllers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= JOB_NONE;
      job_core_q   <= OpkCoreNone;
      job_issued_q <= 1'b0;
      fault_q      <= 1'b0;
      fault_core_q <= OpkCoreNone;
    end else begin
      job_q        <= job_d;
      job_core_q   <= job_core_d;
      job_issued_q <= job_issued_d;
      fault_q      <= fault_d;
      fault_core_q <= fault_core_d;
    end
  end

  assign resync_due_o = (job_q == JOB_RESYNC) && !job_issued_q;
  assign entry_due_o  = (job_q == JOB_ENTRY) && !job_issued_q;
  assign job_core_o   = job_core_q;
  assign resync_job_o = job_q == JOB_RESYNC;
  assign job_busy_o   = fault_q || (job_q != JOB_NONE);
  assign new_fault_o  = new_fault;

  // ==========================================================================
  // Safe-state request and sequence fault codes
  // ==========================================================================

  logic                                    safe_req_q;
  logic                                    safe_new;
  logic       [NumCodes-1:0]               code_pend_q;
  logic       [NumCodes-1:0]               code_set;
  logic       [NumCodes-1:0]               code_grant;
  logic       [NumCodes-1:0][CoreIdxW-1:0] code_core_q;
  logic       [NumCodes-1:0][CoreIdxW-1:0] code_core_set;
  opk_fault_e [NumCodes-1:0]               code_kind;

  assign safe_new = (safe_set_i || conflict) && !safe_i && !safe_req_q;

  always_comb begin
    code_set                    = '0;
    code_core_set               = code_core_q;
    code_set[CodeCommon]        = safe_new && !watchdog_i;
    code_set[CodeWatchdog]      = safe_new && watchdog_i;
    code_core_set[CodeCommon]   = OpkCoreNone;
    code_core_set[CodeWatchdog] = OpkCoreNone;
    code_set[CodeResync]        = resync_done_i;
    code_core_set[CodeResync]   = job_core_q;
    code_set[CodeRejoin]        = rejoin_done_i;
    code_core_set[CodeRejoin]   = dropped_i;
    for (int c = 0; c < NumCores; c++) begin
      code_set[CodeDeny+c]      = deny_i[c];
      code_core_set[CodeDeny+c] = CoreIdxW'(c);
      code_kind[CodeDeny+c]     = OPK_FAULT_QCH_DENY;
    end
    code_kind[CodeCommon]   = OPK_FAULT_COMMON_CAUSE;
    code_kind[CodeWatchdog] = OPK_FAULT_WATCHDOG;
    code_kind[CodeResync]   = OPK_FAULT_RESYNC_DONE;
    code_kind[CodeRejoin]   = OPK_FAULT_REJOIN_DONE;
  end

  // One code per cycle, lowest source first
  always_comb begin
    code_grant = '0;
    for (int s = NumCodes - 1; s >= 0; s--) begin
      if (code_pend_q[s]) begin
        code_grant    = '0;
        code_grant[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_fault_code_o <= '0;
    end else begin
      for (int s = 0; s < NumCodes; s++) begin
        if (code_grant[s]) begin
          seq_fault_code_o <= seq_code(code_kind[s], code_core_q[s]);
        end
      end
    end
  end

  // Flags of the manager's group
  logic                              safe_req_next;
  logic                              fault_valid_next;
  logic [NumCodes-1:0]               code_pend_next;
  logic [NumCodes-1:0][CoreIdxW-1:0] code_core_next;

  assign safe_req_next = safe_req_q || safe_new;
  assign fault_valid_next = code_grant != '0;
  assign code_pend_next = (code_pend_q & ~code_grant) | code_set;

  for (genvar s = 0; s < NumCodes; s++) begin : g_code_core
    assign code_core_next[s] = (code_core_set[s] & {CoreIdxW{code_set[s]}})
                             | (code_core_q[s] & {CoreIdxW{!code_set[s]}});
  end

  // The manager's enable already covers every cause of a safe-state request,
  // so only the code registers add a term to it
  assign code_busy_o = (fault_valid_next != seq_fault_valid_o) || (code_pend_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_req_q        <= 1'b0;
      code_pend_q       <= '0;
      code_core_q       <= '0;
      seq_fault_valid_o <= 1'b0;
    end else if (load_i) begin
      safe_req_q        <= safe_req_next;
      code_pend_q       <= code_pend_next;
      code_core_q       <= code_core_next;
      seq_fault_valid_o <= fault_valid_next;
    end
  end

  assign safe_req_o = safe_req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the asynchronous reset as their disable condition

  // A held core in TMR mode has its resynchronization or entry due
  for (genvar c = 0; c < NumCores; c++) begin : g_assert_held
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_i[c] && active_i && !dual_i |-> ##[0:2] (job_q != JOB_NONE || !active_i))
    else $error("opk_mode_fault: lost core held out with no sequence due");
  end

  // No flag changes while the manager's enable is low
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_i |-> safe_req_next == safe_req_q && code_pend_next == code_pend_q
      && code_core_next == code_core_q && fault_valid_next == seq_fault_valid_o)
  else $error("opk_mode_fault: flag changed with its enable low");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
