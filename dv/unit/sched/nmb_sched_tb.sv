// Scheduler unit testbench

module nmb_sched_tb;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_tb_pkg::*;

  localparam int GAP = 24;
  localparam int QUIET = 30;
  localparam int GIVE_UP = 150;
  localparam int TIMEOUT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned now = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // The time base as the specification defines it, zero in the first cycle after rst_n
  logic [TIME_W-1:0] time_base;

  always @(posedge clk) begin
    if (!rst_n) time_base <= '0;
    else time_base <= time_base + 1'b1;
  end

  // Device under test

  nmb_cmd_if cmd ();
  nmb_reg_if regs ();
  nmb_ring_if ring ();
  nmb_repair_if repair ();

  logic fault = 1'b0;
  logic [3:0] fault_code = 4'd0;
  logic fault_clear;
  logic fault_abort = 1'b0;
  logic repair_ready = 1'b1;
  logic repair_error = 1'b0;
  logic [23:0] watchdog;
  logic [15:0] fuse_prog;
  logic [15:0] fuse_sense;
  logic [7:0] fuse_retry;
  logic [31:0] fuse_status = 32'h0123_4567;

  nmb_sched dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd         (cmd),
      .regs        (regs),
      .ring        (ring),
      .repair      (repair),
      .fault       (fault),
      .fault_code  (fault_code),
      .fault_clear (fault_clear),
      .fault_abort (fault_abort),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .fuse_status (fuse_status),
      .watchdog    (watchdog),
      .fuse_prog   (fuse_prog),
      .fuse_sense  (fuse_sense),
      .fuse_retry  (fuse_retry)
  );

  // Stop at the first error unless +keep_going asks for more, so that a broken design fails
  // quickly instead of running into one time-out after another
  bit keep_going = $test$plusargs("keep_going");

  function automatic void error(string msg);
    errors++;
    $display("ERROR %0d: %s", now, msg);
    if (!keep_going) begin
      $display("FAIL: scheduler testbench, stopped at the first error");
      $fatal(1, "scheduler testbench failed");
    end
  endfunction

  // Host stand-in: command queue and result FIFO

  typedef struct {
    logic [63:0] word;
    bit killed;
  } qword_t;

  qword_t queue_words[$];
  logic [63:0] push_words[$];
  logic [63:0] records[$];
  logic [63:0] event_records[$];
  logic [TIME_W-1:0] pop_time;
  bit verbose = $test$plusargs("verbose");
  int abort_count = 0;
  // ABORT is driven in its push cycle, as the host does, and acts in the next, the abort cycle
  logic abort_cycle = 1'b0;
  int status_count = 0;
  int ready_percent = 100;
  logic [5:0] res_level_drive = 6'd0;
  logic jtag_overflow_drive = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_words.delete();
      cmd.cmd_valid <= 1'b0;
      cmd.cmd <= '0;
      cmd.cmd_killed <= 1'b0;
      cmd.cmd_level <= '0;
      cmd.abort <= 1'b0;
      cmd.status_req <= 1'b0;
      cmd.res_ready <= 1'b0;
      abort_cycle <= 1'b0;
    end else begin
      if (cmd.cmd_valid && cmd.cmd_ready) begin
        void'(queue_words.pop_front());
        pop_time = time_base;
      end

      if (push_words.size() > 0 && queue_words.size() < CMD_DEPTH) begin
        queue_words.push_back('{word: push_words.pop_front(), killed: 0});
      end

      // Kill the words queued at the start of the abort cycle
      abort_cycle <= cmd.abort;
      if (cmd.abort) begin
        foreach (queue_words[i]) queue_words[i].killed = 1;
      end
      cmd.abort <= 1'b0;
      cmd.status_req <= 1'b0;
      if (abort_count > 0) begin
        abort_count--;
        cmd.abort <= 1'b1;
      end else if (status_count > 0) begin
        status_count--;
        cmd.status_req <= 1'b1;
      end
      if (cmd.res_valid && cmd.res_ready) begin
        if (cmd.res[63:60] == REC_EVENT) begin
          event_records.push_back(cmd.res);
        end else begin
          records.push_back(cmd.res);
        end
        if (verbose) $display("%0d: record %h", now, cmd.res);
      end
      cmd.res_ready <= ($urandom_range(99) < ready_percent);
      cmd.cmd_valid <= queue_words.size() > 0;
      cmd.cmd <= (queue_words.size() > 0) ? queue_words[0].word : '0;
      cmd.cmd_killed <= (queue_words.size() > 0) ? queue_words[0].killed : 1'b0;
      cmd.cmd_level <= 4'(queue_words.size());
    end
  end

  assign cmd.res_level = res_level_drive;
  assign cmd.jtag_overflow = jtag_overflow_drive;

  // Register port

  initial begin
    regs.setup      = 1'b0;
    regs.setup_addr = '0;
    regs.setup_data = '0;
    regs.wr_valid   = 1'b0;
    regs.rd_valid   = 1'b0;
  end

  // Present a transfer's setup cycle, as the host does one cycle before the access
  task automatic reg_setup(int addr, logic [31:0] data);
    @(posedge clk);
    regs.setup      <= 1'b1;
    regs.setup_addr <= PADDR_W'(addr);
    regs.setup_data <= data;
    @(posedge clk);
    regs.setup      <= 1'b0;
    regs.setup_addr <= PADDR_W'($urandom);
    regs.setup_data <= $urandom;
  endtask

  task automatic reg_write(int addr, logic [31:0] data, output bit err);
    reg_setup(addr, data);
    regs.wr_valid <= 1'b1;
    @(negedge clk);
    err = regs.wr_error;
    @(posedge clk);
    regs.wr_valid <= 1'b0;
  endtask

  task automatic reg_read(int addr, output logic [31:0] data, output bit err);
    reg_setup(addr, $urandom);
    regs.rd_valid <= 1'b1;
    @(posedge clk);
    regs.rd_valid <= 1'b0;
    @(negedge clk);
    data = regs.rd_data;
    err  = regs.rd_error;
  endtask

  // Link and group stand-ins

  // A job's answer. A failing job without its own allocation keeps the one it was sent.
  typedef struct {
    jres_code_e code;
    int fails;
    bit overflow;
    verdict_e verdict;
    bit has_repair;
    repair_t repair;
  } answer_t;

  typedef struct {
    int group;
    up_kind_e kind;
    logic [UP_W-1:0] payload;
    int ready_at;
    bit is_result;
    int mem;
    job_t job;
  } up_msg_t;

  typedef struct {
    int collar;
    log_entry_t entry;
  } log_t;

  run_model model = new();
  ucode_model ucode = new();

  // Scripts and knobs
  answer_t script[NUM_MEMS][$];
  int job_min = 40;
  int job_max = 200;
  bit serial = 1'b0;
  bit check_order = 1'b0;
  int ready_random = 0;
  int idle_delay[NUM_GROUPS];
  bit idle_never[NUM_GROUPS];
  bit broken[NUM_GROUPS];
  log_t logs[NUM_GROUPS][$];
  int diag_requests = 0;

  // Stand-in state
  int job_mem[NUM_GROUPS];
  int job_end[NUM_GROUPS];
  int draw[NUM_GROUPS];
  int stop_at[NUM_GROUPS];
  bit stopped[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] unreachable_drive;
  bit lose_req[NUM_GROUPS];
  int quiet_until[NUM_GROUPS];
  int give_up_at[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] idle_drive;
  logic [NUM_GROUPS-1:0] dn_ready_drive;
  logic [NUM_GROUPS-1:0] ready_plan;
  logic [NUM_GROUPS-1:0] ready_next;
  up_msg_t up_queue[$];
  bit up_offered = 1'b0;
  int last_dn = 0;
  int last_up = 0;
  int run_budget = 0;
  int dispatches = 0;
  int stop_pulses[NUM_GROUPS];
  int last_stop_at[NUM_GROUPS];
  // Cycles in which every ready line is held low, to keep a job at the down port
  int block_from = 0;
  int block_until = 0;
  int ucode_msgs[NUM_GROUPS];
  // A microcode copy reaches its group this many cycles after the link takes it, and a stop
  // before then drops it, as the link does. At 0 the group has it at once.
  int ucode_ack_delay = 0;
  bit ucode_wait[NUM_GROUPS];
  ucode_wr_t ucode_held[NUM_GROUPS];
  logic [17:0] ucode_seen[NUM_GROUPS][32];
  bit ucode_seen_valid[NUM_GROUPS][32];
  // Copies written and not yet taken by the link, which keep their group from being free
  bit copy_unsent[NUM_GROUPS][32];
  // The link's ready line of a group stays low until ready_hold_until. With ready_every at N it
  // is high in one cycle out of N only, so a message chosen after that cycle waits at the port.
  int ready_hold_until[NUM_GROUPS];
  int ready_every = 0;
  int dispatch_log[$];
  job_t expect_job;
  bit hold_results = 1'b0;
  int budget_reg = DEFAULT_BUDGET;

  // Repair image: the repair unit's RAM, and the model of it
  image_t ram[NUM_MEMS];
  image_t img[NUM_MEMS];
  repair_t job_kept[NUM_GROUPS];
  job_t job_sent[NUM_GROUPS];
  bit in_repair = 0;
  typedef struct {
    alg_e alg;
    job_t fields;
  } retest_t;
  retest_t retests[NUM_MEMS][$];
  int retest_jobs = 0;
  int planned_shifts = 0;
  // The lost flag of the model was set by a microcode write, and the unit may not have
  // written it into the entry yet. A used slot of alg 3 present at a microcode write is stale.
  bit code_lost[NUM_MEMS];
  logic [1:0] code_stale[NUM_MEMS];
  int ucode_writes_seen = 0;

  // In-field frames and their acknowledgements
  typedef struct {
    int group;
    infield_t frame;
    int at;
  } frame_seen_t;

  frame_seen_t infield_frames[$];
  int ack_at[NUM_GROUPS];
  int ack_min = 5;
  int ack_max = 60;
  int events_taken = 0;

  // Fail log values of every memory, sent with every DIAG answer
  int log_fails[NUM_MEMS];
  bit log_overflow[NUM_MEMS];
  int pause_reg = DEFAULT_PAUSE;

  // Signature store of the groups: each memory's setting key and the last signature of its
  // last signature job, with its valid and matched flags
  typedef struct {
    int group;
    sig_wr_t wr;
    int at;
  } sig_write_t;

  sig_write_t sig_writes[$];
  logic [CF_KEY_W-1:0] key_value[NUM_MEMS];
  bit key_written[NUM_MEMS];
  bit last_valid[NUM_MEMS];
  bit last_matched[NUM_MEMS];
  logic [SIG_CHUNKS*SIG_CHUNK_W-1:0] last_sig[NUM_MEMS];
  int sig_fetches = 0;
  // While set, the groups leave every signature fetch unanswered
  bit fetch_silent = 0;

  assign ring.dn_ready = dn_ready_drive;
  assign ring.dn_ready_next = ready_next;

  // Offer each ready line a cycle ahead, as the link does. The plan of the next cycle is drawn at
  // the edge before, and a message taken, a stop or a loss in this cycle drops it.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ready_next[g] = ready_plan[g] && !ring.stop[g] && !lose_req[g] &&
          !(give_up_at[g] >= 0 && now >= give_up_at[g]) &&
          !(ring.dn_valid && int'(ring.dn_group) == g && ring.dn_ready[g]);
    end
  end
  assign ring.idle = idle_drive;
  assign ring.unreachable = unreachable_drive;

  initial begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      job_mem[g] = -1;
      draw[g] = 0;
      idle_delay[g] = 5;
      idle_never[g] = 0;
      broken[g] = 0;
      stopped[g] = 0;
      stop_pulses[g] = 0;
      last_stop_at[g] = -1;
      ucode_msgs[g] = 0;
      lose_req[g] = 0;
      quiet_until[g] = 0;
      give_up_at[g] = -1;
      ack_at[g] = 0;
      for (int e = 0; e < 32; e++) ucode_seen_valid[g][e] = 0;
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      key_value[m] = '0;
      key_written[m] = 0;
      last_valid[m] = 0;
      last_matched[m] = 0;
      last_sig[m] = '0;
    end
  end

  function automatic int drawn();
    int sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) sum += draw[g];
    return sum;
  endfunction

  function automatic answer_t make_answer(jres_code_e code, int fails = 0, bit overflow = 0,
                                          verdict_e verdict = VD_CLEAN);
    answer_t a = '{
        code: code,
        fails: fails,
        overflow: overflow,
        verdict: verdict,
        has_repair: 0,
        repair: '0
    };
    return a;
  endfunction

  function automatic answer_t next_answer(int m);
    answer_t a;
    if (script[m].size() > 0) return script[m].pop_front();
    a = '{code: JR_PASS, fails: 0, overflow: 0, verdict: VD_CLEAN, has_repair: 0, repair: '0};
    return a;
  endfunction

  // Take a job, check it against the model and the budget
  function automatic void take_job(int g, job_t job);
    int m = g * CPG + int'(job.collar);
    int expect_group;
    int expect_mem;
    bit first;
    dispatches++;
    dispatch_log.push_back(m);
    if (job_mem[g] >= 0)
      error($sformatf("job for group %0d while it runs memory %0d", g, job_mem[g]));
    if (stopped[g]) error($sformatf("job for group %0d while its collars may still be in test", g));
    for (int e = 0; e < 32; e++) begin
      if (ucode.written[e] && (!ucode_seen_valid[g][e] || ucode_seen[g][e] != ucode.entry[e]))
        error($sformatf("job for group %0d ahead of microcode entry %0d", g, e));
    end
    if (!in_repair) begin
      if (allocation(img[m]) != job.kept)
        error($sformatf("memory %0d kept %h, image holds %h", m, job.kept, allocation(img[m])));
      if (job.signature !== (expect_job.signature || !GEOM[m].compare))
        error($sformatf("memory %0d job with signature bit %0b", m, job.signature));
    end else begin
      retest_t t;
      if (job.signature) error($sformatf("re-test of memory %0d in signature mode", m));
      retest_jobs++;
      if (retests[m].size() == 0) begin
        error($sformatf("re-test of memory %0d that the model does not run", m));
      end else begin
        t = retests[m].pop_front();
        if (job.alg != t.alg || job.bg_mask != t.fields.bg_mask || job.start != t.fields.start ||
            job.pause != t.fields.pause || job.kept != t.fields.kept)
          error($sformatf(
                "re-test of memory %0d: job %h, expected alg %0d fields %h", m, job, t.alg, t.fields
                ));
      end
    end
    job_kept[g] = job.kept;
    job_sent[g] = job;
    if (job.clear_log) begin
      for (int c = 0; c < CPG; c++) begin
        log_fails[g*CPG+c] = 0;
        log_overflow[g*CPG+c] = 0;
      end
    end
    if (in_repair) begin
      draw[g] = model.weight[m];
      if (drawn() > budget_reg)
        error($sformatf("drawn %0d above budget %0d at re-test of %0d", drawn(), budget_reg, m));
      job_mem[g] = m;
      job_end[g] = now + $urandom_range(job_max, job_min);
      return;
    end
    if (check_order) begin
      if (!model.pick(expect_group, expect_mem))
        error($sformatf("dispatch of memory %0d where the model has none", m));
      else if (expect_mem != m)
        error($sformatf("dispatch of memory %0d, model picks %0d", m, expect_mem));
    end
    if (!model.pending[m]) error($sformatf("dispatch of memory %0d that is not pending", m));
    first = model.dispatch(m);
    if (job.clear_log !== first) error($sformatf("memory %0d clear_log %0b", m, job.clear_log));
    if (job.alg != expect_job.alg || job.start != expect_job.start ||
        job.bg_mask != expect_job.bg_mask || job.pause != expect_job.pause)
      error($sformatf("memory %0d job fields %h, expected %h", m, job, expect_job));
    draw[g] = model.weight[m];
    if (drawn() > run_budget)
      error($sformatf("drawn %0d above budget %0d at memory %0d", drawn(), run_budget, m));
    if (broken[g]) begin
      job_mem[g] = -2;
    end else begin
      job_mem[g] = m;
      job_end[g] = now + $urandom_range(job_max, job_min);
    end
  endfunction

  // Answer a DIAG request from the group's log
  function automatic void take_diag_request(int g, diag_req_t req);
    up_msg_t msg;
    diag_rsp_t rsp = '0;
    int m = g * CPG + int'(req.collar);
    for (int i = 0; i < logs[g].size(); i++) begin
      if (logs[g][i].collar == int'(req.collar) && i >= int'(req.from) && !rsp.found) begin
        rsp.found = 1'b1;
        rsp.index = LOG_AW'(i);
        rsp.entry = logs[g][i].entry;
      end
    end
    rsp.overflow = log_overflow[m];
    rsp.fails = JOB_FAILS_W'(log_fails[m]);
    msg.group = g;
    msg.kind = UP_DIAG;
    msg.payload = UP_W'(rsp);
    msg.ready_at = now + $urandom_range(30, 4);
    msg.is_result = 0;
    up_queue.push_back(msg);
  endfunction

  // Mark a microcode write as a copy still to send for every group
  function automatic void mark_copies(int e);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      copy_unsent[g][e] = 1;
      model.copying[g] = 1;
    end
  endfunction

  // Note a copy taken by the link, or dropped by a stop and to be sent again
  function automatic void copy_taken(int g, int e, bit taken);
    copy_unsent[g][e] = !taken;
    model.copying[g] = 0;
    for (int i = 0; i < 32; i++) if (copy_unsent[g][i]) model.copying[g] = 1;
  endfunction

  // Abort the job on a stop. The collars are functional after the idle delay, and a copy that
  // the group has not acknowledged is dropped, so it is to be sent again.
  function automatic void take_stop(int g);
    ack_at[g] = 0;
    if (ucode_wait[g]) copy_taken(g, int'(ucode_held[g].entry), 0);
    ucode_wait[g] = 0;
    if (job_mem[g] != -1) begin
      if (job_mem[g] >= 0 && job_sent[g].signature) last_valid[job_mem[g]] = 0;
      stopped[g] = 1;
      stop_at[g] = now;
      job_mem[g] = -1;
    end
    // The link withdraws the group's message from the up port too
    if (up_offered && up_queue[0].group == g) begin
      up_offered = 0;
      ring.up_valid <= 1'b0;
    end
    for (int i = up_queue.size() - 1; i >= 0; i--) begin
      if (up_queue[i].group == g) up_queue.delete(i);
    end
  endfunction

  // Take a SIGNATURE chunk write. Every microcode copy written so far must have reached the
  // group, and the link holds the group's ready line low until the acknowledgement.
  function automatic void take_sig_write(int g, sig_wr_t wr);
    int m = g * CPG + int'(wr.collar);
    if (verbose) $display("%0d: SIGNATURE to group %0d, %h", now, g, wr);
    sig_writes.push_back('{group: g, wr: wr, at: now});
    for (int e = 0; e < 32; e++) begin
      if (ucode.written[e] && (!ucode_seen_valid[g][e] || ucode_seen[g][e] != ucode.entry[e]))
        error($sformatf("SIGNATURE for group %0d ahead of microcode entry %0d", g, e));
    end
    if (wr.chunk == SIG_KEY_CHUNK && !broken[g]) begin
      key_value[m] = wr.data[CF_KEY_W-1:0];
      key_written[m] = 1;
    end
    ack_at[g] = broken[g] ? now + TIMEOUT : now + $urandom_range(ack_max, ack_min);
  endfunction

  // Answer a signature fetch from the memory's last signature
  function automatic void take_sig_fetch(int g, sig_req_t req);
    up_msg_t msg;
    sig_rsp_t rsp = '0;
    int m = g * CPG + int'(req.collar);
    sig_fetches++;
    if (verbose) $display("%0d: signature fetch to group %0d, %h", now, g, req);
    if (broken[g] || fetch_silent) return;
    rsp.valid = last_valid[m];
    rsp.matched = last_valid[m] && last_matched[m];
    rsp.chunk = req.chunk;
    if (last_valid[m]) rsp.data = last_sig[m][SIG_CHUNK_W*int'(req.chunk)+:SIG_CHUNK_W];
    msg.group = g;
    msg.kind = UP_SIGNATURE;
    msg.payload = UP_W'(rsp);
    msg.ready_at = now + $urandom_range(30, 4);
    msg.is_result = 0;
    up_queue.push_back(msg);
  endfunction

  // A microcode copy clears the keys of algorithm 3 of its group
  function automatic void copy_arrived(int g, ucode_wr_t u);
    ucode_seen[g][u.entry] = u.instr;
    ucode_seen_valid[g][u.entry] = 1;
    for (int c = 0; c < CPG; c++) begin
      if (key_value[g*CPG+c][CF_KEY_ALG_LSB+:CF_KEY_ALG_W] == ALG_USER) key_written[g*CPG+c] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      up_queue.delete();
      up_offered = 0;
      ring.up_valid <= 1'b0;
      ring.up_group <= '0;
      ring.up_kind <= UP_RESULT;
      ring.up_payload <= '0;
      dn_ready_drive <= '0;
      ready_plan <= '1;
      idle_drive <= '1;
      unreachable_drive <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        job_mem[g] = -1;
        draw[g] = 0;
        stopped[g] = 0;
        ucode_wait[g] = 0;
      end
    end else begin
      // Messages down, then ABORT as the scheduler saw it, then messages up
      if (ring.dn_valid && ring.dn_ready[ring.dn_group]) begin
        automatic int g = int'(ring.dn_group);
        last_dn = now;
        if (broken[g] && give_up_at[g] < 0) give_up_at[g] = now + GIVE_UP;
        unique case (ring.dn_kind)
          DN_JOB:  take_job(g, job_t'(ring.dn_payload[$bits(job_t)-1:0]));
          DN_DIAG_REQ: begin
            diag_requests++;
            if (verbose) $display("%0d: DIAG request to group %0d, %h", now, g, ring.dn_payload);
            if (!broken[g])
              take_diag_request(g, diag_req_t'(ring.dn_payload[$bits(diag_req_t)-1:0]));
          end
          DN_UCODE: begin
            automatic ucode_wr_t u = ucode_wr_t'(ring.dn_payload[$bits(ucode_wr_t)-1:0]);
            ucode_msgs[g]++;
            copy_taken(g, int'(u.entry), 1);
            if (ucode_ack_delay > 0) begin
              ucode_wait[g] = 1;
              ucode_held[g] = u;
              ack_at[g] = now + ucode_ack_delay;
            end else begin
              copy_arrived(g, u);
            end
          end
          DN_INFIELD: begin
            automatic infield_t f = infield_t'(ring.dn_payload[$bits(infield_t)-1:0]);
            if (verbose) $display("%0d: in-field frame to group %0d, %p", now, g, f);
            infield_frames.push_back('{group: g, frame: f, at: now});
            ack_at[g] = broken[g] ? now + TIMEOUT : now + $urandom_range(ack_max, ack_min);
          end
          DN_SIGNATURE: take_sig_write(g, sig_wr_t'(ring.dn_payload[$bits(sig_wr_t)-1:0]));
          DN_SIG_FETCH: take_sig_fetch(g, sig_req_t'(ring.dn_payload[$bits(sig_req_t)-1:0]));
          default: error("unknown message kind");
        endcase
      end

      if (abort_cycle) model.abort_run();

      if (ring.up_valid && ring.up_ready) begin
        automatic up_msg_t msg = up_queue.pop_front();
        up_offered = 0;
        last_up = now;
        if (verbose) $display("%0d: message up from group %0d kind %0d", now, msg.group, msg.kind);
        if (msg.kind == UP_EVENT) begin
          event_taken(msg.group, event_t'(msg.payload[$bits(event_t)-1:0]));
        end
        if (msg.is_result) begin
          automatic jres_t r = jres_t'(msg.payload[$bits(jres_t)-1:0]);
          model.result(msg.group, r.code, int'(r.fails), r.overflow, r.signature, msg.job);
          if (!in_repair && !r.signature && (r.code == JR_PASS || r.code == JR_FAIL)) begin
            automatic settings_t previous = img[msg.mem].failing;
            img[msg.mem] = run_result(
              img[msg.mem], r.code == JR_FAIL, r.verdict, r.repair, msg.job
            );
            // Take a slot fresh, or merge into a stale one, which stays stale
            for (int s = 0; s < 2; s++) begin
              if (!previous.slots[s].used && img[msg.mem].failing.slots[s].used)
                code_stale[msg.mem][s] = 0;
            end
          end
        end
      end

      // Lose groups on the link, which raises their stop lines itself
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (give_up_at[g] >= 0 && now >= give_up_at[g]) begin
          give_up_at[g] = -1;
          lose_req[g]   = 1;
        end
        if (lose_req[g]) begin
          lose_req[g] = 0;
          if (verbose) $display("%0d: group %0d lost", now, g);
          quiet_until[g] = now + QUIET;
          broken[g] = 1;
          unreachable_drive[g] <= 1'b1;
          take_stop(g);
          model.group_lost(g);
        end
      end

      // Stops
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (ring.stop[g]) begin
          stop_pulses[g]++;
          last_stop_at[g] = now;
          take_stop(g);
          unreachable_drive[g] <= 1'b0;
          quiet_until[g] = now + QUIET;
        end
      end

      // Deliver the microcode copies whose acknowledgement time has come
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (ucode_wait[g] && now >= ack_at[g]) begin
          ucode_wait[g] = 0;
          copy_arrived(g, ucode_held[g]);
        end
      end

      // Finish jobs
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (job_mem[g] >= 0 && now >= job_end[g]) begin
          automatic answer_t a = next_answer(job_mem[g]);
          automatic jres_t r = '0;
          up_msg_t msg;
          r.collar = COLLAR_W'(job_mem[g] % CPG);
          r.code = a.code;
          r.fails = JOB_FAILS_W'(a.fails);
          r.overflow = a.overflow;
          r.verdict = (a.code == JR_PASS) ? VD_CLEAN : a.verdict;
          r.repair = a.has_repair ? a.repair : job_kept[g];
          r.signature = job_sent[g].signature;
          // A signature job keeps its signature and logs nothing. Its scripted fail count and
          // overflow go out as they are, and the scheduler must ignore them.
          if (r.signature) begin
            automatic int m = job_mem[g];
            unique case (a.code)
              JR_PASS, JR_FAIL, JR_NO_SIGNATURE: begin
                last_valid[m] = 1;
                last_matched[m] = (a.code == JR_PASS);
                for (int c = 0; c < SIG_CHUNKS; c++) begin
                  last_sig[m][SIG_CHUNK_W*c+:SIG_CHUNK_W] = {$urandom, $urandom};
                end
                last_sig[m] &= (SIG_CHUNKS * SIG_CHUNK_W)'({MISR_W{1'b1}});
              end
              JR_ABORTED, JR_CHECK_ERROR: last_valid[m] = 0;
              default: ;
            endcase
          end else if (a.code == JR_PASS || a.code == JR_FAIL) begin
            log_fails[job_mem[g]] = a.fails;
            log_overflow[job_mem[g]] = a.overflow;
          end
          msg.mem = job_mem[g];
          msg.job = job_sent[g];
          msg.group = g;
          msg.kind = UP_RESULT;
          msg.payload = UP_W'(r);
          msg.ready_at = now;
          msg.is_result = 1;
          up_queue.push_back(msg);
          job_mem[g] = -1;
        end
      end

      // Release stopped collars
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (stopped[g] && ((!idle_never[g] && now >= stop_at[g] + idle_delay[g]) ||
                           now >= stop_at[g] + STOP_BOUND)) begin
          stopped[g] = 0;
          draw[g] = 0;
        end
        if (job_mem[g] == -1 && !stopped[g]) draw[g] = 0;
        idle_drive[g] <= (job_mem[g] == -1) && !stopped[g] && now >= quiet_until[g];
      end

      // Offer the next message up
      if (!up_offered && up_queue.size() > 0) begin
        automatic up_msg_t msg = up_queue[0];
        int dummy_group;
        int dummy_mem;
        automatic bit go = msg.ready_at <= now && !(hold_results && msg.is_result);
        if (serial && msg.is_result) begin
          go = go && (now - last_dn >= GAP) && (now - last_up >= GAP) &&
              !model.pick(dummy_group, dummy_mem);
        end
        if (go) begin
          up_offered = 1;
          ring.up_valid <= 1'b1;
          ring.up_group <= GROUP_W'(msg.group);
          ring.up_kind <= msg.kind;
          ring.up_payload <= msg.payload;
        end else begin
          ring.up_valid <= 1'b0;
        end
      end else if (!up_offered) begin
        ring.up_valid <= 1'b0;
      end

      dn_ready_drive <= ready_next;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ready_plan[g] <= ($urandom_range(99) >= ready_random) && !unreachable_drive[g] &&
            now + 1 >= quiet_until[g] && now + 1 >= ack_at[g] && now + 1 >= ready_hold_until[g] &&
            (ready_every == 0 || (now + 2) % ready_every == 0) &&
            !(now + 2 >= block_from && now + 2 < block_until);
      end
    end
  end

  // A microcode write sets the lost flag of every memory with a used slot of alg 3, and keeps
  // a compare job from covering a failing signature setting of alg 3
  always @(posedge clk) begin
    if (ucode.writes != ucode_writes_seen) begin
      ucode_writes_seen = ucode.writes;
      for (int m = 0; m < NUM_MEMS; m++) begin
        for (int s = 0; s < 2; s++) begin
          if (img[m].failing.slots[s].used && img[m].failing.slots[s].key.user) begin
            if (!img[m].failing.lost) code_lost[m] = 1;
            img[m].failing.lost = 1;
            code_stale[m][s] = 1;
          end
        end
      end
      model.code_written();
    end
  end

  // Repair unit stand-in: image RAM with reads two cycles deep, and operations

  bit image_ready = 1'b1;
  int port_busy_percent = 0;
  int op_min = 5;
  int op_max = 40;
  rcode_e op_code_next = RC_OK;
  logic [31:0] op_info_next = 32'h0;
  bit op_busy = 0;
  repair_op_e op_kind;
  int op_end;
  bit op_aborted;
  int ops_done[4];
  int aborts_seen = 0;
  bit read_stage_valid = 0;
  image_t read_stage;

  initial begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      ram[m] = '0;
      img[m] = '0;
      code_stale[m] = '0;
      log_fails[m] = 0;
      log_overflow[m] = 0;
    end
    repair.rd_ready = 1'b0;
    repair.rd_data_valid = 1'b0;
    repair.rd_data = '0;
    repair.wr_ready = 1'b0;
    repair.op_ready = 1'b0;
    repair.done = 1'b0;
    repair.done_code = RC_OK;
    repair.done_info = '0;
    repair.ready = 1'b0;
    repair.error = 1'b0;
  end

  // Finish an operation the way the repair unit does, in the RAM and in the model
  function automatic void finish_op();
    unique case (op_kind)
      RO_SHIFT: begin
        if (op_code_next == RC_OK) begin
          for (int m = 0; m < NUM_MEMS; m++) begin
            ram[m] = shifted(ram[m], repair.hold[m]);
            if (!in_repair) img[m] = shifted(img[m], model.sig_fail[m]);
          end
        end
      end
      RO_FUSE_LOAD: begin
        for (int m = 0; m < NUM_MEMS; m++) begin
          ram[m].tested = 0;
          ram[m].verdict = VD_CLEAN;
          ram[m].analysed = 0;
          ram[m].failing = '0;
          img[m] = ram[m];
          code_lost[m] = 0;
          code_stale[m] = '0;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      op_busy = 0;
      read_stage_valid = 0;
      repair.rd_data_valid <= 1'b0;
      repair.done <= 1'b0;
      repair.rd_ready <= 1'b0;
      repair.wr_ready <= 1'b0;
      repair.op_ready <= 1'b0;
      repair.ready <= 1'b0;
    end else begin
      // Writes first, so that a read in the same cycle sees them
      if (repair.wr_valid && repair.wr_ready) begin
        if (op_busy) error("image write while an operation runs");
        ram[repair.wr_mem] = repair.wr_data;
      end
      repair.rd_data_valid <= read_stage_valid;
      if (read_stage_valid) repair.rd_data <= read_stage;
      read_stage_valid = repair.rd_valid && repair.rd_ready;
      if (read_stage_valid) begin
        if (op_busy) error("image read while an operation runs");
        read_stage = ram[repair.rd_mem];
      end

      // Operations
      repair.done <= 1'b0;
      if (repair.abort) begin
        if (!op_busy || op_kind != RO_FUSE_PROGRAM) error("abort outside a fuse program");
        aborts_seen++;
        if (op_busy && !op_aborted) begin
          op_aborted = 1;
          op_end = now + 3;
        end
      end
      if (repair.op_valid && repair.op_ready) begin
        op_busy = 1;
        op_kind = repair.op;
        op_aborted = 0;
        op_end = now + $urandom_range(op_max, op_min);
        if (verbose) $display("%0d: repair operation %s", now, repair.op.name());
      end else if (op_busy && now >= op_end) begin
        op_busy = 0;
        ops_done[op_kind]++;
        repair.done <= 1'b1;
        repair.done_code <= op_aborted ? RC_ABORTED : op_code_next;
        repair.done_info <= op_info_next;
        if (!op_aborted) finish_op();
      end
      repair.ready <= image_ready;
      repair.op_ready <= image_ready && !op_busy && !(repair.op_valid && repair.op_ready);
      repair.rd_ready <= image_ready && !op_busy && !(repair.op_valid && repair.op_ready) &&
          ($urandom_range(
          99
      ) >= port_busy_percent);
      repair.wr_ready <= image_ready && !op_busy && !(repair.op_valid && repair.op_ready) &&
          ($urandom_range(
          99
      ) >= port_busy_percent);
    end
  end

  // Compare the image with the model. A lost flag that a microcode write set may be missing
  // from the entry until the unit next writes the entry back, which the records check.
  task automatic check_image(string what);
    for (int m = 0; m < NUM_MEMS; m++) begin
      image_t stored = ram[m];
      if (code_lost[m] && img[m].failing.lost) stored.failing.lost = 1;
      if (stored != img[m])
        error($sformatf("%s: image of memory %0d %h, expected %h", what, m, ram[m], img[m]));
    end
  endtask

  // Record checks

  task automatic next_record(output logic [63:0] rec);
    int waited = 0;
    while (records.size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > TIMEOUT) begin
        error("no record");
        rec = '0;
        return;
      end
    end
    rec = records.pop_front();
  endtask

  task automatic expect_completion(logic [3:0] opcode, rcode_e code, logic [51:0] payload,
                                   string what);
    logic [63:0] rec;
    next_record(rec);
    if (rec[63:60] != REC_COMPLETION || rec[59:56] != opcode || rec[55:52] != code ||
        rec[51:0] != payload) begin
      error($sformatf(
            "%s: record %h, expected opcode %h code %s payload %h",
            what,
            rec,
            opcode,
            code.name(),
            payload
            ));
    end
  endtask

  task automatic push(logic [63:0] word);
    push_words.push_back(word);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (push_words.size() > 0 || queue_words.size() > 0 || cmd.status.busy) begin
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        error("scheduler stays busy");
        return;
      end
    end
    wait_cycles(4);
  endtask

  // Command words

  function automatic logic [63:0] run_word(bit by_mem, int mem, logic [7:0] groups, int alg,
                                           int start, bit bg_all, int bg, int budget, int pause);
    logic [63:0] w = '0;
    w[63:60] = OP_RUN;
    w[59] = by_mem;
    w[58:57] = 2'(alg);
    w[56:52] = 5'(start);
    w[51] = bg_all;
    w[50:42] = 9'(bg);
    if (by_mem) w[40:34] = 7'(mem);
    else w[41:34] = groups;
    w[33:26] = 8'(budget);
    w[25:2]  = 24'(pause);
    return w;
  endfunction

  function automatic logic [63:0] diag_word(int mem);
    logic [63:0] w = '0;
    w[63:60] = OP_DIAG;
    w[40:34] = 7'(mem);
    return w;
  endfunction

  function automatic logic [63:0] config_word(int addr, logic [31:0] data);
    logic [63:0] w = '0;
    w[63:60] = OP_CONFIG;
    w[59:48] = 12'(addr);
    w[31:0]  = data;
    return w;
  endfunction

  // Start the model and the budget monitor for a RUN about to be queued
  task automatic begin_run(logic [63:0] w);
    logic [NUM_GROUPS-1:0] groups;
    groups = (w[41:34] == 8'hFF) ? '1 : w[34+:NUM_GROUPS];
    run_budget = (w[33:26] != 0) ? int'(w[33:26]) : budget_reg;
    model.start(w[59], int'(w[40:34]), groups, run_budget, alg_e'(w[58:57]));
    expect_job = '0;
    expect_job.signature = w[1];
    expect_job.alg = alg_e'(w[58:57]);
    expect_job.start = w[56:52];
    expect_job.bg_mask = w[51] ? '1 : w[42+:NUM_BG];
    expect_job.pause = (w[25:2] != 0) ? w[25:2] : PAUSE_W'(pause_reg);
  endtask

  // Compare the RUN completion with the model once it arrives
  task automatic finish_run(string what);
    logic [63:0] rec;
    next_record(rec);
    if (rec != {REC_COMPLETION, OP_RUN, model.code(), model.payload()})
      error($sformatf(
            "%s: record %h, expected code %s payload %h",
            what,
            rec,
            model.code().name(),
            model.payload()
            ));
    model.active = 0;
  endtask

  // Checks of the result table

  task automatic check_results(string what);
    logic [31:0] data;
    bit err;
    for (int m = 0; m < NUM_MEMS; m++) begin
      reg_read('h200 + 4 * m, data, err);
      if (err || data[3:0] != model.outcome[m] || data[4] != model.overflow[m] ||
          data[31:16] != 16'(model.fails[m]) || data[15:5] != 0)
        error($sformatf(
              "%s: RESULT[%0d] %h, expected outcome %0d fails %0d",
              what,
              m,
              data,
              model.outcome[m],
              model.fails[m]
              ));
    end
  endtask

  // Checks of the SIG registers
  task automatic check_sig(string what);
    logic [31:0] data;
    bit err;
    for (int m = 0; m < NUM_MEMS; m++) begin
      reg_read('h600 + 4 * m, data, err);
      if (err || data[16] != model.sig_fail[m] || data[31:17] != 0 ||
          (model.sig_fail[m] && (data[15:14] != model.sig_key[m].alg ||
                                 data[13:9] != model.sig_key[m].start ||
                                 data[8:0] != 9'(model.sig_key[m].bg_mask))))
        error($sformatf(
              "%s: SIG[%0d] %h, expected flag %0b setting %p",
              what,
              m,
              data,
              model.sig_fail[m],
              model.sig_key[m]
              ));
    end
  endtask

  `include "nmb_sched_tb_tests.svh"
  `include "nmb_sched_tb_sig.svh"

  // Main sequence

  initial begin
    string only;
    $display("scheduler testbench: %0d groups of %0d collars", NUM_GROUPS, CPG);
    if (!$value$plusargs("test=%s", only)) only = "";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    if (only == "" || only == "registers") test_registers();
    if (only == "" || only == "validation") test_validation();
    if (only == "" || only == "order") test_order();
    if (only == "" || only == "refusal") test_refusal();
    if (only == "" || only == "budget") test_budget();
    if (only == "" || only == "retire") test_retire();
    if (only == "" || only == "ucode") test_ucode();
    if (only == "" || only == "diag") test_diag();
    if (only == "" || only == "status") test_status();
    if (only == "" || only == "abort") test_abort();
    if (only == "" || only == "abort_dispatch") test_abort_dispatch();
    if (only == "" || only == "abort_queue") test_abort_queue();
    if (only == "" || only == "abort_result") test_abort_result();
    if (only == "" || only == "ucode_stop") test_ucode_stop();
    if (only == "" || only == "unreachable") test_unreachable();
    if (only == "" || only == "analyze") test_analyze();
    if (only == "" || only == "settings") test_settings();
    if (only == "" || only == "ucode_lost") test_ucode_lost();
    if (only == "" || only == "repair") test_repair();
    if (only == "" || only == "fuse") test_fuse();
    if (only == "" || only == "retry") test_retry();
    if (only == "" || only == "infield") test_infield();
    if (only == "" || only == "events") test_events();
    if (only == "" || only == "diag_lost") test_diag_lost();
    if (only == "" || only == "ucode_pending") test_ucode_pending();
    if (only == "" || only == "signature") test_signature();
    if (only == "" || only == "sig_results") test_sig_results();
    if (only == "" || only == "sig_code") test_sig_code();
    if (only == "" || only == "sig_repair") test_sig_repair();
    if (only == "" || only == "sig_diag") test_sig_diag();
    if (only == "" || only == "sig_ucode") test_sig_ucode();

    if (records.size() != 0) error($sformatf("%0d records left over", records.size()));
    if (event_records.size() != 0)
      error($sformatf("%0d EVENT records left over", event_records.size()));
    if (errors == 0) begin
      $display("PASS: scheduler testbench");
      $finish;
    end else begin
      $display("FAIL: scheduler testbench, %0d errors", errors);
      $fatal(1, "scheduler testbench failed");
    end
  end

endmodule
