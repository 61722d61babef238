// ============================================================================
// opk_secded_pkg.sv  Hsiao SEC-DED code construction
// ============================================================================

package opk_secded_pkg;

  localparam int unsigned SecdedMaxCheckW = 8;
  localparam int unsigned SecdedMaxDataW = 120;

  // Smallest check width whose odd-weight columns of three or more bits
  // cover the data width
  function automatic int unsigned opk_secded_check_w(int unsigned data_w);
    int unsigned check_w;
    check_w = 3;
    while (((32'd1 << (check_w - 1)) - check_w) < data_w) begin
      check_w = check_w + 1;
    end
    return check_w;
  endfunction

  // Columns are taken lightest first so that the check trees stay shallow.
  // Weight-one columns belong to the check bits and are never used here.
  function automatic logic [SecdedMaxCheckW-1:0] opk_secded_column(int unsigned check_w,
                                                                   int unsigned index);
    logic [SecdedMaxCheckW-1:0] column;
    int unsigned found;
    column = '0;
    found  = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 1; value < (32'd1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            column = value[SecdedMaxCheckW-1:0];
          end
          found++;
        end
      end
    end
    return column;
  endfunction

  // Data bits that feed one check bit
  function automatic logic [SecdedMaxDataW-1:0] opk_secded_row(int unsigned data_w,
                                                               int unsigned row);
    logic [SecdedMaxDataW-1:0] mask;
    logic [SecdedMaxCheckW-1:0] column;
    int unsigned check_w;
    check_w = opk_secded_check_w(data_w);
    mask = '0;
    for (int unsigned index = 0; index < data_w; index++) begin
      column = opk_secded_column(check_w, index);
      mask[index] = ((column >> row) & SecdedMaxCheckW'(1)) != '0;
    end
    return mask;
  endfunction

endpackage
