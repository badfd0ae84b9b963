// APB bus of the top-level testbench

interface tb_apb_if (
    input logic clk
);
  import nmb_pkg::*;

  logic               psel;
  logic               penable;
  logic               pwrite;
  logic [PADDR_W-1:0] paddr;
  logic [31:0]        pwdata;
  logic [3:0]         pstrb;
  logic [2:0]         pprot;
  logic [31:0]        prdata;
  logic               pready;
  logic               pslverr;
endinterface
