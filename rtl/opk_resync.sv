// ============================================================================
// opk_resync.sv  Sequence engine: stop, halt, checkpoint, restore, release
// ============================================================================

module opk_resync
  import opk_pkg::*;
#(
    parameter  opk_cfg_t    Cfg    = OpkCfgLarge,
    localparam int unsigned Xlen   = Cfg.xlen,
    localparam int unsigned IndexW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Command from the mode and power manager
    // ------------------------------------------------------------------------
    input  logic            seq_valid_i,
    input  opk_seq_cmd_t    seq_cmd_i,
    output logic            seq_ready_o,
    output logic            seq_done_o,
    output opk_seq_result_e seq_result_o,
    output opk_seq_op_e     seq_op_o,
    output logic            seq_busy_o,
    output logic            seq_copying_o,
    output logic            rel_o,

    // ------------------------------------------------------------------------
    // Block status and bus control
    // ------------------------------------------------------------------------
    input  logic                 safe_i,
    input  logic [HangTimeW-1:0] hang_time_i,
    input  logic                 settled_i,
    input  logic                 wr_outstanding_i,
    input  logic                 rd_outstanding_i,
    input  logic                 resp_idle_i,
    input  logic                 hold_empty_i,
    output logic                 hold_release_o,
    output logic                 hold_discard_o,
    output logic                 stop_aw_o,
    output logic                 stop_ar_o,

    // ------------------------------------------------------------------------
    // Per-core commands on the leading timeline
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0] halt_o,
    output logic [NumCores-1:0] resume_o,
    output logic [NumCores-1:0] run_o,
    output logic [NumCores-1:0] out_mask_o,
    input  logic [NumCores-1:0] hold_i,
    input  logic [NumCores-1:0] lost_i,

    // ------------------------------------------------------------------------
    // Core state ports
    // ------------------------------------------------------------------------
    input  logic [NumCores-1:0]               core_halted_i,
    input  logic [NumCores-1:0][    Xlen-1:0] core_resume_pc_i,
    input  logic [NumCores-1:0]               core_resume_priv_i,
    output logic [NumCores-1:0]               core_sw_valid_o,
    output logic [NumCores-1:0][         1:0] core_sw_target_o,
    output logic [NumCores-1:0][CsrAddrW-1:0] core_sw_index_o,
    output logic [NumCores-1:0][    Xlen-1:0] core_sw_value_o,
    output logic [NumCores-1:0]               core_sw_priv_o,
    output logic [NumCores-1:0]               core_inv_o,
    input  logic [NumCores-1:0]               core_inv_done_i,

    // ------------------------------------------------------------------------
    // Shadow state
    // ------------------------------------------------------------------------
    output logic                           sh_capture_o,
    output logic              [  Xlen-1:0] sh_pc_o,
    output logic                           sh_priv_o,
    output logic                           sh_close_o,
    output logic                           sh_rollback_o,
    output logic                           rs_req_o,
    output opk_copy_e                      rs_copy_o,
    output opk_restore_kind_e              rs_kind_o,
    output logic              [IndexW-1:0] rs_index_o,
    input  logic                           rs_valid_i,
    input  logic              [  Xlen-1:0] rs_data_i,
    input  logic                           rs_priv_i,
    output logic                           count_cycle_o
);

  // ==========================================================================
  // Timing
  // ==========================================================================

  localparam int unsigned MaxOffset = 2 * MaxStagger;

  // Lagging cores still transfer for MaxOffset cycles after the leading ready
  // falls, and their slots can wait one window before they are decided
  localparam int unsigned StopGuard = MaxOffset + Cfg.window + 4;

  // An acknowledge can rise together with the last retire record, which
  // reaches the voters a cycle later, so settled is trusted only after the
  // acknowledges have been stable for a few cycles
  localparam int unsigned AckSettle = 3;

  // A reset on the leading timeline reaches core c after its offset plus the
  // reset flop of the input distributor
  localparam int unsigned ResetHold = MaxOffset + 1;
  localparam int unsigned CopyLatency = 4;
  localparam int unsigned CopyStart = ResetHold - CopyLatency;

  // The delay lines must hold no command or response strobe when the manager
  // loads new offsets at the release
  localparam int unsigned QuietCycles = MaxOffset + 1;

  localparam int unsigned CountW = $clog2(StopGuard + 1);
  localparam int unsigned AckCountW = $clog2(AckSettle + 1);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);

  typedef logic [NumCores-1:0] cores_t;

  // States are numbered in the step order of a command
  typedef enum logic [3:0] {
    StIdle       = 4'd0,
    StStop       = 4'd1,
    StHalt       = 4'd2,
    StCheckpoint = 4'd3,
    StDrainHold  = 4'd4,
    StDrain      = 4'd5,
    StReset      = 4'd6,
    StCopy       = 4'd7,
    StRelWait    = 4'd8,
    StRelease    = 4'd9,
    StSettle     = 4'd10
  } state_e;

  // Steps that a command contains
  typedef struct packed {
    logic stop;
    logic halt;
    logic checkpoint;
    logic drain_hold;
    logic reset;
  } steps_t;

  // Next step after the given one, skipping empty steps
  function automatic state_e next_step(state_e from, steps_t steps);
    if ((from < StStop) && steps.stop) begin
      return StStop;
    end
    if ((from < StHalt) && steps.halt) begin
      return StHalt;
    end
    if ((from < StCheckpoint) && steps.checkpoint) begin
      return StCheckpoint;
    end
    if ((from < StDrainHold) && steps.drain_hold) begin
      return StDrainHold;
    end
    if ((from < StDrain) && steps.reset) begin
      return StDrain;
    end
    return StRelWait;
  endfunction

  // Resynchronization count less the hang time
  logic [SeqWatchdogW-1:0] resync_count;

  assign resync_count = (hang_time_i > HangTimeW'(ResyncCount - ResyncFloor))
      ? SeqWatchdogW'(ResyncFloor) : SeqWatchdogW'(ResyncCount) - SeqWatchdogW'(hang_time_i);

  // Cycles from the take to the result of an expired command
  function automatic logic [SeqWatchdogW-1:0] watchdog_of(opk_seq_op_e op);
    case (op)
      OPK_SEQ_RESYNC:                return resync_count;
      OPK_SEQ_ENTRY, OPK_SEQ_REJOIN: return SeqWatchdogW'(EntryCount);
      OPK_SEQ_ROLLBACK:              return SeqWatchdogW'(RollbackCount);
      default:                       return '0;
    endcase
  endfunction

  // ==========================================================================
  // Command acceptance
  // ==========================================================================

  state_e       state_q;
  state_e       state_d;
  logic         idle;
  logic         preemptable;
  logic         take;
  logic         abort;
  logic         expire;
  logic         advance;

  // The manager loads the vote mask of the command itself
  /* verilator lint_off UNUSEDSIGNAL */
  opk_seq_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = (state_q == StIdle);

  steps_t new_steps;
  steps_t cmd_steps;

  assign new_steps = '{
          stop: seq_cmd_i.stop,
          halt: (seq_cmd_i.halt_set | seq_cmd_i.wait_set) != '0,
          checkpoint: seq_cmd_i.checkpoint,
          drain_hold: seq_cmd_i.drain_hold,
          reset: (seq_cmd_i.restore_set | seq_cmd_i.reset_set) != '0
      };

  assign cmd_steps = '{
          stop: cmd_q.stop,
          halt: (cmd_q.halt_set | cmd_q.wait_set) != '0,
          checkpoint: cmd_q.checkpoint,
          drain_hold: cmd_q.drain_hold,
          reset: (cmd_q.restore_set | cmd_q.reset_set) != '0
      };

  // A close or rejoin can be preempted by a rollback until its boundary
  // passes the PC compare
  assign preemptable = ((cmd_q.op == OPK_SEQ_CLOSE) || (cmd_q.op == OPK_SEQ_REJOIN))
                    && ((state_q == StStop) || (state_q == StHalt));

  assign seq_ready_o = idle || (preemptable && !safe_i && (seq_cmd_i.op == OPK_SEQ_ROLLBACK));
  assign take = seq_valid_i && seq_ready_o;
  assign abort = !idle && safe_i;
  assign advance = !take && !abort && !expire;

  // ==========================================================================
  // Step conditions
  // ==========================================================================

  logic   [   CountW-1:0] count_q;
  logic   [AckCountW-1:0] ack_count_q;
  logic   [   QuietW-1:0] quiet_q;
  cores_t                 core_run;
  cores_t                 core_halt_sent;
  logic                   inv_done;
  logic                   copied_q;
  logic                   match_q;
  logic                   stop_q;
  logic                   drained;
  logic                   stop_done;
  logic                   halt_done;
  logic                   wait_any;
  logic                   restore_any;
  logic                   release_any;
  cores_t                 resume_set;
  logic                   release_ok;
  logic                   copy_done;

  assign drained = !wr_outstanding_i && !rd_outstanding_i && (cmd_q.drop_resp || resp_idle_i);
  assign stop_done = (count_q >= CountW'(StopGuard)) && drained;
  assign halt_done = (ack_count_q == AckCountW'(AckSettle)) && settled_i;
  assign wait_any = (cmd_q.wait_set != '0);
  assign restore_any = (cmd_q.restore_set != '0);
  assign release_any = (cmd_q.release_set != '0);
  assign copy_done = copied_q && inv_done;

  // A halted core is resumed only while its acknowledge is visible
  assign resume_set = cmd_q.release_set & core_run & core_halt_sent;
  assign release_ok  = (quiet_q == QuietW'(QuietCycles)) && (!stop_q || drained)
                    && ((resume_set & ~core_halted_i) == '0);

  // ==========================================================================
  // Step sequence
  // ==========================================================================

  logic            finish;
  opk_seq_result_e finish_result;
  opk_seq_op_e     finish_op;
  logic            pass_boundary;
  logic            copy_start;
  logic            rel_start;
  logic            run_start;

  assign pass_boundary = advance && (state_q == StHalt) && halt_done && (!wait_any || match_q);
  assign copy_start    = advance && (state_q == StReset) && restore_any
                      && (count_q == CountW'(CopyStart));
  assign rel_start = advance && (state_q == StRelWait) && release_any && release_ok;
  assign run_start = advance && (state_q == StRelease);

  always_comb begin
    state_d = state_q;
    if (take) begin
      state_d = safe_i ? StIdle : next_step(StIdle, new_steps);
    end else if (abort || expire) begin
      state_d = StIdle;
    end else begin
      case (state_q)
        StStop: begin
          if (stop_done) begin
            state_d = next_step(StStop, cmd_steps);
          end
        end
        StHalt: begin
          if (halt_done) begin
            state_d = (wait_any && !match_q) ? StIdle : next_step(StHalt, cmd_steps);
          end
        end
        StCheckpoint: begin
          state_d = next_step(StCheckpoint, cmd_steps);
        end
        StDrainHold: begin
          if (hold_empty_i && !hold_release_o) begin
            state_d = next_step(StDrainHold, cmd_steps);
          end
        end
        StDrain: begin
          if (!cmd_q.stop || drained) begin
            state_d = StReset;
          end
        end
        StReset: begin
          if (copy_start) begin
            state_d = StCopy;
          end else if (!restore_any && (count_q == CountW'(ResetHold))) begin
            state_d = StRelWait;
          end
        end
        StCopy: begin
          if (copy_done) begin
            state_d = StRelWait;
          end
        end
        StRelWait: begin
          if (!release_any) begin
            state_d = StIdle;
          end else if (release_ok) begin
            state_d = StRelease;
          end
        end
        StRelease: begin
          state_d = StSettle;
        end
        StSettle: begin
          if (count_q == CountW'(MaxOffset)) begin
            state_d = StIdle;
          end
        end
        default: ;
      endcase
    end
  end

  // Command results, one per command taken
  always_comb begin
    finish        = 1'b0;
    finish_result = OPK_SEQ_OK;
    finish_op     = cmd_q.op;
    if (take && !idle) begin
      finish        = 1'b1;
      finish_result = OPK_SEQ_ABORTED;
    end else if (take && safe_i) begin
      finish        = 1'b1;
      finish_result = OPK_SEQ_ABORTED;
      finish_op     = seq_cmd_i.op;
    end else if (abort) begin
      finish        = 1'b1;
      finish_result = OPK_SEQ_ABORTED;
    end else if (expire) begin
      finish        = 1'b1;
      finish_result = OPK_SEQ_TIMEOUT;
    end else if ((state_q == StHalt) && halt_done && wait_any && !match_q) begin
      finish        = 1'b1;
      finish_result = OPK_SEQ_PC_DIFF;
    end else if (!idle && (state_d == StIdle)) begin
      finish = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (take) begin
      cmd_q <= seq_cmd_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic                    enter;
  logic                    all_acked;
  logic                    ack_clear;
  logic [   AckCountW-1:0] ack_count_d;
  logic                    wd_on_q;
  logic                    wd_on_d;
  logic                    wd_count;
  logic [SeqWatchdogW-1:0] wd_q;
  logic                    wd_end_q;

  // The reset hold counts on through the copy
  assign enter = take || ((state_d != state_q) && !((state_q == StReset) && (state_d == StCopy)));
  assign all_acked = ((cmd_q.wait_set & ~core_halted_i) == '0);
  assign expire = wd_on_q && wd_end_q && !idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (enter) begin
      count_q <= '0;
    end else if (count_q != CountW'(StopGuard)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign ack_clear = enter || !all_acked || (state_q != StHalt);
  assign ack_count_d = ack_clear ? '0
                                 : ack_count_q + AckCountW'(ack_count_q != AckCountW'(AckSettle));

  // The watchdog finishes a command exactly its count after the take
  assign wd_count = wd_on_q && !finish && !rel_start;
  assign wd_on_d = take ? (!safe_i && (watchdog_of(seq_cmd_i.op) != '0)) : wd_count;

  // The last count is flagged one cycle ahead, so the expiry, which fans out
  // into the step logic, takes no compare of the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_q     <= '0;
      wd_end_q <= 1'b0;
    end else if (take) begin
      wd_q     <= watchdog_of(seq_cmd_i.op) - 1'b1;
      wd_end_q <= 1'b0;
    end else if (wd_count) begin
      wd_q     <= wd_q - 1'b1;
      wd_end_q <= (wd_q == SeqWatchdogW'(2));
    end
  end

  // ==========================================================================
  // Resume PC compare
  // ==========================================================================

  logic [Xlen-1:0] resume_pc;
  logic            resume_priv;

  opk_resync_pc_cmp #(
      .Cfg(Cfg)
  ) u_pc_cmp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wait_set_i        (cmd_q.wait_set),
      .sample_i          ((state_q == StHalt) && !halt_done),
      .core_resume_pc_i  (core_resume_pc_i),
      .core_resume_priv_i(core_resume_priv_i),
      .match_o           (match_q),
      .pc_o              (resume_pc),
      .priv_o            (resume_priv)
  );

  // ==========================================================================
  // Core commands, vote exclusion and invalidate
  // ==========================================================================

  logic                             core_event;
  logic [NumCores-1:0][OffsetW-1:0] offset;

  opk_resync_cores #(
      .CountW   (CountW),
      .ResetHold(ResetHold)
  ) u_cores (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .safe_i          (safe_i),
      .cmd_i           (cmd_q),
      .take_i          (take),
      .advance_i       (advance),
      .count_i         (count_q),
      .halt_start_i    (enter && (state_d == StHalt)),
      .halt_start_set_i(take ? seq_cmd_i.halt_set : cmd_q.halt_set),
      .reset_step_i    (advance && (state_q == StDrain) && (state_d == StReset)),
      .pass_boundary_i (pass_boundary),
      .run_start_i     (run_start),
      .resume_set_i    (resume_set),
      .settle_i        (state_q == StSettle),
      .hold_i          (hold_i),
      .lost_i          (lost_i),
      .copy_step_i     (state_q == StCopy),
      .halt_o          (halt_o),
      .resume_o        (resume_o),
      .run_o           (core_run),
      .halt_sent_o     (core_halt_sent),
      .line_event_o    (core_event),
      .out_mask_o      (out_mask_o),
      .offset_o        (offset),
      .core_inv_o      (core_inv_o),
      .core_inv_done_i (core_inv_done_i),
      .inv_done_o      (inv_done)
  );

  assign run_o = core_run;

  // ==========================================================================
  // State copy
  // ==========================================================================

  logic copy_busy;
  logic copy_end;

  opk_resync_copy #(
      .Cfg(Cfg)
  ) u_copy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (copy_start),
      .abort_i         (abort || expire),
      .copy_i          (cmd_q.copy),
      .target_i        (cmd_q.restore_set),
      .lost_i          (lost_i),
      .busy_o          (copy_busy),
      .done_o          (copy_end),
      .rs_req_o        (rs_req_o),
      .rs_copy_o       (rs_copy_o),
      .rs_kind_o       (rs_kind_o),
      .rs_index_o      (rs_index_o),
      .rs_valid_i      (rs_valid_i),
      .rs_data_i       (rs_data_i),
      .rs_priv_i       (rs_priv_i),
      .core_sw_valid_o (core_sw_valid_o),
      .core_sw_target_o(core_sw_target_o),
      .core_sw_index_o (core_sw_index_o),
      .core_sw_value_o (core_sw_value_o),
      .core_sw_priv_o  (core_sw_priv_o)
  );

  logic copied_d;

  assign copied_d = !take && (copied_q || copy_end);

  // ==========================================================================
  // Bus stop and line quiet
  // ==========================================================================

  // The leading AW ready opens again during the halt step until every
  // awaited acknowledge is in, so retired stores can be accepted
  logic              aw_open;
  logic              line_event;
  logic              stop_d;
  logic [QuietW-1:0] quiet_d;

  assign aw_open = (state_q == StHalt) && (ack_count_q == '0);
  assign stop_d  = take ? seq_cmd_i.stop
                        : (stop_q && !(run_start && !safe_i)
                           && !(finish && (finish_result == OPK_SEQ_OK)));

  assign stop_aw_o = safe_i || (stop_q && !aw_open);
  assign stop_ar_o = safe_i || stop_q;

  // Counts cycles since the last halt, resume or run change entered the line,
  // or since the last voted transaction of a stopped command
  assign line_event = core_event || (stop_q && (wr_outstanding_i || rd_outstanding_i));
  assign quiet_d = line_event ? '0 : quiet_q + QuietW'(quiet_q != QuietW'(QuietCycles));

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  opk_resync_cycle #(
      .CountW(CountW)
  ) u_cycle (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .idle_i       (idle),
      .rel_start_i  (rel_start),
      .offset_i     (offset),
      .wait_set_i   (cmd_q.wait_set),
      .release_set_i(cmd_q.release_set),
      .stop_step_i  (state_q == StStop),
      .halt_step_i  (state_q == StHalt),
      .count_i      (count_q),
      .run_i        (core_run),
      .halt_sent_i  (core_halt_sent),
      .core_halted_i(core_halted_i),
      .count_cycle_o(count_cycle_o)
  );

  // ==========================================================================
  // Shadow, store-hold and status pulses
  // ==========================================================================

  logic            capture_q;
  logic            close_q;
  logic            release_q;
  logic            discard_q;
  logic            rollback_q;
  logic            rel_q;
  logic            done_q;
  opk_seq_result_e result_q;
  opk_seq_op_e     done_op_q;
  logic            copying_q;
  logic            copying_d;
  logic            step_load;
  logic            rollback_take;
  logic            rollback_rel;
  logic            discard;
  logic            checkpoint;
  logic            copying_set;

  assign rollback_take = take && !safe_i && (seq_cmd_i.op == OPK_SEQ_ROLLBACK);

  // Retire records of the discarded epoch can still reach the shadow state
  // after the take, so the rollback flip is repeated at rel, when the cores
  // are held
  assign rollback_rel = rel_start && (cmd_q.op == OPK_SEQ_ROLLBACK);

  // Held entries are discarded once the stop step has ended, because a write
  // of the discarded epoch that is still in the bus voter would otherwise be
  // held for the next epoch
  assign discard = (rollback_take && !seq_cmd_i.stop)
                || (advance && (cmd_q.op == OPK_SEQ_ROLLBACK) && (state_q == StStop) && stop_done);
  assign checkpoint = advance && (state_q == StCheckpoint);

  assign copying_set = (pass_boundary && ((cmd_q.op == OPK_SEQ_CLOSE)
                                          || (cmd_q.op == OPK_SEQ_REJOIN)))
                    || (!take && !safe_i && enter && (state_d == StHalt)
                        && ((cmd_q.op == OPK_SEQ_RESYNC) || (cmd_q.op == OPK_SEQ_ENTRY)))
                    || (take && !safe_i && (next_step(
      StIdle, new_steps
  ) == StHalt) && ((seq_cmd_i.op == OPK_SEQ_RESYNC) || (seq_cmd_i.op == OPK_SEQ_ENTRY)));

  assign copying_d = (take || (state_d == StIdle)) ? copying_set : (copying_q || copying_set);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q  <= OPK_SEQ_OK;
      done_op_q <= OPK_SEQ_START;
    end else if (finish) begin
      result_q  <= finish_result;
      done_op_q <= finish_op;
    end
  end

  // ==========================================================================
  // Step group
  // ==========================================================================

  // The step state, its flags and pulses share one enable that is high when
  // one of them changes
  assign step_load = (state_d != state_q) || ((pass_boundary && wait_any) != capture_q)
                  || (checkpoint != close_q) || (checkpoint != release_q)
                  || (discard != discard_q) || ((rollback_take || rollback_rel) != rollback_q)
                  || (rel_start != rel_q) || (finish != done_q) || (copying_d != copying_q)
                  || (copied_d != copied_q) || (stop_d != stop_q) || (wd_on_d != wd_on_q)
                  || (ack_count_d != ack_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      capture_q   <= 1'b0;
      close_q     <= 1'b0;
      release_q   <= 1'b0;
      discard_q   <= 1'b0;
      rollback_q  <= 1'b0;
      rel_q       <= 1'b0;
      done_q      <= 1'b0;
      copying_q   <= 1'b0;
      copied_q    <= 1'b0;
      stop_q      <= 1'b0;
      wd_on_q     <= 1'b0;
      ack_count_q <= '0;
    end else if (step_load) begin
      state_q     <= state_d;
      capture_q   <= pass_boundary && wait_any;
      close_q     <= checkpoint;
      release_q   <= checkpoint;
      discard_q   <= discard;
      rollback_q  <= rollback_take || rollback_rel;
      rel_q       <= rel_start;
      done_q      <= finish;
      copying_q   <= copying_d;
      copied_q    <= copied_d;
      stop_q      <= stop_d;
      wd_on_q     <= wd_on_d;
      ack_count_q <= ack_count_d;
    end
  end

  // The quiet count stays out of the step group. Its line event comes late
  // from the bus, and as a group enable it would have to meet the setup time
  // of a clock gate. Its three flops keep a hold mux instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (line_event || (quiet_q != QuietW'(QuietCycles))) begin
      quiet_q <= quiet_d;
    end
  end

  assign sh_capture_o   = capture_q;
  assign sh_pc_o        = resume_pc;
  assign sh_priv_o      = resume_priv;
  assign sh_close_o     = close_q;
  assign sh_rollback_o  = rollback_q;
  assign hold_release_o = release_q;
  assign hold_discard_o = discard_q;
  assign rel_o          = rel_q;

  assign seq_done_o     = done_q;
  assign seq_result_o   = result_q;
  assign seq_op_o       = done_q ? done_op_q : cmd_q.op;
  assign seq_busy_o     = !idle;
  assign seq_copying_o  = copying_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (ResetHold >= CopyLatency)
    else $fatal(1, "opk_resync: copy would start before the reset is sent");
    assert ((EntryCount < (2 ** SeqWatchdogW)) && (ResyncCount < (2 ** SeqWatchdogW)))
    else $fatal(1, "opk_resync: watchdog counter too narrow");
    assert ((ResyncFloor > 2) && (ResyncFloor < ResyncCount) && (RollbackCount > 2))
    else $fatal(1, "opk_resync: watchdog count too short for its end flag");
    assert ((ResyncTail >= SafeTail) && (RollbackTail >= SafeTail))
    else $fatal(1, "opk_resync: watchdog tail shorter than the safe-state path");
  end

  // Cycles since each core's reset was sent, saturating at the hold time
  logic [NumCores-1:0][CountW-1:0] held_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cycles <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        if (core_run[c]) begin
          held_cycles[c] <= '0;
        end else if (held_cycles[c] != CountW'(ResetHold)) begin
          held_cycles[c] <= held_cycles[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    a_write_in_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_sw_valid_o[c] || core_inv_o[c] |-> !core_run[c]
        && held_cycles[c] == CountW'(ResetHold));

    a_release_after_rel :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resume_o[c] || (core_run[c] && !$past(
        core_run[c]
    )) |-> $past(
        rel_o
    ));
  end

  a_release_after_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_o && restore_any |-> copy_done && !copy_busy);

  a_release_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_o |-> $past(
      quiet_q == QuietW'(QuietCycles)
  ));

  a_ready_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_ready_o |-> idle || preemptable);

  a_command_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_valid_i && !seq_ready_o |=> seq_valid_i && $stable(
      seq_cmd_i
  ));

  // Two results in a row only when a take ended one command at once
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_done_o |=> !seq_done_o || $past(
      take, 2
  ));

  a_shadow_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sh_close_o && sh_rollback_o));

  a_capture_before_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sh_close_o |-> $past(
      sh_capture_o
  ) || $past(
      cmd_q.wait_set == '0
  ));

  a_stop_in_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_i |-> stop_aw_o && stop_ar_o);

  // Cycles since the last take, saturating
  logic [SeqWatchdogW-1:0] taken_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_cycles <= '0;
    end else if (take) begin
      taken_cycles <= SeqWatchdogW'(1);
    end else if (taken_cycles != '1) begin
      taken_cycles <= taken_cycles + 1'b1;
    end
  end

  // Count loaded at the last take
  logic [SeqWatchdogW-1:0] wd_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_load_q <= '0;
    end else if (take) begin
      wd_load_q <= watchdog_of(seq_cmd_i.op);
    end
  end

  a_watchdog_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(wd_on_q) |-> $past(take));

  a_watchdog_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && !safe_i && (watchdog_of(
      seq_cmd_i.op
  ) != '0) |=> wd_on_q && (wd_q == wd_load_q - 1'b1));

  // Outside a take the count only steps down by one
  a_watchdog_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_on_q && !$past(
      take
  ) |-> $past(
      wd_on_q
  ) && (wd_q == $past(
      wd_q
  ) - 1'b1));

  a_watchdog_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_on_q |-> wd_q != '0);

  a_watchdog_end_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_end_q == (wd_q == SeqWatchdogW'(1)));

  // The expiry follows the take by the count of its command, whatever the
  // steps did in between
  a_watchdog_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire == (wd_on_q && !idle
      && (taken_cycles == wd_load_q - 1'b1)));

  a_timeout_from_watchdog :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_done_o && (seq_result_o == OPK_SEQ_TIMEOUT) |-> $past(
      expire
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
