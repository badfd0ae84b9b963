// Signature unit testbench

module tb_misr;
  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned COLLARS = COLLARS_PER_GROUP;
  localparam int unsigned CHUNKS = SIG_CHUNKS;
  localparam int unsigned PADDED_W = CHUNKS * SIG_CHUNK_W;
  localparam int unsigned CHECK_FIRST = 2;
  localparam int unsigned CHECK_LAST = CHUNKS + 1;
  localparam int unsigned COMPARE_LAST = 2 * CHUNKS;
  localparam int unsigned STORE_FIRST = 2 * CHUNKS + 2;
  localparam int unsigned DONE_AT = 3 * CHUNKS + 2;
  localparam int unsigned RANDOM_JOBS = 1500;
  localparam longint unsigned TEST_TIMEOUT = 600_000;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design
  nmb_sig_if ctl ();

  logic     sig_valid;
  sig_wr_t  sig;
  logic     sig_ready;
  logic     ucode_valid;
  logic     sreq_valid;
  sig_req_t sreq;
  logic     sreq_ready;
  logic     srsp_valid;
  sig_rsp_t srsp;
  logic     srsp_ready;
  logic     stop;

  assign ctl.check_error = 1'b0;

  nmb_misr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl.misr),
      .sig_valid  (sig_valid),
      .sig        (sig),
      .sig_ready  (sig_ready),
      .ucode_valid(ucode_valid),
      .sreq_valid (sreq_valid),
      .sreq       (sreq),
      .sreq_ready (sreq_ready),
      .srsp_valid (srsp_valid),
      .srsp       (srsp),
      .srsp_ready (srsp_ready),
      .stop       (stop)
  );

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "misr: too many errors");
  endfunction

  always @(posedge clk) begin
    if (cycle == TEST_TIMEOUT) $fatal(1, "misr: cycle watchdog, %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification and the unit's timing
  // ---------------------------------------------------------------------------

  // Feedback terms of the specification's polynomials
  function automatic logic [MISR_W-1:0] spec_taps();
    logic [143:0] taps;
    case (MISR_W)
      144: taps = (144'd1 << 143) | (144'd1 << 75) | (144'd1 << 74) | 144'd1;
      72: taps = (144'd1 << 66) | (144'd1 << 25) | (144'd1 << 19) | 144'd1;
      default: taps = '0;
    endcase
    return MISR_W'(taps);
  endfunction

  localparam logic [MISR_W-1:0] TAPS = spec_taps();

  // Multiply by x modulo the polynomial, then add the answer
  function automatic logic [MISR_W-1:0] tb_fold(logic [MISR_W-1:0] value, logic [MISR_W-1:0] word);
    logic carry;
    carry = value[MISR_W-1];
    value = value << 1;
    if (carry) value = value ^ TAPS;
    return value ^ word;
  endfunction

  function automatic logic [SIG_CHUNK_W-1:0] chunk_of(logic [MISR_W-1:0] value, int unsigned k);
    logic [PADDED_W-1:0] padded;
    padded = PADDED_W'(value);
    return padded[k*SIG_CHUNK_W+:SIG_CHUNK_W];
  endfunction

  function automatic logic [SIG_CHUNK_W-1:0] key_data(sig_key_t key);
    logic [SIG_CHUNK_W-1:0] data;
    data = '0;
    data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W] = key.alg;
    data[CF_KEY_START_LSB+:UCODE_AW] = key.start;
    data[CF_KEY_BG_LSB+:NUM_BG] = key.bg_mask;
    return data;
  endfunction

  function automatic logic [MISR_W-1:0] width_mask(int unsigned collar);
    logic [MISR_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < MISR_W; i++) if (i < GEOM[collar].width) mask[i] = 1'b1;
    return mask;
  endfunction

  // Expected signatures, keys and their written flags
  logic [SIG_CHUNK_W-1:0] expected[COLLARS][CHUNKS];
  bit chunk_written[COLLARS][CHUNKS];
  sig_key_t model_key[COLLARS];
  bit key_written[COLLARS];

  // Last signatures
  bit last_valid[COLLARS];
  bit last_matched[COLLARS];
  logic [MISR_W-1:0] last_signature[COLLARS];

  // The job, from start to finish (open) and from finish to done (pending)
  bit job_open;
  bit job_pending;
  int unsigned since;
  int unsigned job_collar;
  sig_key_t job_key;
  logic [MISR_W-1:0] model_signature;
  jres_code_e expect_outcome;
  jres_code_e last_outcome;
  int unsigned dones;

  // The open fetch
  bit fetch_open;
  int unsigned fetch_age;
  sig_rsp_t fetch_expect;

  // Counts for the report
  int unsigned outcome_count[8];
  int unsigned aborts_seen;
  int unsigned writes_taken;
  int unsigned writes_waited;
  int unsigned fetches_valid;
  int unsigned fetches_invalid;
  int unsigned fetches_in_store;
  int unsigned answers_dropped;
  int unsigned keys_cleared;

  function automatic jres_code_e predict();
    bit found;
    bit equal;
    found = key_written[job_collar] && model_key[job_collar] == job_key;
    equal = 1'b1;
    for (int k = 0; k < CHUNKS; k++) begin
      if (!chunk_written[job_collar][k]) found = 1'b0;
      if (((expected[job_collar][k] ^ chunk_of(model_signature, k)) & chunk_of('1, k)) != '0) begin
        equal = 1'b0;
      end
    end
    if (!found) return JR_NO_SIGNATURE;
    return equal ? JR_PASS : JR_FAIL;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < COLLARS; c++) begin
        key_written[c]  = 1'b0;
        last_valid[c]   = 1'b0;
        last_matched[c] = 1'b0;
        for (int k = 0; k < CHUNKS; k++) chunk_written[c][k] = 1'b0;
      end
      job_open    = 1'b0;
      job_pending = 1'b0;
      fetch_open  = 1'b0;
      if (sig_ready !== 1'b0 || sreq_ready !== 1'b0) fail("a port is ready in reset");
    end else begin
      // Done exactly at its cycle, with the predicted outcome
      if (ctl.done !== (job_pending && since == DONE_AT)) begin
        fail($sformatf(
             "done %b, job pending %b, %0d cycles after finish", ctl.done, job_pending, since));
      end
      if (ctl.done === 1'b1) begin
        dones++;
        last_outcome = ctl.outcome;
        outcome_count[int'(ctl.outcome)]++;
        if (ctl.outcome !== expect_outcome) begin
          fail($sformatf("outcome %s, expected %s", ctl.outcome.name(), expect_outcome.name()));
        end
      end

      // Forced check, one chunk per cycle before the compare
      if (ctl.check_valid !== (job_pending && since >= CHECK_FIRST && since <= CHECK_LAST)) begin
        fail($sformatf("check_valid %b, %0d cycles after finish", ctl.check_valid, since));
      end
      if (ctl.check_valid === 1'b1) begin
        if (ctl.check_mask !== chunk_of('1, since - CHECK_FIRST))
          fail($sformatf("check_mask %h in check cycle %0d", ctl.check_mask, since));
        if ((ctl.check_diff | ~ctl.check_mask) !== '1)
          fail($sformatf("check_diff %h with mask %h", ctl.check_diff, ctl.check_mask));
      end

      // Fetch answers
      if (srsp_valid === 1'b1) begin
        if (!fetch_open || fetch_age < 1) fail("answer without an open fetch");
        else if (srsp !== fetch_expect) begin
          fail($sformatf("fetch answer %p, expected %p", srsp, fetch_expect));
        end
      end else if (fetch_open && fetch_age >= 1) begin
        fail("fetch answer missing two cycles after the request");
      end

      // Ready rules
      if (stop && (sig_ready || sreq_ready)) fail("a port is ready during a stop");
      if (job_pending && since >= 1 && since <= COMPARE_LAST && sig_valid && sig_ready &&
          sig.collar == COLLAR_W'(job_collar)) begin
        fail("a write of the compared memory was taken during the compare");
      end
      if (sig_valid && !sig_ready && !stop) writes_waited++;

      // Fetch bookkeeping, with the flags before this edge
      if (stop) begin
        if (fetch_open && !(srsp_valid && srsp_ready)) answers_dropped++;
        fetch_open = 1'b0;
      end else if (sreq_valid && sreq_ready) begin
        if (fetch_open) fail("second fetch taken while one is open");
        fetch_open           = 1'b1;
        fetch_age            = 0;
        fetch_expect.valid   = last_valid[sreq.collar];
        fetch_expect.matched = last_matched[sreq.collar];
        fetch_expect.chunk   = sreq.chunk;
        fetch_expect.data    = '0;
        if (last_valid[sreq.collar] && sreq.chunk < CHUNKS) begin
          fetch_expect.data = chunk_of(last_signature[sreq.collar], sreq.chunk);
        end
        if (last_valid[sreq.collar]) fetches_valid++;
        else fetches_invalid++;
        if (job_pending && sreq.collar == COLLAR_W'(job_collar) && since >= STORE_FIRST)
          fetches_in_store++;
      end else if (srsp_valid && srsp_ready) begin
        fetch_open = 1'b0;
      end else if (fetch_open) begin
        fetch_age++;
      end

      // Compare in the first cycle after finish
      if (job_pending && since == 1) expect_outcome = predict();

      // Last signature flags: down as the store starts, up with done
      if (ctl.abort) begin
        last_valid[job_collar]   = 1'b0;
        last_matched[job_collar] = 1'b0;
      end else if (job_pending && !ctl.start && since == STORE_FIRST - 1) begin
        last_valid[job_collar]   = 1'b0;
        last_matched[job_collar] = 1'b0;
      end else if (job_pending && !ctl.start && since == DONE_AT - 1) begin
        last_valid[job_collar]     = 1'b1;
        last_matched[job_collar]   = (expect_outcome == JR_PASS);
        last_signature[job_collar] = model_signature;
      end

      // Microcode write, then chunk writes
      for (int c = 0; c < COLLARS; c++) begin
        if (ucode_valid && key_written[c] && model_key[c].alg == ALG_USER) begin
          key_written[c] = 1'b0;
          keys_cleared++;
        end
      end
      if (sig_valid && sig_ready) begin
        writes_taken++;
        if (sig.chunk == SIG_KEY_CHUNK) begin
          model_key[sig.collar].alg     = alg_e'(sig.data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W]);
          model_key[sig.collar].start   = sig.data[CF_KEY_START_LSB+:UCODE_AW];
          model_key[sig.collar].bg_mask = sig.data[CF_KEY_BG_LSB+:NUM_BG];
          key_written[sig.collar]       = 1'b1;
        end else if (sig.chunk < CHUNKS) begin
          expected[sig.collar][sig.chunk]      = sig.data;
          chunk_written[sig.collar][sig.chunk] = 1'b1;
        end
      end

      // Job steps and folds
      if (ctl.fold && job_open && !ctl.start) begin
        model_signature = tb_fold(model_signature, ctl.answer);
      end
      if (ctl.start) begin
        if ((job_open || (job_pending && !ctl.done)) && !ctl.abort) begin
          fail("start inside a job without abort");
        end
        job_open        = 1'b1;
        job_pending     = 1'b0;
        job_collar      = ctl.collar;
        job_key         = ctl.key;
        model_signature = '0;
      end else if (ctl.abort) begin
        if (job_open || job_pending) aborts_seen++;
        job_open    = 1'b0;
        job_pending = 1'b0;
      end else if (job_open && ctl.finish) begin
        job_open    = 1'b0;
        job_pending = 1'b1;
        since       = 1;
      end else if (job_pending) begin
        since++;
        if (ctl.done) job_pending = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven at the falling edge
  // ---------------------------------------------------------------------------

  task automatic engine_quiet();
    ctl.start  = 1'b0;
    ctl.collar = '0;
    ctl.key    = '0;
    ctl.fold   = 1'b0;
    ctl.answer = '0;
    ctl.finish = 1'b0;
    ctl.abort  = 1'b0;
  endtask

  task automatic node_quiet();
    sig_valid   = 1'b0;
    sig         = '0;
    ucode_valid = 1'b0;
    sreq_valid  = 1'b0;
    sreq        = '0;
    srsp_ready  = 1'b1;
    stop        = 1'b0;
  endtask

  task automatic reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Write one chunk and wait until it is taken
  task automatic write_chunk(int unsigned collar, int unsigned chunk, logic [SIG_CHUNK_W-1:0] data);
    sig_valid  = 1'b1;
    sig.collar = COLLAR_W'(collar);
    sig.chunk  = SIG_CHUNK_IDX_W'(chunk);
    sig.data   = data;
    @(posedge clk);
    while (!sig_ready) @(posedge clk);
    @(negedge clk);
    sig_valid = 1'b0;
  endtask

  task automatic write_expected(int unsigned collar, logic [MISR_W-1:0] value, sig_key_t key);
    for (int k = 0; k < CHUNKS; k++) write_chunk(collar, k, chunk_of(value, k));
    write_chunk(collar, SIG_KEY_CHUNK, key_data(key));
  endtask

  // Fetch one chunk. The model checks the answer.
  task automatic fetch(int unsigned collar, int unsigned chunk, output sig_rsp_t answer);
    sreq_valid  = 1'b1;
    sreq.collar = COLLAR_W'(collar);
    sreq.chunk  = SIG_CHUNK_IDX_W'(chunk);
    @(posedge clk);
    while (!sreq_ready) @(posedge clk);
    @(negedge clk);
    sreq_valid = 1'b0;
    while (!srsp_valid) @(negedge clk);
    answer = srsp;
    @(negedge clk);
  endtask

  // Signature of a list of answers, as the model folds them
  function automatic logic [MISR_W-1:0] fold_all(logic [MISR_W-1:0] answers[$]);
    logic [MISR_W-1:0] value;
    value = '0;
    foreach (answers[i]) value = tb_fold(value, answers[i]);
    return value;
  endfunction

  function automatic logic [MISR_W-1:0] random_answer(int unsigned collar);
    logic [159:0] word;
    for (int i = 0; i < 160; i += 32) word[i+:32] = $urandom();
    return MISR_W'(word) & width_mask(collar);
  endfunction

  function automatic sig_key_t random_key();
    sig_key_t key;
    key.alg = alg_e'($urandom_range(3));
    if (key.alg == ALG_TRANSPARENT) key.alg = ALG_USER;
    key.start   = (key.alg == ALG_USER) ? UCODE_AW'($urandom()) : '0;
    key.bg_mask = NUM_BG'($urandom());
    if (key.bg_mask == '0) key.bg_mask = '1;
    return key;
  endfunction

  // Run one job: fold the answers with a fold in every cycle, or with gaps,
  // finish with the last fold or later, and wait for done
  task automatic run_job(int unsigned collar, sig_key_t key, logic [MISR_W-1:0] answers[$],
                         bit gaps, int unsigned finish_late, output jres_code_e outcome);
    ctl.start  = 1'b1;
    ctl.collar = COLLAR_W'(collar);
    ctl.key    = key;
    @(negedge clk);
    ctl.start = 1'b0;
    foreach (answers[i]) begin
      while (gaps && $urandom_range(
          2
      ) == 0) begin
        ctl.fold = 1'b0;
        @(negedge clk);
      end
      ctl.fold   = 1'b1;
      ctl.answer = answers[i];
      ctl.finish = (i == answers.size() - 1) && finish_late == 0;
      @(negedge clk);
    end
    ctl.fold   = 1'b0;
    ctl.answer = '0;
    if (answers.size() == 0 || finish_late != 0) begin
      repeat (finish_late) @(negedge clk);
      ctl.finish = 1'b1;
      @(negedge clk);
    end
    ctl.finish = 1'b0;
    while (!ctl.done) @(negedge clk);
    outcome = ctl.outcome;
    @(negedge clk);
  endtask

  task automatic expect_outcome_is(string step, jres_code_e seen, jres_code_e wanted);
    if (seen !== wanted)
      fail($sformatf("%s: outcome %s, expected %s", step, seen.name(), wanted.name()));
  endtask

  task automatic expect_fetch(string step, int unsigned collar, bit valid, bit matched,
                              logic [MISR_W-1:0] value);
    sig_rsp_t answer;
    for (int k = 0; k <= CHUNKS; k++) begin
      fetch(collar, k, answer);
      if (answer.valid !== valid || answer.matched !== matched) begin
        fail($sformatf(
             "%s: fetch of chunk %0d valid %b matched %b", step, k, answer.valid, answer.matched));
      end
      if (valid && k < CHUNKS && answer.data !== chunk_of(value, k)) begin
        fail($sformatf("%s: fetch of chunk %0d gave %h", step, k, answer.data));
      end
    end
  endtask

  // Start a job and abort it a number of cycles after finish, or in the folds
  task automatic abort_job(int unsigned collar, sig_key_t key, int unsigned answers, int offset,
                           bit with_start);
    ctl.start  = 1'b1;
    ctl.collar = COLLAR_W'(collar);
    ctl.key    = key;
    @(negedge clk);
    ctl.start = 1'b0;
    for (int i = 0; i < answers; i++) begin
      ctl.fold   = 1'b1;
      ctl.answer = random_answer(collar);
      ctl.finish = (i == answers - 1);
      ctl.abort  = (offset < 0) && (i == -offset - 1);
      @(negedge clk);
      if (ctl.abort) break;
    end
    ctl.fold   = 1'b0;
    ctl.finish = 1'b0;
    if (!ctl.abort) begin
      repeat (offset) @(negedge clk);
      ctl.abort = 1'b1;
      if (with_start) begin
        ctl.start  = 1'b1;
        ctl.collar = COLLAR_W'(collar ^ 1);
        ctl.key    = key;
      end
      @(negedge clk);
      ctl.start = 1'b0;
    end
    ctl.abort = 1'b0;
    if (with_start) begin
      ctl.finish = 1'b1;
      @(negedge clk);
      ctl.finish = 1'b0;
      while (!ctl.done) @(negedge clk);
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic on every port
  // ---------------------------------------------------------------------------

  bit random_on = 1'b0;
  bit random_writes_same = 1'b0;
  int unsigned random_jobs = 0;

  // Engine: jobs of random length, fold density, finish delay and abort
  typedef enum {
    RE_IDLE,
    RE_FOLD,
    RE_WAIT,
    RE_LATE_ABORT
  } engine_step_e;

  engine_step_e engine_step = RE_IDLE;
  int unsigned engine_wait;
  int engine_abort_at;
  int unsigned engine_age;
  int unsigned engine_collar;
  int unsigned engine_index;
  logic [MISR_W-1:0] engine_plan[$];
  logic [MISR_W-1:0] replay[COLLARS][$];

  // Plan a job: the answers of the memory's last finished job under its
  // written key now and then, so that many jobs can pass, else new answers
  task automatic plan_job(int unsigned most);
    engine_collar = $urandom_range(COLLARS - 1);
    ctl.start     = 1'b1;
    ctl.collar    = COLLAR_W'(engine_collar);
    engine_index  = 0;
    engine_age    = 0;
    engine_step   = RE_FOLD;
    if ($urandom_range(
            2
        ) == 0 && replay[engine_collar].size() != 0 && key_written[engine_collar]) begin
      engine_plan = replay[engine_collar];
      ctl.key     = model_key[engine_collar];
    end else begin
      engine_plan.delete();
      repeat ($urandom_range(most)) engine_plan.push_back(random_answer(engine_collar));
      ctl.key = ($urandom_range(3) != 0 && key_written[engine_collar]) ? model_key[engine_collar] :
          random_key();
    end
    random_jobs++;
  endtask

  always @(negedge clk) begin
    if (random_on) begin
      ctl.start  = 1'b0;
      ctl.fold   = 1'b0;
      ctl.finish = 1'b0;
      ctl.abort  = 1'b0;
      ctl.answer = random_answer(engine_collar);
      if (!rst_n) begin
        engine_step = RE_IDLE;
        engine_wait = $urandom_range(3);
        for (int c = 0; c < COLLARS; c++) replay[c].delete();
      end else begin
        engine_age++;
        case (engine_step)
          RE_IDLE: begin
            if (engine_wait != 0) begin
              engine_wait--;
            end else begin
              plan_job(24);
              engine_abort_at = ($urandom_range(4) == 0) ?
                  $urandom_range(engine_plan.size() * 2 + DONE_AT + 2) : -1;
            end
          end
          RE_FOLD: begin
            if (engine_index < engine_plan.size() && $urandom_range(3) != 0) begin
              ctl.fold   = 1'b1;
              ctl.answer = engine_plan[engine_index];
              engine_index++;
            end
            if (engine_index == engine_plan.size() && $urandom_range(2) != 0) begin
              ctl.finish  = 1'b1;
              engine_step = RE_WAIT;
            end
          end
          RE_WAIT: begin
            if (ctl.done) begin
              replay[engine_collar] = engine_plan;
              engine_step = ($urandom_range(9) == 0) ? RE_LATE_ABORT : RE_IDLE;
              engine_wait = $urandom_range(4);
              // Start the next job in the cycle of done now and then
              if (engine_step == RE_IDLE && $urandom_range(4) == 0) begin
                plan_job(24);
                engine_abort_at = -1;
              end
            end
          end
          default: begin
            ctl.abort   = 1'b1;
            engine_step = RE_IDLE;
          end
        endcase
        if (engine_step != RE_IDLE && engine_step != RE_LATE_ABORT && !ctl.start &&
            engine_abort_at >= 0 && engine_age == engine_abort_at) begin
          ctl.abort   = 1'b1;
          ctl.fold    = 1'b0;
          ctl.finish  = 1'b0;
          engine_step = RE_IDLE;
          engine_wait = $urandom_range(3);
          // Open the next job in the abort cycle now and then
          if ($urandom_range(3) == 0) begin
            plan_job(8);
            engine_abort_at = -1;
          end
        end
      end
    end
  end

  // Node: chunk writes held until taken, fetches, microcode writes and stops
  bit sig_taken;
  bit sreq_taken;

  always @(posedge clk) begin
    sig_taken  = sig_valid && sig_ready;
    sreq_taken = sreq_valid && sreq_ready;
  end

  always @(negedge clk) begin
    if (random_on) begin
      ucode_valid = ($urandom_range(60) == 0);
      stop = ($urandom_range(150) == 0);
      srsp_ready = ($urandom_range(3) != 0);
      if (!rst_n || stop) begin
        sig_valid  = 1'b0;
        sreq_valid = 1'b0;
      end else begin
        if (sig_taken) sig_valid = 1'b0;
        if (!sig_valid && $urandom_range(3) == 0) begin
          sig_valid = 1'b1;
          sig.collar = (random_writes_same || $urandom_range(3) == 0) ? COLLAR_W'(engine_collar) :
              COLLAR_W'($urandom());
          sig.chunk = SIG_CHUNK_IDX_W'($urandom());
          if (sig.chunk == SIG_KEY_CHUNK) begin
            sig.data = ($urandom_range(1) == 0 && job_open) ? key_data(job_key) :
                key_data(random_key());
          end else if ($urandom_range(1) == 0 && sig.chunk < CHUNKS && last_valid[sig.collar]) begin
            // Often the signature that the open job is heading for is unknown,
            // so write the model's last signature of the memory or random bits
            sig.data = chunk_of(last_signature[sig.collar], sig.chunk);
          end else begin
            sig.data = {$urandom(), $urandom()};
          end
        end
        if (sreq_taken) sreq_valid = 1'b0;
        if (!sreq_valid && $urandom_range(2) == 0) begin
          sreq_valid = 1'b1;
          sreq.collar = ($urandom_range(1) == 0) ? COLLAR_W'(engine_collar) : COLLAR_W'($urandom());
          sreq.chunk = SIG_CHUNK_IDX_W'($urandom_range(CHUNKS));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed steps, then random traffic
  // ---------------------------------------------------------------------------

  initial begin
    logic [MISR_W-1:0] answers[$];
    logic [MISR_W-1:0] value;
    sig_key_t key;
    sig_key_t other;
    jres_code_e outcome;
    sig_rsp_t answer;
    int unsigned resets;

    $display("misr: %0d-bit signature, %0d chunks, %0d memories", MISR_W, CHUNKS, COLLARS);
    if (TAPS == '0) $fatal(1, "misr: no polynomial for a %0d-bit signature", MISR_W);

    // Two signatures per memory in 48-bit rows, one register file past 4,096 bits
    $display("misr: store of %0d rows of %0d bits", dut.u_store.DEPTH, dut.u_store.WIDTH);
    if (dut.u_store.WIDTH != SIG_CHUNK_W || dut.u_store.DEPTH < 2 * CHUNKS * COLLARS)
      fail("store too small");
    if (dut.u_store.DEPTH * dut.u_store.WIDTH > 4096 && dut.u_store.macro_depth(
            dut.u_store.MACRO
        ) < dut.u_store.DEPTH) begin
      fail("store takes more than one row of macros");
    end
    rst_n = 1'b0;
    engine_quiet();
    node_quiet();
    reset(3);

    // Nothing stored after reset, and a fetch in the first cycle after it
    $display("misr: fetch after reset");
    reset(2);
    sreq_valid  = 1'b1;
    sreq.collar = '0;
    sreq.chunk  = '0;
    @(negedge clk);
    sreq_valid = 1'b0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < COLLARS; c++) expect_fetch("after reset", c, 1'b0, 1'b0, '0);

    // A job with a written expected signature passes, folding in every cycle
    $display("misr: pass, fail and no expected signature");
    key = random_key();
    answers.delete();
    repeat (40) answers.push_back(random_answer(1));
    value = fold_all(answers);
    write_expected(1, value, key);
    run_job(1, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("written signature", outcome, JR_PASS);
    expect_fetch("after a pass", 1, 1'b1, 1'b1, value);

    // The same answers with gaps and a late finish
    run_job(1, key, answers, 1'b1, 3, outcome);
    expect_outcome_is("folds with gaps", outcome, JR_PASS);

    // One answer differs in one bit
    answers[17][0] = ~answers[17][0];
    run_job(1, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("one bit changed", outcome, JR_FAIL);
    expect_fetch("after a fail", 1, 1'b1, 1'b0, fold_all(answers));

    // Each bit of the expected signature counts
    for (int b = 0; b < MISR_W; b += 11) begin
      value = fold_all(answers);
      value[b] = ~value[b];
      write_chunk(1, b / SIG_CHUNK_W, chunk_of(value, b / SIG_CHUNK_W));
      run_job(1, key, answers, 1'b0, 0, outcome);
      expect_outcome_is($sformatf("expected bit %0d changed", b), outcome, JR_FAIL);
      write_chunk(1, b / SIG_CHUNK_W, chunk_of(fold_all(answers), b / SIG_CHUNK_W));
    end
    run_job(1, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("expected signature restored", outcome, JR_PASS);

    // A key of another setting, and a memory without any expected signature
    other = key;
    other.bg_mask = ~key.bg_mask;
    run_job(1, other, answers, 1'b0, 0, outcome);
    expect_outcome_is("other background mask", outcome, JR_NO_SIGNATURE);
    expect_fetch("no expected signature", 1, 1'b1, 1'b0, fold_all(answers));
    run_job(2, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("nothing written", outcome, JR_NO_SIGNATURE);

    // A job without answers
    answers.delete();
    write_expected(3, '0, key);
    run_job(3, key, answers, 1'b0, 2, outcome);
    expect_outcome_is("no answers", outcome, JR_PASS);

    // A chunk missing after reset
    $display("misr: written flags, microcode writes and reset");
    answers.delete();
    repeat (9) answers.push_back(random_answer(0));
    reset(2);
    key.alg   = ALG_USER;
    key.start = 5'd7;
    value     = fold_all(answers);
    for (int k = 1; k < CHUNKS; k++) write_chunk(0, k, chunk_of(value, k));
    write_chunk(0, SIG_KEY_CHUNK, key_data(key));
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("chunk 0 not written", outcome, JR_NO_SIGNATURE);
    write_chunk(0, 0, chunk_of(value, 0));
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("every chunk written", outcome, JR_PASS);

    // A microcode write clears a key of algorithm 3 and keeps the others
    other = random_key();
    other.alg = ALG_MARCH_9N;
    other.start = '0;
    write_expected(2, value, other);
    ucode_valid = 1'b1;
    @(negedge clk);
    ucode_valid = 1'b0;
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("algorithm 3 after a microcode write", outcome, JR_NO_SIGNATURE);
    run_job(2, other, answers, 1'b0, 0, outcome);
    expect_outcome_is("algorithm 1 after a microcode write", outcome, JR_PASS);

    // A key written in the cycle of a microcode write is kept
    sig_valid   = 1'b1;
    sig.collar  = '0;
    sig.chunk   = SIG_KEY_CHUNK;
    sig.data    = key_data(key);
    ucode_valid = 1'b1;
    @(negedge clk);
    sig_valid   = 1'b0;
    ucode_valid = 1'b0;
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("key beside a microcode write", outcome, JR_PASS);

    // Chunk indices past the signature are dropped
    for (int k = CHUNKS; k < SIG_KEY_CHUNK; k++) write_chunk(0, k, '1);
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("chunk past the signature", outcome, JR_PASS);

    // Reset clears the flags, while the store keeps its words
    reset(2);
    expect_fetch("after a second reset", 0, 1'b0, 1'b0, '0);
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_outcome_is("after a second reset", outcome, JR_NO_SIGNATURE);

    // Abort in every stage, and a new start in the abort cycle
    $display("misr: abort in every stage");
    write_expected(0, value, key);
    for (int offset = -3; offset <= int'(DONE_AT) + 2; offset++) begin
      run_job(0, key, answers, 1'b0, 0, outcome);
      expect_outcome_is("before an abort", outcome, JR_PASS);
      abort_job(0, key, 6, offset, offset >= 0 && offset % 3 == 0);
      expect_fetch($sformatf("abort at %0d", offset), 0, 1'b0, 1'b0, '0);
    end

    // An abort after done clears the flag, and a second one changes nothing
    run_job(0, key, answers, 1'b0, 0, outcome);
    expect_fetch("done before an abort", 0, 1'b1, 1'b1, value);
    ctl.abort = 1'b1;
    @(negedge clk);
    ctl.abort = 1'b0;
    expect_fetch("abort after done", 0, 1'b0, 1'b0, '0);
    ctl.abort = 1'b1;
    @(negedge clk);
    ctl.abort = 1'b0;
    expect_fetch("second abort", 0, 1'b0, 1'b0, '0);

    // A fetch answer dropped by a stop
    $display("misr: stop and reset under traffic");
    run_job(0, key, answers, 1'b0, 0, outcome);
    srsp_ready  = 1'b0;
    sreq_valid  = 1'b1;
    sreq.collar = '0;
    sreq.chunk  = '0;
    @(negedge clk);
    sreq_valid = 1'b0;
    repeat (3) @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop       = 1'b0;
    srsp_ready = 1'b1;
    if (srsp_valid) fail("answer kept through a stop");
    expect_fetch("after a stop", 0, 1'b1, 1'b1, value);

    // Random traffic with resets
    $display("misr: %0d random jobs", RANDOM_JOBS);
    engine_quiet();
    node_quiet();
    random_on = 1'b1;
    resets = 0;
    while (random_jobs < RANDOM_JOBS) begin
      @(negedge clk);
      if (random_jobs > RANDOM_JOBS / 2 && random_jobs < RANDOM_JOBS * 3 / 4)
        random_writes_same = 1'b1;
      else random_writes_same = 1'b0;
      if ($urandom_range(3000) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(2, 4)) @(negedge clk);
        rst_n = 1'b1;
        resets++;
      end
      if (random_jobs % 300 == 0 && engine_step == RE_IDLE && engine_wait == 0) begin
        $display("misr: %0d random jobs, cycle %0d", random_jobs, cycle);
      end
    end
    // Let the held requests be taken, then drain
    random_on = 1'b0;
    engine_quiet();
    ucode_valid = 1'b0;
    stop        = 1'b0;
    srsp_ready  = 1'b1;
    while (sig_valid || sreq_valid) begin
      @(negedge clk);
      if (sig_taken) sig_valid = 1'b0;
      if (sreq_taken) sreq_valid = 1'b0;
    end
    repeat (DONE_AT + 8) @(negedge clk);

    $display("misr: %0d outcomes (pass %0d, fail %0d, no expected signature %0d), %0d aborts",
             dones, outcome_count[JR_PASS], outcome_count[JR_FAIL], outcome_count[JR_NO_SIGNATURE],
             aborts_seen);
    $display("misr: %0d writes taken, %0d cycles of waiting writes, %0d keys cleared",
             writes_taken, writes_waited, keys_cleared);
    $display(
        "misr: %0d fetches valid, %0d not valid, %0d in a store, %0d answers dropped, %0d resets",
        fetches_valid, fetches_invalid, fetches_in_store, answers_dropped, resets);
    if (outcome_count[JR_PASS] < 20 || outcome_count[JR_FAIL] < 20 ||
        outcome_count[JR_NO_SIGNATURE] < 20 || aborts_seen < 50 || fetches_in_store == 0) begin
      fail("random traffic reached too few cases");
    end
    if (errors == 0) $display("misr: PASS");
    else $display("misr: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
