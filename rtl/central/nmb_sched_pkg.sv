// Scheduler definitions

package nmb_sched_pkg;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  // Count words per memory and per group
  // verilator lint_off UNUSEDSIGNAL
  // The index is an elaboration-time integer, of which only the low bits select a memory.
  function automatic int unsigned mem_words(int unsigned mem);
    return geom_words(GEOM[mem]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned group_words(int unsigned group);
    int unsigned sum;
    sum = 0;
    for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
      sum += mem_words(group * COLLARS_PER_GROUP + c);
    end
    return sum;
  endfunction

  function automatic int unsigned most_group_words();
    int unsigned most;
    most = 0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (group_words(g) > most) most = group_words(g);
    end
    return most;
  endfunction

  function automatic int unsigned most_mem_words();
    int unsigned most;
    most = 0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (mem_words(m) > most) most = mem_words(m);
    end
    return most;
  endfunction

  localparam int unsigned WORK_W = $clog2(most_group_words() + 1);
  localparam int unsigned WORDS_W = $clog2(most_mem_words() + 1);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PENDING_W = 8;

  // Operations of one word of transparent March C
  localparam int unsigned TRANSPARENT_WORD_OPS = 9;

  // Shift that divides the period among the groups
  localparam int unsigned GROUP_SHIFT = $clog2(NUM_GROUPS);

  typedef logic [COLLARS_PER_GROUP-1:0][COLLAR_W-1:0] order_t;
  typedef logic [COLLARS_PER_GROUP-1:0][WORDS_W-1:0] word_list_t;

  function automatic word_list_t group_word_list(int unsigned group);
    word_list_t list;
    for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
      list[c] = WORDS_W'(mem_words(group * COLLARS_PER_GROUP + c));
    end
    return list;
  endfunction

  // Rank the collars of a group from the largest memory down, ties to the lower collar
  function automatic order_t size_order(int unsigned group);
    order_t order;
    logic [COLLARS_PER_GROUP-1:0] taken;
    logic found;
    logic [COLLAR_W-1:0] best;
    int unsigned best_words;
    taken = '0;
    for (int unsigned r = 0; r < COLLARS_PER_GROUP; r++) begin
      found = 1'b0;
      best = '0;
      best_words = 0;
      for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
        if (!taken[c] && (!found || mem_words(group * COLLARS_PER_GROUP + c) > best_words)) begin
          found = 1'b1;
          best = COLLAR_W'(c);
          best_words = mem_words(group * COLLARS_PER_GROUP + c);
        end
      end
      taken[best] = 1'b1;
      order[r] = best;
    end
    return order;
  endfunction

  // Decode the addresses of the scheduler's registers
  typedef enum logic [3:0] {
    CR_NONE,
    CR_BUDGET,
    CR_PAUSE,
    CR_WATCHDOG,
    CR_FUSE_PROG,
    CR_FUSE_SENSE,
    CR_FUSE_RETRY,
    CR_FAULT,
    CR_FUSE_STATUS,
    CR_WEIGHT,
    CR_RESULT,
    CR_UCODE,
    CR_SIG
  } cfg_reg_e;

  localparam int unsigned WEIGHT_WORDS = NUM_MEMS / 8;

  function automatic cfg_reg_e cfg_reg(logic [PADDR_W-1:0] addr);
    logic [PADDR_W-3:0] word;
    word = addr[PADDR_W-1:2];
    if (addr[1:0] != 2'b00) return CR_NONE;
    if (addr == REG_BUDGET) return CR_BUDGET;
    if (addr == REG_PAUSE) return CR_PAUSE;
    if (addr == REG_WATCHDOG) return CR_WATCHDOG;
    if (addr == REG_FUSE_PROG) return CR_FUSE_PROG;
    if (addr == REG_FUSE_SENSE) return CR_FUSE_SENSE;
    if (addr == REG_FUSE_RETRY) return CR_FUSE_RETRY;
    if (addr == REG_FAULT) return CR_FAULT;
    if (addr == REG_FUSE_STATUS) return CR_FUSE_STATUS;
    if (word >= REG_WEIGHT_BASE[PADDR_W-1:2] &&
        word < REG_WEIGHT_BASE[PADDR_W-1:2] + (PADDR_W - 2)'(WEIGHT_WORDS))
      return CR_WEIGHT;
    if (word >= REG_RESULT_BASE[PADDR_W-1:2] &&
        word < REG_RESULT_BASE[PADDR_W-1:2] + (PADDR_W - 2)'(NUM_MEMS))
      return CR_RESULT;
    if (word >= REG_UCODE_BASE[PADDR_W-1:2] &&
        word < REG_UCODE_BASE[PADDR_W-1:2] + (PADDR_W - 2)'(UCODE_DEPTH))
      return CR_UCODE;
    if (word >= REG_SIG_BASE[PADDR_W-1:2] &&
        word < REG_SIG_BASE[PADDR_W-1:2] + (PADDR_W - 2)'(NUM_MEMS))
      return CR_SIG;
    return CR_NONE;
  endfunction

  // Refuse a WEIGHT word with a zero field
  function automatic logic weights_nonzero(logic [31:0] data);
    logic ok;
    ok = 1'b1;
    for (int unsigned j = 0; j < 8; j++) begin
      if (data[4*j+:4] == 4'd0) ok = 1'b0;
    end
    return ok;
  endfunction

  // Refuse a WATCHDOG value below the minimum
  function automatic logic watchdog_allowed(logic [WATCHDOG_W-1:0] limit);
    return limit >= WATCHDOG_W'(WATCHDOG_MIN);
  endfunction

  // Decoded command
  typedef enum logic [2:0] {
    ACT_FINISH,
    ACT_RUN,
    ACT_DIAG,
    ACT_CONFIG,
    ACT_REPAIR,
    ACT_INFIELD,
    ACT_SIGNATURE
  } action_e;

  typedef struct packed {
    action_e               action;
    rcode_e                code;
    logic                  by_mem;
    logic                  misr;
    alg_e                  alg;
    logic [UCODE_AW-1:0]   start;
    logic [NUM_BG-1:0]     bg_mask;
    logic [NUM_GROUPS-1:0] groups;
    logic [MEM_W-1:0]      mem;
    logic [BUDGET_W-1:0]   budget;
    logic [PAUSE_W-1:0]    pause;
    logic [PADDR_W-1:0]    reg_addr;
    logic [31:0]           reg_data;
    logic [WINDOW_W-1:0]   window;
    logic [WORD_OPS_W-1:0] word_ops;
    logic [PERIOD_W-1:0]   period;
  } dcmd_t;

  // Memories without compare data, which always run in signature mode
  function automatic logic [NUM_MEMS-1:0] no_compare_table();
    logic [NUM_MEMS-1:0] table_value;
    for (int unsigned m = 0; m < NUM_MEMS; m++) table_value[m] = !GEOM[m].compare;
    return table_value;
  endfunction

  localparam logic [NUM_MEMS-1:0] NO_COMPARE = no_compare_table();

  // Bits of a signature chunk at or above the widest word, which a SIGNATURE must leave clear
  function automatic logic [SIG_CHUNK_W-1:0] sig_chunk_over(int unsigned chunk);
    logic [SIG_CHUNK_W-1:0] over;
    for (int unsigned i = 0; i < SIG_CHUNK_W; i++) over[i] = (chunk * SIG_CHUNK_W + i >= MAX_WIDTH);
    return over;
  endfunction

  // One SIG table entry: the signature-fail flag and the setting of the failing job
  typedef struct packed {
    logic     fail;
    sig_key_t key;
  } sig_entry_t;

  // A compare job's setting covers a failing one with the same algorithm and start and a
  // background mask that contains the failing mask
  function automatic logic sig_covered(sig_key_t failing, sig_key_t job);
    return (failing.alg == job.alg) && (failing.start == job.start) &&
        ((failing.bg_mask & ~job.bg_mask) == '0);
  endfunction

  // Setting of one failing RUN job, as it merges into the failing settings
  typedef struct packed {
    alg_e                alg;
    logic [UCODE_AW-1:0] start;
    logic [PAUSE_W-1:0]  pause;
    logic [NUM_BG-1:0]   bg_mask;
  } job_setting_t;

  // Re-test passes of a REPAIR SOFT round, in their order
  typedef enum logic [1:0] {
    RT_MARCH_C = 2'd0,
    RT_SLOT_0  = 2'd1,
    RT_SLOT_1  = 2'd2
  } retest_pass_e;

  // One RESULT table entry
  typedef struct packed {
    logic [JOB_FAILS_W-1:0] fails;
    logic                   overflow;
    outcome_e               outcome;
  } result_t;

  // Proposals of the pick pipeline
  typedef struct packed {
    logic                valid;
    logic [GROUP_W-1:0]  group;
    logic [COLLAR_W-1:0] collar;
    logic                from_fifo;
    logic [WORK_W-1:0]   work;
    logic [WORDS_W-1:0]  words;
    logic [WEIGHT_W-1:0] weight;
  } pick_t;

  typedef struct packed {
    logic                valid;
    logic [GROUP_W-1:0]  group;
    logic [COLLAR_W-1:0] collar;
    logic                from_fifo;
    logic [WORDS_W-1:0]  words;
  } retire_t;

  // Counts of one RUN
  typedef struct packed {
    logic [COUNT_W-1:0] tested;
    logic [COUNT_W-1:0] failed;
    logic [COUNT_W-1:0] not_tested;
    logic               aborted;
    logic               over_budget;
  } tally_t;

endpackage
