// Neapolis-MBIST top level

module nmb_top
  import nmb_pkg::*;
  import nmb_cfg::*;
(
  // Clock and resets
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic                                         por_n,

  // APB4 slave
  input  logic                                         psel,
  input  logic                                         penable,
  input  logic                                         pwrite,
  input  logic [PADDR_W-1:0]                           paddr,
  input  logic [31:0]                                  pwdata,
  input  logic [3:0]                                   pstrb,
  input  logic [2:0]                                   pprot,
  output logic [31:0]                                  prdata,
  output logic                                         pready,
  output logic                                         pslverr,

  // JTAG
  input  logic                                         tck,
  input  logic                                         trst_n,
  input  logic                                         tms,
  input  logic                                         tdi,
  output logic                                         tdo,
  output logic                                         tdo_en,

  // SoC signals
  output logic                                         irq,
  output logic                                         fault,
  output logic [3:0]                                   fault_code,
  output logic                                         repair_ready,
  output logic                                         repair_error,

  // eFuse array
  output logic [FUSE_AW-1:0]                           fuse_addr,
  output logic [$clog2(FUSE_DW)-1:0]                   fuse_bit,
  output logic                                         fuse_prog,
  output logic                                         fuse_sense,
  input  logic [FUSE_DW-1:0]                           fuse_rdata,

  // Functional ports
  input  logic [NUM_MEMS-1:0]                          func_req,
  input  logic [NUM_MEMS-1:0]                          func_we,
  input  logic [NUM_MEMS-1:0][ADDR_W-1:0]              func_addr,
  input  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0]           func_wdata,
  output logic [NUM_MEMS-1:0][MAX_WIDTH-1:0]           func_rdata,
  output logic [NUM_MEMS-1:0]                          func_busy,

  // Memory ports
  output logic [NUM_MEMS-1:0]                          mem_ce,
  output logic [NUM_MEMS-1:0]                          mem_we,
  output logic [NUM_MEMS-1:0][ADDR_W-1:0]              mem_addr,
  output logic [NUM_MEMS-1:0][MAX_WIDTH-1:0]           mem_wdata,
  input  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0]           mem_rdata,

  // Repair ports
  output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0]          rep_row_en,
  output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr,
  output logic [NUM_MEMS-1:0][SPARE_COLS-1:0]          rep_col_en,
  output logic [NUM_MEMS-1:0][SPARE_COLS-1:0][BIT_W-1:0]   rep_col_bit
);

endmodule
