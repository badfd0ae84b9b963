// Scheduler lockstep check

module nmb_safe_sched
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Buses of both scheduler copies
    nmb_cmd_if.monitor primary_cmd,
    nmb_reg_if.monitor primary_regs,
    nmb_ring_if.monitor primary_ring,
    nmb_repair_if.monitor primary_repair,
    nmb_cmd_if.monitor shadow_cmd,
    nmb_reg_if.monitor shadow_regs,
    nmb_ring_if.monitor shadow_ring,
    nmb_repair_if.monitor shadow_repair,

    // Settings that both copies drive
    input logic                  primary_fault_clear,
    input logic [WATCHDOG_W-1:0] primary_watchdog,
    input logic [          15:0] primary_fuse_prog,
    input logic [          15:0] primary_fuse_sense,
    input logic [           7:0] primary_fuse_retry,
    input logic                  shadow_fault_clear,
    input logic [WATCHDOG_W-1:0] shadow_watchdog,
    input logic [          15:0] shadow_fuse_prog,
    input logic [          15:0] shadow_fuse_sense,
    input logic [           7:0] shadow_fuse_retry,

    // Fault lines from the last group, and the link centre's protocol error
    input logic [NUM_GROUPS-1:0][FAULT_W-1:0] group_fault,
    input logic                               link_error,

    // Fault state
    output logic   fault_latched,
    output fault_e fault_latched_code,
    output fault_e primary_fault_code,
    output fault_e shadow_fault_code,
    output logic   fault_abort
);

  localparam int unsigned SCHED_LOCK_W = 2 + 64 + $bits(
      sched_status_t
  ) + 34 + 3 + GROUP_W + $bits(
      dn_kind_e
  ) + DN_W + NUM_GROUPS + 24 + 16 + 16 + 8 + 2 + 2 * MEM_W + IMAGE_W + 1 + $bits(
      repair_op_e
  ) + 1 + NUM_MEMS;

  logic [SCHED_LOCK_W-1:0] sched_primary;
  logic [SCHED_LOCK_W-1:0] sched_shadow;

  // Build the copies' vectors. Records and payloads count only while valid.
  assign sched_primary = {
    primary_cmd.cmd_ready,
    primary_cmd.res_valid,
    primary_cmd.res_valid ? primary_cmd.res : 64'd0,
    primary_cmd.status,
    primary_regs.wr_valid && primary_regs.wr_error,
    primary_regs.rd_data,
    primary_regs.rd_error,
    primary_ring.dn_valid,
    primary_ring.dn_group,
    primary_ring.dn_kind,
    primary_ring.dn_valid ? primary_ring.dn_payload : '0,
    primary_ring.up_ready,
    primary_ring.stop,
    primary_fault_clear,
    primary_watchdog,
    primary_fuse_prog,
    primary_fuse_sense,
    primary_fuse_retry,
    primary_repair.rd_valid,
    primary_repair.wr_valid,
    primary_repair.rd_valid ? primary_repair.rd_mem : '0,
    primary_repair.wr_valid ? {primary_repair.wr_mem, primary_repair.wr_data} : '0,
    primary_repair.op_valid,
    primary_repair.op_valid ? primary_repair.op : RO_SHIFT,
    primary_repair.abort,
    primary_repair.hold
  };

  assign sched_shadow = {
    shadow_cmd.cmd_ready,
    shadow_cmd.res_valid,
    shadow_cmd.res_valid ? shadow_cmd.res : 64'd0,
    shadow_cmd.status,
    shadow_regs.wr_valid && shadow_regs.wr_error,
    shadow_regs.rd_data,
    shadow_regs.rd_error,
    shadow_ring.dn_valid,
    shadow_ring.dn_group,
    shadow_ring.dn_kind,
    shadow_ring.dn_valid ? shadow_ring.dn_payload : '0,
    shadow_ring.up_ready,
    shadow_ring.stop,
    shadow_fault_clear,
    shadow_watchdog,
    shadow_fuse_prog,
    shadow_fuse_sense,
    shadow_fuse_retry,
    shadow_repair.rd_valid,
    shadow_repair.wr_valid,
    shadow_repair.rd_valid ? shadow_repair.rd_mem : '0,
    shadow_repair.wr_valid ? {shadow_repair.wr_mem, shadow_repair.wr_data} : '0,
    shadow_repair.op_valid,
    shadow_repair.op_valid ? shadow_repair.op : RO_SHIFT,
    shadow_repair.abort,
    shadow_repair.hold
  };

  // Compare them and collect the faults
  nmb_safe_central #(
      .LOCK_W(SCHED_LOCK_W)
  ) u_central (
      .clk               (clk),
      .rst_n             (rst_n),
      .primary           (sched_primary),
      .shadow            (sched_shadow),
      .cmd_start         (primary_cmd.cmd_valid && primary_cmd.cmd_ready),
      .group_fault       (group_fault),
      .link_error        (link_error),
      .fault_clear       (primary_fault_clear),
      .fault             (fault_latched),
      .fault_code        (fault_latched_code),
      .primary_fault_code(primary_fault_code),
      .shadow_fault_code (shadow_fault_code),
      .fault_abort       (fault_abort)
  );

endmodule
