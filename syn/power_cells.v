// ============================================================================
// power_cells.v  Simulation model of the ASAP7 clock gate
// ============================================================================

// The Liberty view gives ICGx1 as a state table, which Yosys read_liberty
// skips, so the gate-level run takes this model of the same latch and AND.
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latch;

  always_latch
    if (!CLK) enable_latch = ENA | SE;

  assign GCLK = CLK & enable_latch;

endmodule
