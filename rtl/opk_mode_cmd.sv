// ============================================================================
// opk_mode_cmd.sv  Sequence commands of the mode and power manager
// ============================================================================

module opk_mode_cmd
  import opk_pkg::*;
(
    input logic [StaggerW-1:0] stagger_i,

    // ------------------------------------------------------------------------
    // Manager state
    // ------------------------------------------------------------------------
    input logic                             free_i,
    input logic                             started_i,
    input logic                             dual_i,
    input logic                             resync_due_i,
    input logic                             entry_due_i,
    input logic [CoreIdxW-1:0]              job_core_i,
    input logic [NumCores-1:0]              run_i,
    input logic                             rejoin_wait_i,
    input logic [CoreIdxW-1:0]              dropped_i,
    input logic                             close_due_i,
    input logic [NumCores-1:0]              mask_i,
    input logic [NumCores-1:0][OffsetW-1:0] offset_i,

    // ------------------------------------------------------------------------
    // Commands
    // ------------------------------------------------------------------------
    output logic         issue_o,
    output opk_seq_cmd_t issue_cmd_o,
    output opk_seq_cmd_t rollback_cmd_o
);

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

  // Offsets by rank, the cores of the mask first in index order
  function automatic offsets_t rank_offsets(core_mask_t lead, logic [StaggerW-1:0] stagger);
    offsets_t                offsets;
    logic     [CoreIdxW-1:0] rank;
    logic     [ OffsetW-1:0] step;
    rank = '0;
    step = OffsetW'(stagger);
    for (int c = 0; c < NumCores; c++) begin
      if (lead[c]) begin
        offsets[c] = OffsetW'(rank) * step;
        rank       = rank + 1'b1;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      if (!lead[c]) begin
        offsets[c] = OffsetW'(rank) * step;
        rank       = rank + 1'b1;
      end
    end
    return offsets;
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  function automatic opk_seq_cmd_t cmd_start(logic [StaggerW-1:0] stagger);
    opk_seq_cmd_t cmd;
    cmd             = '0;
    cmd.op          = OPK_SEQ_START;
    cmd.release_set = '1;
    cmd.mask        = '1;
    cmd.offset      = rank_offsets('1, stagger);
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_resync(logic [CoreIdxW-1:0] core,
                                              logic [StaggerW-1:0] stagger);
    opk_seq_cmd_t cmd;
    cmd             = '0;
    cmd.op          = OPK_SEQ_RESYNC;
    cmd.stop        = 1'b1;
    cmd.halt_set    = '1;
    cmd.wait_set    = ~core_bit(core);
    cmd.restore_set = '1;
    cmd.copy        = OPK_COPY_LIVE;
    cmd.release_set = '1;
    cmd.mask        = '1;
    cmd.offset      = rank_offsets('1, stagger);
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_entry(logic [CoreIdxW-1:0] drop, core_mask_t powered,
                                             logic [StaggerW-1:0] stagger);
    opk_seq_cmd_t cmd;
    core_mask_t   keep;
    keep            = ~core_bit(drop);
    cmd             = '0;
    cmd.op          = OPK_SEQ_ENTRY;
    cmd.stop        = 1'b1;
    cmd.halt_set    = powered;
    cmd.wait_set    = keep;
    cmd.checkpoint  = 1'b1;
    cmd.reset_set   = core_bit(drop) & powered;
    cmd.release_set = keep;
    cmd.mask        = keep;
    cmd.offset      = rank_offsets(keep, stagger);
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_close(core_mask_t keep, offsets_t offsets);
    opk_seq_cmd_t cmd;
    cmd             = '0;
    cmd.op          = OPK_SEQ_CLOSE;
    cmd.halt_set    = keep;
    cmd.wait_set    = keep;
    cmd.checkpoint  = 1'b1;
    cmd.release_set = keep;
    cmd.mask        = keep;
    cmd.offset      = offsets;
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_rollback(core_mask_t keep, logic [StaggerW-1:0] stagger);
    opk_seq_cmd_t cmd;
    cmd             = '0;
    cmd.op          = OPK_SEQ_ROLLBACK;
    cmd.stop        = 1'b1;
    cmd.drop_resp   = 1'b1;
    cmd.restore_set = keep;
    cmd.copy        = OPK_COPY_VERIFIED;
    cmd.release_set = keep;
    cmd.mask        = keep;
    cmd.offset      = rank_offsets(keep, stagger);
    return cmd;
  endfunction

  function automatic opk_seq_cmd_t cmd_rejoin(core_mask_t keep, logic [StaggerW-1:0] stagger);
    opk_seq_cmd_t cmd;
    cmd             = '0;
    cmd.op          = OPK_SEQ_REJOIN;
    cmd.stop        = 1'b1;
    cmd.halt_set    = keep;
    cmd.wait_set    = keep;
    cmd.checkpoint  = 1'b1;
    cmd.drain_hold  = 1'b1;
    cmd.restore_set = '1;
    cmd.copy        = OPK_COPY_VERIFIED;
    cmd.release_set = '1;
    cmd.mask        = '1;
    cmd.offset      = rank_offsets('1, stagger);
    return cmd;
  endfunction

  // ==========================================================================
  // Next command on a free engine
  // ==========================================================================

  core_mask_t all_cores;
  core_mask_t pair;

  assign all_cores = '1;
  assign pair      = all_cores & ~core_bit(dropped_i);

  always_comb begin
    issue_o     = 1'b0;
    issue_cmd_o = cmd_start(stagger_i);
    if (free_i) begin
      if (!started_i) begin
        issue_o = (run_i == all_cores);
      end else if (!dual_i) begin
        if (resync_due_i && run_i == all_cores) begin
          issue_o     = 1'b1;
          issue_cmd_o = cmd_resync(job_core_i, stagger_i);
        end else if (entry_due_i) begin
          issue_o     = 1'b1;
          issue_cmd_o = cmd_entry(job_core_i, run_i, stagger_i);
        end
      end else if (rejoin_wait_i && run_i[dropped_i]) begin
        issue_o     = 1'b1;
        issue_cmd_o = cmd_rejoin(pair, stagger_i);
      end else if (close_due_i) begin
        issue_o     = 1'b1;
        issue_cmd_o = cmd_close(mask_i, offset_i);
      end
    end
  end

  // A rollback resets the pair, so it takes the stagger like a rejoin. Only a
  // close resumes the pair with the offsets it has.
  assign rollback_cmd_o = cmd_rollback(mask_i, stagger_i);

endmodule
