// Command-level model of the top level

package tb_top_model_pkg;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  typedef logic [63:0] word64_t;

  // ---------------------------------------------------------------------------
  // Memories of the build
  // ---------------------------------------------------------------------------

  function automatic int unsigned mem_rows(int unsigned mem);
    return int'(GEOM[mem].rows);
  endfunction

  function automatic int unsigned mem_col_bits(int unsigned mem);
    return int'(GEOM[mem].col_bits);
  endfunction

  function automatic int unsigned mem_bank_bits(int unsigned mem);
    return int'(GEOM[mem].bank_bits);
  endfunction

  function automatic int unsigned mem_row_bits(int unsigned mem);
    return (mem_rows(mem) > 1) ? $clog2(mem_rows(mem)) : 0;
  endfunction

  function automatic int unsigned mem_words(int unsigned mem);
    return geom_words(GEOM[mem]);
  endfunction

  function automatic int unsigned mem_width(int unsigned mem);
    return int'(GEOM[mem].width);
  endfunction

  function automatic int unsigned mem_latency(int unsigned mem);
    return int'(GEOM[mem].latency);
  endfunction

  function automatic bit mem_compare(int unsigned mem);
    return GEOM[mem].compare;
  endfunction

  function automatic int unsigned mem_default_weight(int unsigned mem);
    return weight_rule(mem_words(mem), mem_width(mem));
  endfunction

  function automatic word_t mask_of_width(int unsigned width);
    word_t mask = '0;
    for (int unsigned i = 0; i < width && i < MAX_WIDTH; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic word_t mem_mask(int unsigned mem);
    return mask_of_width(mem_width(mem));
  endfunction

  function automatic int unsigned group_of(int unsigned mem);
    return mem / COLLARS_PER_GROUP;
  endfunction

  function automatic int unsigned collar_of(int unsigned mem);
    return mem % COLLARS_PER_GROUP;
  endfunction

  // Pack and split the memory's own address fields
  function automatic int unsigned pack_addr(int unsigned mem, int unsigned bank, int unsigned row,
                                            int unsigned col);
    return (bank << (mem_row_bits(mem) + mem_col_bits(mem))) | (row << mem_col_bits(mem)) | col;
  endfunction

  function automatic int unsigned addr_col(int unsigned mem, int unsigned addr);
    return addr & ((1 << mem_col_bits(mem)) - 1);
  endfunction

  function automatic int unsigned addr_row(int unsigned mem, int unsigned addr);
    return (addr >> mem_col_bits(mem)) & ((1 << mem_row_bits(mem)) - 1);
  endfunction

  function automatic int unsigned addr_bank(int unsigned mem, int unsigned addr);
    return addr >> (mem_col_bits(mem) + mem_row_bits(mem));
  endfunction

  // Pick a valid word address at random
  function automatic int unsigned random_addr(int unsigned mem);
    return pack_addr(mem, $urandom_range((1 << mem_bank_bits(mem)) - 1),
                     $urandom_range(mem_rows(mem) - 1), $urandom_range((1 << mem_col_bits(mem)) - 1));
  endfunction

  function automatic word_t random_word();
    logic [191:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return bits[MAX_WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Command words
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          by_mem;
    int unsigned alg;
    int unsigned start;
    bit          bg_all;
    int unsigned bg_mask;
    int unsigned groups;
    int unsigned mem;
    int unsigned budget;
    int unsigned pause;
    bit          misr;
  } run_args_t;

  function automatic run_args_t run_groups(int unsigned groups, int unsigned alg = 0,
                                           bit bg_all = 1, int unsigned bg_mask = 0,
                                           int unsigned budget = 0, int unsigned pause = 0,
                                           int unsigned start = 0, bit misr = 0);
    run_args_t args;
    args.by_mem  = 0;
    args.alg     = alg;
    args.start   = start;
    args.bg_all  = bg_all;
    args.bg_mask = bg_mask;
    args.groups  = groups;
    args.mem     = 0;
    args.budget  = budget;
    args.pause   = pause;
    args.misr    = misr;
    return args;
  endfunction

  function automatic run_args_t run_mem(int unsigned mem, int unsigned alg = 0, bit bg_all = 1,
                                        int unsigned bg_mask = 0, int unsigned budget = 0,
                                        int unsigned pause = 0, int unsigned start = 0,
                                        bit misr = 0);
    run_args_t args;
    args        = run_groups(0, alg, bg_all, bg_mask, budget, pause, start, misr);
    args.by_mem = 1;
    args.mem    = mem;
    return args;
  endfunction

  function automatic word64_t run_word(run_args_t args);
    word64_t word = '0;
    word[CF_OP_LSB+:4]     = OP_RUN;
    word[CF_BY_MEM]        = args.by_mem;
    word[CF_ALG_LSB+:2]    = 2'(args.alg);
    word[CF_START_LSB+:5]  = 5'(args.start);
    word[CF_BG_ALL]        = args.bg_all;
    word[CF_BG_LSB+:9]     = 9'(args.bg_mask);
    if (args.by_mem) word[CF_MEM_LSB+:7] = 7'(args.mem);
    else word[CF_GROUPS_LSB+:8] = 8'(args.groups);
    word[CF_BUDGET_LSB+:8] = 8'(args.budget);
    word[CF_PAUSE_LSB+:24] = 24'(args.pause);
    word[1]                = args.misr;
    return word;
  endfunction

  function automatic word64_t op_word(opcode_e op);
    word64_t word = '0;
    word[CF_OP_LSB+:4] = op;
    return word;
  endfunction

  function automatic word64_t diag_word(int unsigned mem);
    word64_t word = op_word(OP_DIAG);
    word[CF_MEM_LSB+:7] = 7'(mem);
    return word;
  endfunction

  function automatic word64_t analyze_word(int unsigned groups);
    word64_t word = op_word(OP_ANALYZE);
    word[CF_GROUPS_LSB+:8] = 8'(groups);
    return word;
  endfunction

  function automatic word64_t infield_word(int unsigned groups, int unsigned window,
                                           int unsigned period, int unsigned alg = 2,
                                           int unsigned start = 0);
    word64_t word = op_word(OP_INFIELD);
    word[CF_ALG_LSB+:2]    = 2'(alg);
    word[CF_START_LSB+:5]  = 5'(start);
    word[CF_WINDOW_LSB+:10] = 10'(window);
    word[CF_GROUPS_LSB+:8] = 8'(groups);
    word[CF_PERIOD_LSB+:24] = 24'(period);
    return word;
  endfunction

  function automatic word64_t config_word(int unsigned addr, logic [31:0] data);
    word64_t word = op_word(OP_CONFIG);
    word[CF_REG_LSB+:12] = 12'(addr);
    word[CF_DATA_LSB+:32] = data;
    return word;
  endfunction

  // WATCHDOG takes no setting below 64 in bits 23:0
  function automatic bit watchdog_setting_valid(logic [31:0] data);
    return data[23:0] >= 24'd64;
  endfunction

  // Bits a command may use, by opcode
  function automatic word64_t field_mask(opcode_e op, bit by_mem = 0);
    word64_t mask = '0;
    mask[63:60] = 4'hF;
    case (op)
      OP_RUN: begin
        mask[59:26] = '1;
        mask[25:1]  = '1;
        if (by_mem) mask[41] = 1'b0;
      end
      OP_DIAG:    mask[40:34] = '1;
      OP_ANALYZE: mask[41:34] = '1;
      OP_INFIELD: begin
        mask[58:34] = '1;
        mask[25:2]  = '1;
      end
      OP_CONFIG: begin
        mask[59:48] = '1;
        mask[31:0]  = '1;
      end
      OP_SIGNATURE: mask[56:0] = '1;
      default: ;
    endcase
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Result records
  // ---------------------------------------------------------------------------

  function automatic rec_kind_e rec_kind(word64_t rec);
    return rec_kind_e'(rec[63:60]);
  endfunction

  function automatic int unsigned rec_opcode(word64_t rec);
    return int'(rec[59:56]);
  endfunction

  function automatic int unsigned rec_code(word64_t rec);
    return int'(rec[55:52]);
  endfunction

  function automatic word64_t completion(int unsigned op, rcode_e code, logic [51:0] payload = '0);
    return {4'(REC_COMPLETION), 4'(op), 4'(code), payload};
  endfunction

  function automatic logic [51:0] run_payload(int unsigned tested, int unsigned failed,
                                              int unsigned not_tested);
    logic [51:0] payload = '0;
    payload[51:44] = 8'(tested);
    payload[43:36] = 8'(failed);
    payload[35:28] = 8'(not_tested);
    return payload;
  endfunction

  function automatic logic [51:0] diag_payload(int unsigned entries, bit overflow,
                                               int unsigned fails, int unsigned outcome,
                                               bit streamed = 0, bit matched = 0);
    logic [51:0] payload = '0;
    payload[51:44] = 8'(entries);
    payload[43]    = overflow;
    payload[42:27] = 16'(fails);
    payload[26:23] = 4'(outcome);
    payload[22]    = streamed;
    payload[21]    = matched;
    return payload;
  endfunction

  function automatic string code_name(int unsigned code);
    case (code)
      RC_OK:            return "OK";
      RC_FAIL:          return "FAIL";
      RC_INVALID:       return "INVALID";
      RC_BUSY:          return "BUSY";
      RC_OVER_BUDGET:   return "OVER_BUDGET";
      RC_NOT_TESTED:    return "NOT_TESTED";
      RC_ABORTED:       return "ABORTED";
      RC_NOT_AVAILABLE: return "NOT_AVAILABLE";
      RC_FUSE_ERROR:    return "FUSE_ERROR";
      RC_CHAIN_ERROR:   return "CHAIN_ERROR";
      default:          return $sformatf("code 0x%0h", code);
    endcase
  endfunction

  function automatic string rec_text(word64_t rec);
    case (rec_kind(rec))
      REC_EMPTY: return "EMPTY";
      REC_COMPLETION:
      return $sformatf("COMPLETION op 0x%0h %s payload 0x%013h", rec_opcode(rec),
                       code_name(rec_code(rec)), rec[51:0]);
      REC_DIAG_ENTRY:
      return $sformatf("DIAG_ENTRY mem %0d bank %0d row %0d col %0d elem %0d bg %0d count %0d index %0d",
                       rec[59:53], rec[52:51], rec[50:39], rec[38:35], rec[34:30], rec[29:26],
                       rec[25:18], rec[17:12]);
      REC_DIAG_MAP:
      return $sformatf("DIAG_MAP mem %0d chunk %0d map 0x%012h", rec[59:53], rec[52:51],
                       rec[47:0]);
      REC_SIGNATURE:
      return $sformatf("SIGNATURE mem %0d chunk %0d bits 0x%012h", rec[59:53], rec[52:51],
                       rec[47:0]);
      REC_VERDICT:
      return $sformatf("VERDICT mem %0d verdict %0d tested %0d analysed %0d repaired %0d algs 0x%0h bg 0x%0h signature %0d lost %0d",
                       rec[59:53], rec[52:51], rec[50], rec[49], rec[48], rec[47:44], rec[43:35],
                       rec[34], rec[33]);
      default: return $sformatf("record 0x%016h", rec);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Fault latch
  // ---------------------------------------------------------------------------

  // Code latched after the faults that arrive in one cycle: the lowest code
  // other than MEMORY, MEMORY only alone. A latched code stays, except MEMORY,
  // which any other code replaces.
  function automatic logic [3:0] fault_latch(logic [3:0] latched, logic [3:0] arriving[$]);
    logic [3:0] lowest = FAULT_NONE;
    foreach (arriving[i]) begin
      if (arriving[i] == FAULT_NONE || arriving[i] == FAULT_MEMORY) continue;
      if (lowest == FAULT_NONE || arriving[i] < lowest) lowest = arriving[i];
    end
    if (lowest == FAULT_NONE) foreach (arriving[i]) if (arriving[i] == FAULT_MEMORY) lowest = FAULT_MEMORY;
    if (latched == FAULT_NONE) return lowest;
    if (latched == FAULT_MEMORY && lowest != FAULT_NONE && lowest != FAULT_MEMORY) return lowest;
    return latched;
  endfunction

  // ---------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------

  function automatic status_word_t status_of(logic [31:0] bits);
    return status_word_t'(bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Algorithms
  // ---------------------------------------------------------------------------

  // Operation codes as in the microcode: bit 1 write, bit 0 polarity
  localparam int unsigned R0 = 0;
  localparam int unsigned R1 = 1;
  localparam int unsigned W0 = 2;
  localparam int unsigned W1 = 3;

  function automatic instr_t element(order_e order, int unsigned ops[$], bit col_fast = 0,
                                     bit complement = 0, pattern_e pattern = PAT_SOLID,
                                     bit last = 0);
    instr_t instr = '0;
    instr.last       = last;
    instr.order      = order;
    instr.col_fast   = col_fast;
    instr.complement = complement;
    instr.pattern    = pattern;
    instr.op_count   = 2'(ops.size() - 1);
    foreach (ops[j]) instr.ops[j] = mop_t'(ops[j]);
    return instr;
  endfunction

  function automatic instr_t pause_element(bit last = 0);
    instr_t instr = '0;
    instr.pause = 1'b1;
    instr.last  = last;
    return instr;
  endfunction

  typedef instr_t program_t[$];

  function automatic program_t rom_program(int unsigned alg);
    program_t prog;
    case (alg)
      0: begin
        prog.push_back(element(ORD_UP, '{W0}));
        prog.push_back(element(ORD_UP, '{R0, W1}));
        prog.push_back(element(ORD_UP, '{R1, W0}));
        prog.push_back(element(ORD_DOWN, '{R0, W1}));
        prog.push_back(element(ORD_DOWN, '{R1, W0}));
        prog.push_back(element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1));
      end
      1: begin
        prog.push_back(element(ORD_UP, '{W0}));
        prog.push_back(element(ORD_UP, '{R0, W1}));
        prog.push_back(element(ORD_UP, '{R1, W0}));
        prog.push_back(element(ORD_DOWN, '{R0, W1}));
        prog.push_back(element(ORD_DOWN, '{R1, W0}));
        prog.push_back(pause_element());
        prog.push_back(element(ORD_UP, '{R0, W1}));
        prog.push_back(pause_element());
        prog.push_back(element(ORD_UP, '{R1}, 0, 0, PAT_SOLID, 1));
      end
      default: begin
        prog.push_back(element(ORD_UP, '{R0, W1}));
        prog.push_back(element(ORD_UP, '{R1, W0}));
        prog.push_back(element(ORD_DOWN, '{R0, W1}));
        prog.push_back(element(ORD_DOWN, '{R1, W0}));
        prog.push_back(element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1));
      end
    endcase
    return prog;
  endfunction

  // A pause element keeps the memory port idle for its length, at least two cycles
  function automatic int unsigned pause_cycles(int unsigned length);
    return (length < 2) ? 2 : length;
  endfunction

  function automatic int unsigned program_ops(program_t prog);
    int unsigned total = 0;
    foreach (prog[i]) if (!prog[i].pause) total += int'(prog[i].op_count) + 1;
    return total;
  endfunction

  // Word of a background before pattern and polarity
  function automatic word_t background_word(int unsigned bg, int unsigned width);
    word_t word = '0;
    if (bg != 0) for (int unsigned i = 0; i < width && i < MAX_WIDTH; i++) word[i] = 1'((i >> (bg - 1)) & 1);
    return word;
  endfunction

  function automatic word_t data_word(int unsigned mem, int unsigned bg, pattern_e pattern,
                                      bit polarity, int unsigned addr);
    word_t word;
    bit    flip;
    int unsigned row = addr_row(mem, addr);
    int unsigned col = addr_col(mem, addr);
    word = background_word(bg, mem_width(mem));
    case (pattern)
      PAT_CHECKER: flip = 1'(row ^ col);
      PAT_ROW:     flip = 1'(row);
      PAT_COL:     flip = 1'(col);
      default:     flip = 1'b0;
    endcase
    if (flip ^ polarity) word = ~word;
    return word & mem_mask(mem);
  endfunction

  // Address at linear index i in row-fast or column-fast order
  function automatic int unsigned linear_addr(int unsigned mem, int unsigned index, bit col_fast);
    int unsigned rows = mem_rows(mem);
    int unsigned mux  = 1 << mem_col_bits(mem);
    int unsigned row;
    int unsigned col;
    int unsigned bank;
    if (col_fast) begin
      col = index % mux;
      row = (index / mux) % rows;
    end else begin
      row = index % rows;
      col = (index / rows) % mux;
    end
    bank = index / (rows * mux);
    return pack_addr(mem, bank, row, col);
  endfunction

  // Address of visit v of an element
  function automatic int unsigned visit_addr(int unsigned mem, instr_t instr, int unsigned visit);
    int unsigned words = mem_words(mem);
    int unsigned step  = visit;
    int unsigned index;
    if (instr.order == ORD_DOWN) step = words - 1 - visit;
    if (instr.complement) index = step[0] ? words - 1 - step / 2 : step / 2;
    else index = step;
    return linear_addr(mem, index, instr.col_fast);
  endfunction

  typedef struct {
    bit          write;
    int unsigned addr;
    word_t       data;
    int unsigned element;
    int unsigned bg;
    int unsigned op_index;
    int unsigned ops;
    bit          first;
    bit          after_pause;
    int unsigned idle_before;
    bit          save;
  } march_op_t;

  // Expected memory operations of one job, one at a time
  class march_iter;
    int unsigned     mem;
    program_t        prog;
    int unsigned     bgs[$];
    int unsigned     words;
    int unsigned     bg_pos;
    int unsigned     pc;
    int unsigned     visit;
    int unsigned     op_pos;
    bit              pause_seen;
    int unsigned     pause_length;
    int unsigned     idle_due;
    longint unsigned issued;

    // Transparent pass state
    bit              transparent;
    bit              dirty;
    bit              written_back;
    word_t           saved;
    int unsigned     save_addr;

    function new(int unsigned mem, program_t prog, int unsigned bgs[$],
                 int unsigned pause_length = 0);
      this.mem   = mem;
      this.prog  = prog;
      this.bgs   = bgs;
      this.pause_length = pause_length;
      idle_due   = 0;
      this.words = mem_words(mem);
      bg_pos     = 0;
      pc         = 0;
      visit      = 0;
      op_pos     = 0;
      pause_seen = 0;
      issued     = 0;
      transparent  = 0;
      dirty        = 0;
      written_back = 0;
      saved        = '0;
      save_addr    = 0;
    endfunction

    function longint unsigned total_ops();
      if (transparent) return longint'(program_ops(prog)) * words;
      return longint'(program_ops(prog)) * words * bgs.size();
    endfunction

    function bit done();
      return issued == total_ops();
    endfunction

    function bit next(output march_op_t op);
      instr_t instr;
      op = '{default: 0};
      if (transparent) return next_transparent(op);
      while (bg_pos < bgs.size() && pc < prog.size() && prog[pc].pause) begin
        pause_seen = 1;
        idle_due += pause_cycles(pause_length);
        advance_element();
      end
      if (bg_pos >= bgs.size()) return 0;
      instr          = prog[pc];
      op.addr        = visit_addr(mem, instr, visit);
      op.write       = instr.ops[op_pos].write;
      op.data        = data_word(mem, bgs[bg_pos], instr.pattern, instr.ops[op_pos].polarity,
                                 op.addr);
      op.element     = pc;
      op.bg          = bgs[bg_pos];
      op.op_index    = op_pos;
      op.ops         = int'(instr.op_count) + 1;
      op.first       = (visit == 0 && op_pos == 0);
      op.after_pause = op.first && pause_seen;
      op.idle_before = op.first ? idle_due : 0;
      if (op.first) begin
        pause_seen = 0;
        idle_due   = 0;
      end
      issued++;
      op_pos++;
      if (op_pos > int'(instr.op_count)) begin
        op_pos = 0;
        visit++;
        if (visit == words) advance_element();
      end
      return 1;
    endfunction

    // -----------------------------------------------------------------------
    // Transparent pass: every operation of the algorithm on one word before
    // the next, words in row-fast order. The first read of a word is the save
    // read, and later data is the saved word XOR the polarity. The caller sets
    // saved when the save read happens.
    // -----------------------------------------------------------------------

    function bit next_transparent(output march_op_t op);
      instr_t instr;
      word_t  mask;
      op = '{default: 0};
      if (written_back || visit >= words) return 0;
      while (prog[pc].pause) pc++;
      instr       = prog[pc];
      mask        = mem_mask(mem);
      op.addr     = linear_addr(mem, visit, 0);
      op.save     = (pc == 0 && op_pos == 0);
      op.write    = instr.ops[op_pos].write;
      op.data     = (saved ^ (instr.ops[op_pos].polarity ? mask : '0)) & mask;
      op.element  = pc;
      op.bg       = 0;
      op.op_index = op_pos;
      op.ops      = int'(instr.op_count) + 1;
      if (op.write) dirty = instr.ops[op_pos].polarity;
      issued++;
      op_pos++;
      if (op_pos > int'(instr.op_count)) begin
        op_pos = 0;
        pc++;
        while (pc < prog.size() && prog[pc].pause) pc++;
        if (pc >= prog.size()) begin
          pc = 0;
          visit++;
        end
      end
      return 1;
    endfunction

    // A write of the saved word while the word is inverted is the collar's
    // write-back after a stop, unless the next operation is a restoring
    // write, which writes the same word. An inverting write never does.
    // Nothing may follow a write-back.
    function bit write_back(bit write, int unsigned addr, word_t data);
      if (!transparent || !dirty || !write || written_back) return 0;
      if (visit < words && prog[pc].ops[op_pos].write && !prog[pc].ops[op_pos].polarity) return 0;
      if (addr != save_addr || (data & mem_mask(mem)) != saved) return 0;
      written_back = 1;
      dirty        = 0;
      return 1;
    endfunction

    function void advance_element();
      visit  = 0;
      op_pos = 0;
      pc++;
      if (pc >= prog.size()) begin
        pc = 0;
        bg_pos++;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Fail log of one group
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned collar;
    int unsigned addr;
    word_t       map;
    int unsigned count;
    int unsigned element;
    int unsigned bg;
  } log_item_t;

  class group_log;
    log_item_t   items[$];
    int unsigned fails[COLLARS_PER_GROUP];
    bit          overflow[COLLARS_PER_GROUP];
    int          run_id;

    function new();
      run_id = -1;
      clear();
    endfunction

    function void clear();
      items.delete();
      foreach (fails[c]) fails[c] = 0;
      foreach (overflow[c]) overflow[c] = 0;
    endfunction

    function void add(int unsigned collar, int unsigned addr, word_t map, int unsigned element,
                      int unsigned bg);
      if (fails[collar] < 65535) fails[collar]++;
      foreach (items[i]) begin
        if (items[i].collar == collar && items[i].addr == addr) begin
          items[i].map |= map;
          if (items[i].count < 255) items[i].count++;
          return;
        end
      end
      if (items.size() < LOG_DEPTH) begin
        log_item_t item;
        item.collar  = collar;
        item.addr    = addr;
        item.map     = map;
        item.count   = 1;
        item.element = element;
        item.bg      = bg;
        items.push_back(item);
      end else begin
        overflow[collar] = 1;
      end
    endfunction

    // Entries of one memory with their log index
    function void entries_of(int unsigned collar, ref log_item_t found[$], ref int unsigned index[$]);
      found.delete();
      index.delete();
      foreach (items[i]) begin
        if (items[i].collar == collar) begin
          found.push_back(items[i]);
          index.push_back(i);
        end
      end
    endfunction
  endclass

  // DIAG records expected for one log entry
  function automatic word64_t diag_entry_record(int unsigned mem, log_item_t item,
                                                int unsigned index);
    word64_t rec = '0;
    rec[63:60] = REC_DIAG_ENTRY;
    rec[59:53] = 7'(mem);
    rec[52:51] = 2'(addr_bank(mem, item.addr));
    rec[50:39] = 12'(addr_row(mem, item.addr));
    rec[38:35] = 4'(addr_col(mem, item.addr));
    rec[34:30] = 5'(item.element);
    rec[29:26] = 4'(item.bg);
    rec[25:18] = 8'(item.count);
    rec[17:12] = 6'(index);
    return rec;
  endfunction

  function automatic word64_t diag_map_record(int unsigned mem, word_t map, int unsigned chunk);
    word64_t     rec = '0;
    logic [143:0] wide;
    wide = 144'(map);
    rec[63:60] = REC_DIAG_MAP;
    rec[59:53] = 7'(mem);
    rec[52:51] = 2'(chunk);
    rec[47:0]  = wide[chunk*MAP_CHUNK_W+:MAP_CHUNK_W];
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Signature mode
  // ---------------------------------------------------------------------------

  localparam int unsigned SIGNATURE_W      = MAX_WIDTH;
  localparam int unsigned SIGNATURE_CHUNK  = 48;
  localparam int unsigned SIGNATURE_CHUNKS = (SIGNATURE_W + SIGNATURE_CHUNK - 1) / SIGNATURE_CHUNK;
  localparam int unsigned KEY_CHUNK        = 3;

  typedef logic [SIGNATURE_W-1:0] signature_t;
  typedef logic [15:0] setting_t;

  // Terms of the build's feedback polynomial below x^W, bit 0 included
  function automatic signature_t feedback_terms();
    logic [143:0] terms = '0;
    terms[0] = 1'b1;
    if (SIGNATURE_W == 144) begin
      terms[74]  = 1'b1;
      terms[75]  = 1'b1;
      terms[143] = 1'b1;
    end else if (SIGNATURE_W == 72) begin
      terms[19] = 1'b1;
      terms[25] = 1'b1;
      terms[66] = 1'b1;
    end else begin
      $fatal(1, "no signature polynomial for a width of %0d", SIGNATURE_W);
    end
    return terms[SIGNATURE_W-1:0];
  endfunction

  // Multiply by x modulo the polynomial, then add the answer
  function automatic signature_t signature_fold(signature_t state, word_t answer);
    signature_t next;
    bit         carry;
    carry = state[SIGNATURE_W-1];
    next  = '0;
    for (int unsigned i = 1; i < SIGNATURE_W; i++) next[i] = state[i-1];
    if (carry) next = next ^ feedback_terms();
    for (int unsigned i = 0; i < SIGNATURE_W; i++) next[i] = next[i] ^ answer[i];
    return next;
  endfunction

  // Setting of a job: algorithm, start entry and background mask
  function automatic setting_t setting_of(int unsigned alg, int unsigned start, int unsigned bg_mask);
    setting_t key;
    key[15:14] = 2'(alg);
    key[13:9]  = 5'(start);
    key[8:0]   = 9'(bg_mask);
    return key;
  endfunction

  function automatic int unsigned every_background();
    return (1 << NUM_BG) - 1;
  endfunction

  function automatic string setting_text(setting_t key);
    return $sformatf("alg %0d start %0d backgrounds 0x%0h", key[15:14], key[13:9], key[8:0]);
  endfunction

  // A compare setting covers a failing one with the same algorithm and
  // start and every failing background
  function automatic bit setting_covers(setting_t compare, setting_t failing);
    return compare[15:9] == failing[15:9] && (failing[8:0] & ~compare[8:0]) == 0;
  endfunction

  function automatic logic [47:0] signature_chunk(signature_t value, int unsigned chunk);
    logic [191:0] wide;
    wide = 192'(value);
    return wide[chunk*SIGNATURE_CHUNK+:SIGNATURE_CHUNK];
  endfunction

  function automatic word64_t signature_word(int unsigned mem, int unsigned chunk,
                                             logic [47:0] data);
    word64_t word = op_word(OP_SIGNATURE);
    word[56:55] = 2'(chunk);
    word[54:48] = 7'(mem);
    word[47:0]  = data;
    return word;
  endfunction

  function automatic word64_t key_word(int unsigned mem, setting_t key);
    return signature_word(mem, KEY_CHUNK, 48'(key));
  endfunction

  function automatic word64_t signature_record(int unsigned mem, int unsigned chunk,
                                               signature_t value);
    word64_t rec = '0;
    rec[63:60] = REC_SIGNATURE;
    rec[59:53] = 7'(mem);
    rec[52:51] = 2'(chunk);
    rec[47:0]  = signature_chunk(value, chunk);
    return rec;
  endfunction

  // Expected signatures and setting keys of every memory, with their written
  // flags. uncertain has bit c set for a chunk, and bit 3 for the key, that a
  // stop may or may not have written. A later write makes it certain again.
  class signature_store;
    logic [47:0] chunk      [NUM_MEMS][SIGNATURE_CHUNKS];
    bit          written    [NUM_MEMS][SIGNATURE_CHUNKS];
    setting_t    key        [NUM_MEMS];
    bit          key_written[NUM_MEMS];
    logic [3:0]  uncertain  [NUM_MEMS];

    function new();
      clear();
    endfunction

    function void clear();
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) begin
          chunk[m][c]   = '0;
          written[m][c] = 0;
        end
        key[m]         = '0;
        key_written[m] = 0;
        uncertain[m]   = '0;
      end
    endfunction

    function signature_store copy();
      signature_store twin = new();
      twin.chunk       = chunk;
      twin.written     = written;
      twin.key         = key;
      twin.key_written = key_written;
      twin.uncertain   = uncertain;
      return twin;
    endfunction

    function void write(int unsigned mem, int unsigned index, logic [47:0] data);
      uncertain[mem][index] = 1'b0;
      if (index == KEY_CHUNK) begin
        key[mem]         = data[15:0];
        key_written[mem] = 1;
      end else begin
        chunk[mem][index]   = data;
        written[mem][index] = 1;
      end
    endfunction

    // A microcode write drops every key of the user algorithm
    function void microcode_written();
      for (int unsigned m = 0; m < NUM_MEMS; m++)
        if (key_written[m] && key[m][15:14] == 2'd3) key_written[m] = 0;
    endfunction

    function signature_t value(int unsigned mem);
      logic [191:0] wide = '0;
      for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++)
        wide[c*SIGNATURE_CHUNK+:SIGNATURE_CHUNK] = chunk[mem][c];
      return wide[SIGNATURE_W-1:0];
    endfunction

    function bit complete(int unsigned mem, setting_t setting);
      for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) if (!written[mem][c]) return 0;
      return key_written[mem] && key[mem] == setting;
    endfunction

    // Outcome of a signature job that ended with this signature
    function jres_code_e outcome(int unsigned mem, setting_t setting, signature_t signature);
      if (!complete(mem, setting)) return JR_NO_SIGNATURE;
      return (value(mem) == signature) ? JR_PASS : JR_FAIL;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // In-field windows
  // ---------------------------------------------------------------------------

  // Whole words of a window that starts at word first: as many as its
  // operation count holds, and none past the memory's last word
  function automatic int unsigned window_words(int unsigned window, int unsigned word_ops,
                                               int unsigned first, int unsigned words);
    int unsigned count = window / word_ops;
    return (first + count > words) ? words - first : count;
  endfunction

  // Cycles from the window time to the last operation of a word, above which
  // the next word is not started
  function automatic longint window_time_limit(int unsigned bound, int unsigned word_ops);
    return longint'(bound) - 2 * longint'(word_ops) - 40;
  endfunction

endpackage
