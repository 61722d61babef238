// ============================================================================
// opk_secded_enc.sv  Hsiao SEC-DED encoder
// ============================================================================

// Codeword layout is {check, data}. The all-zero word is a valid codeword.
module opk_secded_enc
  import opk_secded_pkg::*;
#(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = opk_secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  logic [CheckW-1:0] check;

  for (genvar row = 0; row < CheckW; row++) begin : g_row
    localparam logic [SecdedMaxDataW-1:0] RowFull = opk_secded_row(DataW, row);
    localparam logic [DataW-1:0] Row = RowFull[DataW-1:0];

    assign check[row] = ^(data_i & Row);
  end

  assign code_o = {check, data_i};

  // --------------------------------------------------------------------------
  // Elaboration checks
  // --------------------------------------------------------------------------

  if (DataW > SecdedMaxDataW) begin : g_width_check
    $error("opk_secded_enc: data width above the code table");
  end

endmodule
