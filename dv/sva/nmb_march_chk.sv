// March engine checks

module nmb_march_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned INFLIGHT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Job side
    input logic                 job_valid,
    input logic                 job_ready,
    input logic                 res_valid,
    input jres_t                res,
    input logic                 res_ready,
    input logic                 stop,
    input logic                 idle,
    input logic                 give_up,
    input logic  [COLLAR_W-1:0] collar,
    input logic  [ EPOCH_W-1:0] epoch,

    // Forward bus register
    input logic                  bus_valid,
    input top_e                  bus_op,
    input logic   [COLLAR_W-1:0] bus_target,
    input maddr_t                bus_addr,
    input tag_t                  bus_tag,
    input maddr_t                limit,

    // Returns
    input logic                    answer,
    input rkind_e                  kind,
    input logic                    answer_fail,
    input logic                    read_back,
    input logic                    issue_read,
    input logic                    running,
    input logic                    element_op,
    input logic   [INFLIGHT_W-1:0] inflight,
    input logic                    fail_valid,

    // In-field windows
    input logic                        window_mode,
    input logic                        window_time,
    input logic                        take_window,
    input logic                        window_q,
    input logic                        window_close,
    input logic                        word_begin,
    input logic [        WINDOW_W-1:0] ops_left,
    input logic [      WORD_OPS_W-1:0] word_ops,
    input logic [ WINDOW_CYCLES_W-1:0] window_bound,
    input logic                        fail_infield,
    input logic                        bira_start,
    input logic                        bira_finish,

    // Signature unit
    input logic signature,
    input logic sig_start,
    input logic sig_fold,
    input logic sig_finish,
    input logic sig_abort,
    input logic sig_done,
    input logic sig_settled,

    // Element decisions, registered and from the current state
    input logic issue,
    input logic issue_now,
    input logic hold,
    input logic hold_now,
    input logic take,
    input logic take_now,
    input logic agen_start,
    input logic agen_start_now,
    input logic agen_advance,
    input logic agen_advance_now
);

  // Failures, read by testbenches for their final verdict
  int unsigned failures = 0;

  // Passes of a_plan_issue, one a cycle out of reset, which a test reads to
  // see that this checker runs while one of its assertions is excused
  int unsigned plan_checks = 0;

  // Set by a test that forces a fault which the named assertion would flag in
  // this instance, and cleared when the fault is over. Every other assertion
  // stays on, which $assertoff does not give in Verilator.
  bit excuse_op_each_cycle = 1'b0;
  bit excuse_inflight = 1'b0;

  logic bus_rw;
  logic in_test;
  logic enter_open;
  logic logged_read;
  logic gave_up;
  int unsigned saves_open;
  logic exit_outside;

  assign bus_rw = bus_valid && (bus_op == TOP_READ || bus_op == TOP_WRITE || bus_op == TOP_SAVE);

  // Track test mode as granted by the collar
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_test      <= 1'b0;
      enter_open   <= 1'b0;
      logged_read  <= 1'b0;
      gave_up      <= 1'b0;
      saves_open   <= 0;
      exit_outside <= 1'b0;
    end else begin
      // Count save reads not yet answered. A word without a write lets the
      // next word's save read leave before the answer, which the collar
      // serves in order. A job starts with none open, also after a give-up.
      if (bus_valid && bus_op == TOP_ENTER) saves_open <= 0;
      else if (bus_valid && bus_op == TOP_SAVE) saves_open <= saves_open + 1 - 32'(answer && kind == RK_SAVED);
      else if (answer && kind == RK_SAVED && saves_open != 0) saves_open <= saves_open - 1;

      if (answer && kind == RK_GRANT) in_test <= 1'b1;
      else if (bus_valid && bus_op == TOP_EXIT) in_test <= 1'b0;

      // A give-up from the watchdog ends the wait for an answer that never came
      if (give_up) enter_open <= 1'b0;
      else if (bus_valid && bus_op == TOP_ENTER) enter_open <= 1'b1;
      else if (answer && (kind == RK_GRANT || kind == RK_REFUSE)) enter_open <= 1'b0;

      if (give_up) gave_up <= 1'b1;
      else if (job_valid && job_ready) gave_up <= 1'b0;

      if (answer && kind == RK_EXITED && answer_fail) exit_outside <= 1'b1;
      else if ((job_valid && job_ready) || take_window) exit_outside <= 1'b0;

      logged_read <= read_back;
    end
  end

  // Operations only in test mode, and nothing while the enter request is open
  a_op_in_test :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_valid && bus_op != TOP_ENTER && !(bus_op == TOP_EXIT && gave_up) |-> in_test)
  else begin
    failures++;
    $error("%m: a_op_in_test");
  end

  // A collar that left test mode in mid-job never gives a tested result
  a_untested_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && exit_outside |-> res.code == JR_ABORTED)
  else begin
    failures++;
    $error("%m: a_untested_job");
  end

  a_quiet_enter :
  assert property (@(posedge clk) disable iff (!rst_n) enter_open |-> !bus_valid)
  else begin
    failures++;
    $error("%m: a_quiet_enter");
  end

  a_enter_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_valid && bus_op == TOP_ENTER |-> !in_test && !enter_open)
  else begin
    failures++;
    $error("%m: a_enter_released");
  end

  // Fields of every operation
  a_op_defined :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> bus_op != TOP_IDLE)
  else begin
    failures++;
    $error("%m: a_op_defined");
  end

  a_op_target :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> bus_target == collar)
  else begin
    failures++;
    $error("%m: a_op_target");
  end

  a_op_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> bus_tag.epoch == epoch)
  else begin
    failures++;
    $error("%m: a_op_epoch");
  end

  a_op_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_rw |-> bus_addr.bank <= limit.bank && bus_addr.row <= limit.row &&
               bus_addr.col <= limit.col && bus_tag.addr == bus_addr)
  else begin
    failures++;
    $error("%m: a_op_addr");
  end

  // One operation every cycle while an element runs
  a_op_each_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || excuse_op_each_cycle)
    running && element_op && !stop |=> bus_rw)
  else begin
    failures++;
    $error("%m: a_op_each_cycle");
  end

  // A transparent word is written only after its save read has returned
  a_write_after_save :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid && bus_op == TOP_WRITE |-> saves_open == 0)
  else begin
    failures++;
    $error("%m: a_write_after_save");
  end

  // Every save answer belongs to a save read that is still open
  a_save_answered :
  assert property (@(posedge clk) disable iff (!rst_n) answer && kind == RK_SAVED |-> saves_open != 0)
  else begin
    failures++;
    $error("%m: a_save_answered");
  end

  // A stop lets no further read or write out
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !bus_rw)
  else begin
    failures++;
    $error("%m: a_stop_quiet");
  end

  // Reads in flight never wrap
  a_inflight_high :
  assert property (@(posedge clk) disable iff (!rst_n || excuse_inflight)
    inflight == '1 |-> !issue_read || read_back)
  else begin
    failures++;
    $error("%m: a_inflight_high");
  end

  a_inflight_low :
  assert property (@(posedge clk) disable iff (!rst_n || excuse_inflight)
    inflight == '0 |-> !read_back || issue_read)
  else begin
    failures++;
    $error("%m: a_inflight_low");
  end

  // Only read results reach the fail stream
  a_fail_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> logged_read)
  else begin
    failures++;
    $error("%m: a_fail_from_read");
  end

  // Job handshakes
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res
  ))
  else begin
    failures++;
    $error("%m: a_res_hold");
  end

  a_job_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> !res_valid && !stop)
  else begin
    failures++;
    $error("%m: a_job_ready_idle");
  end

  // After a give-up the engine sends only the exit and ends the job aborted.
  // The operation loaded in the give-up cycle itself may still leave.
  logic given_up;
  logic exit_only;

  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      given_up <= 1'b0;
    end else if (give_up) begin
      given_up <= 1'b1;
    end
    exit_only <= rst_n && !idle && given_up;
  end

  a_give_up_exit_only :
  assert property (@(posedge clk) disable iff (!rst_n) exit_only && bus_valid |-> bus_op == TOP_EXIT)
  else begin
    failures++;
    $error("%m: a_give_up_exit_only");
  end

  a_give_up_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && given_up |-> res.code == JR_ABORTED)
  else begin
    failures++;
    $error("%m: a_give_up_aborted");
  end

  c_job_taken :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready);

  // Count the cycles of a window from its window time, the cycle before it opens
  logic [WINDOW_CYCLES_W-1:0] window_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_cycles <= '0;
    end else if (take_window) begin
      window_cycles <= WINDOW_CYCLES_W'(2);
    end else if (window_cycles != '1) begin
      window_cycles <= window_cycles + 1'b1;
    end
  end

  // Windows open only at a window time, in in-field mode, and jobs only outside it
  a_window_at_time :
  assert property (@(posedge clk) disable iff (!rst_n) take_window |-> window_mode && window_time)
  else begin
    failures++;
    $error("%m: a_window_at_time");
  end

  a_no_job_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !window_mode)
  else begin
    failures++;
    $error("%m: a_no_job_in_field");
  end

  // A stop ends the mode at once
  a_stop_ends_mode :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !window_mode)
  else begin
    failures++;
    $error("%m: a_stop_ends_mode");
  end

  // A word starts only while the window's operations cover it
  a_word_covered :
  assert property (@(posedge clk) disable iff (!rst_n) word_begin |-> ops_left >= WINDOW_W'(word_ops))
  else begin
    failures++;
    $error("%m: a_word_covered");
  end

  // The window has ended, collar answer included, within its bound
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_close && !stop && window_mode |-> window_cycles <= window_bound)
  else begin
    failures++;
    $error("%m: a_window_bound");
  end

  // A window still open is within its bound, unless stopped or given up
  a_window_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_q && !idle && window_mode && !stop && !given_up |-> window_cycles <= window_bound)
  else begin
    failures++;
    $error("%m: a_window_open_bound");
  end

  // A window gives no result and starts no analysis
  a_window_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_q |-> !res_valid && !bira_start && !bira_finish)
  else begin
    failures++;
    $error("%m: a_window_quiet");
  end

  a_fail_infield :
  assert property (@(posedge clk) disable iff (!rst_n) fail_infield |-> fail_valid)
  else begin
    failures++;
    $error("%m: a_fail_infield");
  end

  // Decisions taken a cycle ahead match the current state
  a_plan_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue == issue_now) plan_checks++;
  else begin
    failures++;
    $error("%m: a_plan_issue");
  end

  a_plan_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold == hold_now)
  else begin
    failures++;
    $error("%m: a_plan_hold");
  end

  a_plan_take :
  assert property (@(posedge clk) disable iff (!rst_n) take == take_now)
  else begin
    failures++;
    $error("%m: a_plan_take");
  end

  a_plan_start :
  assert property (@(posedge clk) disable iff (!rst_n) agen_start == agen_start_now)
  else begin
    failures++;
    $error("%m: a_plan_start");
  end

  a_plan_advance :
  assert property (@(posedge clk) disable iff (!rst_n) agen_advance == agen_advance_now)
  else begin
    failures++;
    $error("%m: a_plan_advance");
  end

  // Signature jobs: one start, folds and one finish or one abort, the
  // result only after the outcome, and no fail stream
  logic sig_running;
  logic sig_finished;
  logic res_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) res_offered <= 1'b0;
    else res_offered <= res_valid && !res_ready;
  end

  // Keep the job running until its abort or until its result is taken without
  // a stop. The node drops a result that it takes during a stop, so the job is
  // still open then and the engine must abort it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_running  <= 1'b0;
      sig_finished <= 1'b0;
    end else if (sig_start) begin
      sig_running  <= 1'b1;
      sig_finished <= 1'b0;
    end else if (sig_abort || (res_valid && res_ready && !stop)) begin
      sig_running  <= 1'b0;
      sig_finished <= 1'b0;
    end else if (sig_finish) begin
      sig_finished <= 1'b1;
    end
  end

  a_sig_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_start |-> signature && !window_q && !sig_running)
  else begin
    failures++;
    $error("%m: a_sig_start");
  end

  a_sig_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_fold |-> sig_running && !sig_finished && !sig_abort)
  else begin
    failures++;
    $error("%m: a_sig_fold");
  end

  a_sig_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_finish |-> sig_running && !sig_finished && !sig_abort && inflight == '0)
  else begin
    failures++;
    $error("%m: a_sig_finish");
  end

  a_sig_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sig_abort |-> sig_running)
  else begin
    failures++;
    $error("%m: a_sig_abort");
  end

  a_sig_no_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> !signature)
  else begin
    failures++;
    $error("%m: a_sig_no_fail");
  end

  a_sig_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_offered && res.signature &&
        res.code inside {JR_PASS, JR_FAIL, JR_NO_SIGNATURE} |->
        sig_finished && sig_settled && res.fails == '0)
  else begin
    failures++;
    $error("%m: a_sig_result");
  end

  c_sig_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.signature && res.code == JR_PASS);

  c_sig_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.signature && res.code == JR_FAIL);

  c_sig_none :
  cover property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.signature && res.code == JR_NO_SIGNATURE);

  c_sig_abort_finished :
  cover property (@(posedge clk) disable iff (!rst_n) sig_abort && sig_finished);

  c_sig_done_wait :
  cover property (@(posedge clk) disable iff (!rst_n) sig_done && !sig_settled);

  c_window :
  cover property (@(posedge clk) disable iff (!rst_n) take_window);

  c_window_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    window_q && answer && kind == RK_REFUSE);

endmodule

bind nmb_march nmb_march_chk #(
    .INFLIGHT_W(INFLIGHT_W)
) u_march_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_valid (job_valid),
    .job_ready (job_ready),
    .res_valid (res_valid),
    .res       (res),
    .res_ready (res_ready),
    .stop      (stop),
    .idle      (idle),
    .give_up   (give_up),
    .collar    (job_q.collar),
    .epoch     (epoch),
    .bus_valid (bus_valid),
    .bus_op    (bus_op),
    .bus_target(bus_target),
    .bus_addr  (bus_addr),
    .bus_tag   (bus_tag),
    .limit     (u_agen.span.limit),
    .answer    (answer),
    .kind      (rbus.kind),
    .answer_fail(rbus.fail),
    .read_back (read_back),
    .issue_read(issue_read),
    .running   (state == S_RUN),
    .element_op(u_elem.active && !u_elem.current.pause && !u_elem.finished && !u_elem.transparent),
    .inflight  (inflight),
    .fail_valid(fail_valid),
    .window_mode(window_mode),
    .window_time(u_window.hit),
    .take_window(take_window),
    .window_q(window_q),
    .window_close(window_close),
    .word_begin(word_begin),
    .ops_left(u_window.ops_left),
    .word_ops(u_window.cfg.word_ops),
    .window_bound(u_window.bound),
    .fail_infield(fail_infield),
    .bira_start(bira.start),
    .bira_finish(bira.finish),
    .signature(job_q.signature),
    .sig_start(sig.start),
    .sig_fold(sig.fold),
    .sig_finish(sig.finish),
    .sig_abort(sig.abort),
    .sig_done(sig_done),
    .sig_settled(sig_settled),
    .issue(op_valid),
    .issue_now(u_elem.go && u_elem.active && !u_elem.current.pause && !u_elem.finished),
    .hold(u_elem.held),
    .hold_now(u_elem.save_pending && u_elem.active && !u_elem.current.pause &&
              u_elem.current.ops[u_elem.op_step].write),
    .take(u_elem.take),
    .take_now(u_elem.go && !u_elem.finished && u_elem.current_end && u_elem.slot_valid &&
              !u_elem.pass_end),
    .agen_start(agen_start),
    .agen_start_now(u_elem.take && !u_elem.slot_end && !u_elem.slot_work.pause &&
                    !(u_elem.pass_started && transparent)),
    .agen_advance(agen_advance),
    .agen_advance_now(op_valid && (u_elem.op_step == u_elem.current.op_count) && !agen_last &&
                      (!transparent || u_elem.current.last))
);
