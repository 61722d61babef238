// ============================================================================
// opk_secded_dec.sv  Hsiao SEC-DED decoder and corrector
// ============================================================================

module opk_secded_dec
  import opk_secded_pkg::*;
#(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = opk_secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o
);

  logic [ DataW-1:0] data;
  logic [CheckW-1:0] check;
  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic              check_hit;

  assign data  = code_i[DataW-1:0];
  assign check = code_i[CodeW-1:DataW];

  // Syndrome
  for (genvar row = 0; row < CheckW; row++) begin : g_row
    localparam logic [SecdedMaxDataW-1:0] RowFull = opk_secded_row(DataW, row);
    localparam logic [DataW-1:0] Row = RowFull[DataW-1:0];

    assign syndrome[row] = check[row] ^ (^(data & Row));
  end

  // Correction
  for (genvar index = 0; index < DataW; index++) begin : g_bit
    localparam logic [SecdedMaxCheckW-1:0] ColumnFull = opk_secded_column(CheckW, index);
    localparam logic [CheckW-1:0] Column = ColumnFull[CheckW-1:0];

    assign flip[index] = (syndrome == Column);
  end

  assign data_o = data ^ flip;

  // Classification
  assign check_hit = (|syndrome) && ((syndrome & (syndrome - CheckW'(1))) == '0);
  assign single_o = (|flip) | check_hit;
  assign double_o = (|syndrome) & ~single_o;

  // --------------------------------------------------------------------------
  // Elaboration checks
  // --------------------------------------------------------------------------

  if (DataW > SecdedMaxDataW) begin : g_width_check
    $error("opk_secded_dec: data width above the code table");
  end

endmodule
