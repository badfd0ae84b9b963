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
    input logic march_rst_n,
    input logic march_shadow_rst_n,

    nmb_job_if.group  job,
    nmb_tbus_if.group tbus,
    nmb_rbus_if.group rbus[COLLARS_PER_GROUP],

    // Safety
    input  logic [WATCHDOG_W-1:0]              watchdog,
    input  logic                               link_error,
    input  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_in,
    output logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_out
);

  nmb_rbus_if merged_bus ();
  nmb_fail_if fail_bus ();
  nmb_fail_if analysis_bus ();
  nmb_diag_if diag_bus ();
  nmb_bira_if bira_bus ();
  nmb_sig_if sig_bus ();

  logic engine_res_valid;
  logic engine_res_ready;
  jres_t engine_res;
  logic log_busy;

  logic engine_progress;
  logic engine_check_error;
  logic engine_give_up;
  engine_state_t engine_state;
  logic engine_window_start;
  logic engine_fail_infield;
  window_state_t engine_window;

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
      .clk            (clk),
      .rst_n          (march_rst_n),
      .job_valid      (job.job_valid),
      .job            (job.job),
      .job_ready      (engine_job_ready),
      .res_valid      (engine_res_valid),
      .res            (engine_res),
      .res_ready      (engine_res_ready),
      .stop           (job.stop),
      .idle           (job.idle),
      .ucode_valid    (job.ucode_valid),
      .ucode          (job.ucode),
      .infield_valid  (job.infield_valid),
      .infield        (job.infield),
      .window_start   (engine_window_start),
      .fail_infield   (engine_fail_infield),
      .window_lockstep(engine_window),
      .tbus           (tbus),
      .rbus           (merged_bus.group),
      .fail           (fail_bus.engine),
      .bira           (bira_bus.engine),
      .sig            (sig_bus.engine),
      .give_up        (engine_give_up),
      .progress       (engine_progress),
      .check_error    (engine_check_error),
      .lockstep       (engine_state)
  );

  // Second engine in lockstep, its outputs seen only by the safety unit
  nmb_tbus_if tbus_shadow ();
  nmb_fail_if fail_shadow ();
  nmb_bira_if bira_shadow ();
  nmb_sig_if sig_shadow ();

  assign bira_shadow.done    = bira_bus.done;
  assign bira_shadow.verdict = bira_bus.verdict;
  assign bira_shadow.alloc   = bira_bus.alloc;

  assign sig_shadow.done        = sig_bus.done;
  assign sig_shadow.outcome     = sig_bus.outcome;
  assign sig_shadow.check_error = sig_bus.check_error;

  logic shadow_job_ready;
  logic shadow_res_valid;
  jres_t shadow_res;
  logic shadow_idle;
  logic shadow_progress;
  logic shadow_check_error;
  engine_state_t shadow_state;
  logic shadow_window_start;
  logic shadow_fail_infield;
  window_state_t shadow_window;

  nmb_march #(
      .GROUP(GROUP)
  ) u_march_shadow (
      .clk            (clk),
      .rst_n          (march_shadow_rst_n),
      .job_valid      (job.job_valid),
      .job            (job.job),
      .job_ready      (shadow_job_ready),
      .res_valid      (shadow_res_valid),
      .res            (shadow_res),
      .res_ready      (engine_res_ready),
      .stop           (job.stop),
      .idle           (shadow_idle),
      .ucode_valid    (job.ucode_valid),
      .ucode          (job.ucode),
      .infield_valid  (job.infield_valid),
      .infield        (job.infield),
      .window_start   (shadow_window_start),
      .fail_infield   (shadow_fail_infield),
      .window_lockstep(shadow_window),
      .tbus           (tbus_shadow.group),
      .rbus           (merged_bus.group),
      .fail           (fail_shadow.engine),
      .bira           (bira_shadow.engine),
      .sig            (sig_shadow.engine),
      .give_up        (engine_give_up),
      .progress       (shadow_progress),
      .check_error    (shadow_check_error),
      .lockstep       (shadow_state)
  );

  // Group safety unit. Result and fail words count only while valid, so that
  // the copies agree again once an upset job has ended.
  localparam int unsigned LOCK_W = 5 + $bits(jres_t) + $bits(engine_state_t) + 1 + COLLAR_W +
      $bits(top_e) + $bits(maddr_t) + $bits(desc_t) + $bits(tag_t) + 2 + $bits(fail_t) + 2 +
      COLLAR_W + 2 * $bits(repair_t) + 2 + $bits(window_state_t) + 4 + COLLAR_W +
      $bits(sig_key_t) + MISR_W;

  logic [LOCK_W-1:0] lock_primary;
  logic [LOCK_W-1:0] lock_shadow;

  assign lock_primary = {
    engine_job_ready,
    engine_res_valid,
    job.idle,
    engine_progress,
    engine_check_error,
    engine_res_valid ? engine_res : '0,
    engine_state,
    tbus.valid,
    tbus.target,
    tbus.op,
    tbus.addr,
    tbus.desc,
    tbus.tag,
    fail_bus.valid,
    fail_bus.clear,
    fail_bus.valid ? fail_bus.fail : '0,
    bira_bus.start,
    bira_bus.finish,
    bira_bus.start ? {bira_bus.collar, bira_bus.loaded, bira_bus.kept} : '0,
    engine_window_start,
    engine_fail_infield,
    engine_window,
    sig_bus.start,
    sig_bus.fold,
    sig_bus.finish,
    sig_bus.abort,
    sig_bus.start ? {sig_bus.collar, sig_bus.key} : '0,
    sig_bus.fold ? sig_bus.answer : '0
  };

  assign lock_shadow = {
    shadow_job_ready,
    shadow_res_valid,
    shadow_idle,
    shadow_progress,
    shadow_check_error,
    shadow_res_valid ? shadow_res : '0,
    shadow_state,
    tbus_shadow.valid,
    tbus_shadow.target,
    tbus_shadow.op,
    tbus_shadow.addr,
    tbus_shadow.desc,
    tbus_shadow.tag,
    fail_shadow.valid,
    fail_shadow.clear,
    fail_shadow.valid ? fail_shadow.fail : '0,
    bira_shadow.start,
    bira_shadow.finish,
    bira_shadow.start ? {bira_shadow.collar, bira_shadow.loaded, bira_shadow.kept} : '0,
    shadow_window_start,
    shadow_fail_infield,
    shadow_window,
    sig_shadow.start,
    sig_shadow.fold,
    sig_shadow.finish,
    sig_shadow.abort,
    sig_shadow.start ? {sig_shadow.collar, sig_shadow.key} : '0,
    sig_shadow.fold ? sig_shadow.answer : '0
  };

  nmb_safe_group #(
      .GROUP (GROUP),
      .LOCK_W(LOCK_W)
  ) u_safe (
      .clk        (clk),
      .rst_n      (rst_n),
      .primary    (lock_primary),
      .shadow     (lock_shadow),
      .job_start  ((job.job_valid && engine_job_ready) || engine_window_start),
      .job_open   (!job.idle),
      .progress   (engine_progress),
      .check_error(engine_check_error),
      .memory_fail(fail_bus.valid && engine_fail_infield),
      .link_error (link_error),
      .watchdog   (watchdog),
      .give_up    (engine_give_up),
      .sig        (sig_bus.safe),
      .fault_in   (fault_in),
      .fault_out  (fault_out)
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
  // full log never hides a fail from it. In-field fails are kept from it,
  // because an aborted job can leave it collecting.
  assign analysis_bus.valid = fail_bus.valid && !engine_fail_infield;
  assign analysis_bus.fail  = fail_bus.fail;
  assign analysis_bus.clear = fail_bus.clear;

  nmb_bira #(
      .GROUP(GROUP)
  ) u_bira (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(analysis_bus.analysis),
      .ctl    (bira_bus.bira)
  );

  // Hold the job result until the log has taken the job's last fail
  assign job.res_valid = engine_res_valid && !log_busy;
  assign engine_res_ready = job.res_ready && !log_busy;

  always_comb begin
    job.res = engine_res;
    job.res.overflow = diag_bus.overflow[engine_res.collar] && !engine_res.signature;
  end

  // Signature register and store, its ports closed in reset like the job port
  logic misr_sig_ready;
  logic misr_sreq_ready;

  assign job.sig_ready  = misr_sig_ready && rst_n;
  assign job.sreq_ready = misr_sreq_ready && rst_n;

  nmb_misr u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (sig_bus.misr),
      .sig_valid  (job.sig_valid),
      .sig        (job.sig),
      .sig_ready  (misr_sig_ready),
      .ucode_valid(job.ucode_valid),
      .sreq_valid (job.sreq_valid),
      .sreq       (job.sreq),
      .sreq_ready (misr_sreq_ready),
      .srsp_valid (job.srsp_valid),
      .srsp       (job.srsp),
      .srsp_ready (job.srsp_ready),
      .stop       (job.stop)
  );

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

  // In-field events, one pending per memory
  nmb_event u_event (
      .clk      (clk),
      .rst_n    (rst_n),
      .fail_in  (fail_bus.analysis),
      .infield  (engine_fail_infield),
      .evt_valid(job.evt_valid),
      .evt      (job.evt),
      .evt_ready(job.evt_ready)
  );

endmodule
