// ============================================================================
// opk_clock_gate.sv  Integrated clock gate wrapper
// ============================================================================

module opk_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef OPK_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`elsif FORMAL
  // The bounded proofs run every flop on one global clock, which takes no
  // derived clock, so the gate passes the clock on and its enable is left
  // to simulation
  assign clk_o = clk_i;
`else
  // Latch while the clock is low so that the enable cannot glitch the output
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_latched;
`endif

endmodule
