// Neapolis-MBIST top level

module nmb_top
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    // Clock and resets
    input logic clk,
    input logic rst_n,
    input logic por_n,

    // APB4 slave
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [PADDR_W-1:0] paddr,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,

    // JTAG
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // SoC signals
    output logic       irq,
    output logic       fault,
    output logic [3:0] fault_code,
    output logic       repair_ready,
    output logic       repair_error,

    // eFuse array
    output logic [        FUSE_AW-1:0] fuse_addr,
    output logic [$clog2(FUSE_DW)-1:0] fuse_bit,
    output logic                       fuse_prog,
    output logic                       fuse_sense,
    input  logic [        FUSE_DW-1:0] fuse_rdata,

    // Functional ports
    input  logic [NUM_MEMS-1:0]                func_req,
    input  logic [NUM_MEMS-1:0]                func_we,
    input  logic [NUM_MEMS-1:0][   ADDR_W-1:0] func_addr,
    input  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] func_wdata,
    output logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] func_rdata,
    output logic [NUM_MEMS-1:0]                func_busy,

    // Memory ports
    output logic [NUM_MEMS-1:0]                mem_ce,
    output logic [NUM_MEMS-1:0]                mem_we,
    output logic [NUM_MEMS-1:0][   ADDR_W-1:0] mem_addr,
    output logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] mem_wdata,
    input  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] mem_rdata,

    // Repair ports
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0]              rep_row_en,
    output logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr,
    output logic [NUM_MEMS-1:0][SPARE_COLS-1:0]              rep_col_en,
    output logic [NUM_MEMS-1:0][SPARE_COLS-1:0][  BIT_W-1:0] rep_col_bit
);

  // Reset tree. The ports feed only the root flops, and every unit takes its
  // reset from leaf flops of its own, so each reset net runs from flop to flop
  // and every unit leaves reset in the same cycle, RESET_DELAY cycles late.
  logic port_rst_n;
  logic root_rst_n;
  logic root_por_n;

  assign port_rst_n = rst_n && por_n;

  nmb_reset_stage u_root_reset (
      .clk      (clk),
      .reset_in (port_rst_n),
      .reset_out(root_rst_n)
  );

  nmb_reset_stage u_root_por (
      .clk      (clk),
      .reset_in (por_n),
      .reset_out(root_por_n)
  );

  // Leaves of the central units
  logic host_rst_n;
  logic sched_rst_n;
  logic shadow_rst_n;
  logic repair_rst_n;
  logic repair_por_n;
  logic safe_rst_n;
  logic link_rst_n;

  nmb_reset_stage u_host_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(host_rst_n)
  );

  nmb_reset_stage u_sched_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(sched_rst_n)
  );

  nmb_reset_stage u_shadow_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(shadow_rst_n)
  );

  nmb_reset_stage u_repair_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(repair_rst_n)
  );

  nmb_reset_stage u_repair_por (
      .clk      (clk),
      .reset_in (root_por_n),
      .reset_out(repair_por_n)
  );

  nmb_reset_stage u_safe_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(safe_rst_n)
  );

  nmb_reset_stage u_link_reset (
      .clk      (clk),
      .reset_in (root_rst_n),
      .reset_out(link_rst_n)
  );

  // Leaves of the groups, filled in each group below
  logic [NUM_GROUPS-1:0] stage_rst_n;
  logic [NUM_GROUPS-1:0] node_rst_n;
  logic [NUM_GROUPS-1:0] group_rst_n;
  logic [NUM_GROUPS-1:0] march_rst_n;
  logic [NUM_GROUPS-1:0] march_shadow_rst_n;
  logic [  NUM_MEMS-1:0] collar_rst_n;
  logic [  NUM_MEMS-1:0] collar_por_n;

  // Central units
  nmb_cmd_if cmd_bus ();
  nmb_reg_if reg_bus ();
  nmb_ring_if ring_bus ();
  nmb_repair_if repair_bus ();

  logic fault_clear;
  logic fault_abort;
  fault_e primary_fault_code;
  fault_e shadow_fault_code;
  logic [WATCHDOG_W-1:0] watchdog_limit;
  logic [15:0] fuse_prog_time;
  logic [15:0] fuse_sense_time;
  logic [7:0] fuse_retry_limit;
  logic [31:0] fuse_status;
  logic central_protocol_error;

  nmb_host u_host (
      .clk         (clk),
      .rst_n       (host_rst_n),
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
      .rst_n       (sched_rst_n),
      .cmd         (cmd_bus.sched),
      .regs        (reg_bus.sched),
      .ring        (ring_bus.sched),
      .repair      (repair_bus.sched),
      .fault       (fault),
      .fault_code  (primary_fault_code),
      .fault_clear (fault_clear),
      .fault_abort (fault_abort),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .fuse_status (fuse_status),
      .watchdog    (watchdog_limit),
      .fuse_prog   (fuse_prog_time),
      .fuse_sense  (fuse_sense_time),
      .fuse_retry  (fuse_retry_limit)
  );

  // Repair unit

  logic repair_capture;
  logic repair_shift;
  logic repair_update;

  // Chain data: chain[0] leaves the repair unit, chain[NUM_MEMS] returns to it
  logic [NUM_MEMS:0] chain;

  nmb_repair u_repair (
      .clk            (clk),
      .rst_n          (repair_rst_n),
      .por_n          (repair_por_n),
      .repair         (repair_bus.repair),
      .chain_capture  (repair_capture),
      .chain_shift    (repair_shift),
      .chain_update   (repair_update),
      .chain_out      (chain[0]),
      .chain_in       (chain[NUM_MEMS]),
      .fuse_addr      (fuse_addr),
      .fuse_bit       (fuse_bit),
      .fuse_prog      (fuse_prog),
      .fuse_sense     (fuse_sense),
      .fuse_rdata     (fuse_rdata),
      .fuse_prog_time (fuse_prog_time),
      .fuse_sense_time(fuse_sense_time),
      .fuse_retry     (fuse_retry_limit),
      .fuse_status    (fuse_status),
      .repair_ready   (repair_ready),
      .repair_error   (repair_error)
  );

  // Second scheduler in lockstep, its outputs seen only by the safety unit
  nmb_cmd_if  cmd_shadow ();
  nmb_reg_if  reg_shadow ();
  nmb_ring_if ring_shadow ();
  nmb_repair_if repair_shadow ();

  logic shadow_fault_clear;
  logic [WATCHDOG_W-1:0] shadow_watchdog;
  logic [15:0] shadow_fuse_prog;
  logic [15:0] shadow_fuse_sense;
  logic [7:0] shadow_fuse_retry;

  assign cmd_shadow.cmd_valid     = cmd_bus.cmd_valid;
  assign cmd_shadow.cmd           = cmd_bus.cmd;
  assign cmd_shadow.cmd_killed    = cmd_bus.cmd_killed;
  assign cmd_shadow.cmd_level     = cmd_bus.cmd_level;
  assign cmd_shadow.abort         = cmd_bus.abort;
  assign cmd_shadow.status_req    = cmd_bus.status_req;
  assign cmd_shadow.res_ready     = cmd_bus.res_ready;
  assign cmd_shadow.res_level     = cmd_bus.res_level;
  assign cmd_shadow.jtag_overflow = cmd_bus.jtag_overflow;
  assign reg_shadow.setup         = reg_bus.setup;
  assign reg_shadow.setup_addr    = reg_bus.setup_addr;
  assign reg_shadow.setup_data    = reg_bus.setup_data;
  assign reg_shadow.wr_valid      = reg_bus.wr_valid;
  assign reg_shadow.rd_valid      = reg_bus.rd_valid;
  assign ring_shadow.dn_ready      = ring_bus.dn_ready;
  assign ring_shadow.dn_ready_next = ring_bus.dn_ready_next;
  assign ring_shadow.up_valid      = ring_bus.up_valid;
  assign ring_shadow.up_group      = ring_bus.up_group;
  assign ring_shadow.up_kind       = ring_bus.up_kind;
  assign ring_shadow.up_payload    = ring_bus.up_payload;
  assign ring_shadow.idle          = ring_bus.idle;
  assign ring_shadow.unreachable   = ring_bus.unreachable;
  assign repair_shadow.rd_ready      = repair_bus.rd_ready;
  assign repair_shadow.rd_data_valid = repair_bus.rd_data_valid;
  assign repair_shadow.rd_data       = repair_bus.rd_data;
  assign repair_shadow.wr_ready      = repair_bus.wr_ready;
  assign repair_shadow.op_ready      = repair_bus.op_ready;
  assign repair_shadow.done          = repair_bus.done;
  assign repair_shadow.done_code     = repair_bus.done_code;
  assign repair_shadow.done_info     = repair_bus.done_info;
  assign repair_shadow.ready         = repair_bus.ready;
  assign repair_shadow.error         = repair_bus.error;

  nmb_sched u_sched_shadow (
      .clk         (clk),
      .rst_n       (shadow_rst_n),
      .cmd         (cmd_shadow.sched),
      .regs        (reg_shadow.sched),
      .ring        (ring_shadow.sched),
      .repair      (repair_shadow.sched),
      .fault       (fault),
      .fault_code  (shadow_fault_code),
      .fault_clear (shadow_fault_clear),
      .fault_abort (fault_abort),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .fuse_status (fuse_status),
      .watchdog    (shadow_watchdog),
      .fuse_prog   (shadow_fuse_prog),
      .fuse_sense  (shadow_fuse_sense),
      .fuse_retry  (shadow_fuse_retry)
  );

  // Central safety unit
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_hop[NUM_GROUPS+1];

  assign fault_hop[0] = '0;

  nmb_safe_sched u_safe (
      .clk                (clk),
      .rst_n              (safe_rst_n),
      .primary_cmd        (cmd_bus.monitor),
      .primary_regs       (reg_bus.monitor),
      .primary_ring       (ring_bus.monitor),
      .primary_repair     (repair_bus.monitor),
      .primary_fault_clear(fault_clear),
      .primary_watchdog   (watchdog_limit),
      .primary_fuse_prog  (fuse_prog_time),
      .primary_fuse_sense (fuse_sense_time),
      .primary_fuse_retry (fuse_retry_limit),
      .shadow_cmd         (cmd_shadow.monitor),
      .shadow_regs        (reg_shadow.monitor),
      .shadow_ring        (ring_shadow.monitor),
      .shadow_repair      (repair_shadow.monitor),
      .shadow_fault_clear (shadow_fault_clear),
      .shadow_watchdog    (shadow_watchdog),
      .shadow_fuse_prog   (shadow_fuse_prog),
      .shadow_fuse_sense  (shadow_fuse_sense),
      .shadow_fuse_retry  (shadow_fuse_retry),
      .group_fault        (fault_hop[NUM_GROUPS]),
      .link_error         (central_protocol_error),
      .fault_latched      (fault),
      .fault_latched_code (fault_code),
      .primary_fault_code (primary_fault_code),
      .shadow_fault_code  (shadow_fault_code),
      .fault_abort        (fault_abort)
  );

  // Ring hops: ring_hop[g] enters node g, ring_hop[NUM_GROUPS] returns to the centre
  nmb_link_pkg::lane_t ring_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] stop_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] idle_hop [NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] link_fault_hop[NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] node_protocol_error;

  assign idle_hop[0]       = '0;
  assign link_fault_hop[0] = '0;

  nmb_link_central u_link (
      .clk           (clk),
      .rst_n         (link_rst_n),
      .ring          (ring_bus.link),
      .ring_out      (ring_hop[0]),
      .ring_in       (ring_hop[NUM_GROUPS]),
      .stop_out      (stop_hop[0]),
      .idle_in       (idle_hop[NUM_GROUPS]),
      .fault_in      (link_fault_hop[NUM_GROUPS]),
      .protocol_error(central_protocol_error)
  );

  // Groups and their collars
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    nmb_job_if job_bus ();
    nmb_tbus_if tbus ();
    nmb_rbus_if rbus[COLLARS_PER_GROUP] ();

    logic stage_capture;
    logic stage_shift;
    logic stage_update;
    logic stage_data;

    // Reset leaves of the group
    nmb_reset_stage u_stage_reset (
        .clk      (clk),
        .reset_in (root_rst_n),
        .reset_out(stage_rst_n[g])
    );

    nmb_reset_stage u_node_reset (
        .clk      (clk),
        .reset_in (root_rst_n),
        .reset_out(node_rst_n[g])
    );

    nmb_reset_stage u_group_reset (
        .clk      (clk),
        .reset_in (root_rst_n),
        .reset_out(group_rst_n[g])
    );

    // Give each engine copy a leaf, so that every leaf drives into one partition
    // only and the group leaf keeps the rest of the group
    nmb_reset_stage u_march_reset (
        .clk      (clk),
        .reset_in (root_rst_n),
        .reset_out(march_rst_n[g])
    );

    nmb_reset_stage u_march_shadow_reset (
        .clk      (clk),
        .reset_in (root_rst_n),
        .reset_out(march_shadow_rst_n[g])
    );

    // Register the chain commands at the group, with one data flop ahead of its collars
    nmb_repair_stage u_stage (
        .clk        (clk),
        .rst_n      (stage_rst_n[g]),
        .capture_in (repair_capture),
        .shift_in   (repair_shift),
        .update_in  (repair_update),
        .data_in    (chain[g*COLLARS_PER_GROUP]),
        .capture_out(stage_capture),
        .shift_out  (stage_shift),
        .update_out (stage_update),
        .data_out   (stage_data)
    );

    nmb_link_node #(
        .GROUP(g)
    ) u_node (
        .clk           (clk),
        .rst_n         (node_rst_n[g]),
        .ring_in       (ring_hop[g]),
        .ring_out      (ring_hop[g+1]),
        .stop_in       (stop_hop[g]),
        .stop_out      (stop_hop[g+1]),
        .idle_in       (idle_hop[g]),
        .idle_out      (idle_hop[g+1]),
        .fault_in      (link_fault_hop[g]),
        .fault_out     (link_fault_hop[g+1]),
        .job           (job_bus.node),
        .protocol_error(node_protocol_error[g])
    );

    nmb_group #(
        .GROUP(g)
    ) u_group (
        .clk  (clk),
        .rst_n(group_rst_n[g]),
        .march_rst_n(march_rst_n[g]),
        .march_shadow_rst_n(march_shadow_rst_n[g]),
        .job      (job_bus.group),
        .tbus     (tbus.group),
        .rbus     (rbus),
        .watchdog (watchdog_limit),
        .link_error(node_protocol_error[g]),
        .fault_in (fault_hop[g]),
        .fault_out(fault_hop[g+1])
    );

    for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
      localparam int unsigned MEM = g * COLLARS_PER_GROUP + c;

      // Reset leaves of the collar
      nmb_reset_stage u_collar_reset (
          .clk      (clk),
          .reset_in (root_rst_n),
          .reset_out(collar_rst_n[MEM])
      );

      nmb_reset_stage u_collar_por (
          .clk      (clk),
          .reset_in (root_por_n),
          .reset_out(collar_por_n[MEM])
      );

      nmb_collar #(
          .MEM(MEM)
      ) u_collar (
          .clk          (clk),
          .rst_n        (collar_rst_n[MEM]),
          .por_n        (collar_por_n[MEM]),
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
          .chain_capture(stage_capture),
          .chain_shift  (stage_shift),
          .chain_update (stage_update),
          .chain_in     ((c == 0) ? stage_data : chain[MEM]),
          .chain_out    (chain[MEM+1])
      );
    end
  end

endmodule
