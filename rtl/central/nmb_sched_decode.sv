// Command decode and validation

module nmb_sched_decode
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic  [           63:0]                 word,
    input  logic                                    killed,
    input  logic  [UCODE_DEPTH-1:0]                 ucode_ok,
    input  logic  [UCODE_DEPTH-1:0]                 ucode_transparent,
    input  logic  [UCODE_DEPTH-1:0][WORD_OPS_W-1:0] ucode_word_ops,
    input  logic                                    infield,
    output dcmd_t                                   dcmd
);

  localparam logic [CF_GROUPS_W-1:0] ALL_GROUPS = '1;
  localparam logic [CF_GROUPS_W-1:0] BUILD_GROUPS = CF_GROUPS_W'((1 << NUM_GROUPS) - 1);
  localparam logic [CF_BG_W-1:0] BUILD_BGS = CF_BG_W'((1 << NUM_BG) - 1);

  // Split the fields
  logic [CF_OP_W-1:0] opcode;
  logic by_mem;
  alg_e alg;
  logic [UCODE_AW-1:0] start;
  logic bg_all;
  logic [CF_BG_W-1:0] bg;
  logic [CF_GROUPS_W-1:0] groups;
  logic [CF_MEM_W-1:0] mem;
  logic [PADDR_W-1:0] reg_addr;
  logic [WINDOW_W-1:0] window;
  logic [PERIOD_W-1:0] period;
  logic [CF_DATA_W-1:0] data;
  logic misr;
  logic [CF_SIG_CHUNK_W-1:0] sig_chunk;
  logic [CF_SIG_MEM_W-1:0] sig_mem;
  logic [CF_SIG_DATA_W-1:0] sig_data;

  assign opcode = cmd_opcode(word);
  assign by_mem = word[CF_BY_MEM];
  assign alg = alg_e'(word[CF_ALG_LSB+:CF_ALG_W]);
  assign start = word[CF_START_LSB+:CF_START_W];
  assign bg_all = word[CF_BG_ALL];
  assign bg = word[CF_BG_LSB+:CF_BG_W];
  assign groups = word[CF_GROUPS_LSB+:CF_GROUPS_W];
  assign mem = word[CF_MEM_LSB+:CF_MEM_W];
  assign reg_addr = word[CF_REG_LSB+:CF_REG_W];
  assign window = word[CF_WINDOW_LSB+:CF_WINDOW_W];
  assign period = word[CF_PERIOD_LSB+:CF_PERIOD_W];
  assign data = word[CF_DATA_LSB+:CF_DATA_W];
  assign misr = word[CF_MISR];
  assign sig_chunk = word[CF_SIG_CHUNK_LSB+:CF_SIG_CHUNK_W];
  assign sig_mem = word[CF_SIG_MEM_LSB+:CF_SIG_MEM_W];
  assign sig_data = word[CF_SIG_DATA_LSB+:CF_SIG_DATA_W];

  // Mark the bits each command uses
  cmd_word_t used;

  always_comb begin
    unique case (opcode)
      OP_RUN: used = by_mem ? CF_RUN_MEM_USED : CF_RUN_GROUPS_USED;
      OP_DIAG: used = CF_DIAG_USED;
      OP_ANALYZE: used = CF_ANALYZE_USED;
      OP_INFIELD: used = CF_INFIELD_USED;
      OP_CONFIG: used = CF_CONFIG_USED;
      OP_SIGNATURE: used = CF_SIGNATURE_USED;
      default: used = '0;
    endcase
  end

  // Check the fields
  logic stray_bits;
  logic groups_bad;
  logic mem_bad;
  logic bg_bad;
  logic alg_bad;
  logic weight_zero;
  logic watchdog_low;
  logic config_bad;
  cfg_reg_e target;

  assign stray_bits = |(cmd_fields(word) & ~cmd_fields(used));
  assign groups_bad = (groups == '0) || ((groups != ALL_GROUPS) && ((groups & ~BUILD_GROUPS) != '0));
  assign mem_bad = {1'b0, mem} >= (CF_MEM_W + 1)'(NUM_MEMS);
  assign bg_bad = (alg == ALG_TRANSPARENT) ? !bg_all :
      (!bg_all && (bg == '0)) || ((bg & ~BUILD_BGS) != '0);
  assign alg_bad = (alg == ALG_USER) ? !ucode_ok[start] : (start != '0);
  assign target = cfg_reg(reg_addr);
  assign weight_zero = !weights_nonzero(data);
  assign watchdog_low = !watchdog_allowed(data[WATCHDOG_W-1:0]);
  assign config_bad = (target == CR_NONE) || (target == CR_RESULT) || (target == CR_FUSE_STATUS) ||
      (target == CR_SIG) || ((target == CR_WEIGHT) && weight_zero) ||
      ((target == CR_WATCHDOG) && watchdog_low);

  // Check a SIGNATURE: a data chunk of the build with no bit above the widest word, or a key
  // of algorithm 0, 1 or 3 with a background mask of the build
  localparam int unsigned CHUNK_SLOTS = 1 << CF_SIG_CHUNK_W;

  logic [CHUNK_SLOTS-1:0][SIG_CHUNK_W-1:0] chunk_over;
  logic sig_key;
  alg_e key_alg;
  logic [CF_KEY_START_W-1:0] key_start;
  logic [CF_KEY_BG_W-1:0] key_bg;
  logic key_bad;
  logic chunk_bad;
  logic sig_mem_bad;

  for (genvar c = 0; c < CHUNK_SLOTS; c++) begin : g_chunk_over
    assign chunk_over[c] = sig_chunk_over(c);
  end

  assign sig_key = (sig_chunk == SIG_KEY_CHUNK);
  assign key_alg = alg_e'(sig_data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W]);
  assign key_start = sig_data[CF_KEY_START_LSB+:CF_KEY_START_W];
  assign key_bg = sig_data[CF_KEY_BG_LSB+:CF_KEY_BG_W];
  assign key_bad = (key_alg == ALG_TRANSPARENT) || ((key_alg != ALG_USER) && (key_start != '0)) ||
      (key_bg == '0) || ((key_bg & ~BUILD_BGS) != '0) || (sig_data[SIG_CHUNK_W-1:CF_KEY_W] != '0);
  assign chunk_bad = ({1'b0, sig_chunk} >= (CF_SIG_CHUNK_W + 1)'(SIG_CHUNKS)) ||
      ((sig_data & chunk_over[sig_chunk]) != '0);
  assign sig_mem_bad = {1'b0, sig_mem} >= (CF_SIG_MEM_W + 1)'(NUM_MEMS);

  // Check an in-field start: a transparent algorithm, a window of at least one word, and a
  // period slice that holds the longest window
  localparam int unsigned BOUND_W = WINDOW_W + SAVE_WAIT_LOG2 + 1;

  logic [WORD_OPS_W-1:0] word_ops;
  logic [BOUND_W-1:0] window_bound;
  logic [PERIOD_W-1:0] period_slice;
  logic infield_bad;

  assign word_ops = (alg == ALG_USER) ? ucode_word_ops[start] : WORD_OPS_W'(TRANSPARENT_WORD_OPS);
  assign window_bound = BOUND_W'(window) + (BOUND_W'(window >> 1) << SAVE_WAIT_LOG2) +
      BOUND_W'(WINDOW_OVERHEAD);
  assign period_slice = period >> GROUP_SHIFT;
  assign infield_bad = groups_bad || ((alg != ALG_TRANSPARENT) && (alg != ALG_USER)) ||
      ((alg == ALG_USER) && !ucode_transparent[start]) ||
      (window < WINDOW_W'(word_ops)) ||
      (period_slice < PERIOD_W'(window_bound));

  // Refuse the commands that would disturb the in-field windows
  logic refused;

  always_comb begin
    unique case (opcode)
      OP_RUN, OP_ANALYZE, OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD, OP_INFIELD:
      refused = infield;
      OP_CONFIG: refused = infield && (target == CR_UCODE);
      default: refused = 1'b0;
    endcase
  end

  // Classify the command
  dcmd_t next;

  always_comb begin
    next = '0;
    next.action = ACT_FINISH;
    next.code = RC_INVALID;
    next.by_mem = by_mem;
    next.misr = misr;
    next.alg = alg;
    next.start = start;
    next.bg_mask = bg_all ? '1 : bg[NUM_BG-1:0];
    next.groups = (groups == ALL_GROUPS) ? '1 : groups[NUM_GROUPS-1:0];
    next.mem = (opcode == OP_SIGNATURE) ? sig_mem[MEM_W-1:0] : mem[MEM_W-1:0];
    next.budget = word[CF_BUDGET_LSB+:CF_BUDGET_W];
    next.pause = word[CF_PAUSE_LSB+:CF_PAUSE_W];
    next.reg_addr = reg_addr;
    next.reg_data = data;
    next.window = window;
    next.word_ops = word_ops;
    next.period = period;

    if (killed) begin
      next.code = RC_ABORTED;
    end else if (!stray_bits) begin
      unique case (opcode)
        OP_RUN: begin
          if ((by_mem ? mem_bad : groups_bad) || bg_bad || alg_bad ||
              (misr && (alg == ALG_TRANSPARENT)))
            next.code = RC_INVALID;
          else next.action = ACT_RUN;
        end
        OP_DIAG: begin
          if (!mem_bad) next.action = ACT_DIAG;
        end
        OP_ANALYZE: begin
          if (!groups_bad) next.action = ACT_REPAIR;
        end
        OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD: next.action = ACT_REPAIR;
        OP_INFIELD: begin
          if (!alg_bad && !infield_bad) next.action = ACT_INFIELD;
        end
        OP_CONFIG: begin
          if (!config_bad) next.action = ACT_CONFIG;
        end
        OP_SIGNATURE: begin
          if (!sig_mem_bad && (sig_key ? !key_bad : !chunk_bad)) next.action = ACT_SIGNATURE;
        end
        default: next.code = RC_INVALID;
      endcase
      if (next.action != ACT_FINISH && refused) begin
        next.action = ACT_FINISH;
        next.code   = RC_BUSY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) dcmd <= '0;
    else dcmd <= next;
  end

endmodule
