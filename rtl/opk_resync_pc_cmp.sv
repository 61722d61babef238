// ============================================================================
// opk_resync_pc_cmp.sv  Resume PC compare of the awaited cores
// ============================================================================

module opk_resync_pc_cmp
  import opk_pkg::*;
#(
    parameter  opk_cfg_t    Cfg  = OpkCfgLarge,
    localparam int unsigned Xlen = Cfg.xlen
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCores-1:0]           wait_set_i,
    input logic                          sample_i,
    input logic [NumCores-1:0][Xlen-1:0] core_resume_pc_i,
    input logic [NumCores-1:0]           core_resume_priv_i,

    output logic            match_o,
    output logic [Xlen-1:0] pc_o,
    output logic            priv_o
);

  // ==========================================================================
  // Compare
  // ==========================================================================

  logic            match;
  logic [Xlen-1:0] lead_pc;
  logic            lead_priv;
  logic            match_q;
  logic [Xlen-1:0] pc_q;
  logic            priv_q;

  always_comb begin
    match = 1'b1;
    for (int a = 0; a < NumCores; a++) begin
      for (int b = a + 1; b < NumCores; b++) begin
        if (wait_set_i[a] && wait_set_i[b]
            && ((core_resume_pc_i[a] != core_resume_pc_i[b])
                || (core_resume_priv_i[a] != core_resume_priv_i[b]))) begin
          match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    lead_pc   = core_resume_pc_i[NumCores-1];
    lead_priv = core_resume_priv_i[NumCores-1];
    for (int c = NumCores - 2; c >= 0; c--) begin
      if (wait_set_i[c]) begin
        lead_pc   = core_resume_pc_i[c];
        lead_priv = core_resume_priv_i[c];
      end
    end
  end

  // The compared values freeze in the cycle of the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
    end else if (sample_i) begin
      match_q <= match;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_i) begin
      pc_q   <= lead_pc;
      priv_q <= lead_priv;
    end
  end

  assign match_o = match_q;
  assign pc_o    = pc_q;
  assign priv_o  = priv_q;

endmodule
