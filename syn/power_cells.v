// ============================================================================
// power_cells.v  Simulation models of the ASAP7 clock gate and macro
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

// ----------------------------------------------------------------------------
// Register file macro
// ----------------------------------------------------------------------------

// Pin names of the Liberty view. The platform Verilog of this macro has other
// pins and ORs the written word into the old one, so it cannot stand in. The
// model follows opk_ram_1r1w: wen_in, wmask_in and ren_in are active high, a
// read returns the word before a write of the same edge, and rdata_out holds
// while ren_in is low.
module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem [0:127];

  // Random start words for the netlist replay, as the RTL run starts them
`ifdef OPK_GATE_RANDOM_INIT
  integer word;
  initial begin
    for (word = 0; word < 128; word = word + 1) mem[word] = {$urandom, $urandom};
    rdata_out = {$urandom, $urandom};
  end
`endif

  always @(posedge wclk)
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);

  always @(posedge rclk)
    if (ren_in) rdata_out <= mem[raddr_in];

endmodule
