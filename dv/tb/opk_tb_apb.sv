// ============================================================================
// opk_tb_apb.sv  APB4 master tasks for register tests
// ============================================================================

module opk_tb_apb #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic               psel_o,
    output logic               penable_o,
    output logic               pwrite_o,
    output logic [  AddrW-1:0] paddr_o,
    output logic [  DataW-1:0] pwdata_o,
    output logic [DataW/8-1:0] pstrb_o,
    output logic [        2:0] pprot_o,
    input  logic [  DataW-1:0] prdata_i,
    input  logic               pready_i,
    input  logic               pslverr_i
);

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // Setup and access phases, waiting for PREADY. The setup phase is driven
  // at once, so a caller just past a clock edge gets it in that cycle.
  task automatic start(input bit write, input logic [AddrW-1:0] addr,
                       input logic [DataW-1:0] wdata, output logic [DataW-1:0] rdata,
                       output bit error);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= '1;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do @(posedge clk_i); while (!pready_i);
    rdata = prdata_i;
    error = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic transfer(input bit write, input logic [AddrW-1:0] addr,
                          input logic [DataW-1:0] wdata, output logic [DataW-1:0] rdata,
                          output bit error);
    @(posedge clk_i);
    start(write, addr, wdata, rdata, error);
  endtask

  // Setup and access phase without waiting for the end, for a reset that
  // cuts the access
  task automatic begin_access(input bit write, input logic [AddrW-1:0] addr,
                              input logic [DataW-1:0] wdata);
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= '1;
    @(posedge clk_i);
    penable_o <= 1'b1;
  endtask

  task automatic idle();
    psel_o <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       output bit error);
    logic [DataW-1:0] unused;
    transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output bit error);
    transfer(1'b0, addr, '0, data, error);
  endtask

endmodule
