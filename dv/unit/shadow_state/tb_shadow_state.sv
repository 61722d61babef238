// ============================================================================
// tb_shadow_state.sv  Shadow state unit testbench top, both builds
// ============================================================================

module tb_shadow_state;
  import opk_pkg::*;

  logic large_done;
  logic small_done;
  logic small_start;
  int   large_failed;
  int   small_failed;

  // Builds run one after the other so that the result lines stay grouped
  shadow_state_bench #(
      .Build(OPK_BUILD_LARGE)
  ) u_large (
      .start_i (1'b1),
      .done_o  (large_done),
      .failed_o(large_failed)
  );

  assign small_start = large_done;

  shadow_state_bench #(
      .Build(OPK_BUILD_SMALL)
  ) u_small (
      .start_i (small_start),
      .done_o  (small_done),
      .failed_o(small_failed)
  );

  initial begin
    wait (large_done && small_done);
    if (large_failed + small_failed != 0) begin
      $fatal(1, "%0d shadow state cases failed", large_failed + small_failed);
    end
    $finish;
  end

endmodule
