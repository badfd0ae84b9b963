// Group controller checker

module nmb_group_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      job_valid,
    input job_t      job,
    input logic      job_ready,
    input logic      res_valid,
    input jres_t     res,
    input logic      res_ready,
    input logic      dreq_valid,
    input diag_req_t dreq,
    input logic      dreq_ready,
    input logic      drsp_valid,
    input diag_rsp_t drsp,
    input logic      drsp_ready,
    input logic      stop,

    input logic                tbus_valid,
    input logic [COLLAR_W-1:0] tbus_target,
    input top_e                tbus_op,

    input logic                  rbus_valid,
    input logic   [COLLAR_W-1:0] rbus_source,
    input rkind_e                rbus_kind,

    input logic        log_busy,
    input logic        give_up,
    input logic        idle,
    input logic [23:0] limit,

    input logic   evt_valid,
    input event_t evt,
    input logic   evt_ready,
    input logic   fail_valid,
    input logic   fail_infield,
    input logic   analysis_valid,
    input logic   memory_fail,

    input logic     sig_valid,
    input sig_wr_t  sig,
    input logic     sig_ready,
    input logic     sreq_valid,
    input sig_req_t sreq,
    input logic     sreq_ready,
    input logic     srsp_valid,
    input sig_rsp_t srsp,
    input logic     srsp_ready
);

  logic diag_open;
  logic [COLLARS_PER_GROUP-1:0] entering;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      diag_open <= 1'b0;
    end else if (dreq_valid && dreq_ready) begin
      diag_open <= 1'b1;
    end else if (drsp_valid && drsp_ready) begin
      diag_open <= 1'b0;
    end
  end

  // Collars asked to enter test mode and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entering <= '0;
    end else if (give_up) begin
      entering <= '0;
    end else begin
      for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
        if (tbus_valid && tbus_op == TOP_ENTER && tbus_target == COLLAR_W'(c)) begin
          entering[c] <= 1'b1;
        end else if (rbus_valid && rbus_source == COLLAR_W'(c) &&
                     (rbus_kind == RK_GRANT || rbus_kind == RK_REFUSE)) begin
          entering[c] <= 1'b0;
        end
      end
    end
  end

  // Follow each job or window from its first give-up, and one that got no
  // answer at all, against the largest watchdog limit seen since it opened
  localparam int unsigned AGE_W = 27;

  logic [AGE_W-1:0] job_limit;
  logic [AGE_W-1:0] limit_now;
  logic gave_up;
  logic answered;
  logic [AGE_W-1:0] since_give_up;
  logic [AGE_W-1:0] age;

  assign limit_now = (limit == '0) ? AGE_W'(1) : AGE_W'(limit);

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      job_limit     <= limit_now;
      gave_up       <= 1'b0;
      answered      <= 1'b0;
      since_give_up <= '0;
      age           <= '0;
    end else begin
      if (limit_now > job_limit) job_limit <= limit_now;
      if (give_up) gave_up <= 1'b1;
      if (give_up || gave_up) since_give_up <= since_give_up + 1'b1;
      if (rbus_valid) answered <= 1'b1;
      age <= age + 1'b1;
    end
  end

  // A job ends within one limit and three cycles of its first give-up, and a
  // job whose collar never answers within two limits and five cycles
  a_give_up_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    gave_up |-> since_give_up <= job_limit + AGE_W'(3));

  a_silent_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    !idle && !answered |-> age <= (job_limit << 1) + AGE_W'(5));

  // Node side holds its requests
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready && !stop |=> job_valid && $stable(
      job
  ));

  a_dreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dreq_valid && !dreq_ready && !stop |=> dreq_valid && $stable(
      dreq
  ));

  // Group side holds its answers
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res
  ));

  a_drsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    drsp_valid && !drsp_ready && !stop |=> drsp_valid && $stable(
      drsp
  ));

  // A result leaves only after the log has taken every fail of its job
  a_res_drained :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !log_busy);

  // One log answer per request
  a_drsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) drsp_valid |-> diag_open);

  a_dreq_single :
  assert property (@(posedge clk) disable iff (!rst_n) dreq_valid && dreq_ready |-> !diag_open);

  // Nothing reaches a collar between its enter request and the answer
  a_enter_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbus_valid && entering[tbus_target]));

  // An offered event holds until the node takes it
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid && !evt_ready |=> evt_valid && $stable(evt));

  a_evt_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid |-> evt.count != '0 && 32'(evt.collar) < COLLARS_PER_GROUP);

  // In-field fails reach the MEMORY fault and never the analysis
  a_infield_not_analysed :
  assert property (@(posedge clk) disable iff (!rst_n) fail_infield |-> !analysis_valid);

  a_infield_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    memory_fail == (fail_valid && fail_infield));

  // Signature ports: closed in reset, requests held by the node, answers by
  // the group, and a signature result without fails
  a_sig_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sig_ready && !sreq_ready);

  a_sig_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_valid && !sig_ready && !stop |=> sig_valid && $stable(
      sig
  ));

  a_sreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sreq_valid && !sreq_ready && !stop |=> sreq_valid && $stable(
      sreq
  ));

  a_srsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    srsp_valid && !srsp_ready && !stop |=> srsp_valid && $stable(
      srsp
  ));

  a_sig_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.signature |-> res.fails == '0 && !res.overflow);

endmodule

bind nmb_group nmb_group_chk u_group_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_valid  (job.job_valid),
    .job        (job.job),
    .job_ready  (job.job_ready),
    .res_valid  (job.res_valid),
    .res        (job.res),
    .res_ready  (job.res_ready),
    .dreq_valid (job.dreq_valid),
    .dreq       (job.dreq),
    .dreq_ready (job.dreq_ready),
    .drsp_valid (job.drsp_valid),
    .drsp       (job.drsp),
    .drsp_ready (job.drsp_ready),
    .stop       (job.stop),
    .tbus_valid (tbus.valid),
    .tbus_target(tbus.target),
    .tbus_op    (tbus.op),
    .rbus_valid (merged_bus.valid),
    .rbus_source(merged_bus.source),
    .rbus_kind  (merged_bus.kind),
    .log_busy   (log_busy),
    .give_up    (engine_give_up),
    .idle       (job.idle),
    .limit      (u_safe.limit),
    .evt_valid  (job.evt_valid),
    .evt        (job.evt),
    .evt_ready  (job.evt_ready),
    .fail_valid (fail_bus.valid),
    .fail_infield(engine_fail_infield),
    .analysis_valid(analysis_bus.valid),
    .memory_fail(u_safe.memory_fail),
    .sig_valid  (job.sig_valid),
    .sig        (job.sig),
    .sig_ready  (job.sig_ready),
    .sreq_valid (job.sreq_valid),
    .sreq       (job.sreq),
    .sreq_ready (job.sreq_ready),
    .srsp_valid (job.srsp_valid),
    .srsp       (job.srsp),
    .srsp_ready (job.srsp_ready)
);
