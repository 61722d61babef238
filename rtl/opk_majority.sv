// ============================================================================
// opk_majority.sv  Bitwise two-of-three majority with disagreement masks
// ============================================================================

module opk_majority
  import opk_pkg::*;
#(
    parameter int unsigned Width = 8
) (
    input  logic [NumCores-1:0][Width-1:0] copy_i,
    output logic [   Width-1:0]            maj_o,
    output logic [NumCores-1:0][Width-1:0] diff_o,
    output logic [NumCores-1:0]            differs_o
);

  assign maj_o = (copy_i[0] & copy_i[1]) | (copy_i[0] & copy_i[2]) | (copy_i[1] & copy_i[2]);

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    assign diff_o[c]    = copy_i[c] ^ maj_o;
    assign differs_o[c] = |diff_o[c];
  end

endmodule
