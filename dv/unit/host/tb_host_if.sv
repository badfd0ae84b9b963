// Host testbench pins

interface tb_host_if (
    input logic clk
);
  import nmb_pkg::*;

  longint cycle;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [PADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

  logic irq;
  logic fault;
  logic [3:0] fault_code;
  logic repair_ready;
  logic repair_error;
endinterface
