// In-field window bound proof harness

module nmb_march_window_formal
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned WINDOW   = 9,
    parameter int unsigned WORD_OPS = 9,
    parameter int unsigned USER_OPS = 0,
    parameter int unsigned GUIDED   = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                               stop,
    input logic                               infield_valid,
    input logic  [         PERIOD_W-1:0]      period,
    input logic  [           TIME_W-1:0]      first,
    input logic  [COLLARS_PER_GROUP-1:0][1:0] latency,
    input logic                               functional,
    input logic                               answer_fail,
    input word_t                              answer_map
);

  // Give every memory of the group the smallest geometry, 1 bit wide
  localparam geom_t SMALLEST[NUM_MEMS] = '{default: geom(16, 4, 1, 1, 1)};
  localparam int unsigned BOUND = WINDOW + ((WINDOW >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD;
  localparam int unsigned MERGE_STAGES = 2;
  localparam int unsigned PIPE = 4 + 3 + MERGE_STAGES;
  localparam int unsigned COUNT_W = $clog2(ENTER_WAIT + 1);

  nmb_tbus_if tbus ();
  nmb_rbus_if rbus ();
  nmb_fail_if fail ();
  nmb_bira_if bira ();
  nmb_sig_if sig ();

  // Windows never start the signature unit
  assign sig.done        = 1'b0;
  assign sig.outcome     = JR_PASS;
  assign sig.check_error = 1'b0;

  assign bira.done    = 1'b0;
  assign bira.verdict = VD_CLEAN;
  assign bira.alloc   = '0;

  infield_t  setup;
  ucode_wr_t user;

  // Run algorithm 2, or with USER_OPS set a user algorithm of one element, a
  // read followed by writes of polarity 0. Entry 0 is written in every cycle,
  // so that it holds again one cycle after any reset.
  always_comb begin
    user                    = '0;
    user.instr.last         = 1'b1;
    user.instr.op_count     = 2'(USER_OPS - 1);
    user.instr.ops[1].write = 1'b1;
    user.instr.ops[2].write = 1'b1;
    user.instr.ops[3].write = 1'b1;
  end

  always_comb begin
    setup          = '0;
    setup.alg      = (USER_OPS != 0) ? ALG_USER : ALG_TRANSPARENT;
    setup.window   = WINDOW_W'(WINDOW);
    setup.word_ops = WORD_OPS_W'((USER_OPS != 0) ? USER_OPS : WORD_OPS);
    setup.period   = period;
    setup.first    = first;
  end

  logic job_ready;
  logic res_valid;
  jres_t res;
  logic idle;
  logic window_start;
  logic fail_infield;
  window_state_t window_lockstep;
  logic progress;
  logic check_error;
  engine_state_t lockstep;

  nmb_march #(
      .GROUP     (0),
      .GEOM_TABLE(SMALLEST)
  ) u_march (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (1'b0),
      .job            ('0),
      .job_ready      (job_ready),
      .res_valid      (res_valid),
      .res            (res),
      .res_ready      (1'b1),
      .stop           (stop),
      .idle           (idle),
      .ucode_valid    (USER_OPS != 0),
      .ucode          (user),
      .infield_valid  (infield_valid),
      .infield        (setup),
      .window_start   (window_start),
      .fail_infield   (fail_infield),
      .window_lockstep(window_lockstep),
      .tbus           (tbus.group),
      .rbus           (rbus.group),
      .fail           (fail.engine),
      .bira           (bira.engine),
      .sig            (sig.engine),
      .give_up        (1'b0),
      .progress       (progress),
      .check_error    (check_error),
      .lockstep       (lockstep)
  );

  // Start in reset, with each collar's read latency fixed
  logic checking = 1'b0;
  logic [COLLARS_PER_GROUP-1:0][1:0] latency_q;

  always_ff @(posedge clk) begin
    checking  <= 1'b1;
    latency_q <= latency;
  end

  always_comb begin
    if (!checking) assume (!rst_n);
    if (checking) assume (latency == latency_q);
    for (int c = 0; c < COLLARS_PER_GROUP; c++) assume (latency[c] != 2'd0);
  end

  // Accept the command only with a period that keeps the groups' windows apart
  always_comb begin
    if (infield_valid) assume (32'(period >> $clog2(NUM_GROUPS)) >= BOUND);
  end

  // Answer as the collars and the return bus merge do. An answer leaves the
  // collar 4 + L cycles after its operation reached it, or 3 + L cycles after
  // the enter decision, and the merge adds one cycle per stage.
  typedef struct packed {
    logic valid;
    logic [COLLAR_W-1:0] source;
    rkind_e kind;
    tag_t tag;
  } answer_t;

  answer_t pipe[PIPE];
  answer_t issued;
  logic [1:0] issued_latency;
  logic enter_wait = 1'b0;
  logic [COUNT_W-1:0] enter_count = '0;
  logic [COLLAR_W-1:0] enter_source;
  tag_t enter_tag;
  logic decide;
  answer_t decision;

  always_comb begin
    issued = '0;
    issued.source = tbus.target;
    issued.tag = tbus.tag;
    unique case (tbus.op)
      TOP_READ: issued.kind = RK_READ;
      TOP_SAVE: issued.kind = RK_SAVED;
      TOP_CHECK: issued.kind = RK_CHECK;
      TOP_STATUS: issued.kind = RK_STATUS;
      default: issued.kind = RK_EXITED;
    endcase
    issued.valid   = tbus.valid && !(tbus.op inside {TOP_IDLE, TOP_WRITE, TOP_ENTER});
    issued_latency = latency[tbus.target];
  end

  // Decide an enter request in its first cycle without a functional request
  assign decide = enter_wait && (!functional || enter_count == COUNT_W'(ENTER_WAIT - 1));

  always_comb begin
    decision = '0;
    decision.valid = decide;
    decision.source = enter_source;
    decision.kind = functional ? RK_REFUSE : RK_GRANT;
    decision.tag = enter_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enter_wait  <= 1'b0;
      enter_count <= '0;
    end else if (tbus.valid && tbus.op == TOP_ENTER) begin
      enter_wait   <= 1'b1;
      enter_count  <= '0;
      enter_source <= tbus.target;
      enter_tag    <= tbus.tag;
    end else if (decide) begin
      enter_wait <= 1'b0;
    end else if (enter_wait) begin
      enter_count <= enter_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PIPE; i++) begin
      if (!rst_n) begin
        pipe[i] <= '0;
      end else begin
        pipe[i] <= (i + 1 < PIPE) ? pipe[i+1] : '0;
        if (issued.valid && i == 5 + int'(issued_latency)) pipe[i] <= issued;
        if (decide && i == 4 + int'(latency[enter_source])) pipe[i] <= decision;
      end
    end
  end

  assign rbus.valid  = pipe[0].valid;
  assign rbus.source = pipe[0].valid ? pipe[0].source : '0;
  assign rbus.kind   = pipe[0].valid ? pipe[0].kind : rkind_e'(0);
  assign rbus.fail   = pipe[0].valid && answer_fail;
  assign rbus.map    = pipe[0].valid ? answer_map : '0;
  assign rbus.tag    = pipe[0].valid ? pipe[0].tag : '0;

  // Guide a cover task along one start with the slowest collars, no stop and
  // a good check, so that the solver reaches the window end at this depth.
  // GUIDED 1 refuses in the last enter cycle, GUIDED 2 grants in it.
  logic [7:0] cycle = '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  always_comb begin
    if (GUIDED != 0) begin
      assume (rst_n == (cycle != '0));
      assume (infield_valid == (cycle == 8'd1));
      assume (first == 32'd8 && period == PERIOD_W'(256) && !stop);
      for (int c = 0; c < COLLARS_PER_GROUP; c++) assume (latency[c] == 2'd3);
      assume (answer_fail == (pipe[0].kind == RK_CHECK) &&
              answer_map == ((pipe[0].kind == RK_CHECK) ? word_t'(1) : '0));
      assume (functional == (GUIDED == 1 || !enter_wait || enter_count != COUNT_W'(ENTER_WAIT - 1)));
    end
  end

  // Count the cycles of a window from its window time, the cycle before it
  // opens, and follow it to the cycle in which the engine is idle again
  logic [15:0] window_cycles = '0;
  logic in_window = 1'b0;
  logic word_sent = 1'b0;
  logic window_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_cycles <= '0;
      in_window     <= 1'b0;
      word_sent     <= 1'b0;
    end else begin
      if (window_start) window_cycles <= 16'd2;
      else if (window_cycles != '1) window_cycles <= window_cycles + 1'b1;
      if (window_start) in_window <= 1'b1;
      else if (idle) in_window <= 1'b0;
      if (window_start) word_sent <= 1'b0;
      else if (tbus.valid && tbus.op == TOP_SAVE) word_sent <= 1'b1;
    end
  end

  assign window_done = in_window && idle;

  // End every window within the bound that the command was accepted against
  always_comb begin
    if (checking && rst_n) begin
      a_window_bound : assert (!in_window || window_cycles <= 16'(BOUND));
    end
  end

  // Reach the end of a window after its word, and of a refused one, with the
  // slowest enter and read latency
  always_comb begin
    if (checking && rst_n) begin
      if (GUIDED != 1) c_word_done : cover (window_done && word_sent && window_cycles >= 16'd80);
      if (GUIDED != 2) c_refused : cover (window_done && !word_sent && window_cycles >= 16'd29);
    end
  end

endmodule
