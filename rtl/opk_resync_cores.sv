// ============================================================================
// opk_resync_cores.sv  Core commands, vote exclusion and invalidate
// ============================================================================

module opk_resync_cores
  import opk_pkg::*;
#(
    parameter int unsigned CountW    = 5,
    parameter int unsigned ResetHold = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // ------------------------------------------------------------------------
    // Steps of the sequence engine
    // ------------------------------------------------------------------------
    input logic                        safe_i,
    // Only the core sets and offsets of the command are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input opk_seq_cmd_t                cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        take_i,
    input logic                        advance_i,
    input logic         [  CountW-1:0] count_i,
    input logic                        halt_start_i,
    input logic         [NumCores-1:0] halt_start_set_i,
    input logic                        reset_step_i,
    input logic                        pass_boundary_i,
    input logic                        run_start_i,
    input logic         [NumCores-1:0] resume_set_i,
    input logic                        settle_i,
    input logic                        copy_step_i,
    input logic         [NumCores-1:0] hold_i,
    input logic         [NumCores-1:0] lost_i,

    // ------------------------------------------------------------------------
    // Core commands and state
    // ------------------------------------------------------------------------
    output logic [NumCores-1:0]              halt_o,
    output logic [NumCores-1:0]              resume_o,
    output logic [NumCores-1:0]              run_o,
    output logic [NumCores-1:0]              halt_sent_o,
    output logic                             line_event_o,
    output logic [NumCores-1:0]              out_mask_o,
    output logic [NumCores-1:0][OffsetW-1:0] offset_o,
    output logic [NumCores-1:0]              core_inv_o,
    input  logic [NumCores-1:0]              core_inv_done_i,
    output logic                             inv_done_o
);

  localparam int unsigned MaxOffset = 2 * MaxStagger;
  localparam int unsigned InvAnswerTime = 128;
  localparam int unsigned InvAgeW = $clog2(InvAnswerTime + 1);

  typedef logic [NumCores-1:0] cores_t;

  // ==========================================================================
  // Core commands
  // ==========================================================================

  cores_t run_q;
  cores_t halt_sent_q;
  cores_t running;
  cores_t halt_d;
  cores_t resume_d;
  cores_t reset_now;
  cores_t run_d;
  cores_t halt_sent_d;
  cores_t halt_q;
  cores_t resume_q;
  cores_t out_q;
  logic   safe_seen_q;

  assign running = run_q & ~halt_sent_q;

  // The safe state halts every running core once, in place of any command
  always_comb begin
    halt_d = '0;
    if (safe_i && !safe_seen_q) begin
      halt_d = running & ~hold_i;
    end else if (!safe_i && halt_start_i) begin
      halt_d = halt_start_set_i & running & ~hold_i;
    end
  end

  // A core held by the manager after a run-state loss is reset at once and
  // is not released until the manager lets it go
  assign reset_now = (reset_step_i ? (cmd_i.restore_set | cmd_i.reset_set) : '0) | hold_i;
  assign resume_d = (run_start_i && !safe_i) ? resume_set_i & ~hold_i : '0;
  assign run_d = ((run_start_i && !safe_i) ? (run_q | cmd_i.release_set) : run_q) & ~reset_now;
  assign halt_sent_d = (halt_sent_q | halt_d) & ~reset_now & ~resume_d;

  assign halt_o = halt_q;
  assign resume_o = resume_q;
  assign run_o = run_q;
  assign halt_sent_o = halt_sent_q;
  assign line_event_o = (halt_d != '0) || (resume_d != '0) || (run_d != run_q);

  // ==========================================================================
  // Vote exclusion
  // ==========================================================================

  // A core leaves the vote when its reset is sent or when it is halted at a
  // passed boundary. The whole release set returns in the cycle the release
  // reaches the leading core, its offset plus two cycles after rel. A lagging
  // core then votes while still held, so every voter restarts its slot count
  // at one point and the lagging copies simply arrive their offset later.
  logic   [NumCores-1:0][OffsetW-1:0] offset;
  logic   [ OffsetW-1:0]              lead_offset;
  cores_t                             out_d;

  for (genvar c = 0; c < NumCores; c++) begin : g_offset
    assign offset[c] = (cmd_i.offset[c] > OffsetW'(MaxOffset)) ? OffsetW'(MaxOffset)
                                                               : cmd_i.offset[c];
  end

  always_comb begin
    lead_offset = OffsetW'(MaxOffset);
    for (int c = 0; c < NumCores; c++) begin
      if (cmd_i.release_set[c] && (offset[c] < lead_offset)) begin
        lead_offset = offset[c];
      end
    end
  end

  always_comb begin
    out_d = out_q | reset_now;
    if (pass_boundary_i) begin
      out_d = out_d | cmd_i.halt_set | cmd_i.wait_set;
    end
    if (advance_i && settle_i && (count_i == CountW'(lead_offset))) begin
      out_d = out_d & ~cmd_i.release_set;
    end
    out_d = out_d | hold_i;
  end

  assign out_mask_o = out_q;
  assign offset_o   = offset;

  // ==========================================================================
  // Invalidate
  // ==========================================================================

  cores_t               inv_q;
  logic                 inv_sent_q;
  cores_t               inv_wait_q;
  cores_t               inv_owed_q;
  logic   [InvAgeW-1:0] inv_age_q;
  logic                 inv_send;
  cores_t               inv_answer;
  cores_t               inv_d;
  logic                 inv_sent_d;
  cores_t               inv_wait_d;
  cores_t               inv_owed_d;
  logic   [InvAgeW-1:0] inv_age_d;

  // A core that left its run state after the take may have lost its power,
  // so it gets no invalidate and none is awaited from it. Its own
  // resynchronization invalidates it later.
  assign inv_answer = core_inv_done_i & ~inv_q;
  assign inv_send = !take_i && advance_i && copy_step_i && !inv_sent_q && (inv_owed_q == '0)
                 && (count_i >= CountW'(ResetHold - 1));
  assign inv_d = inv_send ? cmd_i.restore_set & ~lost_i : '0;
  assign inv_sent_d = !take_i && (inv_send || inv_sent_q);
  assign inv_wait_d = take_i   ? '0
                    : inv_send ? cmd_i.restore_set & ~lost_i
                               : inv_wait_q & ~inv_answer & ~lost_i;

  // A core dropped from the wait after its invalidate was sent can still
  // answer up to InvAnswerTime cycles later. The next invalidate waits for
  // that answer or that time, so the late answer is never taken for its own.
  assign inv_age_d = (inv_d != '0) ? '0 : inv_age_q + InvAgeW'(inv_age_q != InvAgeW'(InvAnswerTime));
  assign inv_owed_d = (inv_age_d == InvAgeW'(InvAnswerTime)) ? '0 : inv_d | (inv_owed_q & ~inv_answer);

  assign core_inv_o = inv_q;
  assign inv_done_o = inv_sent_q && (inv_wait_q == '0);

  // ==========================================================================
  // Core state group
  // ==========================================================================

  // One enable, high when any of the registers changes
  logic core_load;

  assign core_load = (run_d != run_q) || (halt_sent_d != halt_sent_q) || (halt_d != halt_q)
                  || (resume_d != resume_q) || (safe_i != safe_seen_q) || (out_d != out_q)
                  || (inv_d != inv_q) || (inv_sent_d != inv_sent_q) || (inv_wait_d != inv_wait_q)
                  || (inv_owed_d != inv_owed_q) || (inv_age_d != inv_age_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      halt_sent_q <= '0;
      halt_q      <= '0;
      resume_q    <= '0;
      safe_seen_q <= 1'b0;
      out_q       <= '1;
      inv_q       <= '0;
      inv_sent_q  <= 1'b0;
      inv_wait_q  <= '0;
      inv_owed_q  <= '0;
      inv_age_q   <= InvAgeW'(InvAnswerTime);
    end else if (core_load) begin
      run_q       <= run_d;
      halt_sent_q <= halt_sent_d;
      halt_q      <= halt_d;
      resume_q    <= resume_d;
      safe_seen_q <= safe_i;
      out_q       <= out_d;
      inv_q       <= inv_d;
      inv_sent_q  <= inv_sent_d;
      inv_wait_q  <= inv_wait_d;
      inv_owed_q  <= inv_owed_d;
      inv_age_q   <= inv_age_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < NumCores; c++) begin : g_assert_core
    a_halt_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) halt_o[c] |=> !halt_o[c]);

    a_resume_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resume_o[c] |=> !resume_o[c]);

    a_halt_running :
    assert property (@(posedge clk_i) disable iff (!rst_ni) halt_o[c] |-> run_q[c]);

    a_reset_out_of_vote :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q[c] |-> out_mask_o[c]);

    a_no_inv_after_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lost_i[c] |=> !inv_q[c]);

    a_no_wait_after_loss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lost_i[c] && !take_i |=> !inv_wait_q[c]);
  end

  // No invalidate while an earlier one can still be answered
  a_inv_after_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_d != '0 |-> inv_owed_q == '0);

  // The whole release set returns to the vote in one cycle, on the leading
  // timeline, while the lagging cores are still held. Cores that the
  // manager holds after a run-state loss stay out.
  a_release_set_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_q & ~out_d) != '0 |-> (out_q & ~out_d) == (out_q & cmd_i.release_set & ~hold_i)
      && settle_i && (count_i == CountW'(lead_offset)));

  a_hold_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i != '0 |=> (run_q & $past(
      hold_i
  )) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
