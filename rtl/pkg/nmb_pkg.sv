// Shared definitions

package nmb_pkg;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;

  // Index widths
  localparam int unsigned COLLAR_W = (COLLARS_PER_GROUP > 1) ? $clog2(COLLARS_PER_GROUP) : 1;
  localparam int unsigned GROUP_W  = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned MEM_W    = $clog2(NUM_MEMS);
  localparam int unsigned BIT_W    = $clog2(MAX_WIDTH);
  localparam int unsigned RADDR_W  = BANK_W + ROW_W;

  // Field widths
  localparam int unsigned BG_W        = 4;
  localparam int unsigned ELEM_W      = 5;
  localparam int unsigned OPIDX_W     = 2;
  localparam int unsigned EPOCH_W     = 2;
  localparam int unsigned UCODE_DEPTH = 32;
  localparam int unsigned UCODE_AW    = 5;
  localparam int unsigned PAUSE_W     = 24;
  localparam int unsigned WEIGHT_W    = 4;
  localparam int unsigned BUDGET_W    = 8;
  localparam int unsigned JOB_FAILS_W = 16;

  // Fail log record count width
  localparam int unsigned LOG_COUNT_W = 8;

  // Host queues
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned RES_DEPTH = 32;

  // Defaults
  localparam int unsigned DEFAULT_BUDGET = 24;
  localparam int unsigned DEFAULT_PAUSE  = 2_000_000;

  // Cycles from the reset ports to every unit, one root and one leaf flop
  localparam int unsigned RESET_DELAY = 2;

  // Collar enter wait before a refusal, in cycles
  localparam int unsigned ENTER_WAIT = 16;

  // Engine progress limit. A smaller limit could give up before an enter answer that takes
  // ENTER_WAIT cycles plus the bus delays, so writes below WATCHDOG_MIN are refused.
  localparam int unsigned WATCHDOG_W   = 24;
  localparam int unsigned WATCHDOG_MIN = 64;

  // In-field window bound: W + ((W >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD cycles
  localparam int unsigned SAVE_WAIT_LOG2  = 3;
  localparam int unsigned WINDOW_OVERHEAD = 64;

  // In-field fields and time base
  localparam int unsigned TIME_W     = 32;
  localparam int unsigned WINDOW_W   = 10;
  localparam int unsigned PERIOD_W   = 24;
  localparam int unsigned WORD_OPS_W = 8;

  // Cycles from the INFIELD decode to group 0's first window
  localparam int unsigned INFIELD_START_DELAY = 4096;

  // Data words and addresses
  typedef logic [MAX_WIDTH-1:0] word_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } maddr_t;

  // ---------------------------------------------------------------------------
  // March instruction
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ORD_UP     = 2'd0,
    ORD_DOWN   = 2'd1,
    ORD_EITHER = 2'd2
  } order_e;

  typedef enum logic [1:0] {
    PAT_SOLID   = 2'd0,
    PAT_CHECKER = 2'd1,
    PAT_ROW     = 2'd2,
    PAT_COL     = 2'd3
  } pattern_e;

  typedef struct packed {
    logic write;
    logic polarity;
  } mop_t;

  // ops[0] is applied first, op_count holds the operation count minus one
  typedef struct packed {
    logic           last;
    logic           pause;
    order_e         order;
    logic           col_fast;
    logic           complement;
    pattern_e       pattern;
    logic [1:0]     op_count;
    mop_t [3:0]     ops;
  } instr_t;

  localparam int unsigned INSTR_W = $bits(instr_t);

  typedef enum logic [1:0] {
    ALG_MARCH_C     = 2'd0,
    ALG_MARCH_9N    = 2'd1,
    ALG_TRANSPARENT = 2'd2,
    ALG_USER        = 2'd3
  } alg_e;

  // ---------------------------------------------------------------------------
  // Group to collar forward bus
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    TOP_IDLE   = 3'd0,
    TOP_READ   = 3'd1,
    TOP_WRITE  = 3'd2,
    TOP_SAVE   = 3'd3,
    TOP_CHECK  = 3'd4,
    TOP_STATUS = 3'd5,
    TOP_ENTER  = 3'd6,
    TOP_EXIT   = 3'd7
  } top_e;

  typedef struct packed {
    pattern_e          pattern;
    logic [BG_W-1:0]   bg;
    logic              polarity;
    logic              transparent;
    logic              signature;
  } desc_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [ELEM_W-1:0]  element;
    logic [BG_W-1:0]    bg;
    logic [OPIDX_W-1:0] op_index;
    maddr_t             addr;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Collar to group return bus
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RK_READ   = 3'd0,
    RK_SAVED  = 3'd1,
    RK_CHECK  = 3'd2,
    RK_STATUS = 3'd3,
    RK_GRANT  = 3'd4,
    RK_REFUSE = 3'd5,
    RK_EXITED = 3'd6
  } rkind_e;

  // Repair state of one memory, as held by its collar
  typedef struct packed {
    logic               used;
    logic               defective;
    logic [RADDR_W-1:0] row;
  } spare_row_t;

  typedef struct packed {
    logic             used;
    logic             defective;
    logic [BIT_W-1:0] bit_index;
  } spare_col_t;

  typedef struct packed {
    spare_row_t [SPARE_ROWS-1:0] rows;
    spare_col_t [SPARE_COLS-1:0] cols;
  } repair_t;

  localparam int unsigned REPAIR_W = $bits(repair_t);

  // Redundancy verdict, ordered from best to worst
  typedef enum logic [1:0] {
    VD_CLEAN        = 2'd0,
    VD_REPAIRABLE   = 2'd1,
    VD_EXHAUSTED    = 2'd2,
    VD_UNREPAIRABLE = 2'd3
  } verdict_e;

  // ---------------------------------------------------------------------------
  // Signature mode
  // ---------------------------------------------------------------------------

  // The MISR is as wide as the widest word. Its expected and last signatures
  // travel in chunks of the fail map's chunk width, and the setting key is a
  // chunk of its own.
  localparam int unsigned MISR_W        = MAX_WIDTH;
  localparam int unsigned SIG_CHUNK_W   = 48;
  localparam int unsigned SIG_CHUNKS    = (MISR_W + SIG_CHUNK_W - 1) / SIG_CHUNK_W;
  localparam int unsigned SIG_CHUNK_IDX_W = 2;
  localparam logic [SIG_CHUNK_IDX_W-1:0] SIG_KEY_CHUNK = 2'd3;

  // Feedback terms of the MISR polynomial below x^MISR_W, bit i for x^i.
  // Widths other than the builds' serve the proofs.
  localparam int unsigned MISR_TAPS_MAX_W = 144;

  function automatic logic [MISR_W-1:0] misr_taps(int unsigned width);
    logic [MISR_TAPS_MAX_W-1:0] taps;
    taps = '0;
    taps[0] = 1'b1;
    case (width)
      144: begin
        taps[143] = 1'b1;
        taps[75]  = 1'b1;
        taps[74]  = 1'b1;
      end
      72: begin
        taps[66] = 1'b1;
        taps[25] = 1'b1;
        taps[19] = 1'b1;
      end
      16: begin
        taps[14] = 1'b1;
        taps[13] = 1'b1;
        taps[11] = 1'b1;
      end
      8: begin
        taps[6] = 1'b1;
        taps[5] = 1'b1;
        taps[4] = 1'b1;
      end
      4: taps[3] = 1'b1;
      default: taps = '0;
    endcase
    return taps[MISR_W-1:0];
  endfunction

  localparam logic [MISR_W-1:0] MISR_TAPS = misr_taps(MISR_W);

  // Fold one read answer into the signature
  function automatic logic [MISR_W-1:0] misr_fold(logic [MISR_W-1:0] signature,
                                                  logic [MISR_W-1:0] answer);
    logic [MISR_W-1:0] shifted;
    shifted = signature << 1;
    if (signature[MISR_W-1]) shifted = shifted ^ MISR_TAPS;
    return shifted ^ answer;
  endfunction

  // Fail points that one analysis can hold
  localparam int unsigned CAM_DEPTH = 2 * SPARE_ROWS * SPARE_COLS;

  // ---------------------------------------------------------------------------
  // Fail stream and log
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    maddr_t              addr;
    word_t               map;
    logic [ELEM_W-1:0]   element;
    logic [BG_W-1:0]     bg;
  } fail_t;

  typedef struct packed {
    logic [COLLAR_W-1:0]    collar;
    maddr_t                 addr;
    word_t                  map;
    logic [LOG_COUNT_W-1:0] count;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
  } log_entry_t;

  // ---------------------------------------------------------------------------
  // Jobs between the centre and a group
  // ---------------------------------------------------------------------------

  // kept: the memory's allocation from the repair image, the analysis starts from it
  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    alg_e                alg;
    logic [UCODE_AW-1:0] start;
    logic [NUM_BG-1:0]   bg_mask;
    logic [PAUSE_W-1:0]  pause;
    logic                clear_log;
    logic                signature;
    repair_t             kept;
  } job_t;

  typedef enum logic [2:0] {
    JR_PASS        = 3'd0,
    JR_FAIL        = 3'd1,
    JR_REFUSED     = 3'd2,
    JR_ABORTED     = 3'd3,
    JR_CHECK_ERROR = 3'd4,
    JR_INVALID     = 3'd5,
    JR_NO_SIGNATURE = 3'd6
  } jres_code_e;

  // repair: the allocation after the job's analysis, valid with JR_PASS and JR_FAIL of a
  // compare job. signature: the job ran in signature mode, and JR_PASS and JR_FAIL are
  // the outcome of its signature compare
  typedef struct packed {
    logic [COLLAR_W-1:0]    collar;
    jres_code_e             code;
    logic                   signature;
    logic [JOB_FAILS_W-1:0] fails;
    logic                   overflow;
    verdict_e               verdict;
    repair_t                repair;
  } jres_t;

  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    logic [LOG_AW-1:0]   from;
  } diag_req_t;

  // overflow, fails: the log's own flag and count of the requested memory
  typedef struct packed {
    logic                   found;
    logic [LOG_AW-1:0]      index;
    log_entry_t             entry;
    logic                   overflow;
    logic [JOB_FAILS_W-1:0] fails;
  } diag_rsp_t;

  typedef struct packed {
    logic [UCODE_AW-1:0] entry;
    instr_t              instr;
  } ucode_wr_t;

  // Setting key of an expected signature
  typedef struct packed {
    alg_e                alg;
    logic [UCODE_AW-1:0] start;
    logic [NUM_BG-1:0]   bg_mask;
  } sig_key_t;

  // SIGNATURE chunk write. chunk: 0 .. SIG_CHUNKS-1 signature bits 48c+47 .. 48c, or
  // SIG_KEY_CHUNK with the key in the low bits of data
  typedef struct packed {
    logic [COLLAR_W-1:0]        collar;
    logic [SIG_CHUNK_IDX_W-1:0] chunk;
    logic [SIG_CHUNK_W-1:0]     data;
  } sig_wr_t;

  // Fetch of one chunk of a memory's last signature
  typedef struct packed {
    logic [COLLAR_W-1:0]        collar;
    logic [SIG_CHUNK_IDX_W-1:0] chunk;
  } sig_req_t;

  // valid: the last signature is valid. matched: it was compared and equal. data is
  // zero when valid is clear
  typedef struct packed {
    logic                       valid;
    logic                       matched;
    logic [SIG_CHUNK_IDX_W-1:0] chunk;
    logic [SIG_CHUNK_W-1:0]     data;
  } sig_rsp_t;

  // In-field start for one group. first: its first window on the time base
  typedef struct packed {
    alg_e                  alg;
    logic [UCODE_AW-1:0]   start;
    logic [WINDOW_W-1:0]   window;
    logic [WORD_OPS_W-1:0] word_ops;
    logic [PERIOD_W-1:0]   period;
    logic [TIME_W-1:0]     first;
  } infield_t;

  // In-field fail event: the first fail since the last report, and the fails merged into it
  typedef struct packed {
    logic [COLLAR_W-1:0]    collar;
    maddr_t                 addr;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
    logic [LOG_COUNT_W-1:0] count;
  } event_t;

  // Link message kinds and payloads
  localparam int unsigned KIND_W = 3;

  typedef enum logic [KIND_W-1:0] {
    DN_JOB       = 3'd0,
    DN_DIAG_REQ  = 3'd1,
    DN_UCODE     = 3'd2,
    DN_INFIELD   = 3'd3,
    DN_SIGNATURE = 3'd4,
    DN_SIG_FETCH = 3'd5
  } dn_kind_e;

  typedef enum logic [KIND_W-1:0] {
    UP_RESULT    = 3'd0,
    UP_DIAG      = 3'd1,
    UP_EVENT     = 3'd2,
    UP_SIGNATURE = 3'd3
  } up_kind_e;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int unsigned DN_W = max2(max2(max2($bits(job_t), $bits(diag_req_t)),
                                          max2($bits(ucode_wr_t), $bits(infield_t))),
                                     max2($bits(sig_wr_t), $bits(sig_req_t)));
  localparam int unsigned UP_W = max2(max2($bits(jres_t), $bits(diag_rsp_t)),
                                     max2($bits(event_t), $bits(sig_rsp_t)));

  // ---------------------------------------------------------------------------
  // Command words
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OP_RUN          = 4'h1,
    OP_DIAG         = 4'h2,
    OP_ANALYZE      = 4'h3,
    OP_REPAIR_SOFT  = 4'h4,
    OP_FUSE_PROGRAM = 4'h5,
    OP_FUSE_LOAD    = 4'h6,
    OP_INFIELD      = 4'h7,
    OP_STATUS       = 4'h8,
    OP_ABORT        = 4'h9,
    OP_CONFIG       = 4'hA,
    OP_SIGNATURE    = 4'hB
  } opcode_e;

  // Command word fields, lowest bit and width. Fields of different commands
  // share bits, so the word is read through these and not through one struct.
  localparam int unsigned CF_OP_LSB      = 60;
  localparam int unsigned CF_OP_W        = 4;
  localparam int unsigned CF_BY_MEM      = 59;
  localparam int unsigned CF_ALG_LSB     = 57;
  localparam int unsigned CF_ALG_W       = 2;
  localparam int unsigned CF_START_LSB   = 52;
  localparam int unsigned CF_START_W     = 5;
  localparam int unsigned CF_BG_ALL      = 51;
  localparam int unsigned CF_BG_LSB      = 42;
  localparam int unsigned CF_BG_W        = 9;
  localparam int unsigned CF_WINDOW_LSB  = 42;
  localparam int unsigned CF_WINDOW_W    = 10;
  localparam int unsigned CF_GROUPS_LSB  = 34;
  localparam int unsigned CF_GROUPS_W    = 8;
  localparam int unsigned CF_MEM_LSB     = 34;
  localparam int unsigned CF_MEM_W       = 7;
  localparam int unsigned CF_BUDGET_LSB  = 26;
  localparam int unsigned CF_BUDGET_W    = 8;
  localparam int unsigned CF_PAUSE_LSB   = 2;
  localparam int unsigned CF_PAUSE_W     = 24;
  localparam int unsigned CF_MISR        = 1;
  localparam int unsigned CF_PERIOD_LSB  = 2;
  localparam int unsigned CF_PERIOD_W    = 24;
  localparam int unsigned CF_REG_LSB     = 48;
  localparam int unsigned CF_REG_W       = 12;
  localparam int unsigned CF_DATA_LSB    = 0;
  localparam int unsigned CF_DATA_W      = 32;
  localparam int unsigned CF_SIG_CHUNK_LSB = 55;
  localparam int unsigned CF_SIG_CHUNK_W   = 2;
  localparam int unsigned CF_SIG_MEM_LSB   = 48;
  localparam int unsigned CF_SIG_MEM_W     = 7;
  localparam int unsigned CF_SIG_DATA_LSB  = 0;
  localparam int unsigned CF_SIG_DATA_W    = 48;

  // Setting key in the data of a SIGNATURE key chunk
  localparam int unsigned CF_KEY_BG_LSB    = 0;
  localparam int unsigned CF_KEY_BG_W      = 9;
  localparam int unsigned CF_KEY_START_LSB = 9;
  localparam int unsigned CF_KEY_START_W   = 5;
  localparam int unsigned CF_KEY_ALG_LSB   = 14;
  localparam int unsigned CF_KEY_ALG_W     = 2;
  localparam int unsigned CF_KEY_W         = 16;

  typedef logic [63:0] cmd_word_t;

  // Bits of one field
  function automatic cmd_word_t cf_bits(int unsigned lsb, int unsigned width);
    return ((64'd1 << width) - 64'd1) << lsb;
  endfunction

  // Bits that each command uses, besides the opcode
  localparam cmd_word_t CF_RUN_COMMON = cf_bits(CF_BY_MEM, 1) | cf_bits(CF_ALG_LSB, CF_ALG_W) |
      cf_bits(CF_START_LSB, CF_START_W) | cf_bits(CF_BG_ALL, 1) | cf_bits(CF_BG_LSB, CF_BG_W) |
      cf_bits(CF_BUDGET_LSB, CF_BUDGET_W) | cf_bits(CF_PAUSE_LSB, CF_PAUSE_W) | cf_bits(CF_MISR, 1);
  localparam cmd_word_t CF_RUN_GROUPS_USED = CF_RUN_COMMON | cf_bits(CF_GROUPS_LSB, CF_GROUPS_W);
  localparam cmd_word_t CF_RUN_MEM_USED = CF_RUN_COMMON | cf_bits(CF_MEM_LSB, CF_MEM_W);
  localparam cmd_word_t CF_DIAG_USED = cf_bits(CF_MEM_LSB, CF_MEM_W);
  localparam cmd_word_t CF_ANALYZE_USED = cf_bits(CF_GROUPS_LSB, CF_GROUPS_W);
  localparam cmd_word_t CF_INFIELD_USED = cf_bits(CF_ALG_LSB, CF_ALG_W) |
      cf_bits(CF_START_LSB, CF_START_W) | cf_bits(CF_WINDOW_LSB, CF_WINDOW_W) |
      cf_bits(CF_GROUPS_LSB, CF_GROUPS_W) | cf_bits(CF_PERIOD_LSB, CF_PERIOD_W);
  localparam cmd_word_t CF_CONFIG_USED = cf_bits(CF_REG_LSB, CF_REG_W) |
      cf_bits(CF_DATA_LSB, CF_DATA_W);
  localparam cmd_word_t CF_SIGNATURE_USED = cf_bits(CF_SIG_CHUNK_LSB, CF_SIG_CHUNK_W) |
      cf_bits(CF_SIG_MEM_LSB, CF_SIG_MEM_W) | cf_bits(CF_SIG_DATA_LSB, CF_SIG_DATA_W);

  // Read the opcode, and the bits below it
  function automatic logic [CF_OP_W-1:0] cmd_opcode(cmd_word_t word);
    return word[CF_OP_LSB+:CF_OP_W];
  endfunction

  function automatic logic [CF_OP_LSB-1:0] cmd_fields(cmd_word_t word);
    return word[CF_OP_LSB-1:0];
  endfunction

  typedef enum logic [3:0] {
    RC_OK            = 4'h0,
    RC_FAIL          = 4'h1,
    RC_INVALID       = 4'h2,
    RC_BUSY          = 4'h3,
    RC_OVER_BUDGET   = 4'h4,
    RC_NOT_TESTED    = 4'h5,
    RC_ABORTED       = 4'h6,
    RC_NOT_AVAILABLE = 4'h7,
    RC_FUSE_ERROR    = 4'h8,
    RC_CHAIN_ERROR   = 4'h9
  } rcode_e;

  // Result record kinds, in the top four bits of every record
  typedef enum logic [3:0] {
    REC_EMPTY      = 4'h0,
    REC_COMPLETION = 4'h1,
    REC_DIAG_ENTRY = 4'h2,
    REC_DIAG_MAP   = 4'h3,
    REC_VERDICT    = 4'h4,
    REC_EVENT      = 4'h5,
    REC_SPARE      = 4'h6,
    REC_SIGNATURE  = 4'h7
  } rec_kind_e;

  localparam int unsigned MAP_CHUNK_W = 48;
  localparam int unsigned MAP_CHUNKS  = (MAX_WIDTH + MAP_CHUNK_W - 1) / MAP_CHUNK_W;

  // ---------------------------------------------------------------------------
  // Register map, byte addresses
  // ---------------------------------------------------------------------------

  localparam int unsigned PADDR_W = 12;

  localparam logic [PADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [PADDR_W-1:0] REG_BUILD       = 12'h004;
  localparam logic [PADDR_W-1:0] REG_CMD_LO      = 12'h008;
  localparam logic [PADDR_W-1:0] REG_CMD_HI      = 12'h00C;
  localparam logic [PADDR_W-1:0] REG_RES_LO      = 12'h010;
  localparam logic [PADDR_W-1:0] REG_RES_HI      = 12'h014;
  localparam logic [PADDR_W-1:0] REG_STATUS      = 12'h018;
  localparam logic [PADDR_W-1:0] REG_IRQ_STATUS  = 12'h01C;
  localparam logic [PADDR_W-1:0] REG_IRQ_ENABLE  = 12'h020;
  localparam logic [PADDR_W-1:0] REG_BUDGET      = 12'h024;
  localparam logic [PADDR_W-1:0] REG_PAUSE       = 12'h028;
  localparam logic [PADDR_W-1:0] REG_WATCHDOG    = 12'h02C;
  localparam logic [PADDR_W-1:0] REG_FUSE_PROG   = 12'h030;
  localparam logic [PADDR_W-1:0] REG_FUSE_SENSE  = 12'h034;
  localparam logic [PADDR_W-1:0] REG_FUSE_RETRY  = 12'h038;
  localparam logic [PADDR_W-1:0] REG_FAULT       = 12'h03C;
  localparam logic [PADDR_W-1:0] REG_FUSE_STATUS = 12'h040;
  localparam logic [PADDR_W-1:0] REG_WEIGHT_BASE = 12'h100;
  localparam logic [PADDR_W-1:0] REG_RESULT_BASE = 12'h200;
  localparam logic [PADDR_W-1:0] REG_UCODE_BASE  = 12'h400;
  localparam logic [PADDR_W-1:0] REG_SIG_BASE    = 12'h600;

  localparam logic [31:0] ID_VALUE = 32'h4E4D_4231;

  // Configuration registers held by the scheduler start here
  localparam logic [PADDR_W-1:0] REG_CFG_FIRST = REG_BUDGET;

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    FAULT_NONE          = 4'h0,
    FAULT_LOCKSTEP_ENG  = 4'h1,
    FAULT_LOCKSTEP_SCHD = 4'h2,
    FAULT_CHECK_MISSED  = 4'h3,
    FAULT_WATCHDOG      = 4'h4,
    FAULT_MEMORY        = 4'h5,
    FAULT_LINK_PROTOCOL = 4'h6
  } fault_e;

  localparam int unsigned FAULT_W = $bits(fault_e);

  // Engine state that the lockstep comparator sees besides the outputs
  typedef struct packed {
    logic [3:0]         step;
    logic [EPOCH_W-1:0] epoch;
    logic [5:0]         inflight;
  } engine_state_t;

  // In-field window state that the lockstep comparator sees besides the engine state
  localparam int unsigned WINDOW_CYCLES_W = 16;

  typedef struct packed {
    logic                           mode;
    infield_t                       setup;
    logic [TIME_W-1:0]              now;
    logic [TIME_W-1:0]              next_time;
    logic [TIME_W-1:0]              following;
    logic [TIME_W-1:0]              now_lead;
    logic [7:0]                     compare;
    logic [COLLAR_W-1:0]            pointer;
    maddr_t                         resume;
    logic [WINDOW_W-1:0]            ops_left;
    logic [WINDOW_CYCLES_W-1:0]     elapsed;
    logic [3:0]                     word;
    maddr_t [COLLARS_PER_GROUP-1:0] progress;
  } window_state_t;

  // Per-memory outcome in the result table
  typedef enum logic [3:0] {
    MO_NONE        = 4'h0,
    MO_PASS        = 4'h1,
    MO_FAIL        = 4'h2,
    MO_NOT_TESTED  = 4'h3,
    MO_OVER_BUDGET = 4'h4,
    MO_ABORTED     = 4'h5
  } outcome_e;

  // REPAIR SOFT rounds: the first shift and re-test, then at most two more
  localparam int unsigned REPAIR_ROUNDS = 3;

  // Refused jobs are dispatched again at most this often
  localparam int unsigned BUSY_RETRIES = 2;

  // A stopped group's weight is held at most this long without its idle line
  localparam int unsigned STOP_BOUND = 1024;

  // Status word, shared by the STATUS register, the STATUS record and the JTAG status register
  typedef struct packed {
    logic [3:0] cmd_level;
    logic [5:0] res_level;
    logic       busy;
    logic       infield;
    logic       repair_ready;
    logic       repair_error;
    logic       fault;
    logic [3:0] fault_code;
    logic       jtag_overflow;
    logic [3:0] opcode;
    logic [7:0] unreachable;
  } status_word_t;

  // JTAG
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_CMD    = 4'h8;
  localparam logic [IR_W-1:0] IR_RESULT = 4'h9;
  localparam logic [IR_W-1:0] IR_STATUS = 4'hA;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [31:0] IDCODE_VALUE = 32'h14E4_D001;

  // ---------------------------------------------------------------------------
  // Scheduler status seen by the host
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  busy;
    logic                  infield;
    opcode_e               opcode;
    logic [NUM_GROUPS-1:0] unreachable;
  } sched_status_t;

  // ---------------------------------------------------------------------------
  // Fuse array
  // ---------------------------------------------------------------------------

  localparam int unsigned FUSE_AW = 8;
  localparam int unsigned FUSE_DW = 16;
  localparam int unsigned FUSE_WORDS = 1 << FUSE_AW;

  // Segment layout: header, two words per record, CRC, commit mark
  localparam logic [FUSE_DW-1:0] FUSE_HEADER_MARK = 16'h8000;
  localparam int unsigned FUSE_RECORDS_W = 7;
  localparam logic [15:0] FUSE_CRC_POLY = 16'h1021;
  localparam logic [15:0] FUSE_CRC_INIT = 16'hFFFF;
  localparam int unsigned DEFAULT_FUSE_LOADS = 3;
  localparam int unsigned FUSE_READ_TRIES = 4;

  typedef enum logic [1:0] {
    FR_REPAIR = 2'b01,
    FR_RETIRE = 2'b10
  } fuse_rec_e;

  // One record, high word first
  typedef struct packed {
    fuse_rec_e  kind;
    logic       column;
    logic       spare;
    logic [6:0] mem;
    logic [6:0] reserved;
    logic [13:0] line;
  } fuse_record_t;

  // Default timing for 533 MHz: 5 us pulse, 100 ns sense
  localparam int unsigned DEFAULT_FUSE_PROG  = 2665;
  localparam int unsigned DEFAULT_FUSE_SENSE = 54;
  localparam int unsigned DEFAULT_FUSE_RETRY = 3;

  // ---------------------------------------------------------------------------
  // Repair image, one entry per memory
  // ---------------------------------------------------------------------------

  // used, defective: the allocation. chain_*: as held by the collar's update register
  typedef struct packed {
    logic used;
    logic defective;
    logic chain_used;
    logic chain_defective;
    logic repair_burned;
    logic retire_burned;
  } spare_state_t;

  typedef struct packed {
    spare_state_t       state;
    logic [RADDR_W-1:0] row;
  } image_row_t;

  typedef struct packed {
    spare_state_t     state;
    logic [BIT_W-1:0] bit_index;
  } image_col_t;

  // One failing setting of alg 1 or 3, kept by its key. user: alg 3, else alg 1 with start zero
  typedef struct packed {
    logic                user;
    logic [UCODE_AW-1:0] start;
    logic [PAUSE_W-1:0]  pause;
  } slot_key_t;

  typedef struct packed {
    logic              used;
    slot_key_t         key;
    logic [NUM_BG-1:0] bg_mask;
  } slot_t;

  localparam int unsigned SETTING_SLOTS = 2;

  // Settings of the RUN jobs that found a fail since the last confirmed repair. lost: a
  // failing setting of alg 1 or 3 found no slot.
  typedef struct packed {
    logic                      march_c;
    logic [NUM_BG-1:0]         march_c_bg;
    logic                      transparent;
    slot_t [SETTING_SLOTS-1:0] slots;
    logic                      lost;
  } settings_t;

  typedef struct packed {
    image_row_t [SPARE_ROWS-1:0] rows;
    image_col_t [SPARE_COLS-1:0] cols;
    logic                        tested;
    verdict_e                    verdict;
    logic                        analysed;
    settings_t                   failing;
  } image_t;

  localparam int unsigned IMAGE_W = $bits(image_t);

  // Operations of the repair unit
  typedef enum logic [1:0] {
    RO_SHIFT        = 2'd0,
    RO_FUSE_PROGRAM = 2'd1,
    RO_FUSE_LOAD    = 2'd2
  } repair_op_e;

  // ---------------------------------------------------------------------------
  // Result records, each 64 bits
  // ---------------------------------------------------------------------------

  localparam int unsigned REC_MEM_W = 7;
  localparam int unsigned REC_INDEX_W = 6;
  localparam int unsigned REC_PAYLOAD_W = 52;

  typedef struct packed {
    rec_kind_e                kind;
    logic [CF_OP_W-1:0]       opcode;
    rcode_e                   code;
    logic [REC_PAYLOAD_W-1:0] payload;
  } rec_completion_t;

  // Every record has its kind where the completion record has it
  function automatic rec_kind_e record_kind(logic [63:0] record);
    rec_completion_t fields;
    fields = record;
    return fields.kind;
  endfunction

  // Completion payloads
  typedef struct packed {
    logic [7:0]  tested;
    logic [7:0]  failed;
    logic [7:0]  not_tested;
    logic [27:0] zero;
  } pay_run_t;

  typedef struct packed {
    logic [7:0]  entries;
    logic        overflow;
    logic [15:0] fails;
    outcome_e    outcome;
    logic        sig_streamed;
    logic        sig_matched;
    logic [20:0] zero;
  } pay_diag_t;

  typedef struct packed {
    status_word_t status;
    logic [19:0]  zero;
  } pay_status_t;

  // Memories by verdict: clean, repairable, spares exhausted, unrepairable
  typedef struct packed {
    logic [3:0][7:0] by_verdict;
    logic [19:0]     zero;
  } pay_analyze_t;

  // Memories repaired, not repaired, and whose re-test was not run
  typedef struct packed {
    logic [2:0][7:0] by_result;
    logic [27:0]     zero;
  } pay_repair_t;

  // Fuse commands: the repair unit's report
  typedef struct packed {
    logic [31:0] info;
    logic [19:0] zero;
  } pay_fuse_t;

  typedef struct packed {
    logic [7:0]  records;
    logic [8:0]  free_word;
    logic [14:0] zero;
  } fuse_program_info_t;

  typedef struct packed {
    logic [7:0] applied;
    logic [7:0] skipped;
    logic [1:0] loads;
    logic [8:0] free_word;
    logic [4:0] zero;
  } fuse_load_info_t;

  // DIAG_ENTRY, and EVENT with a zero index
  typedef struct packed {
    rec_kind_e              kind;
    logic [REC_MEM_W-1:0]   mem;
    logic [1:0]             bank;
    logic [11:0]            row;
    logic [3:0]             col;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
    logic [LOG_COUNT_W-1:0] count;
    logic [REC_INDEX_W-1:0] index;
    logic [11:0]            zero;
  } rec_entry_t;

  // DIAG_MAP, and SIGNATURE with a signature chunk in map
  typedef struct packed {
    rec_kind_e              kind;
    logic [REC_MEM_W-1:0]   mem;
    logic [1:0]             chunk;
    logic [2:0]             zero;
    logic [MAP_CHUNK_W-1:0] map;
  } rec_map_t;

  typedef struct packed {
    rec_kind_e            kind;
    logic [REC_MEM_W-1:0] mem;
    verdict_e             verdict;
    logic                 tested;
    logic                 analysed;
    logic                 repaired;
    logic [3:0]           algs;
    logic [8:0]           bg;
    logic                 signature;
    logic                 lost;
    logic [32:0]          zero;
  } rec_verdict_t;

  typedef struct packed {
    rec_kind_e            kind;
    logic [REC_MEM_W-1:0] mem;
    logic                 column;
    logic                 spare;
    spare_state_t         state;
    logic [30:0]          zero;
    logic [13:0]          line;
  } rec_spare_t;

  // ---------------------------------------------------------------------------
  // Register read-back words
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [23:0]        zero;
    logic [FAULT_W-1:0] code;
    logic [2:0]         zero_low;
    logic               latched;
  } reg_fault_t;

  typedef struct packed {
    logic [2:0] zero;
    logic [8:0] free_word;
    logic       program_failed;
    logic       load_failed;
    logic [1:0] loads;
    logic [7:0] skipped;
    logic [7:0] applied;
  } reg_fuse_status_t;

  typedef struct packed {
    logic [JOB_FAILS_W-1:0] fails;
    logic [10:0]            zero;
    logic                   overflow;
    outcome_e               outcome;
  } reg_result_t;

  typedef struct packed {
    logic                written;
    logic [30-INSTR_W:0] zero;
    instr_t              entry;
  } reg_ucode_t;

  // Signature-fail flag and the setting of the failing signature job
  typedef struct packed {
    logic [14:0] zero;
    logic        fail;
    alg_e        alg;
    logic [4:0]  start;
    logic [8:0]  bg;
  } reg_sig_t;

endpackage
