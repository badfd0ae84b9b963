// March engine and job sequencer

module nmb_march
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned GROUP                = 0,
    parameter geom_t       GEOM_TABLE[NUM_MEMS] = nmb_cfg::GEOM
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic  job_valid,
    input  job_t  job,
    output logic  job_ready,
    output logic  res_valid,
    output jres_t res,
    input  logic  res_ready,
    input  logic  stop,
    output logic  idle,

    // User microcode
    input logic      ucode_valid,
    input ucode_wr_t ucode,

    // In-field mode
    input  logic          infield_valid,
    input  infield_t      infield,
    output logic          window_start,
    output logic          fail_infield,
    output window_state_t window_lockstep,

    // Collars, fail log and analysis
    nmb_tbus_if.group  tbus,
    nmb_rbus_if.group  rbus,
    nmb_fail_if.engine fail,
    nmb_bira_if.engine bira,
    nmb_sig_if.engine  sig,

    // Safety
    input  logic          give_up,
    output logic          progress,
    output logic          check_error,
    output engine_state_t lockstep
);

  localparam int unsigned INFLIGHT_W = 6;

  // Memories of the group that in-field windows may enter
  function automatic logic [COLLARS_PER_GROUP-1:0] compare_flags();
    logic [COLLARS_PER_GROUP-1:0] flags;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      flags[i] = GEOM_TABLE[GROUP*COLLARS_PER_GROUP+i].compare;
    end
    return flags;
  endfunction

  localparam logic [COLLARS_PER_GROUP-1:0] COMPARE = compare_flags();

  typedef enum logic [3:0] {
    S_IDLE        = 4'd0,
    S_SETUP       = 4'd1,
    S_ENTER       = 4'd2,
    S_ENTER_WAIT  = 4'd3,
    S_STATUS      = 4'd4,
    S_STATUS_WAIT = 4'd5,
    S_CHECK       = 4'd6,
    S_CHECK_WAIT  = 4'd7,
    S_RUN         = 4'd8,
    S_DRAIN       = 4'd9,
    S_EXIT        = 4'd10,
    S_EXIT_WAIT   = 4'd11,
    S_DONE        = 4'd12
  } state_e;

  state_e                    state;
  job_t                      job_q;
  logic    [    EPOCH_W-1:0] epoch;
  logic                      stopped;
  logic                      invalid;
  logic                      refused;
  logic                      check_bad;
  logic                      test_lost;
  repair_t                   repair;
  logic    [JOB_FAILS_W-1:0] fails;
  logic    [ INFLIGHT_W-1:0] inflight;

  // In-field windows
  logic                      window_q;
  logic                      window_mode;
  alg_e                      window_alg;
  logic    [   UCODE_AW-1:0] window_alg_start;
  logic                      window_due;
  logic    [   COLLAR_W-1:0] window_collar;
  maddr_t                    window_resume;
  logic                      take_job;
  logic                      take_window;
  logic                      word_begin;
  logic                      word_end;
  logic                      more_words;
  logic                      more_words_next;
  logic                      window_close;

  // Address generator
  word_t                     width_mask;
  maddr_t                    agen_addr;
  logic                      agen_last;
  logic                      agen_last_next;
  logic                      next_load;
  logic                      next_down;
  logic                      next_col_fast;
  logic                      next_complement;
  logic                      agen_start;
  logic                      agen_advance;

  nmb_agen #(
      .GROUP     (GROUP),
      .GEOM_TABLE(GEOM_TABLE)
  ) u_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .geom_load      (state == S_SETUP),
      .collar         (job_q.collar),
      .width_mask     (width_mask),
      .next_load      (next_load),
      .next_down      (next_down),
      .next_col_fast  (next_col_fast),
      .next_complement(next_complement),
      .resume         (window_q),
      .resume_addr    (window_resume),
      .start          (agen_start),
      .advance        (agen_advance),
      .addr           (agen_addr),
      .last           (agen_last),
      .last_next      (agen_last_next)
  );

  // Element sequencer
  logic                   fetch_en;
  logic                   run;
  logic                   alg_ok;
  logic                   op_valid;
  logic                   op_save;
  logic                   op_write;
  logic                   op_polarity;
  pattern_e               op_pattern;
  logic     [   BG_W-1:0] op_bg;
  logic     [ ELEM_W-1:0] op_element;
  logic     [OPIDX_W-1:0] op_index;
  logic                   pausing;
  logic                   alg_done;
  logic                   transparent;
  logic                   saved;

  assign fetch_en = (state != S_IDLE) && (state != S_SETUP) && (state != S_DONE);
  assign run      = (state == S_RUN) && !stop;

  nmb_march_elem u_elem (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (state == S_SETUP),
      .alg            (job_q.alg),
      .start          (job_q.start),
      .bg_mask        (job_q.bg_mask),
      .pause          (job_q.pause),
      .fetch_en       (fetch_en),
      .run            (run),
      .alg_ok         (alg_ok),
      .transparent    (transparent),
      .saved          (saved),
      .word_stop      (window_q && !more_words),
      .word_stop_next (window_q && !more_words_next),
      .word_end       (word_end),
      .ucode_valid    (ucode_valid),
      .ucode          (ucode),
      .next_load      (next_load),
      .next_down      (next_down),
      .next_col_fast  (next_col_fast),
      .next_complement(next_complement),
      .agen_start     (agen_start),
      .agen_advance   (agen_advance),
      .agen_last      (agen_last),
      .agen_last_next (agen_last_next),
      .op_valid       (op_valid),
      .op_save        (op_save),
      .op_write       (op_write),
      .op_polarity    (op_polarity),
      .op_pattern     (op_pattern),
      .op_bg          (op_bg),
      .op_element     (op_element),
      .op_index       (op_index),
      .pausing        (pausing),
      .done           (alg_done)
  );

  // Window timer, memory pointer and progress
  assign word_begin   = op_valid && op_save && window_q;
  assign window_close = (state == S_DONE) && window_q;
  assign window_start = take_window;

  nmb_march_window #(
      .COMPARE(COMPARE)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (infield_valid),
      .setup          (infield),
      .stop           (stop),
      .active         (window_mode),
      .alg            (window_alg),
      .alg_start      (window_alg_start),
      .due            (window_due),
      .open           (take_window),
      .collar         (window_collar),
      .resume         (window_resume),
      .word_begin     (word_begin),
      .word_end       (word_end && window_q),
      .word_last      (agen_last),
      .more_words     (more_words),
      .more_words_next(more_words_next),
      .close          (window_close),
      .next_word      (agen_addr),
      .lockstep       (window_lockstep)
  );

  // Answers from the job's collar in this job's epoch
  logic [OPIDX_W-1:0] unused_op_index;
  logic answer;
  logic job_bad;
  logic check_ok;
  logic abort;
  logic read_back;
  logic testing;
  logic check_miss;

  // Results are matched by epoch and kind only, so the operation index is not needed
  assign unused_op_index = rbus.tag.op_index;
  assign answer = rbus.valid && (rbus.tag.epoch == epoch) && (rbus.source == job_q.collar);
  assign job_bad = ((job_q.bg_mask == '0) && !transparent) || (transparent && job_q.signature) ||
      (32'(job_q.collar) >= COLLARS_PER_GROUP) || !alg_ok;
  assign check_ok = rbus.fail && (rbus.map == width_mask);
  assign testing = (state == S_RUN) || (state == S_DRAIN);
  assign read_back = answer && (rbus.kind == RK_READ) && testing;
  assign saved = answer && (rbus.kind == RK_SAVED) && testing;

  assign check_miss = (state == S_CHECK_WAIT) && !abort && answer && (rbus.kind == RK_CHECK) &&
      !check_ok;

  // A stop after the grant leaves through the exit step
  always_comb begin
    case (state)
      S_STATUS, S_STATUS_WAIT, S_CHECK, S_CHECK_WAIT, S_RUN, S_DRAIN: abort = stop;
      default: abort = 1'b0;
    endcase
  end

  // Job sequence. A give-up from the watchdog ends a wait that no answer ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (give_up && state == S_EXIT_WAIT) begin
      state <= S_DONE;
    end else if (give_up && state != S_IDLE && state != S_SETUP && state != S_EXIT &&
                 state != S_DONE) begin
      state <= S_EXIT;
    end else begin
      case (state)
        S_IDLE:      if (take_job || take_window) state <= S_SETUP;
        S_SETUP:     state <= (stop || job_bad) ? S_DONE : S_ENTER;
        S_ENTER:     state <= stop ? S_DONE : S_ENTER_WAIT;
        S_ENTER_WAIT: begin
          if (answer && rbus.kind == RK_GRANT) begin
            if (stopped || stop) state <= S_EXIT;
            else state <= window_q ? S_CHECK : S_STATUS;
          end else if (answer && rbus.kind == RK_REFUSE) state <= S_DONE;
        end
        S_STATUS:    state <= abort ? S_EXIT : S_STATUS_WAIT;
        S_STATUS_WAIT: begin
          if (abort) state <= S_EXIT;
          else if (answer && rbus.kind == RK_STATUS) state <= S_CHECK;
        end
        S_CHECK:     state <= abort ? S_EXIT : S_CHECK_WAIT;
        S_CHECK_WAIT: begin
          if (abort) state <= S_EXIT;
          else if (answer && rbus.kind == RK_CHECK) state <= check_ok ? S_RUN : S_EXIT;
        end
        S_RUN: begin
          if (abort) state <= S_EXIT;
          else if (alg_done) state <= S_DRAIN;
        end
        S_DRAIN: begin
          if (abort) state <= S_EXIT;
          else if (inflight == '0) state <= S_EXIT;
        end
        S_EXIT:      state <= S_EXIT_WAIT;
        S_EXIT_WAIT: if (answer && rbus.kind == RK_EXITED) state <= S_DONE;
        S_DONE:      if (window_q || (res_ready && res_valid)) state <= S_IDLE;
        default:     state <= S_IDLE;
      endcase
    end
  end

  // Jobs are taken only outside in-field mode, windows only inside it
  assign take_job    = (state == S_IDLE) && job_valid && !stop && !window_mode;
  assign take_window = (state == S_IDLE) && window_due && !stop;

  // Signature job
  logic       sig_open;
  logic       sig_done;
  logic       sig_settled;
  jres_code_e sig_outcome;
  logic       sig_start_now;
  logic       sig_abort_now;

  // Job, epoch and outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q       <= '0;
      window_q    <= 1'b0;
      transparent <= 1'b0;
      epoch       <= '0;
      stopped     <= 1'b0;
      invalid     <= 1'b0;
      refused     <= 1'b0;
      check_bad   <= 1'b0;
      test_lost   <= 1'b0;
      repair      <= '0;
    end else begin
      if (take_job || take_window) begin
        epoch     <= epoch + 1'b1;
        stopped   <= 1'b0;
        invalid   <= 1'b0;
        refused   <= 1'b0;
        check_bad <= 1'b0;
        test_lost <= 1'b0;
        repair    <= '0;
      end

      // Algorithm 2 and every in-field window run word by word on the saved
      // data. The flag is loaded with the job, so that the element sequencer
      // does not decode it behind the window flag, which has many loads.
      if (take_job) begin
        job_q       <= job;
        window_q    <= 1'b0;
        transparent <= (job.alg == ALG_TRANSPARENT);
      end else if (take_window) begin
        job_q.collar    <= window_collar;
        job_q.alg       <= window_alg;
        job_q.start     <= window_alg_start;
        job_q.bg_mask   <= '0;
        job_q.pause     <= '0;
        job_q.clear_log <= 1'b0;
        job_q.signature <= 1'b0;
        job_q.kept      <= '0;
        window_q        <= 1'b1;
        transparent     <= 1'b1;
      end

      if ((stop || give_up) && state != S_IDLE && state != S_DONE) stopped <= 1'b1;
      if (stop && state == S_DONE && sig_open && !sig_settled) stopped <= 1'b1;
      if (state == S_SETUP && job_bad) invalid <= 1'b1;
      if (state == S_ENTER_WAIT && answer && rbus.kind == RK_REFUSE) refused <= 1'b1;
      if (state == S_STATUS_WAIT && !abort && answer && rbus.kind == RK_STATUS) begin
        repair <= rbus.map[REPAIR_W-1:0];
      end
      if (check_miss || (sig_open && !sig_settled && sig.check_error)) check_bad <= 1'b1;

      // An exit answered with fail set found the collar already out of test mode
      if (state == S_EXIT_WAIT && answer && rbus.kind == RK_EXITED && rbus.fail) begin
        test_lost <= 1'b1;
      end
    end
  end

  // Reads in flight and failing reads
  logic issue_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
      fails    <= '0;
    end else if (state == S_IDLE) begin
      inflight <= '0;
      fails    <= '0;
    end else begin
      inflight <= abort ? '0 : inflight + INFLIGHT_W'(issue_read) - INFLIGHT_W'(read_back);

      // A read answered in the stop cycle still counts, as it reaches the fail stream
      if (read_back && rbus.fail && !job_q.signature && fails != '1) fails <= fails + 1'b1;
    end
  end

  // Forward bus register
  logic seq_issue;
  top_e seq_op;
  logic issue;

  always_comb begin
    seq_issue = 1'b0;
    seq_op    = TOP_IDLE;
    case (state)
      S_ENTER: begin
        seq_issue = !stop;
        seq_op    = TOP_ENTER;
      end
      S_STATUS: begin
        seq_issue = !stop;
        seq_op    = TOP_STATUS;
      end
      S_CHECK: begin
        seq_issue = !stop;
        seq_op    = TOP_CHECK;
      end
      S_EXIT: begin
        seq_issue = 1'b1;
        seq_op    = TOP_EXIT;
      end
      default: ;
    endcase
  end

  assign issue      = seq_issue || op_valid;
  assign issue_read = op_valid && !op_write && !op_save;

  logic                  bus_valid;
  logic   [COLLAR_W-1:0] bus_target;
  top_e                  bus_op;
  maddr_t                bus_addr;
  desc_t                 bus_desc;
  tag_t                  bus_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_valid  <= 1'b0;
      bus_target <= '0;
      bus_op     <= TOP_IDLE;
      bus_addr   <= '0;
      bus_desc   <= '0;
      bus_tag    <= '0;
    end else if (op_valid) begin
      bus_valid            <= 1'b1;
      bus_target           <= job_q.collar;
      bus_op               <= op_write ? TOP_WRITE : (op_save ? TOP_SAVE : TOP_READ);
      bus_addr             <= agen_addr;
      bus_desc.pattern     <= op_pattern;
      bus_desc.bg          <= op_bg;
      bus_desc.polarity    <= op_polarity;
      bus_desc.transparent <= transparent;
      bus_desc.signature   <= job_q.signature;
      bus_tag.epoch        <= epoch;
      bus_tag.element      <= op_element;
      bus_tag.bg           <= op_bg;
      bus_tag.op_index     <= op_index;
      bus_tag.addr         <= agen_addr;
    end else if (seq_issue) begin
      bus_valid          <= 1'b1;
      bus_target         <= job_q.collar;
      bus_op             <= seq_op;
      bus_addr           <= '0;
      bus_desc           <= '0;
      bus_desc.signature <= job_q.signature;
      bus_tag            <= '0;
      bus_tag.epoch      <= epoch;
    end else begin
      bus_valid  <= 1'b0;
      bus_target <= '0;
      bus_op     <= TOP_IDLE;
      bus_addr   <= '0;
      bus_desc   <= '0;
      bus_tag    <= '0;
    end
  end

  assign tbus.valid  = bus_valid;
  assign tbus.target = bus_target;
  assign tbus.op     = bus_op;
  assign tbus.addr   = bus_addr;
  assign tbus.desc   = bus_desc;
  assign tbus.tag    = bus_tag;

  // Fail stream and safety outputs
  logic  fail_valid;
  fail_t fail_word;
  logic  fail_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid   <= 1'b0;
      fail_infield <= 1'b0;
      fail_clear   <= 1'b0;
      progress     <= 1'b0;
      check_error  <= 1'b0;
    end else begin
      fail_valid   <= read_back && rbus.fail && !job_q.signature;
      fail_infield <= read_back && rbus.fail && window_q;
      fail_clear   <= (state == S_SETUP) && !stop && !job_bad && job_q.clear_log;
      progress     <= issue || pausing;
      check_error  <= check_miss;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_word <= '0;
    end else if (read_back && rbus.fail && !job_q.signature) begin
      fail_word.collar  <= job_q.collar;
      fail_word.addr    <= rbus.tag.addr;
      fail_word.map     <= rbus.map;
      fail_word.element <= rbus.tag.element;
      fail_word.bg      <= rbus.tag.bg;
    end
  end

  assign fail.valid = fail_valid;
  assign fail.fail  = fail_word;
  assign fail.clear = fail_clear;

  // State for the lockstep comparator
  assign lockstep   = '{step: state, epoch: epoch, inflight: inflight};

  // Keep the signature job open from its start to its result or abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_open <= 1'b0;
    end else if (sig_start_now) begin
      sig_open <= 1'b1;
    end else if (sig_abort_now || (state == S_DONE && res_valid && res_ready)) begin
      sig_open <= 1'b0;
    end
  end

  // Start the signature unit with the job and abort it at every end other
  // than its result. A stop that arrives while the result waits still aborts
  // it, so that the memory keeps no signature of a job that the centre counts
  // as aborted.
  assign sig_start_now = (state == S_SETUP) && !stop && !job_bad && job_q.signature;
  assign sig_abort_now = sig_open && (((stop || give_up) && state != S_IDLE) ||
      (state == S_ENTER_WAIT && answer && rbus.kind == RK_REFUSE) || check_miss ||
      (state == S_EXIT_WAIT && answer && rbus.kind == RK_EXITED && rbus.fail) || sig.check_error);

  // Take the outcome, and offer the result a cycle later, once a compare
  // check error from the safety unit has had time to arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_done    <= 1'b0;
      sig_settled <= 1'b0;
      sig_outcome <= JR_PASS;
    end else if (state == S_SETUP) begin
      sig_done    <= 1'b0;
      sig_settled <= 1'b0;
    end else begin
      if (sig_open && sig.done && !sig_done) begin
        sig_done    <= 1'b1;
        sig_outcome <= sig.outcome;
      end
      sig_settled <= sig_done;
    end
  end

  // Fold the job's read answers in return order, none in the cycle of an abort
  logic  sig_start;
  logic  sig_fold;
  logic  sig_finish;
  logic  sig_abort;
  word_t sig_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_start  <= 1'b0;
      sig_fold   <= 1'b0;
      sig_finish <= 1'b0;
      sig_abort  <= 1'b0;
    end else begin
      sig_start  <= sig_start_now;
      sig_fold   <= read_back && job_q.signature && !sig_abort_now;
      sig_finish <= sig_open && (state == S_DRAIN) && !abort && (inflight == '0) && !sig_abort_now;
      sig_abort  <= sig_abort_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_answer <= '0;
    end else if (read_back && job_q.signature) begin
      sig_answer <= rbus.map;
    end
  end

  // Setting key of the job, its start entry zero outside user algorithms
  sig_key_t sig_key;

  always_comb begin
    sig_key         = '0;
    sig_key.alg     = job_q.alg;
    sig_key.bg_mask = job_q.bg_mask;
    if (job_q.alg == ALG_USER) sig_key.start = job_q.start;
  end

  assign sig.start  = sig_start;
  assign sig.collar = job_q.collar;
  assign sig.key    = sig_key;
  assign sig.fold   = sig_fold;
  assign sig.answer = sig_answer[MISR_W-1:0];
  assign sig.finish = sig_finish;
  assign sig.abort  = sig_abort;

  // Start the analysis with the status read and finish it after the last fail
  logic bira_start;
  logic bira_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bira_start  <= 1'b0;
      bira_finish <= 1'b0;
    end else begin
      bira_start  <= (state == S_STATUS_WAIT) && !abort && answer && (rbus.kind == RK_STATUS);
      bira_finish <= (state == S_DRAIN) && !abort && (inflight == '0) && !window_q;
    end
  end

  assign bira.start  = bira_start;
  assign bira.collar = job_q.collar;
  assign bira.loaded = repair;
  assign bira.kept   = job_q.kept;
  assign bira.finish = bira_finish;

  // Job handshake, a tested job's result waiting for its analysis and a
  // signature job's result for its outcome
  logic analysed;

  assign analysed = (res.code == JR_PASS) || (res.code == JR_FAIL) || (res.code == JR_NO_SIGNATURE);
  assign job_ready = (state == S_IDLE) && !stop && !window_mode;
  assign res_valid = (state == S_DONE) && !window_q && (!analysed || bira.done) &&
      (!sig_open || sig_settled);
  assign idle = (state == S_IDLE) || (state == S_DONE);

  always_comb begin
    res           = '0;
    res.collar    = job_q.collar;
    res.signature = job_q.signature;
    res.fails     = fails;
    res.overflow  = 1'b0;
    res.verdict   = VD_CLEAN;
    res.repair    = repair;
    if (stopped || test_lost) res.code = JR_ABORTED;
    else if (invalid) res.code = JR_INVALID;
    else if (refused) res.code = JR_REFUSED;
    else if (check_bad) res.code = JR_CHECK_ERROR;
    else if (job_q.signature) res.code = sig_outcome;
    else if (fails != '0) res.code = JR_FAIL;
    else res.code = JR_PASS;
    if (res.code == JR_PASS || res.code == JR_FAIL || res.code == JR_NO_SIGNATURE) begin
      res.verdict = bira.verdict;
      res.repair  = bira.alloc;
    end
  end

endmodule
