// Scheduler testbench model

package nmb_sched_tb_pkg;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int CPG = COLLARS_PER_GROUP;

  // Build constants, from the geometry table
  function automatic int words_of(int m);
    return int'(GEOM[m].rows) * (1 << GEOM[m].col_bits) * (1 << GEOM[m].bank_bits);
  endfunction

  function automatic int reset_weight(int m);
    int w;
    w = 1 + (words_of(m) * int'(GEOM[m].width)) / (1 << 18);
    return (w > 15) ? 15 : w;
  endfunction

  // Expected handling of one queued word
  typedef enum {
    EXP_CODE,
    EXP_RUN,
    EXP_DIAG,
    EXP_CONFIG,
    EXP_ANALYZE,
    EXP_REPAIR,
    EXP_FUSE,
    EXP_INFIELD,
    EXP_SIGNATURE
  } expect_e;

  class ucode_model;
    bit written[32];
    logic [17:0] entry[32];
    int writes = 0;

    function void write(int e, logic [17:0] value);
      written[e] = 1;
      entry[e]   = value;
      writes++;
    endfunction

    // A user algorithm from start must end at a last flag with every entry written
    function bit defined(int start);
      for (int e = start; e < 32; e++) begin
        if (!written[e]) return 0;
        if (entry[e][17]) return 1;
      end
      return 0;
    endfunction

    // Operations of one word: every operation of every element up to the last flag
    function int word_ops(int start);
      int ops = 0;
      for (int e = start; e < 32; e++) begin
        ops += int'(entry[e][9:8]) + 1;
        if (entry[e][17]) break;
      end
      return ops;
    endfunction

    // Transparent: first operation a read, no pause element, last write of polarity 0
    function bit transparent(int start);
      int last_write_polarity = 0;
      if (!defined(start)) return 0;
      if (entry[start][1]) return 0;
      for (int e = start; e < 32; e++) begin
        if (entry[e][16]) return 0;
        for (int j = 0; j <= int'(entry[e][9:8]); j++) begin
          if (entry[e][2*j+1]) last_write_polarity = int'(entry[e][2*j]);
        end
        if (entry[e][17]) break;
      end
      return last_write_polarity == 0;
    endfunction
  endclass

  // Smallest WATCHDOG value that the specification accepts, in bits 23:0
  localparam int WATCHDOG_LEAST = 64;

  function automatic bit watchdog_refused(logic [31:0] data);
    return int'(data[23:0]) < WATCHDOG_LEAST;
  endfunction

  function automatic bit weight_reg(int addr);
    return addr >= 'h100 && addr < 'h100 + 4 * (NUM_MEMS / 8) && addr % 4 == 0;
  endfunction

  function automatic bit config_target(int addr);
    if (addr % 4 != 0) return 0;
    if (addr >= 'h024 && addr <= 'h03C) return 1;
    if (weight_reg(addr)) return 1;
    if (addr >= 'h400 && addr < 'h480) return 1;
    return 0;
  endfunction

  function automatic bit groups_ok(logic [7:0] groups);
    if (groups == 8'h00) return 0;
    if (groups == 8'hFF) return 1;
    for (int g = NUM_GROUPS; g < 8; g++) if (groups[g]) return 0;
    return 1;
  endfunction

  // Longest in-field window in cycles for a window of w operations
  function automatic int window_bound(int w);
    return w + ((w >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD;
  endfunction

  // The INFIELD rules of the specification, with the mode off
  function automatic bit infield_valid(logic [63:0] w, ucode_model ucode);
    int alg = int'(w[58:57]);
    int start = int'(w[56:52]);
    int window = int'(w[51:42]);
    int period = int'(w[25:2]);
    int ops;
    if (w[59] || w[33:26] != 0 || w[1:0] != 0) return 0;
    if (alg != 2 && alg != 3) return 0;
    if (alg == 2 && start != 0) return 0;
    if (alg == 3 && !ucode.transparent(start)) return 0;
    ops = (alg == 2) ? 9 : ucode.word_ops(start);
    if (window < ops) return 0;
    if ((period >> $clog2(NUM_GROUPS)) < window_bound(window)) return 0;
    if (!groups_ok(w[41:34])) return 0;
    return 1;
  endfunction

  // The SIGNATURE rules of the specification: a memory of the build, a data chunk of the build
  // with no bit at or above MAX_WIDTH, or a key of algorithm 0, 1 or 3 whose start is zero
  // unless the algorithm is 3, with a background mask of the build and bits 47:16 clear
  function automatic bit signature_valid(logic [63:0] w);
    int chunk = int'(w[56:55]);
    logic [47:0] d = w[47:0];
    int alg = int'(d[15:14]);
    if (w[59:57] != 0) return 0;
    if (int'(w[54:48]) >= NUM_MEMS) return 0;
    if (chunk == 3) begin
      if (alg == 2) return 0;
      if (alg != 3 && d[13:9] != 0) return 0;
      if (d[8:0] == 0) return 0;
      for (int b = NUM_BG; b < 9; b++) if (d[b]) return 0;
      if (d[47:16] != 0) return 0;
      return 1;
    end
    if (chunk >= SIG_CHUNKS) return 0;
    for (int i = 0; i < 48; i++) if (48 * chunk + i >= MAX_WIDTH && d[i]) return 0;
    return 1;
  endfunction

  // Classify a command word as the specification's validation rules read
  function automatic expect_e classify(logic [63:0] w, ucode_model ucode, output rcode_e code);
    logic [3:0] op;
    logic [59:0] spare;
    int alg;
    int start;
    op = w[63:60];
    alg = int'(w[58:57]);
    start = int'(w[56:52]);
    code = RC_INVALID;
    case (op)
      4'h1: begin
        spare = w[59:0] & 60'h1;
        if (w[59]) spare[41] = w[41];
        if (spare != 0) return EXP_CODE;
        if (w[59] && int'(w[40:34]) >= NUM_MEMS) return EXP_CODE;
        if (!w[59] && !groups_ok(w[41:34])) return EXP_CODE;
        if (alg == 2) begin
          if (!w[51] || w[1]) return EXP_CODE;
        end else begin
          if (!w[51] && w[50:42] == 0) return EXP_CODE;
          for (int b = NUM_BG; b < 9; b++) if (w[42+b]) return EXP_CODE;
        end
        if (alg != 3 && start != 0) return EXP_CODE;
        if (alg == 3 && !ucode.defined(start)) return EXP_CODE;
        return EXP_RUN;
      end
      4'h2: begin
        if ((w[59:0] & ~(60'h7F << 34)) != 0) return EXP_CODE;
        if (int'(w[40:34]) >= NUM_MEMS) return EXP_CODE;
        return EXP_DIAG;
      end
      4'h3: begin
        if ((w[59:0] & ~(60'hFF << 34)) != 0) return EXP_CODE;
        if (!groups_ok(w[41:34])) return EXP_CODE;
        return EXP_ANALYZE;
      end
      4'h4: begin
        if (w[59:0] != 0) return EXP_CODE;
        return EXP_REPAIR;
      end
      4'h5, 4'h6: begin
        if (w[59:0] != 0) return EXP_CODE;
        return EXP_FUSE;
      end
      4'h7: begin
        if (!infield_valid(w, ucode)) return EXP_CODE;
        code = RC_OK;
        return EXP_INFIELD;
      end
      4'hA: begin
        if (w[47:32] != 0) return EXP_CODE;
        if (!config_target(int'(w[59:48]))) return EXP_CODE;
        if (weight_reg(int'(w[59:48]))) begin
          for (int j = 0; j < 8; j++) if (w[4*j+:4] == 0) return EXP_CODE;
        end
        if (int'(w[59:48]) == 'h02C && watchdog_refused(w[31:0])) return EXP_CODE;
        code = RC_OK;
        return EXP_CONFIG;
      end
      4'hB: begin
        if (!signature_valid(w)) return EXP_CODE;
        code = RC_OK;
        return EXP_SIGNATURE;
      end
      default: return EXP_CODE;
    endcase
  endfunction

  // RUN model: selection, budget, most-work group, largest fitting memory

  class run_model;
    int budget;
    int weight[NUM_MEMS];
    bit pending[NUM_MEMS];
    bit queued[NUM_MEMS];
    int fifo[NUM_GROUPS][$];
    int refusals[NUM_MEMS];
    int busy_mem[NUM_GROUPS];
    int busy_weight[NUM_GROUPS];
    int held[NUM_GROUPS];
    bit lost[NUM_GROUPS];
    // A microcode copy still to send, set by the link stand-in
    bit copying[NUM_GROUPS];
    bit first_job[NUM_GROUPS];
    int tested;
    int failed;
    int not_tested;
    bit aborted;
    bit over;
    bit active;
    outcome_e outcome[NUM_MEMS];
    int fails[NUM_MEMS];
    bit overflow[NUM_MEMS];
    // Signature-fail flag and the setting of the failing job, as the SIG registers show them
    bit sig_fail[NUM_MEMS];
    sig_key_t sig_key[NUM_MEMS];
    // The microcode was written since the failing signature job that set the flag
    bit sig_code_old[NUM_MEMS];

    function new();
      for (int m = 0; m < NUM_MEMS; m++) begin
        weight[m]  = reset_weight(m);
        outcome[m] = MO_NONE;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        busy_mem[g] = -1;
        held[g] = 0;
      end
    endfunction

    function void set_outcome(int m, outcome_e o, int f = 0, bit ovf = 0);
      outcome[m] = o;
      fails[m] = f;
      overflow[m] = ovf;
    endfunction

    function void start(bit by_mem, int mem, logic [NUM_GROUPS-1:0] groups, int run_budget,
                        alg_e alg = ALG_MARCH_C);
      budget = run_budget;
      tested = 0;
      failed = 0;
      not_tested = 0;
      aborted = 0;
      over = 0;
      active = 1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        fifo[g].delete();
        lost[g] = 0;
        first_job[g] = 1;
      end
      for (int m = 0; m < NUM_MEMS; m++) begin
        pending[m]  = by_mem ? (m == mem) : groups[m/CPG];
        queued[m]   = 0;
        refusals[m] = 0;
        // A memory without compare data never runs transparently
        if (pending[m] && alg == ALG_TRANSPARENT && !GEOM[m].compare) begin
          pending[m] = 0;
          not_tested++;
          set_outcome(m, MO_NOT_TESTED);
        end
        if (pending[m] && weight[m] > budget) begin
          pending[m] = 0;
          not_tested++;
          over = 1;
          set_outcome(m, MO_OVER_BUDGET);
        end
      end
    endfunction

    function int reserved();
      int sum = 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (busy_mem[g] >= 0) sum += busy_weight[g];
        sum += held[g];
      end
      return sum;
    endfunction

    function int work(int g);
      int sum = 0;
      for (int c = 0; c < CPG; c++) if (pending[g*CPG+c]) sum += words_of(g * CPG + c);
      return sum;
    endfunction

    // The memory a free group offers, or -1
    function int candidate(int g, int free);
      int best = -1;
      bit any_fresh = 0;
      for (int c = 0; c < CPG; c++) begin
        int m = g * CPG + c;
        if (pending[m] && !queued[m]) begin
          any_fresh = 1;
          if (weight[m] <= free && (best < 0 || words_of(m) > words_of(best))) best = m;
        end
      end
      if (any_fresh) return best;
      if (fifo[g].size() > 0 && weight[fifo[g][0]] <= free) return fifo[g][0];
      return -1;
    endfunction

    function bit pick(output int group, output int mem);
      int free = budget - reserved();
      int best_work = -1;
      group = -1;
      mem   = -1;
      if (!active) return 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int m;
        if (busy_mem[g] >= 0 || held[g] != 0 || lost[g] || copying[g]) continue;
        m = candidate(g, free);
        if (m < 0) continue;
        if (work(g) > best_work) begin
          best_work = work(g);
          group = g;
          mem = m;
        end
      end
      return group >= 0;
    endfunction

    // Returns whether the job should carry clear_log
    function bit dispatch(int m);
      int g = m / CPG;
      bit first = first_job[g];
      first_job[g] = 0;
      pending[m]   = 0;
      if (queued[m]) begin
        queued[m] = 0;
        void'(fifo[g].pop_front());
      end
      busy_mem[g] = m;
      busy_weight[g] = weight[m];
      return first;
    endfunction

    // A signature job sets the flag when it fails and clears it when it passes. A compare job
    // that passes or fails clears it when its setting covers the failing one, which a setting
    // of alg 3 does only while the microcode is unchanged since the job that set the flag. A
    // failing job that finds the flag set replaces the setting and keeps that mark.
    function void signature_result(int m, bit signature, jres_code_e code, job_t job);
      if (code != JR_PASS && code != JR_FAIL) return;
      if (signature) begin
        if (code == JR_FAIL) begin
          if (!sig_fail[m]) sig_code_old[m] = 0;
          sig_key[m] = '{alg: job.alg, start: job.start, bg_mask: job.bg_mask};
        end
        sig_fail[m] = (code == JR_FAIL);
      end else if (sig_key[m].alg == job.alg && sig_key[m].start == job.start &&
                   (sig_key[m].bg_mask & ~job.bg_mask) == 0 &&
                   !(sig_key[m].alg == ALG_USER && sig_code_old[m])) begin
        sig_fail[m] = 0;
      end
    endfunction

    function void code_written();
      for (int m = 0; m < NUM_MEMS; m++) sig_code_old[m] = 1;
    endfunction

    // A result of a job already given up is dropped. A signature job reports no fails.
    function void result(int g, jres_code_e code, int f, bit ovf, bit signature = 0,
                         job_t job = '0);
      int m = busy_mem[g];
      if (m < 0) return;
      busy_mem[g] = -1;
      signature_result(m, signature, code, job);
      if (signature) begin
        f   = 0;
        ovf = 0;
      end
      case (code)
        JR_PASS: begin
          tested++;
          set_outcome(m, MO_PASS, f, ovf);
        end
        JR_FAIL: begin
          tested++;
          failed++;
          set_outcome(m, MO_FAIL, f, ovf);
        end
        JR_REFUSED: begin
          refusals[m]++;
          if (refusals[m] <= BUSY_RETRIES) begin
            pending[m] = 1;
            queued[m]  = 1;
            fifo[g].push_back(m);
          end else begin
            not_tested++;
            set_outcome(m, MO_NOT_TESTED);
          end
        end
        JR_ABORTED: begin
          aborted = 1;
          set_outcome(m, MO_ABORTED);
        end
        default: begin
          not_tested++;
          set_outcome(m, MO_NOT_TESTED);
        end
      endcase
    endfunction

    // Its open job and remaining memories are not tested
    function void group_lost(int g);
      lost[g] = 1;
      if (busy_mem[g] >= 0) begin
        held[g] = busy_weight[g];
        not_tested++;
        set_outcome(busy_mem[g], MO_NOT_TESTED);
        busy_mem[g] = -1;
      end
      for (int c = 0; c < CPG; c++) begin
        if (pending[g*CPG+c]) begin
          pending[g*CPG+c] = 0;
          not_tested++;
          set_outcome(g * CPG + c, MO_NOT_TESTED);
        end
      end
      fifo[g].delete();
    endfunction

    function void abort_run();
      if (!active) return;
      aborted = 1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (busy_mem[g] >= 0) begin
          held[g] = busy_weight[g];
          set_outcome(busy_mem[g], MO_ABORTED);
          busy_mem[g] = -1;
        end
        fifo[g].delete();
      end
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (pending[m]) begin
          pending[m] = 0;
          queued[m]  = 0;
          not_tested++;
          set_outcome(m, MO_ABORTED);
        end
      end
    endfunction

    function bit finished();
      if (!active) return 1;
      for (int m = 0; m < NUM_MEMS; m++) if (pending[m]) return 0;
      for (int g = 0; g < NUM_GROUPS; g++) if (busy_mem[g] >= 0) return 0;
      return 1;
    endfunction

    function rcode_e code();
      if (aborted) return RC_ABORTED;
      if (over) return RC_OVER_BUDGET;
      if (not_tested != 0) return RC_NOT_TESTED;
      if (failed != 0) return RC_FAIL;
      return RC_OK;
    endfunction

    function logic [51:0] payload();
      logic [51:0] p = '0;
      p[51:44] = 8'(tested);
      p[43:36] = 8'(failed);
      p[35:28] = 8'(not_tested);
      return p;
    endfunction
  endclass

  // Repair image model: what the scheduler writes into the image, from the specification

  // Allocation of an entry, as a job carries it
  function automatic repair_t allocation(image_t e);
    repair_t r = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      r.rows[i].used = e.rows[i].state.used;
      r.rows[i].defective = e.rows[i].state.defective;
      r.rows[i].row = e.rows[i].row;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      r.cols[i].used = e.cols[i].state.used;
      r.cols[i].defective = e.cols[i].state.defective;
      r.cols[i].bit_index = e.cols[i].bit_index;
    end
    return r;
  endfunction

  // Take a job's allocation: used and defective flags, and the line of a spare newly used
  function automatic image_t take_allocation(image_t e, repair_t r);
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (r.rows[i].used && !e.rows[i].state.used) e.rows[i].row = r.rows[i].row;
      e.rows[i].state.used = r.rows[i].used;
      e.rows[i].state.defective = r.rows[i].defective;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (r.cols[i].used && !e.cols[i].state.used) e.cols[i].bit_index = r.cols[i].bit_index;
      e.cols[i].state.used = r.cols[i].used;
      e.cols[i].state.defective = r.cols[i].defective;
    end
    return e;
  endfunction

  // Add the setting of a failing RUN job to the failing settings: March C and transparent to
  // their flags, alg 1 and 3 to the used slot of the same algorithm, start and pause, else to
  // the lowest unused slot, else to the lost flag. Alg 1 keeps start zero.
  function automatic settings_t add_setting(settings_t f, job_t job);
    int start = (job.alg == ALG_MARCH_9N) ? 0 : int'(job.start);
    case (job.alg)
      ALG_MARCH_C: begin
        f.march_c = 1;
        f.march_c_bg |= job.bg_mask;
        return f;
      end
      ALG_TRANSPARENT: begin
        f.transparent = 1;
        return f;
      end
      default: ;
    endcase
    for (int s = 0; s < 2; s++) begin
      if (f.slots[s].used && f.slots[s].key.user == (job.alg == ALG_USER) &&
          int'(f.slots[s].key.start) == start && f.slots[s].key.pause == job.pause) begin
        f.slots[s].bg_mask |= job.bg_mask;
        return f;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (!f.slots[s].used) begin
        f.slots[s].used = 1;
        f.slots[s].key.user = (job.alg == ALG_USER);
        f.slots[s].key.start = UCODE_AW'(start);
        f.slots[s].key.pause = job.pause;
        f.slots[s].bg_mask = job.bg_mask;
        return f;
      end
    end
    f.lost = 1;
    return f;
  endfunction

  // A RUN's job that passed or failed
  function automatic image_t run_result(image_t e, bit failed, verdict_e v, repair_t r, job_t job);
    e = take_allocation(e, r);
    if (v > e.verdict) e.verdict = v;
    e.tested   = 1;
    e.analysed = 0;
    if (failed) e.failing = add_setting(e.failing, job);
    return e;
  endfunction

  // Re-test passes of a round: March C, slot 0, slot 1
  localparam int RETEST_PASSES = 3;

  // A slot of alg 3 that a microcode write made stale is not re-tested
  function automatic bit slot_retested(settings_t f, logic [1:0] stale, int s);
    return f.slots[s].used && !(f.slots[s].key.user && stale[s]);
  endfunction

  function automatic bit holds_pass(settings_t f, int pass, logic [1:0] stale = '0);
    return (pass == 0) ? f.march_c : slot_retested(f, stale, pass - 1);
  endfunction

  function automatic bit holds_retest(settings_t f, logic [1:0] stale = '0);
    return f.march_c || slot_retested(f, stale, 0) || slot_retested(f, stale, 1);
  endfunction

  // The job of a re-test pass, from the memory's setting for the pass
  function automatic job_t retest_job(image_t e, int pass);
    job_t j = '0;
    if (pass == 0) begin
      j.alg = ALG_MARCH_C;
      j.bg_mask = e.failing.march_c_bg;
    end else begin
      j.alg = e.failing.slots[pass-1].key.user ? ALG_USER : ALG_MARCH_9N;
      j.start = e.failing.slots[pass-1].key.start;
      j.pause = e.failing.slots[pass-1].key.pause;
      j.bg_mask = e.failing.slots[pass-1].bg_mask;
    end
    j.kept = allocation(e);
    return j;
  endfunction

  // The repair unit's shift: analysed repairable memories take their allocation into the chain,
  // except those whose signature failed
  function automatic image_t shifted(image_t e, bit held = 0);
    if (!(e.analysed && e.verdict == VD_REPAIRABLE) || held) return e;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      e.rows[i].state.chain_used = e.rows[i].state.used;
      e.rows[i].state.chain_defective = e.rows[i].state.defective;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      e.cols[i].state.chain_used = e.cols[i].state.used;
      e.cols[i].state.chain_defective = e.cols[i].state.defective;
    end
    return e;
  endfunction

  // A memory whose signature failed reads unrepairable, with the signature bit
  function automatic logic [63:0] verdict_record(int m, image_t e, bit repaired, bit sig = 0);
    logic [63:0] r = '0;
    r[63:60] = REC_VERDICT;
    r[59:53] = 7'(m);
    r[52:51] = sig ? VD_UNREPAIRABLE : e.tested ? e.verdict : VD_CLEAN;
    r[34] = sig;
    r[50] = e.tested;
    r[49] = e.analysed;
    r[48] = repaired;
    r[44] = e.failing.march_c;
    r[46] = e.failing.transparent;
    r[43:35] = 9'(e.failing.march_c_bg);
    for (int s = 0; s < 2; s++) begin
      if (!e.failing.slots[s].used) continue;
      r[e.failing.slots[s].key.user ? 47 : 45] = 1;
      r[43:35] |= 9'(e.failing.slots[s].bg_mask);
    end
    if (e.failing.transparent) r[43:35] |= 9'((1 << NUM_BG) - 1);
    r[33] = e.failing.lost;
    return r;
  endfunction

  function automatic logic [63:0] spare_record(int m, bit column, int index, spare_state_t s,
                                               int line);
    logic [63:0] r = '0;
    r[63:60] = REC_SPARE;
    r[59:53] = 7'(m);
    r[52] = column;
    r[51] = 1'(index);
    r[50:45] = s;
    r[13:0] = 14'(line);
    return r;
  endfunction

  // Random allocation for a failing job, lines within the memory
  function automatic repair_t random_repair(int m, repair_t kept);
    repair_t r = kept;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (!r.rows[i].used && $urandom_range(1)) begin
        r.rows[i].used = 1;
        r.rows[i].row  = RADDR_W'($urandom);
      end
      if ($urandom_range(7) == 0) r.rows[i].defective = 1;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (!r.cols[i].used && $urandom_range(1)) begin
        r.cols[i].used = 1;
        r.cols[i].bit_index = BIT_W'($urandom_range(GEOM[m].width - 1));
      end
      if ($urandom_range(7) == 0) r.cols[i].defective = 1;
    end
    return r;
  endfunction

  // Random failing settings with at least one setting to re-test, as RUNs could leave them
  function automatic slot_t random_slot();
    slot_t s = '0;
    s.used = 1;
    s.key.user = 1'($urandom);
    s.key.start = s.key.user ? UCODE_AW'($urandom_range(3, 6)) : '0;
    s.key.pause = PAUSE_W'($urandom_range(1000, 2));
    s.bg_mask = NUM_BG'($urandom_range((1 << NUM_BG) - 1, 1));
    return s;
  endfunction

  function automatic settings_t random_settings();
    settings_t f = '0;
    f.march_c = 1'($urandom);
    if (f.march_c) f.march_c_bg = NUM_BG'($urandom_range((1 << NUM_BG) - 1, 1));
    f.transparent = ($urandom_range(3) == 0);
    if ($urandom_range(1)) begin
      f.slots[0] = random_slot();
      if ($urandom_range(1)) begin
        f.slots[1] = random_slot();
        while (f.slots[1].key == f.slots[0].key) f.slots[1] = random_slot();
        f.lost = ($urandom_range(3) == 0);
      end
    end
    if (!holds_retest(f)) begin
      f.march_c = 1;
      f.march_c_bg = NUM_BG'($urandom_range((1 << NUM_BG) - 1, 1));
    end
    return f;
  endfunction

  // Random image entry, as fuses and earlier commands could leave it
  function automatic image_t random_entry_image(int m);
    image_t e = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      e.rows[i].state = 6'($urandom);
      e.rows[i].row   = RADDR_W'($urandom);
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      e.cols[i].state = 6'($urandom);
      e.cols[i].bit_index = BIT_W'($urandom_range(GEOM[m].width - 1));
    end
    e.tested   = 1'($urandom);
    e.verdict  = e.tested ? verdict_e'($urandom) : VD_CLEAN;
    e.analysed = 1'($urandom);
    if (e.verdict != VD_CLEAN) e.failing = random_settings();
    return e;
  endfunction

endpackage
