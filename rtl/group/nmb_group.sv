// Group controller

module nmb_group
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned GROUP = 0,
    parameter int unsigned MERGE_ARITY = 4
) (
    input logic clk,
    input logic rst_n,

    nmb_job_if.group  job,
    nmb_tbus_if.group tbus,
    nmb_rbus_if.group rbus[COLLARS_PER_GROUP]
);

  nmb_rbus_if merged_bus ();
  nmb_fail_if fail_bus ();
  nmb_diag_if diag_bus ();
  nmb_bira_if bira_bus ();

  logic engine_res_valid;
  logic engine_res_ready;
  jres_t engine_res;
  logic log_busy;

  // Read by the group safety unit, which is not built yet
  // verilator lint_off UNUSEDSIGNAL
  logic engine_progress;
  logic engine_check_error;
  // verilator lint_on UNUSEDSIGNAL

  logic diag_open;
  logic diag_discard;
  logic answer_valid;
  diag_rsp_t answer;

  // Collect the collars' results
  nmb_rbus_merge #(
      .INPUTS(COLLARS_PER_GROUP),
      .ARITY (MERGE_ARITY)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .collar_bus(rbus),
      .merged    (merged_bus.collar)
  );

  // March engine, its job port closed in reset
  logic engine_job_ready;

  assign job.job_ready = engine_job_ready && rst_n;

  nmb_march #(
      .GROUP(GROUP)
  ) u_march (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job.job_valid),
      .job        (job.job),
      .job_ready  (engine_job_ready),
      .res_valid  (engine_res_valid),
      .res        (engine_res),
      .res_ready  (engine_res_ready),
      .stop       (job.stop),
      .idle       (job.idle),
      .ucode_valid(job.ucode_valid),
      .ucode      (job.ucode),
      .tbus       (tbus),
      .rbus       (merged_bus.group),
      .fail       (fail_bus.engine),
      .bira       (bira_bus.engine),
      .progress   (engine_progress),
      .check_error(engine_check_error)
  );

  // Fail log
  nmb_diag u_diag (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_bus.log),
      .diag   (diag_bus.log),
      .busy   (log_busy)
  );

  // Redundancy analysis, fed by the fail stream ahead of the log so that a
  // full log never hides a fail from it
  nmb_bira #(
      .GROUP(GROUP)
  ) u_bira (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_bus.analysis),
      .ctl    (bira_bus.bira)
  );

  // Hold the job result until the log has taken the job's last fail
  assign job.res_valid = engine_res_valid && !log_busy;
  assign engine_res_ready = job.res_ready && !log_busy;

  always_comb begin
    job.res = engine_res;
    job.res.overflow = diag_bus.overflow[engine_res.collar];
  end

  // One log read-out at a time, its answer held until the node takes it
  assign diag_bus.req_valid = job.dreq_valid && !job.stop && !diag_open && !diag_discard;
  assign diag_bus.req = job.dreq;
  assign job.dreq_ready = diag_bus.req_ready && !job.stop && !diag_open && !diag_discard;

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      diag_open <= 1'b0;
    end else if (job.dreq_valid && job.dreq_ready) begin
      diag_open <= 1'b1;
    end else if (job.drsp_valid && job.drsp_ready) begin
      diag_open <= 1'b0;
    end
  end

  // A stop drops the held answer, and the answer of a read-out still in the log
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_discard <= 1'b0;
    end else if (job.stop && diag_open && !answer_valid && !diag_bus.rsp_valid) begin
      diag_discard <= 1'b1;
    end else if (diag_bus.rsp_valid) begin
      diag_discard <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.stop) begin
      answer_valid <= 1'b0;
    end else if (diag_bus.rsp_valid && !diag_discard) begin
      answer_valid <= 1'b1;
    end else if (job.drsp_ready) begin
      answer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (diag_bus.rsp_valid) begin
      answer <= diag_bus.rsp;
    end
  end

  assign job.drsp_valid = answer_valid;
  assign job.drsp = answer;

endmodule
