// Scheduler checker

module nmb_sched_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Result records
    input logic        res_valid,
    input logic        res_ready,
    input logic [63:0] res,

    // Messages to the groups
    input logic                      dn_valid,
    input logic     [   GROUP_W-1:0] dn_group,
    input dn_kind_e                  dn_kind,
    input logic     [      DN_W-1:0] dn_payload,
    input logic     [NUM_GROUPS-1:0] dn_ready,
    input logic                      abort,
    input logic     [NUM_GROUPS-1:0] lost_edge,

    // Dispatch
    input logic                                               act_dispatch,
    input logic [   GROUP_W-1:0]                              dispatch_group,
    input logic [  COLLAR_W-1:0]                              dispatch_collar,
    input logic [  WEIGHT_W-1:0]                              dispatch_weight,
    input logic [  BUDGET_W-1:0]                              reserved,
    input logic [  BUDGET_W-1:0]                              budget,
    input logic [NUM_GROUPS-1:0]                              busy,
    input logic [NUM_GROUPS-1:0]                              hold,
    input logic [NUM_GROUPS-1:0][ COLLARS_PER_GROUP-1:0]      pending,
    input logic [NUM_GROUPS-1:0][ COLLARS_PER_GROUP-1:0][1:0] refusals,
    input logic [NUM_GROUPS-1:0]                              ucode_pending,
    input logic [NUM_GROUPS-1:0][$clog2(STOP_BOUND)-1:0]      hold_timer,

    // Bypass counters
    input logic [PENDING_W-1:0] status_pending,
    input logic [PENDING_W-1:0] abort_pending
);

  // Keep a record until the FIFO takes it
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready |=> res_valid && $stable(
      res
  ));

  // Keep a message until the link takes it. ABORT withdraws a job or DIAG request, and the loss
  // of its group any message.
  a_message_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && !dn_ready[dn_group] && !abort && !lost_edge[dn_group] |=> dn_valid && $stable(
      {dn_group, dn_kind, dn_payload}
  ));

  a_ucode_kept_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && !dn_ready[dn_group] && dn_kind == DN_UCODE && !lost_edge[dn_group] |=> dn_valid);

  // Reserve the weight within the budget, one job per group, only pending memories
  a_budget_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_dispatch |-> ({1'b0, reserved} + (BUDGET_W + 1)'(dispatch_weight) <= {1'b0, budget}));

  a_group_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_dispatch |-> !busy[dispatch_group] && !hold[dispatch_group]);

  a_memory_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_dispatch |-> pending[dispatch_group][dispatch_collar]);

  // Send microcode copies ahead of the group's next job
  a_ucode_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_dispatch |-> !ucode_pending[dispatch_group]);

  // Never retry a refused memory more than the limit
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
      a_retries :
      assert property (@(posedge clk) disable iff (!rst_n) refusals[g][c] <= 2'(BUSY_RETRIES));
    end

    // Release a held weight within the bound
    a_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) hold[g] |-> hold_timer[g] < ($clog2(
        STOP_BOUND
    ))'(STOP_BOUND - 1));
  end

  // Keep the bypass counters off their limit
  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n) status_pending != '1);

  a_abort_count :
  assert property (@(posedge clk) disable iff (!rst_n) abort_pending != '1);

endmodule

bind nmb_sched nmb_sched_chk u_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .res_valid      (cmd.res_valid),
    .res_ready      (cmd.res_ready),
    .res            (cmd.res),
    .dn_valid       (ring.dn_valid),
    .dn_group       (ring.dn_group),
    .dn_kind        (ring.dn_kind),
    .dn_payload     (ring.dn_payload),
    .dn_ready       (ring.dn_ready),
    .abort          (cmd.abort),
    .lost_edge      (u_dispatch.lost_edge),
    .act_dispatch   (u_dispatch.act_dispatch),
    .dispatch_group (u_dispatch.dispatch_sel.group),
    .dispatch_collar(u_dispatch.dispatch_sel.collar),
    .dispatch_weight(u_dispatch.dispatch_sel.weight),
    .reserved       (u_dispatch.reserved),
    .budget         (u_dispatch.budget),
    .busy           (u_dispatch.busy),
    .hold           (u_dispatch.hold),
    .pending        (u_dispatch.pending),
    .refusals       (u_dispatch.refusals),
    .ucode_pending  (u_ring.ucode_pending),
    .hold_timer     (u_dispatch.hold_timer),
    .status_pending (u_records.status_pending),
    .abort_pending  (u_ctrl.abort_pending)
);
