// ============================================================================
// opk_ram_1r1w.sv  One-read one-write RAM wrapper
// ============================================================================

// Read data appears one cycle after the read enable. A read of the address
// written in the same cycle returns the old word.
module opk_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 72,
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

  if (UseMacro) begin : g_macro
    fakeregfile_128x72 u_macro (
        .clk   (clk_i),
        .we_in (we_i),
        .w_addr(waddr_i),
        .wd_in (wdata_i),
        .r_addr(raddr_i),
        .rd_out(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q  [Depth];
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
