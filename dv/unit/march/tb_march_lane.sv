// March engine test lane

module tb_march_lane
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import tb_march_pkg::*;
#(
    parameter bit          CORNERS              = 1'b0,
    parameter int unsigned GROUP                = 0,
    parameter geom_t       GEOM_TABLE[NUM_MEMS] = nmb_cfg::GEOM
) (
    input  logic clk,
    input  logic rst_n,
    input  int   random_jobs,
    input  bit   long_pause,
    output bit   done,
    output int   errors
);

  localparam int unsigned COST_SLACK = 8;

  string NAME;

  initial NAME = CORNERS ? "corners" : $sformatf("group %0d", GROUP);
  localparam int unsigned BIG_WORDS = 2048;

  // ---------------------------------------------------------------------------
  // Engine under test
  // ---------------------------------------------------------------------------

  nmb_tbus_if tbus ();
  nmb_rbus_if rbus ();
  nmb_fail_if fail_bus ();
  nmb_bira_if bira_bus ();
  nmb_sig_if sig_bus ();

  logic      lane_reset;
  logic      dut_rst_n;
  logic      job_valid;
  job_t      job;
  logic      job_ready;
  logic      res_valid;
  jres_t     res;
  logic      res_ready;
  logic      stop;
  logic      idle;
  logic      ucode_valid;
  ucode_wr_t ucode;
  logic      progress;
  logic      check_error;
  engine_state_t lockstep;

  assign dut_rst_n = rst_n && !lane_reset;

  nmb_march #(
      .GROUP     (GROUP),
      .GEOM_TABLE(GEOM_TABLE)
  ) u_dut (
      .clk        (clk),
      .rst_n      (dut_rst_n),
      .job_valid  (job_valid),
      .job        (job),
      .job_ready  (job_ready),
      .res_valid  (res_valid),
      .res        (res),
      .res_ready  (res_ready),
      .stop       (stop),
      .idle       (idle),
      .ucode_valid(ucode_valid),
      .ucode      (ucode),
      .infield_valid  (1'b0),
      .infield        ('0),
      .window_start   (),
      .fail_infield   (),
      .window_lockstep(),
      .tbus       (tbus),
      .rbus       (rbus),
      .fail       (fail_bus),
      .bira       (bira_bus),
      .sig        (sig_bus),
      .give_up    (1'b0),
      .progress   (progress),
      .check_error(check_error),
      .lockstep   (lockstep)
  );

  // Answer every analysis with the repair state it started from, one cycle
  // after its finish, so that results compare with the status read
  always_ff @(posedge clk) begin
    if (!dut_rst_n) begin
      bira_bus.done    <= 1'b0;
      bira_bus.verdict <= VD_CLEAN;
      bira_bus.alloc   <= '0;
    end else if (bira_bus.start) begin
      bira_bus.done  <= 1'b0;
      bira_bus.alloc <= bira_bus.loaded;
    end else if (bira_bus.finish) begin
      bira_bus.done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Geometry and error counting
  // ---------------------------------------------------------------------------

  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Geometry of the group's memories, each entry taken once with a constant index
  geom_t lane_geom [COLLARS_PER_GROUP];
  int    lane_words[COLLARS_PER_GROUP];
  int    lane_width[COLLARS_PER_GROUP];
  word_t lane_mask [COLLARS_PER_GROUP];

  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_geom
    localparam geom_t G = GEOM_TABLE[GROUP*COLLARS_PER_GROUP+i];
    assign lane_geom[i]  = G;
    assign lane_words[i] = int'(G.rows) << (G.col_bits + G.bank_bits);
    assign lane_width[i] = int'(G.width);
    assign lane_mask[i]  = ~(~word_t'(0) << G.width);
  end

  function automatic geom_t geom_of(int collar);
    return lane_geom[collar];
  endfunction

  // Count a mismatch; the top ends the run with FAIL and a nonzero exit
  function automatic void fail_check(string what);
    errors++;
    $display("ERROR: %s: %s (cycle %0d)", NAME, what, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Job settings and scoreboard state
  // ---------------------------------------------------------------------------

  typedef enum int {
    PH_IDLE,
    PH_ENTER,
    PH_WAIT_GRANT,
    PH_STATUS,
    PH_WAIT_STATUS,
    PH_CHECK,
    PH_WAIT_CHECK,
    PH_ALG,
    PH_EXIT,
    PH_WAIT_EXIT,
    PH_CLOSED
  } phase_e;

  // Collar behaviour for the job
  bit                        cfg_refuse;
  int                        cfg_grant_delay;
  int                        cfg_read_delay;
  int                        cfg_fail_rate;
  int                        cfg_check_bad;
  repair_t                   cfg_repair;

  // Scoreboard
  phase_e                    phase;
  job_t                      cur;
  bit                        expect_invalid;
  int                        stop_posedge;
  int                        grant_posedge;
  int                        status_posedge;
  int                        check_posedge;
  bit                        granted;
  bit                        exit_seen;
  bit                        have_epoch;
  logic        [EPOCH_W-1:0] job_epoch;
  logic        [EPOCH_W-1:0] last_epoch;
  bit                        last_epoch_valid;
  int                        fails_taken;
  int                        stop_left;
  int                        codes            [                8];
  int                        stop_reads;
  int                        check_pulses;
  int                        progress_gap;
  march_stream               stream;
  bit                        stream_done;

  // Transparent words
  bit                        save_open;
  int                        save_posedge;
  int                        worst_save_gap;
  int                        worst_word_gap;
  int                        words_saved;

  // Element timing
  int                        elem_first;
  int                        elem_last;
  int                        elem_ops;
  bit                        elem_open;
  bit                        any_op;

  // Worst overhead per collar, in cycles above N x k
  int                        worst_over       [COLLARS_PER_GROUP];
  int                        measured         [COLLARS_PER_GROUP];
  int                        worst_start;
  int                        pause_jobs;
  int                        stale_reads;

  // User microcode as loaded
  logic        [INSTR_W-1:0] image            [      UCODE_DEPTH];

  // Signature unit emulator
  job_plan                   sig_plan;
  int                        sig_starts;
  int                        sig_finishes;
  int                        sig_aborts;
  int                        sig_folds;
  int                        sig_reads;
  int                        sig_finish_cycle;
  int                        sig_done_at;
  int                        sig_check_at;
  int                        sig_jobs;
  int                        sig_outcomes     [                8];
  jres_code_e                result_code;

  // ---------------------------------------------------------------------------
  // Collar emulator: answers in order, one per cycle, after a delay
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0]         due;
    logic [COLLAR_W-1:0] source;
    rkind_e              kind;
    logic                fail;
    word_t               map;
    tag_t                tag;
  } answer_t;

  typedef struct packed {
    logic [31:0]         posedge_at;
    logic [COLLAR_W-1:0] source;
    word_t               map;
    tag_t                tag;
  } delivered_t;

  answer_t    answers[$];
  answer_t    stale[$];
  delivered_t delivered[$];
  delivered_t folds[$];

  function automatic void push_answer(int delay, rkind_e kind, logic fail, word_t map, tag_t tag);
    answer_t a;
    a.due    = 32'(cycle + delay);
    a.source = cur.collar;
    a.kind   = kind;
    a.fail = fail;
    a.map  = map;
    a.tag  = tag;
    answers.push_back(a);
  endfunction

  function automatic void collar_take(top_e op, tag_t tag);
    word_t map;
    word_t mask;
    int    bit_index;
    mask = lane_mask[cur.collar];
    case (op)
      TOP_ENTER: begin
        if (cfg_refuse) push_answer(ENTER_WAIT, RK_REFUSE, 1'b0, '0, tag);
        else push_answer(cfg_grant_delay, RK_GRANT, 1'b0, '0, tag);
      end
      TOP_STATUS: begin
        map = word_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        map[REPAIR_W-1:0] = cfg_repair;
        push_answer(1 + $urandom_range(3), RK_STATUS, 1'b0, map, tag);
      end
      TOP_CHECK: begin
        map = mask;
        case (cfg_check_bad)
          1: push_answer(1 + $urandom_range(3), RK_CHECK, 1'b0, map, tag);
          2: begin
            bit_index = $urandom_range(lane_width[cur.collar] - 1);
            map[bit_index] = 1'b0;
            push_answer(1 + $urandom_range(3), RK_CHECK, 1'b1, map, tag);
          end
          3: begin
            map = ~mask;
            push_answer(1 + $urandom_range(3), RK_CHECK, 1'b1, map | mask, tag);
          end
          default: push_answer(1 + $urandom_range(3), RK_CHECK, 1'b1, map, tag);
        endcase
      end
      TOP_SAVE: begin
        save_open = 1;
        push_answer(cfg_read_delay, RK_SAVED, 1'b0, '0, tag);
      end
      TOP_READ: begin

        // A signature read returns the read word. A fail flag that a collar
        // never sets in signature mode must not reach the fail stream.
        if (cur.signature) begin
          map = word_t'({$urandom, $urandom, $urandom, $urandom, $urandom}) & mask;
          push_answer(cfg_read_delay, RK_READ, int'($urandom_range(999)) < cfg_fail_rate, map, tag);
        end else if (int'($urandom_range(999)) < cfg_fail_rate) begin
          map = word_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
          map = map & mask;
          bit_index = $urandom_range(lane_width[cur.collar] - 1);
          map[bit_index] = 1'b1;
          push_answer(cfg_read_delay, RK_READ, 1'b1, map, tag);
        end else begin
          push_answer(cfg_read_delay, RK_READ, 1'b0, '0, tag);
        end
      end
      TOP_EXIT: begin

        // Reads of a stopped job may come back late, even inside the next job
        if (stop_posedge >= 0) begin
          for (int i = 0; i < answers.size(); i++) begin
            if (answers[i].kind == RK_READ) begin
              answers[i].due = answers[i].due + 32'(10 + $urandom_range(30));
              stale.push_back(answers[i]);
              answers.delete(i);
              i--;
            end
          end
        end
        push_answer(1 + $urandom_range(4), RK_EXITED, 1'b0, '0, tag);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor of the forward bus
  // ---------------------------------------------------------------------------

  function automatic void close_element(int end_cycle);
    int cost;
    int over;
    if (!elem_open) return;
    cost = end_cycle - elem_first;
    over = cost - elem_ops;
    if (over > worst_over[cur.collar]) worst_over[cur.collar] = over;
    measured[cur.collar]++;
    if (cost > elem_ops + int'(COST_SLACK)) begin
      fail_check($sformatf("element cost %0d above %0d + %0d", cost, elem_ops, COST_SLACK));
    end
    elem_open = 0;
  endfunction

  // Idle cycles in front of an element: exactly its pauses, with some slack at the start
  function automatic void check_gap(int gap, int slack, string where);
    if (gap < stream.pause_cycles || gap > stream.pause_cycles + slack) begin
      fail_check(
          $sformatf(
          "gap of %0d cycles %s, %0d pause(s) of %0d", gap, where, stream.pause_count, stream.pause
          ));
    end
    if (stream.pause_count != 0) pause_jobs++;
    stream.pause_cycles = 0;
    stream.pause_count  = 0;
  endfunction

  function automatic void algorithm_op(int c, top_e op, maddr_t addr, desc_t desc, tag_t tag);
    exp_op_t e;
    if (stream_done || !stream.next(e)) begin
      stream_done = 1;
      if (op != TOP_EXIT) begin
        fail_check($sformatf("%s after the last operation", op.name()));
        return;
      end
      // The exit also waits for the last reads, so only the pauses bound it
      close_element(elem_last + 1);
      if (c - (any_op ? elem_last : check_posedge) - 1 < stream.pause_cycles) begin
        fail_check("exit before the closing pause ended");
      end
      foreach (answers[i])
      if (answers[i].kind == RK_READ) fail_check("exit before every read returned");
      exit_seen = 1;
      phase     = PH_WAIT_EXIT;
      return;
    end

    if (op == TOP_READ) sig_reads++;
    if (op != e.op || addr != e.addr || desc.pattern != e.pattern || desc.bg != e.bg ||
        desc.polarity != e.polarity || desc.transparent != e.transparent || tag.epoch != job_epoch ||
        tag.element != e.element || tag.bg != e.bg || tag.op_index != e.op_index ||
        tag.addr != e.addr) begin
      fail_check($sformatf(
                 "got %s b%0d r%0d c%0d %s bg%0d p%0d el%0d op%0d, expected %s b%0d r%0d c%0d %s bg%0d p%0d el%0d op%0d",
                 op.name(),
                 addr.bank,
                 addr.row,
                 addr.col,
                 desc.pattern.name(),
                 desc.bg,
                 desc.polarity,
                 tag.element,
                 tag.op_index,
                 e.op.name(),
                 e.addr.bank,
                 e.addr.row,
                 e.addr.col,
                 e.pattern.name(),
                 e.bg,
                 e.polarity,
                 e.element,
                 e.op_index
                 ));
    end

    // Stop so that the write of this read's operation must not be issued
    if ((op == TOP_READ || op == TOP_SAVE) && stop_reads >= 0 && stream.write_follows()) begin
      if (stop_reads == 0) begin
        stop         = 1'b1;
        stop_posedge = c + 1;
        stop_left    = 2;
      end
      stop_reads--;
    end

    if (stream.transparent) begin
      transparent_op(c, op);
      return;
    end

    any_op = 1;
    if (stream.first) begin
      if (elem_open) begin
        close_element(c - stream.pause_cycles);
        check_gap(c - elem_last - 1, 0, "between elements");
      end else begin
        if (stream.pause_count == 0 && c - check_posedge > worst_start) begin
          worst_start = c - check_posedge;
        end
        check_gap(c - check_posedge - 1, int'(COST_SLACK), "at the start");
      end
      elem_open  = 1;
      elem_first = c;
      elem_ops   = stream.element_ops;
    end else if (c != elem_last + 1) begin
      fail_check($sformatf("operation %0d cycles after the previous one", c - elem_last));
    end
    elem_last = c;
  endfunction

  // A transparent word waits for its save read, every other operation follows within a cycle
  function automatic void transparent_op(int c, top_e op);
    int gap;
    if (op == TOP_WRITE && save_open) fail_check("write before the save read returned");
    if (any_op) begin
      gap = c - elem_last;
      if (op == TOP_SAVE) words_saved++;
      if (save_posedge > elem_last) begin
        if (c - save_posedge > worst_save_gap) worst_save_gap = c - save_posedge;
        if (c - save_posedge > 2)
          fail_check($sformatf("operation %0d cycles after the save answer", c - save_posedge));
      end else begin
        if (gap > worst_word_gap) worst_word_gap = gap;
        if (gap > 2)
          fail_check($sformatf("transparent operation %0d cycles after the previous one", gap));
      end
    end else begin
      words_saved++;
      check_gap(c - check_posedge - 1, int'(COST_SLACK), "at the start");
    end
    any_op    = 1;
    elem_last = c;
  endfunction

  function automatic void monitor_op(int c);
    top_e op;
    tag_t tag;
    op  = tbus.op;
    tag = tbus.tag;

    if (phase == PH_IDLE || phase == PH_CLOSED) begin
      fail_check($sformatf("%s outside a job", op.name()));
      return;
    end
    if (tbus.target != cur.collar) fail_check("operation to another collar");
    if (tbus.desc.signature != cur.signature) begin
      fail_check($sformatf("%s with signature flag %0b", op.name(), tbus.desc.signature));
    end

    // After a stop only the exit may follow, and only once granted
    if (stop_posedge >= 0 && c >= stop_posedge) begin
      if (op != TOP_EXIT || !granted || exit_seen) begin
        fail_check($sformatf("%s after the stop", op.name()));
      end
      exit_seen = 1;
      phase     = PH_WAIT_EXIT;
      collar_take(op, tag);
      return;
    end

    case (phase)
      PH_ENTER: begin
        if (op != TOP_ENTER) fail_check($sformatf("%s instead of the enter request", op.name()));
        job_epoch  = tag.epoch;
        have_epoch = 1;
        if (last_epoch_valid && job_epoch == last_epoch) fail_check("epoch not renewed");
        phase = PH_WAIT_GRANT;
      end
      PH_STATUS: begin
        if (op != TOP_STATUS) fail_check($sformatf("%s instead of the status read", op.name()));
        phase = PH_WAIT_STATUS;
      end
      PH_CHECK: begin
        if (op != TOP_CHECK) fail_check($sformatf("%s instead of the check", op.name()));
        phase = PH_WAIT_CHECK;
      end
      PH_ALG:  algorithm_op(c, op, tbus.addr, tbus.desc, tag);
      PH_EXIT: begin
        if (op != TOP_EXIT) fail_check($sformatf("%s instead of the exit", op.name()));
        exit_seen = 1;
        phase     = PH_WAIT_EXIT;
      end
      default: fail_check($sformatf("%s while an answer is awaited", op.name()));
    endcase
    collar_take(op, tag);
  endfunction

  // Answer of this cycle, seen by the engine at the next edge
  function automatic void drive_answer(int c);
    answer_t    a;
    delivered_t d;
    rbus.valid  = 1'b0;
    rbus.source = '0;
    rbus.kind   = RK_READ;
    rbus.fail   = 1'b0;
    rbus.map    = '0;
    rbus.tag    = '0;

    // A late read goes first; one that would look current is dropped, as a collar never sends it
    if (stale.size() > 0 && int'(stale[0].due) <= c) begin
      a = stale.pop_front();
      if (have_epoch && a.source == cur.collar && a.tag.epoch == job_epoch) return;
      rbus.valid  = 1'b1;
      rbus.source = a.source;
      rbus.kind   = a.kind;
      rbus.fail   = a.fail;
      rbus.map    = a.map;
      rbus.tag    = a.tag;
      if (a.fail) begin
        d.posedge_at = 32'(c + 1);
        d.map        = a.map;
        d.tag        = a.tag;
        d.source     = a.source;
        delivered.push_back(d);
      end
      return;
    end

    if (answers.size() == 0 || int'(answers[0].due) > c) return;
    a           = answers.pop_front();
    rbus.valid  = 1'b1;
    rbus.source = a.source;
    rbus.kind   = a.kind;
    rbus.fail   = a.fail;
    rbus.map    = a.map;
    rbus.tag    = a.tag;

    case (a.kind)
      RK_GRANT: begin
        granted       = 1;
        grant_posedge = c + 1;
        if (phase == PH_WAIT_GRANT) phase = PH_STATUS;
      end
      RK_REFUSE: if (phase == PH_WAIT_GRANT) phase = PH_CLOSED;
      RK_STATUS: begin
        status_posedge = c + 1;
        if (phase == PH_WAIT_STATUS) phase = PH_CHECK;
      end
      RK_CHECK: begin
        check_posedge = c + 1;
        if (phase == PH_WAIT_CHECK) phase = (cfg_check_bad != 0) ? PH_EXIT : PH_ALG;
      end
      RK_EXITED: if (phase == PH_WAIT_EXIT) phase = PH_CLOSED;
      RK_SAVED: begin
        save_open    = 0;
        save_posedge = c + 1;
      end
      RK_READ: begin
        d.posedge_at = 32'(c + 1);
        d.map        = a.map;
        d.tag        = a.tag;
        d.source     = a.source;
        if (cur.signature) folds.push_back(d);
        else if (a.fail) delivered.push_back(d);
      end
      default:   ;
    endcase
  endfunction

  // Signature unit emulator: checks start, folds, finish and abort, and
  // answers the finish with done and the planned outcome. A read answered at
  // the stop edge is not folded.
  function automatic void monitor_signature(int c);
    delivered_t d;
    bit         expect_fold;
    sig_bus.done        = 1'b0;
    sig_bus.outcome     = JR_PASS;
    sig_bus.check_error = 1'b0;

    expect_fold = 0;
    while (folds.size() > 0 && int'(folds[0].posedge_at) < c) void'(folds.pop_front());
    if (folds.size() > 0 && int'(folds[0].posedge_at) == c) begin
      d = folds.pop_front();
      expect_fold = have_epoch && (d.source == cur.collar) && (d.tag.epoch == job_epoch) &&
                    (stop_posedge < 0 || c < stop_posedge);
    end
    if (sig_bus.fold != expect_fold) begin
      fail_check($sformatf("fold %0b, expected %0b", sig_bus.fold, expect_fold));
    end else if (expect_fold) begin
      sig_folds++;
      if (sig_bus.answer != d.map[MISR_W-1:0]) fail_check("folded answer differs from the read");
    end

    if (sig_bus.start) begin
      sig_starts++;
      if (!cur.signature || sig_starts > 1) fail_check("signature start outside a signature job");
      if (sig_bus.collar != cur.collar || sig_bus.key.alg != cur.alg ||
          sig_bus.key.bg_mask != cur.bg_mask ||
          sig_bus.key.start != ((cur.alg == ALG_USER) ? cur.start : '0)) begin
        fail_check("signature start with another collar or key");
      end
    end

    if (sig_bus.finish) begin
      sig_finishes++;
      sig_finish_cycle = c;
      if (sig_starts != 1 || sig_finishes > 1 || sig_aborts != 0) fail_check("finish out of turn");
      if (folds.size() != 0 || sig_folds != sig_reads || stream.ops_left()) begin
        fail_check($sformatf("finish after %0d folds of %0d reads", sig_folds, sig_reads));
      end
      sig_done_at = c + sig_plan.done_delay;
      if (sig_plan.sig_check_error) sig_check_at = c + 1 + $urandom_range(sig_plan.done_delay - 1);
    end

    if (sig_bus.abort) begin
      sig_aborts++;
      sig_done_at  = -1;
      sig_check_at = -1;
      if (sig_starts != 1 || sig_aborts > 1) fail_check("abort out of turn");
      if (sig_bus.fold || sig_bus.finish) fail_check("abort with a fold or the finish");
    end

    if (c == sig_check_at) sig_bus.check_error = 1'b1;
    if (c == sig_done_at) begin
      sig_bus.done    = 1'b1;
      sig_bus.outcome = sig_plan.sig_outcome;
      sig_done_at     = -1;
    end
  endfunction

  // Fail stream: a failing read of this job appears in the cycle after its answer
  function automatic void monitor_fail(int c);
    delivered_t d;
    bit         expect_fail;
    expect_fail = 0;
    while (delivered.size() > 0 && int'(delivered[0].posedge_at) < c) void'(delivered.pop_front());
    if (delivered.size() > 0 && int'(delivered[0].posedge_at) == c) begin
      d = delivered.pop_front();
      expect_fail = have_epoch && (d.source == cur.collar) && (d.tag.epoch == job_epoch) &&
                    (stop_posedge < 0 || c <= stop_posedge);
      if (!expect_fail) stale_reads++;
    end

    if (fail_bus.valid != expect_fail) begin
      fail_check($sformatf("fail stream valid %0b, expected %0b", fail_bus.valid, expect_fail));
    end else if (expect_fail) begin
      fails_taken++;
      if (fail_bus.fail.collar != cur.collar || fail_bus.fail.addr != d.tag.addr ||
          fail_bus.fail.map != d.map || fail_bus.fail.element != d.tag.element ||
          fail_bus.fail.bg != d.tag.bg) begin
        fail_check("fail stream entry differs from the failing read");
      end
    end
  endfunction

  bit clear_expected;

  always @(negedge clk) begin
    if (!dut_rst_n) begin
      answers.delete();
      stale.delete();
      delivered.delete();
      folds.delete();
      sig_done_at  = -1;
      sig_check_at = -1;
      sig_bus.done        = 1'b0;
      sig_bus.outcome     = JR_PASS;
      sig_bus.check_error = 1'b0;
      drive_answer(cycle);
    end else begin
      if (tbus.valid) monitor_op(cycle);
      monitor_fail(cycle);
      monitor_signature(cycle);
      if (check_error) check_pulses++;

      // Progress pulses with every operation and pause cycle
      if (phase == PH_ALG && any_op && stream.ops_left() && stop_posedge < 0 && !stream.transparent) begin
        progress_gap = progress ? 0 : progress_gap + 1;
        if (progress_gap > 2) fail_check("no progress for three cycles");
      end
      if (fail_bus.clear) begin
        if (!clear_expected) fail_check("unexpected log clear");
        clear_expected = 0;
      end
      drive_answer(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------

  // Random element, with the last flag as given
  function automatic logic [INSTR_W-1:0] random_entry(bit last, int pause_percent);
    logic [INSTR_W-1:0] bits;
    bits     = INSTR_W'($urandom);
    bits[17] = last;
    bits[16] = (int'($urandom_range(99)) < pause_percent);
    return bits;
  endfunction

  // Expected result, judged when the result appears
  function automatic void check_result(int r);
    jres_code_e code;
    repair_t    repair;
    int         fails;
    bit         stopped;
    stopped = (stop_posedge >= 0) && (stop_posedge <= r);
    if (stopped) code = JR_ABORTED;
    else if (expect_invalid) code = JR_INVALID;
    else if (cfg_refuse) code = JR_REFUSED;
    else if (cfg_check_bad != 0) code = JR_CHECK_ERROR;
    else if (cur.signature && sig_plan.sig_check_error) code = JR_CHECK_ERROR;
    else if (cur.signature) code = sig_plan.sig_outcome;
    else if (fails_taken != 0) code = JR_FAIL;
    else code = JR_PASS;

    repair = '0;
    if (granted && status_posedge >= 0 && (stop_posedge < 0 || status_posedge < stop_posedge)) begin
      repair = cfg_repair;
    end
    fails = (fails_taken > 65535) ? 65535 : fails_taken;

    result_code = res.code;
    if (res.code != code) begin
      fail_check($sformatf("result %s, expected %s", res.code.name(), code.name()));
    end
    if (res.collar != cur.collar) fail_check("result for another collar");
    if (res.signature != cur.signature) fail_check("signature flag of the result differs");
    if (int'(res.fails) != fails)
      fail_check($sformatf("%0d fails, expected %0d", res.fails, fails));
    if (res.overflow) fail_check("overflow set by the engine");
    if (res.repair != repair) fail_check("repair state differs from the status read");
    if (granted && !exit_seen) fail_check("collar left in test mode");
    if (!stopped && code inside {JR_PASS, JR_FAIL, JR_NO_SIGNATURE} && !stream_done) begin
      fail_check("algorithm ended early");
    end
    if (!idle) fail_check("idle low with the result out");
    if (check_pulses != ((cfg_check_bad != 0 && !stopped) ? 1 : 0)) begin
      fail_check($sformatf("%0d check error pulses", check_pulses));
    end
    if (clear_expected && !stopped) fail_check("log clear missing");
  endfunction

  // Signature unit traffic of a job whose result has been taken. A job that
  // started ends with its finish, or with one abort when its result is not
  // an outcome or a stop met the result.
  function automatic void check_signature_job();
    bit outcome;
    outcome = result_code inside {JR_PASS, JR_FAIL, JR_NO_SIGNATURE};
    if (!cur.signature) begin
      if (sig_starts + sig_finishes + sig_aborts != 0) fail_check("signature unit used by a compare job");
      return;
    end
    sig_jobs++;
    sig_outcomes[result_code]++;
    if (expect_invalid && sig_starts != 0) fail_check("signature start of an invalid job");
    if (outcome && (sig_starts != 1 || sig_finishes != 1)) fail_check("outcome without start and finish");
    if (sig_aborts != ((sig_starts == 1 && (!outcome || sig_plan.sig_stop_held)) ? 1 : 0)) begin
      fail_check($sformatf("%0d aborts after %0d starts, result %s", sig_aborts, sig_starts,
                           result_code.name()));
    end
  endfunction

  // Run one job: optional stop after a number of cycles, optional reset
  task automatic run_job(job_plan p);
    int n;
    int r;
    int ready_wait;
    int limit;
    bit seen;
    job_t j;
    march_element list[$];
    address_order order;

    j                  = p.job;
    cur                = j;
    order              = new(geom_of(int'(j.collar)));
    stream             = new(order, int'(j.pause));
    stream_done        = 0;
    save_open          = 0;
    save_posedge       = -1;
    expect_invalid     = ((j.bg_mask == '0) && (j.alg != ALG_TRANSPARENT)) ||
                         (j.signature && j.alg == ALG_TRANSPARENT);

    stream.transparent = (j.alg == ALG_TRANSPARENT);
    if (j.alg == ALG_USER) begin
      if (!user_algorithm(image, int'(j.start), list)) expect_invalid = 1;
    end else begin
      rom_algorithm(int'(j.alg), list);
    end
    foreach (list[i]) stream.elems.push_back(list[i]);
    for (int b = 0; b < NUM_BG; b++) if (j.bg_mask[b]) stream.bgs.push_back(b);

    stop_posedge   = -1;
    grant_posedge  = -1;
    status_posedge = -1;
    check_posedge  = -1;
    granted        = 0;
    exit_seen      = 0;
    have_epoch     = 0;
    fails_taken    = 0;
    elem_open      = 0;
    any_op         = 0;
    stop_left      = 0;
    stop_reads     = p.stop_reads;
    check_pulses   = 0;
    progress_gap   = 0;
    phase          = expect_invalid ? PH_CLOSED : PH_ENTER;
    clear_expected = j.clear_log && !expect_invalid;
    sig_plan         = p;
    sig_starts       = 0;
    sig_finishes     = 0;
    sig_aborts       = 0;
    sig_folds        = 0;
    sig_reads        = 0;
    sig_finish_cycle = -1;
    sig_done_at      = -1;
    sig_check_at     = -1;
    folds.delete();

    $display("%s: job %s collar %0d alg %0d bg %b pause %0d, %0d operations", NAME, p.label,
             j.collar, j.alg, j.bg_mask, j.pause, expect_invalid ? 0 : stream.total_ops());

    // Present the job
    job       = j;
    job_valid = 1'b1;
    while (!job_ready) @(negedge clk);
    @(negedge clk);
    job_valid = 1'b0;

    limit     = 4000 + 2 * (stream.total_ops() + stream.total_pause());
    if (stream.transparent) limit += 20 * order.words;
    n          = 0;
    seen       = 0;
    ready_wait = $urandom_range(3);
    forever begin

      // Clear the last flag of entry 31 while the algorithm runs
      if (p.prep == PREP_LAST_ENTRY && n == 2) begin
        ucode_valid = 1'b1;
        ucode.entry = UCODE_AW'(UCODE_DEPTH - 1);
        ucode.instr = instr_t'({1'b0, image[UCODE_DEPTH-1][16:0]});
      end else begin
        ucode_valid = 1'b0;
      end

      if (n == p.stop_after ||
          (p.sig_stop_wait && sig_finish_cycle >= 0 && cycle == sig_finish_cycle + 3)) begin
        stop         = 1'b1;
        stop_posedge = cycle + 1;
        stop_left    = 1 + $urandom_range(2);
      end else if (stop_left > 0) begin
        stop_left--;
        if (stop_left == 0) stop = 1'b0;
      end

      if (n == p.reset_after) begin
        lane_reset = 1'b1;
        repeat (2 + $urandom_range(1)) @(negedge clk);
        lane_reset       = 1'b0;
        stop             = 1'b0;
        phase            = PH_IDLE;
        clear_expected   = 0;
        last_epoch_valid = 0;
        for (int i = 0; i < UCODE_DEPTH; i++) image[i] = '0;
        if (res_valid || !job_ready || !idle) fail_check("engine busy after reset");
        return;
      end

      if (res_valid && !seen) begin
        seen = 1;
        r    = cycle;
        check_result(r);
        codes[res.code]++;

        // The result is out, so a stop now leaves it as it is
        if (p.sig_stop_held) begin
          stop         = 1'b1;
          stop_posedge = cycle + 1;
          stop_left    = 1;
        end
        if (p.plain() && !expect_invalid &&
            !(res.code inside {JR_PASS, JR_FAIL} || (j.signature && res.code == JR_NO_SIGNATURE)))
        begin
          fail_check($sformatf("job %s ended as %s", p.label, res.code.name()));
        end
      end
      if (seen && stop_left == 0 && stop == 1'b0) begin
        if (ready_wait == 0) begin
          res_ready = 1'b1;
          @(negedge clk);
          res_ready = 1'b0;
          break;
        end
        ready_wait--;
      end

      if (n > limit) begin
        fail_check($sformatf("job %s did not finish", p.label));
        $display("FAIL: %s hangs", NAME);
        $fatal(1, "hang");
      end
      @(negedge clk);
      n++;
    end

    if (p.prep == PREP_LAST_ENTRY) image[UCODE_DEPTH-1][17] = 1'b0;
    if (res_valid) fail_check("result held after it was taken");
    check_signature_job();
    if (have_epoch) begin
      last_epoch       = job_epoch;
      last_epoch_valid = 1;
    end
    phase = PH_IDLE;
  endtask

  // Ordinary collar behaviour
  function automatic void default_collar();
    cfg_refuse      = 0;
    cfg_grant_delay = 1 + $urandom_range(ENTER_WAIT - 1);
    cfg_read_delay  = 1 + $urandom_range(6);
    cfg_check_bad   = 0;
    cfg_repair      = repair_t'({$urandom, $urandom, $urandom});
  endfunction

  // Load the microcode that a planned job needs
  task automatic prepare(job_plan p);
    int                 first;
    int                 count;
    int                 last;
    logic [INSTR_W-1:0] bits;
    case (p.prep)
      PREP_USER: begin
        first = $urandom_range(UCODE_DEPTH - p.elements);
        count = p.elements;
        last  = first + p.elements - 1;
      end
      PREP_MODES: begin
        first = 8;
        count = 8;
        last  = 15;
      end
      PREP_PAUSE_PAIR: begin
        first = 20;
        count = 4;
        last  = 23;
      end
      PREP_NO_LAST: begin
        first = 24;
        count = 8;
        last  = -1;
      end
      PREP_LAST_ENTRY: begin
        first = 30;
        count = 2;
        last  = 31;
      end
      default: return;
    endcase
    p.job.start = UCODE_AW'(first);

    for (int i = 0; i < UCODE_DEPTH; i++) begin
      if (i >= first && i < first + count) begin
        bits = random_entry(i == last,
                            (p.prep == PREP_USER || p.prep == PREP_NO_LAST) ? p.pause_percent : 0);
        if (p.prep == PREP_MODES) begin
          bits[15:14] = 2'((i - first) % 2);
          bits[13]    = 1'((i - first) / 2 % 2);
          bits[12]    = 1'((i - first) / 4 % 2);
        end
        if (p.prep == PREP_PAUSE_PAIR) bits[16] = (i == first + 1 || i == first + 2);
      end else if (p.prep == PREP_USER && $urandom_range(3) == 0) begin
        bits = random_entry(1'($urandom), 0);
      end else begin
        continue;
      end
      ucode_valid = 1'b1;
      ucode.entry = UCODE_AW'(i);
      ucode.instr = instr_t'(bits);
      image[i]    = bits;
      @(negedge clk);
      ucode_valid = 1'b0;
    end
  endtask

  plan_maker maker;
  job_plan   plan  [$];

  initial begin
    done             = 0;
    errors           = 0;
    lane_reset       = 1'b0;
    job_valid        = 1'b0;
    job              = '0;
    res_ready        = 1'b0;
    stop             = 1'b0;
    ucode_valid      = 1'b0;
    ucode            = '0;
    phase            = PH_IDLE;
    worst_start      = 0;
    worst_save_gap   = 0;
    worst_word_gap   = 0;
    words_saved      = 0;
    pause_jobs       = 0;
    stale_reads      = 0;
    have_epoch       = 0;
    stream_done      = 0;
    elem_open        = 0;
    cur              = '0;
    clear_expected   = 0;
    stop_posedge     = -1;
    last_epoch_valid = 0;
    sig_jobs         = 0;
    sig_done_at      = -1;
    sig_check_at     = -1;
    foreach (sig_outcomes[i]) sig_outcomes[i] = 0;
    for (int i = 0; i < UCODE_DEPTH; i++) image[i] = '0;
    foreach (worst_over[i]) begin
      worst_over[i] = -1000000;
      measured[i]   = 0;
    end

    @(posedge rst_n);
    @(negedge clk);

    maker = new;
    maker.random_jobs = random_jobs;
    maker.big_words = BIG_WORDS;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      maker.words.push_back(lane_words[i]);
      maker.rows.push_back(int'(lane_geom[i].rows));
      maker.banks.push_back(1 << lane_geom[i].bank_bits);
      maker.widths.push_back(lane_width[i]);
    end
    maker.make(long_pause);
    plan = maker.plan;
    foreach (plan[i]) begin
      prepare(plan[i]);
      default_collar();
      cfg_refuse    = plan[i].refuse;
      cfg_check_bad = plan[i].check_bad;
      cfg_fail_rate = plan[i].fail_rate;
      if (plan[i].grant_delay >= 0) cfg_grant_delay = plan[i].grant_delay;
      run_job(plan[i]);
    end

    // Count assertion failures of the bound checkers
    errors += int'(u_dut.u_march_chk.failures + u_dut.u_agen.u_agen_chk.failures);

    // Worst element overhead per memory
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      geom_t g;
      g = geom_of(i);
      if (measured[i] > 0) begin
        $display("%s: collar %2d  %4d x %2d x %0d  %5d words  %4d elements  worst cost N x k + %0d",
                 NAME, i, g.rows, 1 << g.col_bits, 1 << g.bank_bits, lane_words[i], measured[i],
                 worst_over[i]);
      end
    end
    $display("%s: longest start from the check answer to the first operation: %0d cycles", NAME,
             worst_start);
    $display(
        "%s: results %0d pass, %0d fail, %0d refused, %0d aborted, %0d check error, %0d invalid",
        NAME, codes[JR_PASS], codes[JR_FAIL], codes[JR_REFUSED], codes[JR_ABORTED],
        codes[JR_CHECK_ERROR], codes[JR_INVALID]);
    $display("%s: %0d elements after pauses, %0d failing reads discarded after a stop", NAME,
             pause_jobs, stale_reads);
    $display("%s: %0d signature jobs, %0d pass, %0d fail, %0d no signature, %0d check error, %0d aborted",
             NAME, sig_jobs, sig_outcomes[JR_PASS], sig_outcomes[JR_FAIL],
             sig_outcomes[JR_NO_SIGNATURE], sig_outcomes[JR_CHECK_ERROR], sig_outcomes[JR_ABORTED]);
    $display(
        "%s: %0d transparent words, worst %0d cycles from the save answer, %0d between operations",
        NAME, words_saved, worst_save_gap, worst_word_gap);
    done = 1;
  end

endmodule
