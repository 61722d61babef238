// ============================================================================
// opk_ram_1r1w.sv  One-read one-write RAM wrapper
// ============================================================================

// Read data appears one cycle after the read enable. A read of the address
// written in the same cycle returns the old word.
module opk_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 72,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned TotalBits = Depth * Width;

  // Arrays past the flop threshold become PDK macros in the ASAP7 flow
`ifdef OPK_ASAP7
  localparam bit UseMacro = (TotalBits > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ASAP7 register file macro geometry
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = 7;
  localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;

  if (UseMacro) begin : g_macro
    if (Depth > MacroDepth) begin : g_bad_depth
      $error("opk_ram_1r1w: depth above the ASAP7 register file macro");
    end

    // The platform register file is 64 bits wide. A wider word is split over
    // slices, and the spare columns of the last slice are written as zero.
    logic [Slices*MacroWidth-1:0] wdata_wide;
    logic [Slices*MacroWidth-1:0] rdata_wide;

    assign wdata_wide = (Slices * MacroWidth)'(wdata_i);
    assign rdata_o    = rdata_wide[Width-1:0];

    // wen_in and wmask_in are taken as active high. The Liberty view does
    // not state their polarity, so check it against the macro model.
    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (MacroAddrW'(waddr_i)),
          .wdata_in (wdata_wide[slice*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (MacroAddrW'(raddr_i)),
          .rdata_out(rdata_wide[slice*MacroWidth+:MacroWidth])
      );
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "opk_ram_1r1w: depth below two");
  end
`endif

endmodule
