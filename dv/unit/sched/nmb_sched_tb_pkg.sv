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
    EXP_CONFIG
  } expect_e;

  class ucode_model;
    bit written[32];
    logic [17:0] entry[32];

    function void write(int e, logic [17:0] value);
      written[e] = 1;
      entry[e]   = value;
    endfunction

    // A user algorithm from start must end at a last flag with every entry written
    function bit defined(int start);
      for (int e = start; e < 32; e++) begin
        if (!written[e]) return 0;
        if (entry[e][17]) return 1;
      end
      return 0;
    endfunction
  endclass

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
        spare = w[59:0] & 60'h3;
        if (w[59]) spare[41] = w[41];
        if (spare != 0) return EXP_CODE;
        if (w[59] && int'(w[40:34]) >= NUM_MEMS) return EXP_CODE;
        if (!w[59] && !groups_ok(w[41:34])) return EXP_CODE;
        if (alg == 2) begin
          if (!w[51]) return EXP_CODE;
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
        code = RC_NOT_AVAILABLE;
        return EXP_CODE;
      end
      4'h4, 4'h5, 4'h6: begin
        if (w[59:0] != 0) return EXP_CODE;
        code = RC_NOT_AVAILABLE;
        return EXP_CODE;
      end
      4'h7: begin
        if (w[59] || w[33:26] != 0 || w[1:0] != 0) return EXP_CODE;
        if (alg != 3 && start != 0) return EXP_CODE;
        if (alg == 3 && !ucode.defined(start)) return EXP_CODE;
        code = RC_NOT_AVAILABLE;
        return EXP_CODE;
      end
      4'hA: begin
        if (w[47:32] != 0) return EXP_CODE;
        if (!config_target(int'(w[59:48]))) return EXP_CODE;
        if (weight_reg(int'(w[59:48]))) begin
          for (int j = 0; j < 8; j++) if (w[4*j+:4] == 0) return EXP_CODE;
        end
        code = RC_OK;
        return EXP_CONFIG;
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
    // Whether the group's log still holds the count and flag of the memory's last job
    bit logged[NUM_MEMS];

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

    function void start(bit by_mem, int mem, logic [NUM_GROUPS-1:0] groups, int run_budget);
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
        if (busy_mem[g] >= 0 || held[g] != 0 || lost[g]) continue;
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
      if (first) for (int c = 0; c < CPG; c++) logged[g*CPG+c] = 0;
      pending[m] = 0;
      if (queued[m]) begin
        queued[m] = 0;
        void'(fifo[g].pop_front());
      end
      busy_mem[g] = m;
      busy_weight[g] = weight[m];
      return first;
    endfunction

    // A result of a job already given up is dropped
    function void result(int g, jres_code_e code, int f, bit ovf);
      int m = busy_mem[g];
      if (m < 0) return;
      busy_mem[g] = -1;
      case (code)
        JR_PASS: begin
          tested++;
          set_outcome(m, MO_PASS, f, ovf);
          logged[m] = 1;
        end
        JR_FAIL: begin
          tested++;
          failed++;
          set_outcome(m, MO_FAIL, f, ovf);
          logged[m] = 1;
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

    // DIAG completion payload without the entry count
    function logic [51:0] diag_payload(int m);
      logic [51:0] p = '0;
      p[43] = logged[m] && overflow[m];
      p[42:27] = logged[m] ? 16'(fails[m]) : 16'd0;
      p[26:23] = outcome[m];
      return p;
    endfunction

    function logic [51:0] payload();
      logic [51:0] p = '0;
      p[51:44] = 8'(tested);
      p[43:36] = 8'(failed);
      p[35:28] = 8'(not_tested);
      return p;
    endfunction
  endclass

endpackage
