// ============================================================================
// opk_delay_line.sv  Tapped delay line with change-enabled stages
// ============================================================================

module opk_delay_line #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 6
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Width-1:0]            d_i,
    output logic [  Depth:0][Width-1:0] tap_o
);

  logic [Depth-1:0][Width-1:0] stage_q;

  assign tap_o[0] = d_i;

  // A stage loads only when its input differs from what it holds, so an
  // idle or steady line gets no clock edges. The stage gates sit behind one
  // gate that opens while any stage is about to change.
  logic [Depth-1:0] stage_change;
  logic             line_clk;

  opk_clock_gate u_line_clock_gate (
      .clk_i    (clk_i),
      .en_i     (stage_change != '0),
      .test_en_i(1'b0),
      .clk_o    (line_clk)
  );

  for (genvar s = 0; s < Depth; s++) begin : g_stage
    logic [Width-1:0] stage_d;

    if (s == 0) begin : g_head
      assign stage_d = d_i;
    end else begin : g_body
      assign stage_d = stage_q[s-1];
    end

    assign stage_change[s] = stage_d != stage_q[s];

    always_ff @(posedge line_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[s] <= '0;
      end else if (stage_change[s]) begin
        stage_q[s] <= stage_d;
      end
    end

    assign tap_o[s+1] = stage_q[s];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset synchronously, which is intended here
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "opk_delay_line: depth below one");
  end

  for (genvar s = 1; s < Depth; s++) begin : g_assert_shift
    a_shift :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> stage_q[s] == $past(
        stage_q[s-1]
    ));
  end

  a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> stage_q[0] == $past(
      d_i
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
