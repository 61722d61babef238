// ============================================================================
// opk_first_bit.sv  Lowest set bit index and multi-bit flag
// ============================================================================

module opk_first_bit #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned IndexW = 8,
    localparam int unsigned Levels = $clog2(Width),
    localparam int unsigned Leaves = 1 << Levels
) (
    input  logic [ Width-1:0] mask_i,
    output logic              any_o,
    output logic              multi_o,
    output logic [IndexW-1:0] index_o
);

  if (Width < 2 || IndexW < Levels) begin : g_bad_width
    $error("opk_first_bit: width below two or index too narrow");
  end

  // Binary tree, lower half wins at every node
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;
    localparam int unsigned NodeIndexW = (l > 0) ? l : 1;

    logic [Nodes-1:0] any;
    logic [Nodes-1:0] multi;

    if (l == 0) begin : g_leaf
      assign any   = Leaves'(mask_i);
      assign multi = '0;
    end else begin : g_node
      logic [Nodes-1:0][NodeIndexW-1:0] index;

      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        logic lo_any;
        logic hi_any;

        assign lo_any   = g_level[l-1].any[2*n];
        assign hi_any   = g_level[l-1].any[2*n+1];
        assign any[n]   = lo_any | hi_any;
        assign multi[n] = g_level[l-1].multi[2*n] | g_level[l-1].multi[2*n+1] | (lo_any & hi_any);

        if (l == 1) begin : g_first
          assign index[n] = hi_any & !lo_any;
        end else begin : g_upper
          assign index[n] = lo_any ? {1'b0, g_level[l-1].g_node.index[2*n]} :
                                     {1'b1, g_level[l-1].g_node.index[2*n+1]};
        end
      end
    end
  end

  assign any_o   = g_level[Levels].any[0];
  assign multi_o = g_level[Levels].multi[0];
  always_comb begin
    index_o = '0;
    if (any_o) begin
      index_o[Levels-1:0] = g_level[Levels].g_node.index[0];
    end
  end

endmodule
