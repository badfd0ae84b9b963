// Engine watchdog proof harness

module nmb_march_watchdog_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned WATCHDOG_MIN = 64,
    parameter int unsigned WATCHDOG_MAX = 24'hffffff,
    parameter bit          GUIDED       = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic             job_valid,
    input job_t             job,
    input logic             res_ready,
    input logic             stop,
    input logic             ucode_valid,
    input ucode_wr_t        ucode,
    input logic             infield_valid,
    input infield_t         infield,
    input logic      [23:0] watchdog,

    input logic                  rbus_valid,
    input logic   [COLLAR_W-1:0] rbus_source,
    input rkind_e                rbus_kind,
    input logic                  rbus_fail,
    input word_t                 rbus_map,
    input tag_t                  rbus_tag,

    input logic     bira_done,
    input verdict_e bira_verdict,
    input repair_t  bira_alloc
);

  localparam int unsigned AGE_W = 27;
  localparam int unsigned LOCK_W = 32;

  nmb_tbus_if tbus ();
  nmb_rbus_if rbus ();
  nmb_fail_if fail ();
  nmb_bira_if bira ();
  nmb_sig_if sig ();

  // No signature unit: no outcome and no compare check
  assign sig.done        = 1'b0;
  assign sig.outcome     = JR_PASS;
  assign sig.check_valid = 1'b0;
  assign sig.check_diff  = '0;
  assign sig.check_mask  = '0;

  assign rbus.valid   = rbus_valid;
  assign rbus.source  = rbus_source;
  assign rbus.kind    = rbus_kind;
  assign rbus.fail    = rbus_fail;
  assign rbus.map     = rbus_map;
  assign rbus.tag     = rbus_tag;
  assign bira.done    = bira_done;
  assign bira.verdict = bira_verdict;
  assign bira.alloc   = bira_alloc;

  logic job_ready;
  logic res_valid;
  jres_t res;
  logic idle;
  logic window_start;
  logic fail_infield;
  window_state_t window_lockstep;
  logic give_up;
  logic progress;
  logic check_error;
  engine_state_t lockstep;
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_out;

  nmb_march #(
      .GROUP(0)
  ) u_march (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job            (job),
      .job_ready      (job_ready),
      .res_valid      (res_valid),
      .res            (res),
      .res_ready      (res_ready),
      .stop           (stop),
      .idle           (idle),
      .ucode_valid    (ucode_valid),
      .ucode          (ucode),
      .infield_valid  (infield_valid),
      .infield        (infield),
      .window_start   (window_start),
      .fail_infield   (fail_infield),
      .window_lockstep(window_lockstep),
      .tbus           (tbus.group),
      .rbus           (rbus.group),
      .fail           (fail.engine),
      .bira           (bira.engine),
      .sig            (sig.engine),
      .give_up        (give_up),
      .progress       (progress),
      .check_error    (check_error),
      .lockstep       (lockstep)
  );

  // Feed both comparator inputs the same vector, so that only the forced
  // mismatch differs
  logic [LOCK_W-1:0] lock_vector;

  assign lock_vector = LOCK_W'({lockstep, idle, progress});

  nmb_safe_group #(
      .GROUP (0),
      .LOCK_W(LOCK_W)
  ) u_safe (
      .clk        (clk),
      .rst_n      (rst_n),
      .primary    (lock_vector),
      .shadow     (lock_vector),
      .job_start  ((job_valid && job_ready) || window_start),
      .job_open   (!idle),
      .progress   (progress),
      .check_error(check_error),
      .memory_fail(fail.valid && fail_infield),
      .watchdog   (watchdog),
      .give_up    (give_up),
      .sig        (sig.safe),
      .fault_in   ('0),
      .fault_out  (fault_out)
  );

  // Start in reset, with a fixed watchdog limit
  logic checking = 1'b0;
  logic [23:0] limit = '0;

  always_ff @(posedge clk) begin
    checking <= 1'b1;
    limit    <= watchdog;
  end

  always_comb begin
    if (!checking) assume (!rst_n);
    if (checking) assume (watchdog == limit);
    assume (32'(watchdog) >= WATCHDOG_MIN && 32'(watchdog) <= WATCHDOG_MAX);
  end

  // Allow the limit in cycles, a limit of 0 acting as 1
  logic [AGE_W-1:0] allowed;

  assign allowed = (watchdog == '0) ? AGE_W'(1) : AGE_W'(watchdog);

  // Count each run of open-job cycles without progress, restarting at a give-up
  logic stall;
  logic [AGE_W-1:0] quiet = '0;

  assign stall = !idle && !progress;

  always_ff @(posedge clk) begin
    if (!rst_n || !stall || give_up) quiet <= '0;
    else quiet <= quiet + 1'b1;
  end

  // Follow a job from its first give-up, and a job that never got an answer
  logic gave_up = 1'b0;
  logic [AGE_W-1:0] since_give_up = '0;
  logic answered = 1'b0;
  logic [AGE_W-1:0] age = '0;
  logic idle_q = 1'b1;

  always_ff @(posedge clk) begin
    idle_q <= !rst_n || idle;
    if (!rst_n || idle) begin
      gave_up       <= 1'b0;
      since_give_up <= '0;
      answered      <= 1'b0;
      age           <= '0;
    end else begin
      if (give_up) gave_up <= 1'b1;
      if (give_up || gave_up) since_give_up <= since_give_up + 1'b1;
      if (rbus_valid) answered <= 1'b1;
      age <= age + 1'b1;
    end
  end

  // Give up at the limit, report it, send only the exit, and end the job aborted
  logic give_up_q = 1'b0;
  logic exit_only = 1'b0;

  always_ff @(posedge clk) begin
    give_up_q <= rst_n && give_up;
    exit_only <= rst_n && !idle && gave_up;
  end

  always_comb begin
    if (checking && rst_n) begin
      a_wait_bound : assert (!stall || quiet < allowed);
      a_give_up_at_limit : assert (give_up == (stall && quiet == allowed - 1'b1));
      a_give_up_exit_only : assert (!exit_only || !tbus.valid || tbus.op == TOP_EXIT);
      a_give_up_end : assert (!gave_up || since_give_up <= allowed + AGE_W'(3));
      a_give_up_aborted : assert (!res_valid || !gave_up || res.code == JR_ABORTED);
      a_silent_end : assert (idle || answered || age <= (allowed << 1) + AGE_W'(5));
    end
    if (checking && give_up_q) begin
      a_give_up_fault :
      assert (fault_out[0] inside {FAULT_WATCHDOG, FAULT_CHECK_MISSED, FAULT_LOCKSTEP_ENG});
    end
  end

  // Tie the safety unit's count and the engine's job step to the harness
  // counters, so that induction closes. The step values are the engine's
  // own encoding.
  localparam logic [3:0] STEP_SETUP = 4'd1;
  localparam logic [3:0] STEP_ENTER = 4'd2;
  localparam logic [3:0] STEP_ENTER_WAIT = 4'd3;
  localparam logic [3:0] STEP_EXIT = 4'd10;
  localparam logic [3:0] STEP_EXIT_WAIT = 4'd11;
  localparam logic [3:0] STEP_DONE = 4'd12;

  logic [3:0] step;

  assign step = u_march.state;

  always_comb begin
    if (checking) begin
      i_limit : assert (u_safe.limit == watchdog);
      i_remaining : assert (u_safe.remaining == watchdog - 24'(quiet) && quiet < allowed);
      i_open_start : assert (step != STEP_SETUP || quiet == '0);
      i_gave_up_step :
      assert (!gave_up || (u_march.stopped && step inside {STEP_EXIT, STEP_EXIT_WAIT, STEP_DONE}));
      i_gave_up_count : assert (gave_up || since_give_up == '0);
      i_gave_up_exit : assert (!gave_up || step != STEP_EXIT || since_give_up == AGE_W'(1));
      i_gave_up_wait :
      assert (!gave_up || step != STEP_EXIT_WAIT || since_give_up <= quiet + AGE_W'(3));
      i_gave_up_progress :
      assert (!gave_up || step != STEP_EXIT_WAIT || !progress || since_give_up <= AGE_W'(2));
      i_gave_up_done :
      assert (!gave_up || step != STEP_DONE || since_give_up <= allowed + AGE_W'(3));
      i_silent_step :
      assert (idle || answered || gave_up || step inside {STEP_SETUP, STEP_ENTER, STEP_ENTER_WAIT});
      i_silent_setup : assert (idle || answered || step != STEP_SETUP || age == '0);
      i_silent_enter :
      assert (idle || answered || step != STEP_ENTER || (age == AGE_W'(1) && quiet == AGE_W'(1)));
      i_silent_wait :
      assert (idle || answered || step != STEP_ENTER_WAIT ||
                              (age == AGE_W'(2) ? quiet == AGE_W'(2) : age == quiet + AGE_W'(3)));
      i_silent_progress :
      assert (idle || answered || step != STEP_ENTER_WAIT || !progress || age == AGE_W'(2));
      i_silent_gave_up :
      assert (idle || answered || !gave_up || age == since_give_up + allowed + AGE_W'(2));
    end
  end

  // Note a job that has sent a read or write
  logic ran = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || idle) ran <= 1'b0;
    else if (tbus.valid && tbus.op inside {TOP_READ, TOP_WRITE, TOP_SAVE}) ran <= 1'b1;
  end

  // Guide a cover task along one March C job taken in the first cycle after
  // reset, whose collar never answers, so that the solver reaches its end
  logic [7:0] cycle = '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  always_comb begin
    if (GUIDED) begin
      assume (rst_n == (cycle != '0));
      assume (job_valid == (cycle == 8'd1) && !stop && !rbus_valid);
      assume (job.collar == '0 && job.alg == ALG_MARCH_C && job.bg_mask == NUM_BG'(1));
      assume (!ucode_valid && !infield_valid);
    end
  end

  // Reach the end of a job that no answer ended, and a wait in a running job
  // given up
  always_comb begin
    if (checking && rst_n) begin
      if (GUIDED)
        c_silent_end : cover (idle && !idle_q && gave_up && !answered && since_give_up > allowed);
      if (!GUIDED) c_run_give_up : cover (give_up && ran);
    end
  end

endmodule
