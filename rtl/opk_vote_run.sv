// ============================================================================
// opk_vote_run.sv  Vote mask gated by the run state decode
// ============================================================================

module opk_vote_run
  import opk_pkg::*;
(
    input  logic [NumCores-1:0] qreqn_i,
    input  logic [NumCores-1:0] qacceptn_i,
    input  logic [NumCores-1:0] qdeny_i,
    input  logic                safe_i,
    input  logic [NumCores-1:0] safe_mask_i,
    input  logic [NumCores-1:0] live_mask_i,
    output logic [NumCores-1:0] vote_o
);

  assign vote_o = qreqn_i & qacceptn_i & ~qdeny_i & (safe_i ? safe_mask_i : live_mask_i);

endmodule
