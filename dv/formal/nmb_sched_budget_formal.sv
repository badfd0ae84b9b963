// Scheduler power budget proof harness

module nmb_sched_budget_formal
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                run_start,
    input logic   [NUM_GROUPS-1:0]             run_groups,
    input logic                                run_by_mem,
    input logic   [     MEM_W-1:0]             run_mem,
    input logic   [  BUDGET_W-1:0]             run_budget,
    input logic                                run_retest,
    input retest_pass_e                        run_pass,
    input logic   [  NUM_MEMS-1:0]             run_mask,
    input logic   [NUM_GROUPS-1:0][WORK_W-1:0] run_work,
    input logic                                abort,
    input logic   [  NUM_MEMS-1:0][WEIGHT_W-1:0] weight,
    input logic                                weight_written,
    input logic   [NUM_GROUPS-1:0]             link_ready,
    input logic   [NUM_GROUPS-1:0]             ucode_pending,
    input logic   [NUM_GROUPS-1:0]             idle,
    input logic   [NUM_GROUPS-1:0]             unreachable,
    input logic                                job_ready,
    input logic                                job_withdrawn,
    input logic   [   GROUP_W-1:0]             withdrawn_group,
    input logic                                res_valid,
    input logic   [   GROUP_W-1:0]             res_group,
    input jres_t                               res,
    input logic                                have,
    input image_t                              have_entry,
    input logic                                upd_ready,
    input logic                                upd_idle
);

  localparam int unsigned HOLD_W = $clog2(STOP_BOUND);
  localparam int unsigned IDLE_SETTLE = 16;
  localparam int unsigned SUM_W = BUDGET_W + 2;

  logic                    run_done;
  tally_t                  tally;
  logic [  NUM_GROUPS-1:0] lost_edge;
  logic                    job_valid;
  logic [     GROUP_W-1:0] job_group;
  job_t                    job;
  logic                    res_ready;
  logic                    image_flush;
  logic                    want_valid;
  logic [       MEM_W-1:0] want_mem;
  logic                    upd_valid;
  logic [       MEM_W-1:0] upd_mem;
  logic                    upd_failed;
  logic                    upd_retest;
  verdict_e                upd_verdict;
  repair_t                 upd_repair;
  job_setting_t            upd_setting;
  logic                    wr_en;
  logic [       MEM_W-1:0] wr_mem;
  outcome_e                wr_outcome;
  logic                    wr_overflow;
  logic [ JOB_FAILS_W-1:0] wr_fails;
  logic                    clr_en;
  logic [     GROUP_W-1:0] clr_group;
  logic [COLLARS_PER_GROUP-1:0] clr_mask;
  outcome_e                clr_outcome;
  logic                    sig_en;
  logic [       MEM_W-1:0] sig_mem;
  logic                    sig_set;
  logic                    sig_compare;
  sig_key_t                sig_key;

  nmb_sched_dispatch u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_start      (run_start),
      .run_groups     (run_groups),
      .run_by_mem     (run_by_mem),
      .run_mem        (run_mem),
      .run_budget     (run_budget),
      .run_job        ('0),
      .run_retest     (run_retest),
      .run_pass       (run_pass),
      .run_mask       (run_mask),
      .run_work       (run_work),
      .abort          (abort),
      .run_done       (run_done),
      .tally          (tally),
      .weight         (weight),
      .weight_written (weight_written),
      .link_ready     (link_ready),
      .ucode_pending  (ucode_pending),
      .idle           (idle),
      .unreachable    (unreachable),
      .lost_edge      (lost_edge),
      .job_valid      (job_valid),
      .job_group      (job_group),
      .job            (job),
      .job_ready      (job_ready),
      .job_withdrawn  (job_withdrawn),
      .withdrawn_group(withdrawn_group),
      .res_valid      (res_valid),
      .res_group      (res_group),
      .res            (res),
      .res_ready      (res_ready),
      .image_flush    (image_flush),
      .want_valid     (want_valid),
      .want_mem       (want_mem),
      .have           (have),
      .have_entry     (have_entry),
      .upd_valid      (upd_valid),
      .upd_ready      (upd_ready),
      .upd_mem        (upd_mem),
      .upd_failed     (upd_failed),
      .upd_retest     (upd_retest),
      .upd_verdict    (upd_verdict),
      .upd_repair     (upd_repair),
      .upd_setting    (upd_setting),
      .upd_idle       (upd_idle),
      .wr_en          (wr_en),
      .wr_mem         (wr_mem),
      .wr_outcome     (wr_outcome),
      .wr_overflow    (wr_overflow),
      .wr_fails       (wr_fails),
      .clr_en         (clr_en),
      .clr_group      (clr_group),
      .clr_mask       (clr_mask),
      .clr_outcome    (clr_outcome),
      .sig_en         (sig_en),
      .sig_mem        (sig_mem),
      .sig_set        (sig_set),
      .sig_compare    (sig_compare),
      .sig_key        (sig_key)
  );

  // Start in reset
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) checking || !rst_n);

  // Start a RUN only when the last one has completed
  logic run_open;
  logic [NUM_MEMS-1:0][WEIGHT_W-1:0] weight_q;
  logic [NUM_GROUPS-1:0] unreachable_q;

  always_ff @(posedge clk) begin
    weight_q <= weight;
    unreachable_q <= rst_n ? unreachable : '0;
    if (!rst_n || run_done) run_open <= 1'b0;
    else if (run_start) run_open <= 1'b1;
  end

  assume property (@(posedge clk) !run_start || (!run_open && rst_n));

  // Keep every weight in 1 to 15, as the register block does, and flag every
  // weight change in the cycle it shows
  always_ff @(posedge clk) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      assume (weight[m] != '0);
    end
  end

  assume property (@(posedge clk) !checking || weight == weight_q || weight_written);

  // Follow the drawn weight, one job per group
  logic [NUM_GROUPS-1:0]                busy;
  logic [NUM_GROUPS-1:0]                held;
  logic [NUM_GROUPS-1:0][  COLLAR_W-1:0] collar;
  logic [NUM_GROUPS-1:0][  WEIGHT_W-1:0] drawn;
  logic [NUM_GROUPS-1:0][    HOLD_W-1:0] since_stop;
  logic [BUDGET_W-1:0]                  budget;
  logic [SUM_W-1:0]                     drawn_sum;
  logic                                 dispatch;
  logic [WEIGHT_W-1:0]                  dispatch_weight;

  always_comb begin
    drawn_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (busy[g] || held[g]) drawn_sum = drawn_sum + SUM_W'(drawn[g]);
    end
    dispatch = job_valid && job_ready;
    dispatch_weight = weight[{job_group, job.collar}];
  end

  // Answer only the job that runs, withdraw only on ABORT or a lost group
  assume property (@(posedge clk) !res_valid || (busy[res_group] && !held[res_group]
                   && res.collar == collar[res_group]));
  assume property (@(posedge clk) !job_withdrawn || (busy[withdrawn_group] && !held[withdrawn_group]
                   && (abort || (unreachable[withdrawn_group] && !unreachable_q[withdrawn_group]))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= '0;
      held   <= '0;
      budget <= '0;
    end else begin
      if (run_start) budget <= run_budget;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (dispatch && job_group == GROUP_W'(g)) begin
          busy[g]   <= 1'b1;
          collar[g] <= job.collar;
          drawn[g]  <= dispatch_weight;
        end else if (busy[g] && res_valid && res_ready && res_group == GROUP_W'(g)) begin
          busy[g] <= 1'b0;
        end else if (busy[g] && job_withdrawn && withdrawn_group == GROUP_W'(g)) begin
          busy[g] <= 1'b0;
        end else if (busy[g] && !held[g] && (abort || (unreachable[g] && !unreachable_q[g]))) begin
          held[g]       <= 1'b1;
          since_stop[g] <= '0;
        end else if (held[g]) begin
          since_stop[g] <= since_stop[g] + 1'b1;
          if ((idle[g] && since_stop[g] >= HOLD_W'(IDLE_SETTLE))
              || since_stop[g] == HOLD_W'(STOP_BOUND - 2)) begin
            busy[g] <= 1'b0;
            held[g] <= 1'b0;
          end
        end
      end
    end
  end

  // Keep the drawn weight within the budget, and start no memory twice
  always_ff @(posedge clk) begin
    if (checking && rst_n && dispatch) begin
      a_budget : assert (drawn_sum + SUM_W'(dispatch_weight) <= SUM_W'(budget));
      a_exclusive : assert (!busy[job_group] && !held[job_group]);
    end
  end

  // Tie the dispatcher's own state to the reference, so that induction
  // closes. The dispatcher may hold a weight longer than the reference.
  logic [SUM_W-1:0] drawn_sum_q;

  always_ff @(posedge clk) begin
    drawn_sum_q <= rst_n ? drawn_sum : '0;
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      i_budget : assert (u_dispatch.budget == budget);
      i_reserved : assert (SUM_W'(u_dispatch.reserved) >= drawn_sum_q);
      i_lost : assert (u_dispatch.unreachable_q == unreachable_q);
      i_run : assert (run_open == (u_dispatch.active || u_dispatch.ending || run_done)
                      && !(u_dispatch.active && u_dispatch.ending)
                      && !(run_done && (u_dispatch.active || u_dispatch.ending)));
      // A stop that waits for a held result comes after the abort cycle, which held every job
      i_stop : assert (!u_dispatch.stop_wait || (u_dispatch.active && !u_dispatch.sweeping
                       && (busy & ~held) == '0));
      for (int g = 0; g < NUM_GROUPS; g++) begin
        assert (!busy[g] || held[g] || (u_dispatch.busy[g] && !u_dispatch.hold[g]
                && u_dispatch.busy_weight[g] == drawn[g] && u_dispatch.busy_collar[g] == collar[g]
                && u_dispatch.active));
        assert (!u_dispatch.busy[g] || !u_dispatch.hold[g]
                || u_dispatch.busy_weight[g] == u_dispatch.hold_weight[g]);
        assert (!held[g] || (u_dispatch.hold[g] && u_dispatch.hold_weight[g] == drawn[g]
                && u_dispatch.hold_timer[g] <= since_stop[g]));
      end
    end
  end

  // Reach two memories drawing at once
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_two : cover (busy == '1 && drawn_sum >= SUM_W'(3));
      c_held : cover (dispatch && held != '0);
    end
  end

endmodule
