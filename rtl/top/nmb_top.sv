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

  // Power-on reset also resets the whole clk domain
  logic clk_rst_n;

  assign clk_rst_n = rst_n && por_n;

  // Central units
  nmb_cmd_if  cmd_bus ();
  nmb_reg_if  reg_bus ();
  nmb_ring_if ring_bus ();

  logic fault_clear;
  logic [23:0] watchdog_limit;
  logic [15:0] fuse_prog_time;
  logic [15:0] fuse_sense_time;
  logic [3:0] fuse_retry_limit;
  logic central_protocol_error;

  // Drive the outputs of units not yet built to their idle values
  assign fault        = 1'b0;
  assign fault_code   = FAULT_NONE;
  assign repair_error = 1'b0;
  assign fuse_addr    = '0;
  assign fuse_bit     = '0;
  assign fuse_prog    = 1'b0;
  assign fuse_sense   = 1'b0;

  // Report the repair as loaded once reset ends, as there is no fuse load yet
  always_ff @(posedge clk) begin
    if (!clk_rst_n) begin
      repair_ready <= 1'b0;
    end else begin
      repair_ready <= 1'b1;
    end
  end

  nmb_host u_host (
      .clk         (clk),
      .rst_n       (clk_rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .tdi         (tdi),
      .tdo         (tdo),
      .tdo_en      (tdo_en),
      .irq         (irq),
      .fault       (fault),
      .fault_code  (fault_code),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .sched       (cmd_bus.host),
      .regs        (reg_bus.host)
  );

  nmb_sched u_sched (
      .clk         (clk),
      .rst_n       (clk_rst_n),
      .cmd         (cmd_bus.sched),
      .regs        (reg_bus.sched),
      .ring        (ring_bus.sched),
      .fault       (fault),
      .fault_code  (fault_code),
      .fault_clear (fault_clear),
      .fault_abort (1'b0),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .watchdog    (watchdog_limit),
      .fuse_prog   (fuse_prog_time),
      .fuse_sense  (fuse_sense_time),
      .fuse_retry  (fuse_retry_limit)
  );

  // Ring hops: ring_hop[g] enters node g, ring_hop[NUM_GROUPS] returns to the centre
  nmb_link_pkg::lane_t ring_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] stop_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] idle_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] fault_hop[NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] node_protocol_error;

  assign idle_hop[0]  = '0;
  assign fault_hop[0] = '0;

  nmb_link_central u_link (
      .clk           (clk),
      .rst_n         (clk_rst_n),
      .ring          (ring_bus.link),
      .ring_out      (ring_hop[0]),
      .ring_in       (ring_hop[NUM_GROUPS]),
      .stop_out      (stop_hop[0]),
      .idle_in       (idle_hop[NUM_GROUPS]),
      .fault_in      (fault_hop[NUM_GROUPS]),
      .protocol_error(central_protocol_error)
  );

  // Repair chain through every collar, idle until the repair unit is built
  logic [NUM_MEMS:0] chain;

  assign chain[0] = 1'b0;

  // Groups and their collars
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    nmb_job_if  job_bus ();
    nmb_tbus_if tbus ();
    nmb_rbus_if rbus[COLLARS_PER_GROUP] ();

    nmb_link_node #(
        .GROUP(g)
    ) u_node (
        .clk           (clk),
        .rst_n         (clk_rst_n),
        .ring_in       (ring_hop[g]),
        .ring_out      (ring_hop[g+1]),
        .stop_in       (stop_hop[g]),
        .stop_out      (stop_hop[g+1]),
        .idle_in       (idle_hop[g]),
        .idle_out      (idle_hop[g+1]),
        .fault_in      (fault_hop[g]),
        .fault_out     (fault_hop[g+1]),
        .job           (job_bus.node),
        .protocol_error(node_protocol_error[g])
    );

    nmb_group #(
        .GROUP(g)
    ) u_group (
        .clk  (clk),
        .rst_n(clk_rst_n),
        .job  (job_bus.group),
        .tbus (tbus.group),
        .rbus (rbus)
    );

    for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
      localparam int unsigned MEM = g * COLLARS_PER_GROUP + c;

      nmb_collar #(
          .MEM(MEM)
      ) u_collar (
          .clk          (clk),
          .rst_n        (clk_rst_n),
          .por_n        (por_n),
          .tbus         (tbus.collar),
          .rbus         (rbus[c].collar),
          .func_req     (func_req[MEM]),
          .func_we      (func_we[MEM]),
          .func_addr    (func_addr[MEM]),
          .func_wdata   (func_wdata[MEM]),
          .func_rdata   (func_rdata[MEM]),
          .func_busy    (func_busy[MEM]),
          .mem_ce       (mem_ce[MEM]),
          .mem_we       (mem_we[MEM]),
          .mem_addr     (mem_addr[MEM]),
          .mem_wdata    (mem_wdata[MEM]),
          .mem_rdata    (mem_rdata[MEM]),
          .rep_row_en   (rep_row_en[MEM]),
          .rep_row_addr (rep_row_addr[MEM]),
          .rep_col_en   (rep_col_en[MEM]),
          .rep_col_bit  (rep_col_bit[MEM]),
          .chain_capture(1'b0),
          .chain_shift  (1'b0),
          .chain_update (1'b0),
          .chain_in     (chain[MEM]),
          .chain_out    (chain[MEM+1])
      );
    end
  end

endmodule
