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
    input logic     [NUM_GROUPS-1:0] dn_ready_link,
    input logic                      abort,
    input logic     [NUM_GROUPS-1:0] lost_edge,

    // Messages from the groups
    input logic     up_valid,
    input up_kind_e up_kind,
    input logic     up_ready,

    // In-field mode and pending events
    input logic                infield,
    input logic [NUM_MEMS-1:0] event_held,
    input logic [     MEM_W:0] events_pending,
    input logic [   MEM_W-1:0] event_oldest,
    input logic [   MEM_W-1:0] event_head,

    // Dispatch
    input logic                                               act_dispatch,
    input logic                                               late_update,
    input logic                                               drop_fire,
    input logic [   GROUP_W-1:0]                              dispatch_group,
    input logic [  COLLAR_W-1:0]                              dispatch_collar,
    input logic [  WEIGHT_W-1:0]                              dispatch_weight,
    input logic [    WORK_W-1:0]                              dispatch_work,
    input logic [NUM_GROUPS-1:0][            WORK_W-1:0]      work,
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
    input logic [PENDING_W-1:0] abort_pending,

    // Flags of the sequencer and the ring side kept beside what they follow
    input logic exec_flag,
    input logic exec_state,
    input logic pending_flag,
    input logic from_job,

    // Command queue and repair unit
    input logic       cmd_valid,
    input logic       cmd_ready,
    input logic       repair_ready,
    input logic       rd_valid,
    input logic       rd_ready,
    input logic       rd_data_valid,
    input logic       wr_valid,
    input logic       op_valid,
    input repair_op_e op,
    input logic       op_ready,
    input logic       op_abort,
    input logic       op_done,

    // Microcode writes and job results written into the image
    input logic ucode_write,
    input logic image_idle,

    // Dispatcher ports, for the drawn weight
    input logic                                  run_start,
    input logic [  BUDGET_W-1:0]                 run_budget,
    input logic                                  run_abort,
    input logic [  NUM_MEMS-1:0][  WEIGHT_W-1:0] weight,
    input logic [NUM_GROUPS-1:0]                 group_idle,
    input logic [NUM_GROUPS-1:0]                 unreachable,
    input logic                                  job_valid,
    input logic                                  job_ready,
    input logic [   GROUP_W-1:0]                 job_group,
    input logic [  COLLAR_W-1:0]                 job_collar,
    input logic                                  job_withdrawn,
    input logic [   GROUP_W-1:0]                 withdrawn_group,
    input logic                                  jres_valid,
    input logic                                  jres_ready,
    input logic [   GROUP_W-1:0]                 jres_group,
    input logic [  COLLAR_W-1:0]                 jres_collar
);

  // Keep a record until the FIFO takes it
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready |=> res_valid && $stable(
      res
  ));

  // Check the ready lines registered where they enter against those of the link
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) dn_ready == dn_ready_link)
  else $error("ready lines %b at the border, %b at the link", dn_ready, dn_ready_link);

  // Keep a message until the link takes it. ABORT withdraws every message but a microcode copy,
  // and the loss of its group any message.
  a_message_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && !dn_ready[dn_group] && !abort && !lost_edge[dn_group] |=> dn_valid && $stable(
      {dn_group, dn_kind, dn_payload}
  ));

  a_ucode_kept_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && !dn_ready[dn_group] && dn_kind == DN_UCODE && !lost_edge[dn_group] |=> dn_valid);

  // Take every event frame at once
  a_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_valid && up_kind == UP_EVENT |-> up_ready);

  // Keep each pending memory once in the order, which never overflows
  a_events_counted :
  assert property (@(posedge clk) disable iff (!rst_n) events_pending == (MEM_W + 1)'($countones(
      event_held
  )));

  // Keep the oldest pending memory equal to the head of the order
  a_event_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_pending != '0 |-> event_oldest == event_head);

  // Send a SIGNATURE chunk only to a group that holds every microcode copy, so that the copy of
  // an earlier write never clears a key written after it
  a_signature_after_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && dn_kind == DN_SIGNATURE |-> !ucode_pending[dn_group]);

  // Send jobs never and start frames only while the mode runs
  a_no_job_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) dn_valid && dn_kind == DN_JOB |-> !infield);

  a_frame_in_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_valid && dn_kind == DN_INFIELD |-> infield);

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

  // Drop a group only with every dispatch, retirement and result applied to its flags
  a_drop_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) drop_fire |-> !late_update);

  // Dispatch from a pass that saw the group's current work
  a_work_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_dispatch |-> dispatch_work == work[dispatch_group]);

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

  // Hold the bypass counters at a full count
  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_pending == '1 |=> status_pending >= PENDING_W'(2 ** PENDING_W - 2));

  a_abort_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending == '1 |=> abort_pending >= PENDING_W'(2 ** PENDING_W - 2));

  // Follow the execute state and the pending count with their flags
  a_exec_flag :
  assert property (@(posedge clk) disable iff (!rst_n) exec_flag == exec_state)
  else $error("execute flag %b against the state", exec_flag);

  a_pending_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pending_flag == (abort_pending != '0))
  else $error("pending flag %b with %0d ABORTs pending", pending_flag, abort_pending);

  // Offer a job's payload only with a job, since the microcode entry is read from the others
  a_payload_source :
  assert property (@(posedge clk) disable iff (!rst_n) dn_valid |-> from_job == (dn_kind == DN_JOB))
  else $error("payload from the job register %b with kind %s", from_job, dn_kind.name());

  // Take no command while the repair unit is not ready
  a_pop_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> repair_ready);

  // Track the repair unit's operation and the image read in flight
  logic op_running;
  repair_op_e op_running_kind;
  logic read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_running <= 1'b0;
      op_running_kind <= RO_SHIFT;
      read_open <= 1'b0;
    end else begin
      if (op_valid && op_ready) begin
        op_running <= 1'b1;
        op_running_kind <= op;
      end else if (op_done) begin
        op_running <= 1'b0;
      end
      if (rd_valid && rd_ready) read_open <= 1'b1;
      else if (rd_data_valid) read_open <= 1'b0;
    end
  end

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      op
  ));

  a_quiet_in_op :
  assert property (@(posedge clk) disable iff (!rst_n) op_running |-> !rd_valid && !wr_valid && !op_valid);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> !read_open);

  // Return read data no earlier than two cycles after the grant, as the image port selects the
  // stale marks of the entry one cycle after the grant
  a_read_two_deep :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |=> !rd_data_valid);

  // Write the microcode only while no image entry is read or written back, in the write's
  // cycle and the next, so that the stale marks of alg 3 never fall inside a merge or a read
  a_ucode_image_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      ucode_write |-> image_idle && !read_open && !rd_valid && !wr_valid ##1
      image_idle && !read_open && !rd_valid && !wr_valid);

  a_abort_in_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_abort |-> op_running && (op_running_kind == RO_FUSE_PROGRAM));

  // Follow the weight drawn by started memories from the dispatcher's ports. A
  // job draws from its dispatch until its result is taken or it is withdrawn.
  // After ABORT or the loss of its group it draws until the group is idle
  // 16 cycles after the stop, or for STOP_BOUND cycles.
  localparam int unsigned DRAWN_W = BUDGET_W + 2;
  localparam int unsigned SINCE_W = $clog2(STOP_BOUND);

  logic [NUM_GROUPS-1:0]                drawing;
  logic [NUM_GROUPS-1:0]                stopped_job;
  logic [NUM_GROUPS-1:0][ COLLAR_W-1:0] drawing_collar;
  logic [NUM_GROUPS-1:0][ WEIGHT_W-1:0] drawing_weight;
  logic [NUM_GROUPS-1:0][  SINCE_W-1:0] since_stop;
  logic [NUM_GROUPS-1:0]                unreachable_q;
  logic [  BUDGET_W-1:0]                run_budget_q;
  logic [   DRAWN_W-1:0]                drawn_sum;
  logic                                 dispatch_fire;
  logic [  WEIGHT_W-1:0]                dispatch_drawn;

  always_comb begin
    drawn_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (drawing[g]) drawn_sum = drawn_sum + DRAWN_W'(drawing_weight[g]);
    end
    dispatch_fire  = job_valid && job_ready;
    dispatch_drawn = weight[{job_group, job_collar}];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drawing       <= '0;
      stopped_job   <= '0;
      unreachable_q <= '0;
      run_budget_q  <= '0;
    end else begin
      unreachable_q <= unreachable;
      if (run_start) run_budget_q <= run_budget;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (dispatch_fire && job_group == GROUP_W'(g)) begin
          drawing[g]        <= 1'b1;
          stopped_job[g]    <= 1'b0;
          drawing_collar[g] <= job_collar;
          drawing_weight[g] <= dispatch_drawn;
        end else if (drawing[g] && !stopped_job[g] && jres_valid && jres_ready
                     && jres_group == GROUP_W'(g) && jres_collar == drawing_collar[g]) begin
          drawing[g] <= 1'b0;
        end else if (drawing[g] && !stopped_job[g] && job_withdrawn
                     && withdrawn_group == GROUP_W'(g)) begin
          drawing[g] <= 1'b0;
        end else if (drawing[g] && !stopped_job[g]
                     && (run_abort || (unreachable[g] && !unreachable_q[g]))) begin
          stopped_job[g] <= 1'b1;
          since_stop[g]  <= '0;
        end else if (stopped_job[g]) begin
          since_stop[g] <= since_stop[g] + 1'b1;
          if ((group_idle[g] && since_stop[g] >= SINCE_W'(16))
              || since_stop[g] == SINCE_W'(STOP_BOUND - 2)) begin
            drawing[g]     <= 1'b0;
            stopped_job[g] <= 1'b0;
          end
        end
      end
    end
  end

  // Start a memory only within the RUN budget, and never on a group still drawing
  a_drawn_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_fire |-> drawn_sum + DRAWN_W'(dispatch_drawn) <= DRAWN_W'(run_budget_q));

  a_drawn_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_fire |-> !drawing[job_group]);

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
    .dn_ready       (dn_ready_q),
    .dn_ready_link  (ring.dn_ready),
    .abort          (u_ring.abort),
    .lost_edge      (u_dispatch.lost_edge),
    .up_valid       (ring.up_valid),
    .up_kind        (ring.up_kind),
    .up_ready       (ring.up_ready),
    .infield        (u_infield.active),
    .event_held     (u_event.held),
    .events_pending (u_event.pending_count),
    .event_oldest   (u_event.oldest),
    .event_head     (u_event.order[u_event.head]),
    .act_dispatch   (u_dispatch.act_dispatch),
    .late_update    (u_dispatch.retire_q || u_dispatch.dispatch_q || u_dispatch.land),
    .drop_fire      (u_dispatch.drop_fire),
    .dispatch_group (u_dispatch.dispatch_sel.group),
    .dispatch_collar(u_dispatch.dispatch_sel.collar),
    .dispatch_weight(u_dispatch.dispatch_sel.weight),
    .dispatch_work  (u_dispatch.dispatch_sel.work),
    .work           (u_dispatch.work),
    .reserved       (u_dispatch.reserved),
    .budget         (u_dispatch.budget),
    .busy           (u_dispatch.busy),
    .hold           (u_dispatch.hold),
    .pending        (u_dispatch.pending),
    .refusals       (u_dispatch.refusals),
    .ucode_pending  (u_ring.ucode_pending),
    .hold_timer     (u_dispatch.hold_timer),
    .status_pending (u_records.status_pending),
    .abort_pending  (u_ctrl.abort_pending),
    .exec_flag      (u_ctrl.exec_q),
    .exec_state     (u_ctrl.state == u_ctrl.ST_EXEC),
    .pending_flag   (u_ctrl.pending_q),
    .from_job       (u_ring.dn_from_job),
    .cmd_valid      (cmd.cmd_valid),
    .cmd_ready      (cmd.cmd_ready),
    .repair_ready   (repair.ready),
    .rd_valid       (repair.rd_valid),
    .rd_ready       (repair.rd_ready),
    .rd_data_valid  (repair.rd_data_valid),
    .wr_valid       (repair.wr_valid),
    .op_valid       (repair.op_valid),
    .op             (repair.op),
    .op_ready       (repair.op_ready),
    .op_abort       (repair.abort),
    .op_done        (repair.done),
    .ucode_write    (u_regs.ucode_write),
    .image_idle     (u_image.upd_idle),
    .run_start      (u_dispatch.run_start),
    .run_budget     (u_dispatch.run_budget),
    .run_abort      (u_dispatch.abort),
    .weight         (u_dispatch.weight),
    .group_idle     (u_dispatch.idle),
    .unreachable    (u_dispatch.unreachable),
    .job_valid      (u_dispatch.job_valid),
    .job_ready      (u_dispatch.job_ready),
    .job_group      (u_dispatch.job_group),
    .job_collar     (u_dispatch.job.collar),
    .job_withdrawn  (u_dispatch.job_withdrawn),
    .withdrawn_group(u_dispatch.withdrawn_group),
    .jres_valid     (u_dispatch.res_valid),
    .jres_ready     (u_dispatch.res_ready),
    .jres_group     (u_dispatch.res_group),
    .jres_collar    (u_dispatch.res.collar)
);
