// Transaction-level reference model

package nmb_ref_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;

  // ---------------------------------------------------------------------------
  // Faulty memory
  // ---------------------------------------------------------------------------

  // Applies the fault rules of the SRAM model in code of its own. Faults are
  // indexed by address here and scanned as a list there, and the models
  // self-test compares the two on random traffic.
  class ref_memory;
    mem_geom_t             geom;
    word_t                 mask;
    repair_port_t          repair;

    protected int unsigned span;
    protected int unsigned mux;
    protected word_t       data                          [];
    protected word_t       row_spare_data                [];
    protected bit          col_spare_data                [];
    protected word_t       stuck_ones[int unsigned];
    protected word_t       stuck_zeros[int unsigned];
    protected word_t       no_rise[int unsigned];
    protected word_t       no_fall[int unsigned];
    protected fault_t      decoders[int unsigned];
    protected fault_t      edge_couplings                [$ ];
    protected bit          aggressor_words[int unsigned];
    protected fault_t      state_couplings               [$ ];
    protected word_t       row_spare_ones[int unsigned];
    protected word_t       row_spare_zeros[int unsigned];
    protected bit          col_spare_stuck[int unsigned];
    protected int unsigned fault_total;
    protected fault_t      retentions                    [$ ];
    protected longint unsigned written_at[int unsigned];

    // Cycle of the access, for retention faults
    longint unsigned       now;

    function new(mem_geom_t shape);
      geom           = shape;
      mask           = width_mask(geom.width);
      span           = address_span(geom);
      mux            = 1 << geom.col_bits;
      data           = new[span];
      row_spare_data = new[SPARE_ROWS * mux];
      col_spare_data = new[SPARE_COLS * (span + SPARE_ROWS * mux)];
      repair         = '0;
      fault_total    = 0;
      now            = 0;
      foreach (data[i]) data[i] = '0;
      foreach (row_spare_data[i]) row_spare_data[i] = '0;
      foreach (col_spare_data[i]) col_spare_data[i] = 1'b0;
    endfunction

    // Same seed convention as the SRAM model
    function void fill(longint unsigned seed);
      for (int unsigned address = 0; address < span; address++) begin
        data[address] = init_word(seed, address, 0) & mask;
      end
      for (int unsigned index = 0; index < SPARE_ROWS * mux; index++) begin
        row_spare_data[index] = init_word(seed, index, 1) & mask;
      end
      for (int unsigned index = 0; index < SPARE_COLS * (span + SPARE_ROWS * mux); index++) begin
        word_t random_bits;
        random_bits = init_word(seed, index, 2);
        col_spare_data[index] = random_bits[0];
      end
      restore_static();
    endfunction

    function void set_repair(repair_port_t port);
      repair = port;
    endfunction

    // Independent copy with the same contents, faults, repair and time
    function ref_memory copy();
      ref_memory twin;
      twin                 = new(geom);
      twin.repair          = repair;
      twin.now             = now;
      twin.data            = data;
      twin.row_spare_data  = row_spare_data;
      twin.col_spare_data  = col_spare_data;
      twin.stuck_ones      = stuck_ones;
      twin.stuck_zeros     = stuck_zeros;
      twin.no_rise         = no_rise;
      twin.no_fall         = no_fall;
      twin.decoders        = decoders;
      twin.edge_couplings  = edge_couplings;
      twin.aggressor_words = aggressor_words;
      twin.state_couplings = state_couplings;
      twin.row_spare_ones  = row_spare_ones;
      twin.row_spare_zeros = row_spare_zeros;
      twin.col_spare_stuck = col_spare_stuck;
      twin.fault_total     = fault_total;
      twin.retentions      = retentions;
      twin.written_at      = written_at;
      return twin;
    endfunction

    function bit inject(fault_t fault);
      string problem;
      problem = fault_problem(geom, fault);
      if (problem != "") begin
        $error("reference memory: fault refused (%s): %s", problem, fault_text(geom, fault));
        return 1'b0;
      end
      fault_total++;
      case (fault.kind)
        FAULT_STUCK_AT: begin
          if (!stuck_ones.exists(fault.address)) begin
            stuck_ones[fault.address]  = '0;
            stuck_zeros[fault.address] = '0;
          end
          stuck_ones[fault.address][fault.bit_index]  = fault.value;
          stuck_zeros[fault.address][fault.bit_index] = ~fault.value;
        end
        FAULT_TRANSITION: begin
          if (!no_rise.exists(fault.address)) begin
            no_rise[fault.address] = '0;
            no_fall[fault.address] = '0;
          end
          if (fault.rising) no_rise[fault.address][fault.bit_index] = 1'b1;
          else no_fall[fault.address][fault.bit_index] = 1'b1;
        end
        FAULT_COUPLING_INVERT, FAULT_COUPLING_IDEMPOTENT: begin
          edge_couplings.push_back(fault);
          aggressor_words[fault.aggressor_address] = 1'b1;
        end
        FAULT_COUPLING_STATE: state_couplings.push_back(fault);
        FAULT_SPARE_ROW_STUCK: begin
          int unsigned index;
          index = fault.spare * mux + fault.address;
          if (!row_spare_ones.exists(index)) begin
            row_spare_ones[index]  = '0;
            row_spare_zeros[index] = '0;
          end
          row_spare_ones[index][fault.bit_index]  = fault.value;
          row_spare_zeros[index][fault.bit_index] = ~fault.value;
        end
        FAULT_SPARE_COL_STUCK: col_spare_stuck[column_cell(fault.spare, fault.address, -1)] = fault.value;
        FAULT_SPARE_ROW_DEAD: begin
          for (int unsigned column = 0; column < mux; column++) begin
            row_spare_ones[fault.spare*mux+column]  = fault.value ? mask : '0;
            row_spare_zeros[fault.spare*mux+column] = fault.value ? '0 : mask;
          end
        end
        FAULT_SPARE_COL_DEAD:
        for (int unsigned index = 0; index < span + SPARE_ROWS * mux; index++)
          col_spare_stuck[fault.spare*(span+SPARE_ROWS*mux)+index] = fault.value;
        FAULT_RETENTION: retentions.push_back(fault);
        default: if (!decoders.exists(fault.address)) decoders[fault.address] = fault;
      endcase
      restore_static();
      return 1'b1;
    endfunction

    function void clear_faults();
      stuck_ones.delete();
      stuck_zeros.delete();
      no_rise.delete();
      no_fall.delete();
      decoders.delete();
      edge_couplings.delete();
      aggressor_words.delete();
      state_couplings.delete();
      row_spare_ones.delete();
      row_spare_zeros.delete();
      col_spare_stuck.delete();
      retentions.delete();
      written_at.delete();
      fault_total = 0;
    endfunction

    function int unsigned fault_count();
      return fault_total;
    endfunction

    function word_t read(int unsigned address);
      addr_fields_t at;
      word_t        word;
      word_t        taken;
      int           spare;
      at    = split_address(geom, address);
      spare = row_spare_of(at);
      decay(address);
      if (spare >= 0) word = row_spare_data[spare*mux+at.col];
      else word = main_read(address);

      // Overlay spare columns, lowest index first
      taken = '0;
      for (int s = 0; s < SPARE_COLS; s++) begin
        int unsigned position;
        if (!column_spare_on(s, position) || taken[position]) continue;
        word[position]  = col_spare_data[column_cell(s, address, spare)];
        taken[position] = 1'b1;
      end
      return word & mask;
    endfunction

    function void write(int unsigned address, word_t value);
      addr_fields_t at;
      word_t        enable;
      int           spare;
      value  = value & mask;
      enable = mask;
      at     = split_address(geom, address);
      spare  = row_spare_of(at);

      // Spare columns take their bit
      for (int s = 0; s < SPARE_COLS; s++) begin
        int unsigned position;
        int unsigned spare_cell;
        if (!column_spare_on(s, position)) continue;
        spare_cell = column_cell(s, address, spare);
        col_spare_data[spare_cell] = value[position];
        if (col_spare_stuck.exists(spare_cell))
          col_spare_data[spare_cell] = col_spare_stuck[spare_cell];
        enable[position] = 1'b0;
      end

      // Spare row or main array
      if (spare >= 0) begin
        int unsigned index;
        index = spare * mux + at.col;
        row_spare_data[index] = (row_spare_data[index] & ~enable) | (value & enable);
        if (row_spare_ones.exists(index))
          row_spare_data[index] =
              (row_spare_data[index] | row_spare_ones[index]) & ~row_spare_zeros[index];
      end else if (decoders.exists(address)) begin
        case (decoders[address].kind)
          FAULT_DECODER_REMAP: update(decoders[address].aggressor_address, value, enable);
          FAULT_DECODER_MULTI: begin
            update(address, value, enable);
            update(decoders[address].aggressor_address, value, enable);
          end
          default: ;
        endcase
      end else begin
        update(address, value, enable);
      end
      apply_state();
    endfunction

    protected function int row_spare_of(addr_fields_t at);
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (repair.row_en[s] === 1'b1 && repair.row_addr[s][RADDR_W-1-:BANK_W] == BANK_W'(at.bank) &&
            repair.row_addr[s][ROW_W-1:0] == ROW_W'(at.row))
          return s;
      end
      return -1;
    endfunction

    // Cells of a spare column on the spare rows follow its main cells
    protected function int unsigned column_cell(int unsigned s, int unsigned address, int spare);
      int unsigned base;
      base = s * (span + SPARE_ROWS * mux);
      if (spare < 0) return base + address;
      return base + span + spare * mux + (address % mux);
    endfunction

    protected function bit column_spare_on(int s, output int unsigned position);
      position = int'(repair.col_bit[s]);
      return repair.col_en[s] === 1'b1 && position < geom.width;
    endfunction

    protected function word_t main_read(int unsigned address);
      if (!decoders.exists(address)) return data[address];
      case (decoders[address].kind)
        FAULT_DECODER_REMAP: return data[decoders[address].aggressor_address];
        FAULT_DECODER_MULTI: return data[address] & data[decoders[address].aggressor_address];
        default:             return decoders[address].value ? '1 : '0;
      endcase
    endfunction

    // Cells held past their retention time take their decayed value
    protected function void decay(int unsigned address);
      foreach (retentions[i]) begin
        longint unsigned written;
        if (retentions[i].address != address) continue;
        written = written_at.exists(address) ? written_at[address] : 0;
        if (now - written >= longint'(retentions[i].hold))
          data[address][retentions[i].bit_index] = retentions[i].value;
      end
    endfunction

    protected function word_t with_stuck(int unsigned address, word_t word);
      if (!stuck_ones.exists(address)) return word;
      return (word | stuck_ones[address]) & ~stuck_zeros[address];
    endfunction

    // Write one physical word: blocked transitions, stuck cells, then couplings
    protected function void update(int unsigned address, word_t value, word_t enable);
      word_t previous;
      word_t next;
      word_t changed;
      if (retentions.size() > 0) written_at[address] = now;
      previous = data[address];
      next = (previous & ~enable) | (value & enable);
      if (no_rise.exists(address))
        next = (next & ~(no_rise[address] & ~previous)) | (no_fall[address] & previous);
      next          = with_stuck(address, next);
      data[address] = next;
      changed       = previous ^ next;
      if (changed == '0 || !aggressor_words.exists(address)) return;
      foreach (edge_couplings[i]) begin
        fault_t link;
        link = edge_couplings[i];
        if (link.aggressor_address != address || !changed[link.aggressor_bit] ||
            next[link.aggressor_bit] != link.rising)
          continue;
        if (link.kind == FAULT_COUPLING_INVERT)
          data[link.address][link.bit_index] = ~data[link.address][link.bit_index];
        else data[link.address][link.bit_index] = link.value;
        data[link.address] = with_stuck(link.address, data[link.address]);
      end
    endfunction

    protected function void apply_state();
      foreach (state_couplings[i]) begin
        fault_t link;
        link = state_couplings[i];
        if (data[link.aggressor_address][link.aggressor_bit] != link.aggressor_value) continue;
        data[link.address][link.bit_index] = link.value;
        data[link.address] = with_stuck(link.address, data[link.address]);
      end
    endfunction

    protected function void restore_static();
      foreach (stuck_ones[address]) data[address] = with_stuck(address, data[address]);
      foreach (row_spare_ones[index]) begin
        row_spare_data[index] = (row_spare_data[index] | row_spare_ones[index]) &
            ~row_spare_zeros[index];
      end
      foreach (col_spare_stuck[index]) col_spare_data[index] = col_spare_stuck[index];
      apply_state();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Algorithms
  // ---------------------------------------------------------------------------

  typedef instr_t algorithm_t[$];

  // Build an element from text such as "r0w1"
  function automatic instr_t march_element(order_e order, string ops, pattern_e pattern = PAT_SOLID,
                                           bit col_fast = 1'b0, bit complement = 1'b0);
    instr_t element;
    int     count;
    element            = '0;
    element.order      = order;
    element.pattern    = pattern;
    element.col_fast   = col_fast;
    element.complement = complement;
    count              = ops.len() / 2;
    if (count < 1 || count > 4 || ops.len() != 2 * count)
      $error("march element \"%s\" needs one to four operations", ops);
    for (int j = 0; j < count && j < 4; j++) begin
      element.ops[j].write    = (ops[2*j] == "w");
      element.ops[j].polarity = (ops[2*j+1] == "1");
    end
    element.op_count = 2'(count - 1);
    return element;
  endfunction

  function automatic instr_t pause_element();
    instr_t element;
    element       = '0;
    element.pause = 1'b1;
    return element;
  endfunction

  // ROM algorithms, solid pattern, row-fast, no complement
  function automatic algorithm_t rom_algorithm(alg_e alg);
    algorithm_t algorithm;
    case (alg)
      ALG_MARCH_C: begin
        algorithm.push_back(march_element(ORD_UP, "w0"));
        algorithm.push_back(march_element(ORD_UP, "r0w1"));
        algorithm.push_back(march_element(ORD_UP, "r1w0"));
        algorithm.push_back(march_element(ORD_DOWN, "r0w1"));
        algorithm.push_back(march_element(ORD_DOWN, "r1w0"));
        algorithm.push_back(march_element(ORD_UP, "r0"));
      end
      ALG_MARCH_9N: begin
        algorithm.push_back(march_element(ORD_UP, "w0"));
        algorithm.push_back(march_element(ORD_UP, "r0w1"));
        algorithm.push_back(march_element(ORD_UP, "r1w0"));
        algorithm.push_back(march_element(ORD_DOWN, "r0w1"));
        algorithm.push_back(march_element(ORD_DOWN, "r1w0"));
        algorithm.push_back(pause_element());
        algorithm.push_back(march_element(ORD_UP, "r0w1"));
        algorithm.push_back(pause_element());
        algorithm.push_back(march_element(ORD_UP, "r1"));
      end
      ALG_TRANSPARENT: begin
        algorithm.push_back(march_element(ORD_UP, "r0w1"));
        algorithm.push_back(march_element(ORD_UP, "r1w0"));
        algorithm.push_back(march_element(ORD_DOWN, "r0w1"));
        algorithm.push_back(march_element(ORD_DOWN, "r1w0"));
        algorithm.push_back(march_element(ORD_UP, "r0"));
      end
      default: ;
    endcase
    if (algorithm.size() > 0) algorithm[algorithm.size()-1].last = 1'b1;
    return algorithm;
  endfunction

  // Microcode entry layout of the UCODE registers, bits 17:0
  function automatic instr_t instr_from_bits(logic [31:0] bits);
    instr_t element;
    element.last       = bits[17];
    element.pause      = bits[16];
    element.order      = order_e'(bits[15:14]);
    element.col_fast   = bits[13];
    element.complement = bits[12];
    element.pattern    = pattern_e'(bits[11:10]);
    element.op_count   = bits[9:8];
    for (int j = 0; j < 4; j++) begin
      element.ops[j].write    = bits[2*j+1];
      element.ops[j].polarity = bits[2*j];
    end
    return element;
  endfunction

  function automatic logic [31:0] instr_to_bits(instr_t element);
    logic [31:0] bits;
    bits        = '0;
    bits[17]    = element.last;
    bits[16]    = element.pause;
    bits[15:14] = element.order;
    bits[13]    = element.col_fast;
    bits[12]    = element.complement;
    bits[11:10] = element.pattern;
    bits[9:8]   = element.op_count;
    for (int j = 0; j < 4; j++) begin
      bits[2*j+1] = element.ops[j].write;
      bits[2*j]   = element.ops[j].polarity;
    end
    return bits;
  endfunction

  // A user algorithm runs from start to the first last flag. It comes back
  // empty when undefined, with an unwritten entry on the way or no last flag.
  function automatic algorithm_t user_algorithm(instr_t ucode[UCODE_DEPTH],
                                                bit written[UCODE_DEPTH], int unsigned start);
    algorithm_t algorithm;
    algorithm_t none;
    for (int unsigned entry = start; entry < UCODE_DEPTH; entry++) begin
      if (!written[entry]) return none;
      algorithm.push_back(ucode[entry]);
      if (ucode[entry].last) return algorithm;
    end
    return none;
  endfunction

  function automatic int unsigned element_ops(instr_t element);
    return element.pause ? 0 : int'(element.op_count) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Address order and data
  // ---------------------------------------------------------------------------

  function automatic addr_fields_t element_address(mem_geom_t geom, instr_t element,
                                                   int unsigned step);
    int unsigned  words;
    int unsigned  mux;
    int unsigned  position;
    int unsigned  index;
    addr_fields_t at;
    words    = word_count(geom);
    mux      = 1 << geom.col_bits;
    position = (element.order == ORD_DOWN) ? words - 1 - step : step;
    if (element.complement) index = (position % 2 == 0) ? position / 2 : words - 1 - position / 2;
    else index = position;
    if (element.col_fast) begin
      at.col  = index % mux;
      at.row  = (index / mux) % geom.rows;
      at.bank = index / (mux * geom.rows);
    end else begin
      at.row  = index % geom.rows;
      at.col  = (index / geom.rows) % mux;
      at.bank = index / (geom.rows * mux);
    end
    return at;
  endfunction

  function automatic word_t background_word(int unsigned bg, int unsigned width);
    word_t word;
    word = '0;
    if (bg == 0) return word;
    for (int unsigned i = 0; i < width && i < MAX_WIDTH; i++) word[i] = (i >> (bg - 1)) & 1;
    return word;
  endfunction

  function automatic bit pattern_value(pattern_e pattern, addr_fields_t at);
    case (pattern)
      PAT_CHECKER: return (at.row & 1) ^ (at.col & 1);
      PAT_ROW:     return at.row & 1;
      PAT_COL:     return at.col & 1;
      default:     return 1'b0;
    endcase
  endfunction

  function automatic word_t data_word(mem_geom_t geom, int unsigned bg, pattern_e pattern,
                                      bit polarity, addr_fields_t at);
    return (background_word(bg, geom.width) ^ {MAX_WIDTH{pattern_value(pattern, at) ^ polarity}}) &
        width_mask(geom.width);
  endfunction

  // ---------------------------------------------------------------------------
  // Operation stream of a job
  // ---------------------------------------------------------------------------

  typedef enum int {
    REF_READ,
    REF_WRITE,
    REF_PAUSE
  } ref_kind_e;

  typedef struct {
    ref_kind_e    kind;
    int unsigned  address;
    addr_fields_t at;
    word_t        data;
    int unsigned  element;
    int unsigned  bg;
    int unsigned  op_index;
    int unsigned  cycles;
  } ref_op_t;

  // Yields the operations one at a time: every selected background in
  // ascending order, every element, every address, the element's operations
  class job_stream;
    mem_geom_t             geom;
    algorithm_t            algorithm;
    int unsigned           backgrounds [$];
    int unsigned           pause;

    protected word_t       mask;
    protected word_t       bg_word;
    protected int unsigned words;
    protected int unsigned bg_position;
    protected int unsigned element;
    protected int unsigned step;
    protected int unsigned op_index;

    function new(mem_geom_t shape, algorithm_t elements, int unsigned bg_mask,
                 int unsigned pause_cycles);
      geom      = shape;
      algorithm = elements;
      pause     = pause_cycles;
      mask      = width_mask(geom.width);
      words     = word_count(geom);
      for (int unsigned bg = 0; bg < 32; bg++) if (bg_mask[bg]) backgrounds.push_back(bg);
      restart();
    endfunction

    function void restart();
      bg_position = 0;
      element     = 0;
      step        = 0;
      op_index    = 0;
      if (backgrounds.size() > 0) bg_word = background_word(backgrounds[0], geom.width);
    endfunction

    function bit next(output ref_op_t op);
      op.kind     = REF_PAUSE;
      op.address  = 0;
      op.at       = split_address(geom, 0);
      op.data     = '0;
      op.element  = 0;
      op.bg       = 0;
      op.op_index = 0;
      op.cycles   = 0;
      while (bg_position < backgrounds.size()) begin
        instr_t current;

        // Next background
        if (element >= algorithm.size()) begin
          bg_position++;
          element  = 0;
          step     = 0;
          op_index = 0;
          if (bg_position < backgrounds.size())
            bg_word = background_word(backgrounds[bg_position], geom.width);
          continue;
        end
        current    = algorithm[element];
        op.element = element;
        op.bg      = backgrounds[bg_position];

        // Pause element
        if (current.pause) begin
          op.cycles = pause;
          element++;
          return 1'b1;
        end

        // Next element
        if (step >= words) begin
          element++;
          step     = 0;
          op_index = 0;
          continue;
        end

        // One operation
        op.at = element_address(geom, current, step);
        op.address = pack_address(geom, op.at);
        op.op_index = op_index;
        op.kind = current.ops[op_index].write ? REF_WRITE : REF_READ;
        op.data = (bg_word ^ {MAX_WIDTH{pattern_value(current.pattern, op.at) ^
                                        current.ops[op_index].polarity}}) & mask;
        if (op_index >= int'(current.op_count)) begin
          op_index = 0;
          step++;
        end else begin
          op_index++;
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Element cost
  // ---------------------------------------------------------------------------

  // Cycles of an element at full rate, N x k or the pause length
  function automatic longint unsigned element_cycles(mem_geom_t geom, instr_t element,
                                                     int unsigned pause);
    if (element.pause) return longint'(pause);
    return longint'(word_count(geom)) * longint'(element_ops(element));
  endfunction

  // Most cycles an element may take at the memory port
  function automatic longint unsigned element_limit(mem_geom_t geom, instr_t element,
                                                    int unsigned pause);
    return element_cycles(geom, element, pause) + 8;
  endfunction

  function automatic longint unsigned algorithm_cycles(
      mem_geom_t geom, algorithm_t algorithm, int unsigned backgrounds, int unsigned pause);
    longint unsigned sum;
    sum = 0;
    foreach (algorithm[i]) sum += element_cycles(geom, algorithm[i], pause);
    return sum * backgrounds;
  endfunction

  // ---------------------------------------------------------------------------
  // Fail log and job prediction
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned collar;
    int unsigned address;
    word_t       map;
    int unsigned element;
    int unsigned bg;
  } ref_fail_t;

  typedef struct {
    int unsigned collar;
    int unsigned address;
    word_t       map;
    int unsigned count;
    int unsigned element;
    int unsigned bg;
  } ref_entry_t;

  // One group's log
  class fail_log;
    ref_entry_t            entries                 [$];

    protected int unsigned counts[int unsigned];
    protected bit          overflows[int unsigned];

    function void clear();
      entries.delete();
      counts.delete();
      overflows.delete();
    endfunction

    function void add(ref_fail_t fail);
      int unsigned sum;
      sum = counts.exists(fail.collar) ? counts[fail.collar] : 0;
      counts[fail.collar] = (sum >= 65535) ? 65535 : sum + 1;

      // Merge into the entry of this address
      foreach (entries[i]) begin
        if (entries[i].collar == fail.collar && entries[i].address == fail.address) begin
          entries[i].map   = entries[i].map | fail.map;
          entries[i].count = (entries[i].count >= 255) ? 255 : entries[i].count + 1;
          return;
        end
      end

      // Allocate, or overflow
      if (entries.size() < LOG_DEPTH) begin
        ref_entry_t entry;
        entry.collar  = fail.collar;
        entry.address = fail.address;
        entry.map     = fail.map;
        entry.count   = 1;
        entry.element = fail.element;
        entry.bg      = fail.bg;
        entries.push_back(entry);
      end else begin
        overflows[fail.collar] = 1'b1;
      end
    endfunction

    function int unsigned fail_count(int unsigned collar);
      return counts.exists(collar) ? counts[collar] : 0;
    endfunction

    function bit overflow(int unsigned collar);
      return overflows.exists(collar) ? overflows[collar] : 1'b0;
    endfunction

    // Log indices of one memory's entries, in increasing order
    function void indices_of(int unsigned collar, output int unsigned indices[$]);
      indices.delete();
      foreach (entries[i]) if (entries[i].collar == collar) indices.push_back(i);
    endfunction

    function void points_of(int unsigned collar, output diag_point_t points[$]);
      points.delete();
      foreach (entries[i]) begin
        if (entries[i].collar == collar) begin
          diag_point_t point;
          point.address = entries[i].address;
          point.map     = entries[i].map;
          points.push_back(point);
        end
      end
    endfunction
  endclass

  class job_result;
    bit              pass;
    int unsigned     fails;
    bit              overflow;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned pauses;
    longint unsigned pause_cycles;
    ref_fail_t       failures     [$];
  endclass

  // Run a job on a memory and log its fails. The log may be null. Failing
  // reads are kept in the result when keep_failures is set.
  function automatic job_result run_job(ref_memory memory, job_stream stream, int unsigned collar,
                                        fail_log log, bit keep_failures = 1'b1);
    job_result result;
    ref_op_t   op;
    word_t     read_word;
    result = new();
    stream.restart();
    while (stream.next(
        op
    )) begin
      case (op.kind)
        REF_WRITE: begin
          memory.write(op.address, op.data);
          result.writes++;
        end
        REF_READ: begin
          read_word = memory.read(op.address);
          result.reads++;
          if (((read_word ^ op.data) & memory.mask) != '0) begin
            ref_fail_t fail;
            fail.collar  = collar;
            fail.address = op.address;
            fail.map     = (read_word ^ op.data) & memory.mask;
            fail.element = op.element;
            fail.bg      = op.bg;
            if (result.fails < 65535) result.fails++;
            if (log != null) log.add(fail);
            if (keep_failures) result.failures.push_back(fail);
          end
        end
        default: begin
          result.pauses++;
          result.pause_cycles += op.cycles;
        end
      endcase
    end
    result.pass     = (result.fails == 0);
    result.overflow = (log != null) ? log.overflow(collar) : 1'b0;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Command words and records
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] run_command(bit by_mem, alg_e alg, int unsigned start, bit bg_all,
                                              int unsigned bg_mask, int unsigned target,
                                              int unsigned budget, int unsigned pause);
    logic [63:0] word;
    word        = '0;
    word[63:60] = OP_RUN;
    word[59]    = by_mem;
    word[58:57] = alg;
    word[56:52] = 5'(start);
    word[51]    = bg_all;
    word[50:42] = 9'(bg_mask);
    if (by_mem) word[40:34] = 7'(target);
    else word[41:34] = 8'(target);
    word[33:26] = 8'(budget);
    word[25:2]  = 24'(pause);
    return word;
  endfunction

  function automatic logic [63:0] diag_command(int unsigned mem);
    logic [63:0] word;
    word        = '0;
    word[63:60] = OP_DIAG;
    word[40:34] = 7'(mem);
    return word;
  endfunction

  function automatic logic [63:0] analyze_command(int unsigned groups);
    logic [63:0] word;
    word        = '0;
    word[63:60] = OP_ANALYZE;
    word[41:34] = 8'(groups);
    return word;
  endfunction

  function automatic logic [63:0] infield_command(
      alg_e alg, int unsigned start, int unsigned window, int unsigned groups, int unsigned period);
    logic [63:0] word;
    word        = '0;
    word[63:60] = OP_INFIELD;
    word[58:57] = alg;
    word[56:52] = 5'(start);
    word[51:42] = 10'(window);
    word[41:34] = 8'(groups);
    word[25:2]  = 24'(period);
    return word;
  endfunction

  function automatic logic [63:0] config_command(int unsigned register_address, logic [31:0] value);
    logic [63:0] word;
    word        = '0;
    word[63:60] = OP_CONFIG;
    word[59:48] = 12'(register_address);
    word[31:0]  = value;
    return word;
  endfunction

  function automatic logic [63:0] plain_command(opcode_e opcode);
    logic [63:0] word;
    word        = '0;
    word[63:60] = opcode;
    return word;
  endfunction

  function automatic logic [63:0] completion_record(logic [3:0] opcode, rcode_e code,
                                                    logic [51:0] payload);
    return {REC_COMPLETION, opcode, code, payload};
  endfunction

  function automatic logic [63:0] diag_entry_record(int unsigned mem, maddr_t address,
                                                    int unsigned element, int unsigned bg,
                                                    int unsigned count, int unsigned index);
    logic [63:0] word;
    word        = '0;
    word[63:60] = REC_DIAG_ENTRY;
    word[59:53] = 7'(mem);
    word[52:51] = 2'(address.bank);
    word[50:39] = 12'(address.row);
    word[38:35] = 4'(address.col);
    word[34:30] = 5'(element);
    word[29:26] = 4'(bg);
    word[25:18] = 8'(count);
    word[17:12] = 6'(index);
    return word;
  endfunction

  function automatic logic [63:0] diag_map_record(int unsigned mem, int unsigned chunk, word_t map);
    logic [ 63:0] word;
    logic [191:0] wide;
    wide        = 192'(map);
    word        = '0;
    word[63:60] = REC_DIAG_MAP;
    word[59:53] = 7'(mem);
    word[52:51] = 2'(chunk);
    word[47:0]  = wide[48*chunk+:48];
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Command level
  // ---------------------------------------------------------------------------

  typedef enum int {
    OUTCOME_NONE        = 0,
    OUTCOME_PASS        = 1,
    OUTCOME_FAIL        = 2,
    OUTCOME_NOT_TESTED  = 3,
    OUTCOME_OVER_BUDGET = 4,
    OUTCOME_ABORTED     = 5
  } outcome_e;

  // Predicts the records of each command in the absence of aborts, refusals
  // and unreachable groups. Each executed command appends its records to
  // expected, with the bits that can be compared in expected_mask.
  class ref_block;
    localparam int unsigned WatchdogMin = 64;
    localparam int unsigned SaveWaitLog2 = 3;
    localparam int unsigned WindowOverhead = 64;

    mem_geom_t          geoms             [   NUM_MEMS];
    ref_memory          memories          [   NUM_MEMS];
    int unsigned        weights           [   NUM_MEMS];
    int unsigned        budget;
    int unsigned        pause;
    int unsigned        watchdog;
    int unsigned        fuse_program;
    int unsigned        fuse_sense;
    int unsigned        fuse_retry;
    instr_t             ucode             [UCODE_DEPTH];
    bit                 ucode_written     [UCODE_DEPTH];
    fail_log            logs              [ NUM_GROUPS];
    outcome_e           outcomes          [   NUM_MEMS];
    bit                 overflows         [   NUM_MEMS];
    int unsigned        fail_counts       [   NUM_MEMS];
    job_result          jobs              [   NUM_MEMS];

    // Memories whose last signature job left a valid signature. The block
    // writes no expected signature, so it cannot predict its SIGNATURE records.
    bit                 signed_last       [   NUM_MEMS];

    // Memories in the order their jobs start, size order when empty
    int unsigned        dispatch_order    [          $];

    // Units built so far
    bit                 transparent_built;

    // In-field mode, from an accepted INFIELD to ABORT or rst_n
    bit                 infield;

    logic        [63:0] expected          [          $];
    logic        [63:0] expected_mask     [          $];

    function new();
      for (int m = 0; m < NUM_MEMS; m++) begin
        geoms[m]    = cfg_geom(m);
        memories[m] = null;
      end
      foreach (logs[g]) logs[g] = new();
      transparent_built = 1'b0;
      reset();
    endfunction

    // State after rst_n
    function void reset();
      for (int m = 0; m < NUM_MEMS; m++) begin
        weights[m]     = nmb_geom_pkg::weight_rule(word_count(geoms[m]), geoms[m].width);
        outcomes[m]    = OUTCOME_NONE;
        overflows[m]   = 1'b0;
        fail_counts[m] = 0;
        signed_last[m] = 1'b0;
        jobs[m]        = null;
      end
      budget       = DEFAULT_BUDGET;
      pause        = DEFAULT_PAUSE;
      watchdog     = 65535;
      fuse_program = 2665;
      fuse_sense   = 54;
      fuse_retry   = 'h33;
      infield      = 1'b0;
      foreach (ucode[e]) begin
        ucode[e]         = '0;
        ucode_written[e] = 1'b0;
      end
      foreach (logs[g]) logs[g].clear();
      expected.delete();
      expected_mask.delete();
    endfunction

    // Memory under test, created fault-free with zero contents when unset
    function ref_memory memory(int unsigned mem);
      if (memories[mem] == null) memories[mem] = new(geoms[mem]);
      return memories[mem];
    endfunction

    function void execute(logic [63:0] command);
      logic [3:0] opcode;
      opcode = command[63:60];
      if (!command_valid(command)) begin
        complete(opcode, RC_INVALID, '0);
        return;
      end
      if (infield && refused_in_field(command)) begin
        complete(opcode, RC_BUSY, '0);
        return;
      end
      case (opcode)
        OP_RUN:
        if (command[58:57] == ALG_TRANSPARENT && !transparent_built)
          complete(opcode, RC_NOT_AVAILABLE, '0);
        else run(command);
        OP_DIAG:
        if (signed_last[command[40:34]]) complete(opcode, RC_NOT_AVAILABLE, '0);
        else diag(int'(command[40:34]));
        OP_STATUS: begin
          expected.push_back(completion_record(opcode, RC_OK, '0));
          expected_mask.push_back({12'hFFF, 32'h0, 20'hFFFFF});
        end
        OP_INFIELD: begin
          infield = 1'b1;
          complete(opcode, RC_OK, '0);
        end
        OP_ABORT: begin
          infield = 1'b0;
          complete(opcode, RC_OK, '0);
        end
        OP_CONFIG: begin
          write_register(int'(command[59:48]), command[31:0]);
          complete(opcode, RC_OK, '0);
        end
        default: complete(opcode, RC_NOT_AVAILABLE, '0);
      endcase
    endfunction

    function void complete(logic [3:0] opcode, rcode_e code, logic [51:0] payload);
      expected.push_back(completion_record(opcode, code, payload));
      expected_mask.push_back('1);
    endfunction

    // Checks that make a command INVALID
    function bit command_valid(logic [63:0] command);
      logic [63:0] used;
      logic [ 7:0] groups;
      int unsigned alg;
      int unsigned start;
      algorithm_t  algorithm;
      used   = 64'hF000_0000_0000_0000;
      groups = command[41:34];
      alg    = command[58:57];
      start  = command[56:52];
      case (command[63:60])
        OP_RUN: used = command[59] ? 64'hFFFF_FDFF_FFFF_FFFE : 64'hFFFF_FFFF_FFFF_FFFE;
        OP_SIGNATURE: used[56:0] = '1;
        OP_DIAG: used[40:34] = '1;
        OP_ANALYZE: used[41:34] = '1;
        OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD, OP_STATUS, OP_ABORT: ;
        OP_INFIELD: begin
          used[58:34] = '1;
          used[25:2]  = '1;
        end
        OP_CONFIG: begin
          used[59:48] = '1;
          used[31:0]  = '1;
        end
        default: return 1'b0;
      endcase
      if ((command & ~used) != '0) return 1'b0;

      // Check the algorithm and its start entry
      if (command[63:60] inside {OP_RUN, OP_INFIELD}) begin
        if (start != 0 && alg != ALG_USER) return 1'b0;
        if (alg == ALG_USER) begin
          algorithm = user_algorithm(ucode, ucode_written, start);
          if (algorithm.size() == 0) return 1'b0;
        end
      end

      case (command[63:60])
        OP_RUN: begin
          if (command[59]) begin
            if (command[40:34] >= NUM_MEMS) return 1'b0;
          end else if (!groups_valid(groups)) begin
            return 1'b0;
          end

          // Require bg_all with algorithm 2, which ignores the mask and never
          // runs in signature mode
          if (alg == ALG_TRANSPARENT) return command[51] && !command[1];
          if (!command[51] && command[50:42] == '0) return 1'b0;
          if ((int'(command[50:42]) >> NUM_BG) != 0) return 1'b0;
        end
        OP_DIAG: if (command[40:34] >= NUM_MEMS) return 1'b0;
        OP_ANALYZE: if (!groups_valid(groups)) return 1'b0;
        OP_INFIELD: begin
          if (!groups_valid(groups)) return 1'b0;
          return infield_valid(command);
        end
        OP_CONFIG: return register_writable(int'(command[59:48]), command[31:0]);
        OP_SIGNATURE: return signature_valid(command);
        default: ;
      endcase
      return 1'b1;
    endfunction

    // A data chunk below SIG_CHUNKS within the width, or a key of alg 0, 1 or
    // 3 with a start only for alg 3 and a background mask in range
    function bit signature_valid(logic [63:0] command);
      int unsigned chunk;
      chunk = command[56:55];
      if (int'(command[54:48]) >= NUM_MEMS) return 1'b0;
      if (chunk != 3) begin
        if (chunk >= SIG_CHUNKS) return 1'b0;
        for (int i = 0; i < SIG_CHUNK_W; i++)
          if (command[i] && chunk * SIG_CHUNK_W + i >= MAX_WIDTH) return 1'b0;
        return 1'b1;
      end
      if (command[47:16] != '0 || command[15:14] == 2'd2) return 1'b0;
      if (command[15:14] != 2'd3 && command[13:9] != '0) return 1'b0;
      return command[8:0] != '0 && (int'(command[8:0]) >> NUM_BG) == 0;
    endfunction

    // Algorithm, window and period checks of INFIELD
    function bit infield_valid(logic [63:0] command);
      algorithm_t  algorithm;
      int unsigned window;
      int unsigned period;
      window = command[51:42];
      period = command[25:2];
      case (command[58:57])
        ALG_TRANSPARENT: algorithm = rom_algorithm(ALG_TRANSPARENT);
        ALG_USER: algorithm = user_algorithm(ucode, ucode_written, int'(command[56:52]));
        default: return 1'b0;
      endcase
      if (!runs_transparently(algorithm)) return 1'b0;
      if (window < word_operations(algorithm)) return 1'b0;
      return (period >> $clog2(NUM_GROUPS)) >= window_bound(window);
    endfunction

    // First operation a read, no pause, last write of polarity 0. An
    // algorithm with no write is accepted, because it leaves every word as it
    // found it.
    function bit runs_transparently(algorithm_t algorithm);
      bit last_polarity;
      if (algorithm.size() == 0 || algorithm[0].pause || algorithm[0].ops[0].write) return 1'b0;
      last_polarity = 1'b0;
      foreach (algorithm[i]) begin
        if (algorithm[i].pause) return 1'b0;
        for (int j = 0; j <= int'(algorithm[i].op_count); j++)
          if (algorithm[i].ops[j].write) last_polarity = algorithm[i].ops[j].polarity;
      end
      return !last_polarity;
    endfunction

    function int unsigned word_operations(algorithm_t algorithm);
      int unsigned total;
      total = 0;
      foreach (algorithm[i]) total += element_ops(algorithm[i]);
      return total;
    endfunction

    // Longest window in cycles for W operations
    function int unsigned window_bound(int unsigned window);
      return window + ((window >> 1) << SaveWaitLog2) + WindowOverhead;
    endfunction

    // Commands that a running INFIELD answers with BUSY
    function bit refused_in_field(logic [63:0] command);
      int unsigned address;
      address = command[59:48];
      case (command[63:60])
        OP_RUN, OP_ANALYZE, OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD, OP_INFIELD: return 1'b1;
        OP_CONFIG: return address >= 'h400 && address < 'h400 + 4 * UCODE_DEPTH;
        default: return 1'b0;
      endcase
    endfunction

    function bit groups_valid(logic [7:0] groups);
      if (groups == '0) return 1'b0;
      if (groups == 8'hFF) return 1'b1;
      return (int'(groups) >> NUM_GROUPS) == 0;
    endfunction

    function bit register_writable(int unsigned address, logic [31:0] value);
      if (address % 4 != 0) return 1'b0;
      if (address == 'h02C) return value[23:0] >= WatchdogMin;
      if (address >= 'h024 && address <= 'h03C) return 1'b1;
      if (address >= 'h100 && address < 'h100 + NUM_MEMS / 2) begin
        for (int j = 0; j < 8; j++) if (value[4*j+:4] == '0) return 1'b0;
        return 1'b1;
      end
      return address >= 'h400 && address < 'h400 + 4 * UCODE_DEPTH;
    endfunction

    function void write_register(int unsigned address, logic [31:0] value);
      case (address)
        'h024: budget = value[7:0];
        'h028: pause = value[23:0];
        'h02C: watchdog = value[23:0];
        'h030: fuse_program = value[15:0];
        'h034: fuse_sense = value[15:0];
        'h038: fuse_retry = value[7:0];
        // Clear FAULT, which the model does not hold
        'h03C: ;
        default:
        if (address >= 'h400) begin
          ucode[(address-'h400)/4]         = instr_from_bits(value);
          ucode_written[(address-'h400)/4] = 1'b1;
        end else begin
          for (int j = 0; j < 8; j++) weights[(address-'h100)/4*8+j] = value[4*j+:4];
        end
      endcase
    endfunction

    // Memories that a RUN's job order visits in one group
    function void group_jobs(int unsigned group, bit selected[NUM_MEMS],
                             output int unsigned order[$]);
      order.delete();
      if (dispatch_order.size() > 0) begin
        foreach (dispatch_order[i]) begin
          if (dispatch_order[i] / COLLARS_PER_GROUP == group && selected[dispatch_order[i]])
            order.push_back(dispatch_order[i]);
        end
        return;
      end

      // Largest first, lower collar on a tie
      for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
        int unsigned mem;
        int          slot;
        mem = group * COLLARS_PER_GROUP + c;
        if (!selected[mem]) continue;
        slot = order.size();
        for (int i = 0; i < order.size(); i++) begin
          if (word_count(geoms[mem]) > word_count(geoms[order[i]])) begin
            slot = i;
            break;
          end
        end
        order.insert(slot, mem);
      end
    endfunction

    function void run(logic [63:0] command);
      bit                 selected   [NUM_MEMS];
      algorithm_t         algorithm;
      int unsigned        bg_mask;
      int unsigned        run_budget;
      int unsigned        run_pause;
      int unsigned        tested;
      int unsigned        failed;
      int unsigned        untested;
      int unsigned        not_signed;
      logic        [51:0] payload;
      rcode_e             code;

      // Settings
      algorithm = (command[58:57] == ALG_USER) ? user_algorithm(
          ucode, ucode_written, int'(command[56:52])) : rom_algorithm(alg_e'(command[58:57]));
      bg_mask = command[51] ? (1 << NUM_BG) - 1 : int'(command[50:42]);
      run_budget = (command[33:26] != 0) ? int'(command[33:26]) : budget;
      run_pause = (command[25:2] != 0) ? int'(command[25:2]) : pause;

      // Selection and budget
      tested = 0;
      failed = 0;
      untested = 0;
      not_signed = 0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        selected[m] = command[59] ? (m == int'(command[40:34])) :
            (command[41:34] == 8'hFF || command[34+m/COLLARS_PER_GROUP]);
        if (selected[m] && weights[m] > run_budget) begin
          selected[m]    = 1'b0;
          outcomes[m]    = OUTCOME_OVER_BUDGET;
          overflows[m]   = 1'b0;
          fail_counts[m] = 0;
          jobs[m]        = null;
          untested++;
        end
      end

      // Jobs, group by group. A memory without compare data, or any memory
      // of a RUN with the misr bit, runs in signature mode, and with no
      // expected signature written it is not tested. Algorithm 2 starts no job
      // for a memory without compare data.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int unsigned order[$];
        bit          any_job;
        group_jobs(g, selected, order);
        any_job = 1'b0;
        foreach (order[i])
          if (geoms_compare(order[i]) || command[58:57] != ALG_TRANSPARENT) any_job = 1'b1;
        if (any_job) logs[g].clear();
        foreach (order[i]) begin
          int unsigned mem;
          job_stream   stream;
          mem              = order[i];
          if (command[1] || !geoms_compare(mem)) begin
            outcomes[mem]    = OUTCOME_NOT_TESTED;
            overflows[mem]   = 1'b0;
            fail_counts[mem] = 0;
            jobs[mem]        = null;
            signed_last[mem] = command[58:57] != ALG_TRANSPARENT;
            not_signed++;
            continue;
          end
          stream           = new(geoms[mem], algorithm, bg_mask, run_pause);
          jobs[mem]        = run_job(memory(mem), stream, mem % COLLARS_PER_GROUP, logs[g], 1'b0);
          outcomes[mem]    = jobs[mem].pass ? OUTCOME_PASS : OUTCOME_FAIL;
          overflows[mem]   = jobs[mem].overflow;
          fail_counts[mem] = jobs[mem].fails;
          tested++;
          if (!jobs[mem].pass) failed++;
        end
      end

      // Completion
      if (untested > 0) code = RC_OVER_BUDGET;
      else if (not_signed > 0) code = RC_NOT_TESTED;
      else if (failed > 0) code = RC_FAIL;
      else code = RC_OK;
      payload        = '0;
      payload[51:44] = 8'(tested);
      payload[43:36] = 8'(failed);
      payload[35:28] = 8'(untested + not_signed);
      complete(OP_RUN, code, payload);
    endfunction

    function void diag(int unsigned mem);
      int unsigned group;
      int unsigned collar;
      int unsigned indices[$];
      logic [51:0] payload;
      group  = mem / COLLARS_PER_GROUP;
      collar = mem % COLLARS_PER_GROUP;
      logs[group].indices_of(collar, indices);
      foreach (indices[i]) begin
        ref_entry_t entry;
        entry = logs[group].entries[indices[i]];
        expected.push_back(diag_entry_record(
                           mem,
                           to_maddr(
                               geoms[mem], entry.address
                           ),
                           entry.element,
                           entry.bg,
                           entry.count,
                           indices[i]
                           ));
        expected_mask.push_back('1);
        for (int chunk = 0; chunk < MAP_CHUNKS; chunk++) begin
          expected.push_back(diag_map_record(mem, chunk, entry.map));
          expected_mask.push_back('1);
        end
      end
      payload        = '0;
      payload[51:44] = 8'(indices.size());
      payload[43]    = logs[group].overflow(collar);
      payload[42:27] = 16'(logs[group].fail_count(collar));
      payload[26:23] = 4'(outcomes[mem]);
      complete(OP_DIAG, RC_OK, payload);
    endfunction

    function bit geoms_compare(int unsigned mem);
      return GEOM[mem].compare;
    endfunction

    // RESULT register of a memory
    function logic [31:0] result_register(int unsigned mem);
      logic [31:0] value;
      value        = '0;
      value[3:0]   = 4'(outcomes[mem]);
      value[4]     = overflows[mem];
      value[31:16] = 16'(fail_counts[mem]);
      return value;
    endfunction

    function logic [31:0] weight_register(int unsigned word);
      logic [31:0] value;
      for (int j = 0; j < 8; j++) value[4*j+:4] = 4'(weights[8*word+j]);
      return value;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STATUS and ABORT records behind a full result FIFO
  // ---------------------------------------------------------------------------

  localparam int unsigned BYPASS_COUNT_LIMIT = 255;

  typedef enum int {
    BYPASS_STATUS,
    BYPASS_ABORT
  } bypass_kind_e;

  // A record as written into the output register, with the FIFO level and
  // whether an ABORT completion was still unwritten in that cycle, which the
  // status word of a STATUS record shows
  typedef struct {
    bypass_kind_e kind;
    int unsigned  level;
    bit           abort_open;
  } bypass_record_t;

  // Result FIFO while STATUS and ABORT are its only writers and every read is
  // known. A request is written into the output register when nothing waits
  // there, and moves on into the FIFO when it has room. Else it is counted by
  // kind, and a request that finds its count at 255 gives no record. A
  // record keeps the status word of the cycle it was written in.
  class bypass_path;
    int unsigned    depth;
    bypass_record_t fifo[$];
    bit             waiting;
    bypass_record_t waiting_rec;
    int unsigned    counted[2];
    int unsigned    dropped[2];
    int unsigned    reads;

    function new(int unsigned depth);
      this.depth = depth;
      waiting    = 0;
      reads      = 0;
      foreach (counted[k]) begin
        counted[k] = 0;
        dropped[k] = 0;
      end
    endfunction

    // Returns 0 for a request that gives no record
    function bit request(bypass_kind_e kind);
      if (!waiting && fifo.size() < depth) begin
        fifo.push_back(form(kind, fifo.size()));
        return 1;
      end
      if (!waiting) begin
        waiting     = 1;
        waiting_rec = form(kind, fifo.size());
        return 1;
      end
      if (counted[kind] >= BYPASS_COUNT_LIMIT) begin
        dropped[kind]++;
        return 0;
      end
      counted[kind]++;
      return 1;
    endfunction

    // The reader takes the oldest record. The waiting record fills the room,
    // and in the same cycle the next unwritten one, STATUS ahead of ABORT, is
    // written in its place, seeing the level before that fill.
    function bit read(output bypass_record_t rec);
      rec = '{kind: BYPASS_STATUS, level: 0, abort_open: 0};
      if (fifo.size() == 0) return 0;
      rec = fifo.pop_front();
      reads++;
      if (waiting) begin
        int unsigned level = fifo.size();
        waiting = 0;
        fifo.push_back(waiting_rec);
        if (counted[BYPASS_STATUS] > 0) begin
          counted[BYPASS_STATUS]--;
          waiting     = 1;
          waiting_rec = form(BYPASS_STATUS, level);
        end else if (counted[BYPASS_ABORT] > 0) begin
          counted[BYPASS_ABORT]--;
          waiting     = 1;
          waiting_rec = form(BYPASS_ABORT, level);
        end
      end
      return 1;
    endfunction

    // An ABORT keeps busy set while its completion is counted, not once it
    // is written
    function bit abort_open();
      return counted[BYPASS_ABORT] > 0;
    endfunction

    // Records still to be read, written or not
    function int unsigned due();
      return fifo.size() + int'(waiting) + counted[BYPASS_STATUS] + counted[BYPASS_ABORT];
    endfunction

    function bypass_record_t form(bypass_kind_e kind, int unsigned level);
      bypass_record_t rec;
      rec.kind       = kind;
      rec.level      = level;
      rec.abort_open = abort_open();
      return rec;
    endfunction

    function string text();
      return $sformatf("%0d in the FIFO, %0d waiting, %0d STATUS and %0d ABORT counted, %0d STATUS and %0d ABORT without a record",
                       fifo.size(), waiting, counted[BYPASS_STATUS], counted[BYPASS_ABORT],
                       dropped[BYPASS_STATUS], dropped[BYPASS_ABORT]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Redundancy analysis, repair image and fuses
  // ---------------------------------------------------------------------------

  // Spare s is spare row s below SPARE_ROWS, else spare column s - SPARE_ROWS
  localparam int unsigned NUM_SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned LINE_W = 14;

  // An allocation, or the contents of a collar's repair register
  typedef struct packed {
    logic [NUM_SPARES-1:0]             used;
    logic [NUM_SPARES-1:0]             defective;
    logic [NUM_SPARES-1:0][LINE_W-1:0] line;
  } alloc_t;

  // One fail point: a row line {bank, row} and a data bit
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [7:0]        bit_index;
  } point_t;

  // A failing setting of alg 1 or 3, kept for the re-tests of REPAIR SOFT
  localparam int unsigned RETEST_SLOTS = 2;

  typedef struct packed {
    logic        used;
    logic [1:0]  alg;
    logic [4:0]  start;
    logic [23:0] pause;
    logic [8:0]  bg_mask;
  } retest_slot_t;

  typedef struct {
    alloc_t      alloc;
    logic [NUM_SPARES-1:0] chain_used;
    logic [NUM_SPARES-1:0] chain_defective;
    logic [NUM_SPARES-1:0] repair_burned;
    logic [NUM_SPARES-1:0] retire_burned;
    verdict_e    verdict;
    bit          tested;
    bit          analysed;
    bit          march_c;
    logic [8:0]  march_c_bg;
    bit          transparent;
    retest_slot_t [RETEST_SLOTS-1:0] slot;
    bit          lost;
  } ref_image_t;

  function automatic bit is_column(int unsigned spare);
    return spare >= SPARE_ROWS;
  endfunction

  function automatic int unsigned spare_index(int unsigned spare);
    return is_column(spare) ? spare - SPARE_ROWS : spare;
  endfunction

  function automatic verdict_e worse(verdict_e a, verdict_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic string alloc_text(alloc_t alloc);
    string text;
    text = "";
    for (int s = 0; s < NUM_SPARES; s++) begin
      if (!alloc.used[s] && !alloc.defective[s]) continue;
      text = {text, $sformatf(" %s%0d:%s%0d%s", is_column(s) ? "col" : "row", spare_index(s),
                              is_column(s) ? "bit " : "line ", int'(alloc.line[s]),
                              alloc.defective[s] ? "(defective)" : "")};
    end
    return (text == "") ? " none" : text;
  endfunction

  // Repair port that a collar register drives
  function automatic repair_port_t port_of(alloc_t alloc);
    repair_port_t port;
    port = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      port.row_en[s]   = alloc.used[s] & ~alloc.defective[s];
      port.row_addr[s] = RADDR_W'(alloc.line[s]);
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      port.col_en[s]  = alloc.used[SPARE_ROWS+s] & ~alloc.defective[SPARE_ROWS+s];
      port.col_bit[s] = BIT_W'(alloc.line[SPARE_ROWS+s]);
    end
    return port;
  endfunction

  // Compare enables, and lines where enabled
  function automatic bit port_matches(repair_port_t seen, repair_port_t expected);
    if (seen.row_en !== expected.row_en || seen.col_en !== expected.col_en) return 1'b0;
    for (int s = 0; s < SPARE_ROWS; s++)
      if (expected.row_en[s] && seen.row_addr[s] !== expected.row_addr[s]) return 1'b0;
    for (int s = 0; s < SPARE_COLS; s++)
      if (expected.col_en[s] && seen.col_bit[s] !== expected.col_bit[s]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string port_text(repair_port_t port);
    string text;
    text = "";
    for (int s = 0; s < SPARE_ROWS; s++)
      if (port.row_en[s]) text = {text, $sformatf(" row%0d:line %0d", s, port.row_addr[s])};
    for (int s = 0; s < SPARE_COLS; s++)
      if (port.col_en[s]) text = {text, $sformatf(" col%0d:bit %0d", s, port.col_bit[s])};
    return (text == "") ? " none" : text;
  endfunction

  // Row line of a word address, as the repair port gives it
  function automatic int unsigned row_line(mem_geom_t geom, int unsigned address);
    addr_fields_t fields;
    fields = split_address(geom, address);
    return int'(spare_row_address(fields.bank, fields.row));
  endfunction

  // A cover: row lines and data bits
  typedef struct {
    int unsigned rows[$];
    int unsigned cols[$];
  } cover_t;

  function automatic bit covered(point_t point, int unsigned rows[$], int unsigned cols[$]);
    foreach (rows[i]) if (point.line == LINE_W'(rows[i])) return 1'b1;
    foreach (cols[i]) if (point.bit_index == 8'(cols[i])) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit covers_all(point_t points[$], int unsigned rows[$], int unsigned cols[$]);
    foreach (points[i]) if (!covered(points[i], rows, cols)) return 1'b0;
    return 1'b1;
  endfunction

  // Every cover with at most the given spares, found by branching on the
  // first uncovered point, which a row or a column must take
  function automatic void search_covers(point_t points[$], int unsigned rows_left,
                                        int unsigned cols_left, int unsigned rows[$],
                                        int unsigned cols[$], ref cover_t found[$]);
    int first;
    first = -1;
    foreach (points[i]) begin
      if (!covered(points[i], rows, cols)) begin
        first = i;
        break;
      end
    end
    if (first < 0) begin
      cover_t choice;
      choice.rows = rows;
      choice.cols = cols;
      found.push_back(choice);
      return;
    end
    if (rows_left > 0) begin
      int unsigned more[$];
      more = rows;
      more.push_back(int'(points[first].line));
      search_covers(points, rows_left - 1, cols_left, more, cols, found);
    end
    if (cols_left > 0) begin
      int unsigned more[$];
      more = cols;
      more.push_back(int'(points[first].bit_index));
      search_covers(points, rows_left, cols_left - 1, rows, more, found);
    end
  endfunction

  // Keep the covers from which no line can be dropped
  function automatic bit irredundant(point_t points[$], cover_t choice);
    foreach (choice.rows[i]) begin
      int unsigned rows[$];
      rows = choice.rows;
      rows.delete(i);
      if (covers_all(points, rows, choice.cols)) return 1'b0;
    end
    foreach (choice.cols[i]) begin
      int unsigned cols[$];
      cols = choice.cols;
      cols.delete(i);
      if (covers_all(points, choice.rows, cols)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // All ways to place the chosen lines on the free spares of one kind
  function automatic void place_lines(alloc_t base, int unsigned lines[$], int unsigned free[$],
                                      ref alloc_t found[$]);
    if (lines.size() == 0) begin
      found.push_back(base);
      return;
    end
    foreach (free[i]) begin
      alloc_t      next;
      int unsigned rest_lines[$];
      int unsigned rest_free[$];
      next = base;
      next.used[free[i]] = 1'b1;
      next.line[free[i]] = LINE_W'(lines[0]);
      rest_lines = lines;
      rest_lines.delete(0);
      rest_free = free;
      rest_free.delete(i);
      place_lines(next, rest_lines, rest_free, found);
    end
  endfunction

  // Allocate must-repair lines one at a time, rows first, until none is
  // left, and tell whether the points left exceed the CAM. Running out of
  // spares on the way is not an overflow.
  function automatic bit cam_overflow(point_t points[$], int unsigned rows_left,
                                      int unsigned cols_left);
    int unsigned rows[$];
    int unsigned cols[$];
    int unsigned left;
    bit          changed;
    changed = 1'b1;
    while (changed) begin
      int unsigned per_line[int unsigned];
      int unsigned per_bit [int unsigned];
      changed = 1'b0;
      foreach (points[i]) begin
        int unsigned line;
        int unsigned bit_index;
        if (covered(points[i], rows, cols)) continue;
        line      = int'(points[i].line);
        bit_index = int'(points[i].bit_index);
        per_line[line]     = per_line.exists(line) ? per_line[line] + 1 : 1;
        per_bit[bit_index] = per_bit.exists(bit_index) ? per_bit[bit_index] + 1 : 1;
      end
      foreach (per_line[line]) begin
        if (per_line[line] <= cols_left) continue;
        if (rows_left == 0) return 1'b0;
        rows.push_back(line);
        rows_left--;
        changed = 1'b1;
        break;
      end
      if (changed) continue;
      foreach (per_bit[bit_index]) begin
        if (per_bit[bit_index] <= rows_left) continue;
        if (cols_left == 0) return 1'b0;
        cols.push_back(bit_index);
        cols_left--;
        changed = 1'b1;
        break;
      end
    end
    left = 0;
    foreach (points[i]) if (!covered(points[i], rows, cols)) left++;
    return left > CAM_DEPTH;
  endfunction

  class job_analysis;
    verdict_e verdict;
    alloc_t   choices[$];
  endclass

  // Analyse the fail points of one job from the collar's register and the
  // image's allocation at job start. The first choice is the one the model
  // takes when the design's own choice is not yet known.
  function automatic job_analysis analyse_job(point_t points[$], alloc_t collar, alloc_t image);
    job_analysis result;
    bit          defective [NUM_SPARES];
    bit          loaded    [NUM_SPARES];
    bit          kept      [NUM_SPARES];
    int unsigned free_rows [$];
    int unsigned free_cols [$];
    int unsigned kept_rows [$];
    int unsigned kept_cols [$];
    point_t      open      [$];
    cover_t      covers    [$];
    int          fewest_marked;
    result = new();

    // Spare states at job start
    for (int s = 0; s < NUM_SPARES; s++) begin
      defective[s] = collar.defective[s] | image.defective[s];
      loaded[s]    = !defective[s] && collar.used[s];
      kept[s]      = !defective[s] && !loaded[s] && image.used[s];
      if (kept[s]) begin
        if (is_column(s)) kept_cols.push_back(int'(image.line[s]));
        else kept_rows.push_back(int'(image.line[s]));
      end
      if (!defective[s] && !loaded[s] && !kept[s]) begin
        if (is_column(s)) free_cols.push_back(s);
        else free_rows.push_back(s);
      end
    end
    if (points.size() == 0) begin
      result.verdict = VD_CLEAN;
      result.choices.push_back(image);
      return result;
    end

    // Points that kept spares cover take no further part
    foreach (points[i]) if (!covered(points[i], kept_rows, kept_cols)) open.push_back(points[i]);

    // Solve over the free spares
    begin
      int unsigned none[$];
      search_covers(open, free_rows.size(), free_cols.size(), none, none, covers);
    end
    fewest_marked = NUM_SPARES + 1;
    foreach (covers[i]) begin
      alloc_t base;
      alloc_t placed_rows[$];
      int     marked;
      if (!irredundant(open, covers[i])) continue;

      // A loaded spare whose line takes a new spare of its kind is defective
      base   = image;
      marked = 0;
      for (int s = 0; s < NUM_SPARES; s++) begin
        if (!loaded[s]) continue;
        base.used[s] = 1'b1;
        base.line[s] = collar.line[s];
        if (is_column(s)) begin
          foreach (covers[i].cols[j]) if (covers[i].cols[j] == int'(collar.line[s])) begin
            base.defective[s] = 1'b1;
            marked++;
          end
        end else begin
          foreach (covers[i].rows[j]) if (covers[i].rows[j] == int'(collar.line[s])) begin
            base.defective[s] = 1'b1;
            marked++;
          end
        end
      end
      if (marked > fewest_marked) continue;
      if (marked < fewest_marked) begin
        fewest_marked = marked;
        result.choices.delete();
      end
      place_lines(base, covers[i].rows, free_rows, placed_rows);
      foreach (placed_rows[k]) begin
        alloc_t placed[$];
        place_lines(placed_rows[k], covers[i].cols, free_cols, placed);
        foreach (placed[n]) result.choices.push_back(placed[n]);
      end
    end
    if (result.choices.size() > 0) begin
      result.verdict = VD_REPAIRABLE;
      return result;
    end

    // More points than the CAM holds after must-repair allocation over the
    // free spares give unrepairable. Otherwise the whole spare set, every
    // spare free, is tried on every point of the job.
    covers.delete();
    if (cam_overflow(open, free_rows.size(), free_cols.size())) begin
      result.verdict = VD_UNREPAIRABLE;
    end else begin
      int unsigned none[$];
      search_covers(points, SPARE_ROWS, SPARE_COLS, none, none, covers);
      result.verdict = (covers.size() > 0) ? VD_EXHAUSTED : VD_UNREPAIRABLE;
    end
    result.choices.push_back(image);
    return result;
  endfunction

  // CRC-16, polynomial 0x1021, initial value 0xFFFF, most significant bit first
  function automatic logic [15:0] fuse_crc(logic [15:0] words[$]);
    logic [15:0] crc;
    crc = FUSE_CRC_INIT;
    foreach (words[i]) begin
      for (int b = 15; b >= 0; b--) begin
        bit feedback;
        feedback = crc[15] ^ words[i][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ FUSE_CRC_POLY;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] fuse_record(fuse_rec_e kind, int unsigned spare,
                                              int unsigned mem, int unsigned line);
    fuse_record_t record;
    record          = '0;
    record.kind     = kind;
    record.column   = is_column(spare);
    record.spare    = 1'(spare_index(spare));
    record.mem      = 7'(mem);
    record.line     = 14'(line);
    return record;
  endfunction

  // Outcome of a walk over the segment list
  class fuse_walk;
    bit          crc_ok;
    int unsigned applied;
    int unsigned skipped;
    int unsigned first_free;
    logic [31:0] records[$];
  endclass

  function automatic fuse_walk walk_segments(logic [15:0] words[FUSE_WORDS]);
    fuse_walk    walk;
    int unsigned address;
    walk = new();
    walk.crc_ok  = 1'b1;
    walk.applied = 0;
    walk.skipped = 0;
    address = 0;
    while (address < FUSE_WORDS) begin
      int unsigned count;
      int unsigned length;
      logic [15:0] body[$];
      if (words[address] == 16'h0) break;
      if (!words[address][15]) begin
        address++;
        continue;
      end
      count  = int'(words[address][FUSE_RECORDS_W-1:0]);
      length = 2 * count + 3;
      if (address + length > FUSE_WORDS) begin
        walk.crc_ok = 1'b0;
        break;
      end
      if (words[address+length-1][2:0] == 3'b000) begin
        walk.skipped++;
        address += length;
        continue;
      end
      for (int i = 0; i < 2 * count + 1; i++) body.push_back(words[address+i]);
      if (fuse_crc(body) != words[address+2*count+1]) begin
        walk.crc_ok = 1'b0;
        break;
      end
      for (int r = 0; r < count; r++)
        walk.records.push_back({words[address+1+2*r], words[address+2+2*r]});
      walk.applied++;
      address += length;
    end
    walk.first_free = address;
    if (!walk.crc_ok) begin
      walk.records.delete();
      walk.applied = 0;
    end
    return walk;
  endfunction

  // First word after the last segment, committed or not
  function automatic int unsigned list_end(logic [15:0] words[FUSE_WORDS]);
    int unsigned address;
    address = 0;
    while (address < FUSE_WORDS && words[address] != 16'h0) begin
      if (!words[address][15]) address++;
      else address += 2 * int'(words[address][FUSE_RECORDS_W-1:0]) + 3;
    end
    return (address > FUSE_WORDS) ? FUSE_WORDS : address;
  endfunction

  // Repair state of the whole block: the image, the collars' registers and
  // the expected fuse contents
  class repair_model;
    ref_image_t  image     [NUM_MEMS];
    alloc_t      collar    [NUM_MEMS];
    alloc_t      choices   [NUM_MEMS][$];
    bit          load_failed;
    int unsigned loads_made;
    int unsigned applied;
    int unsigned skipped;
    int unsigned first_free;
    bit          program_failed;

    // REPAIR SOFT in progress
    int unsigned soft_members[$];
    bit          soft_retest  [NUM_MEMS];
    bit          soft_failed  [NUM_MEMS];
    bit          soft_repaired[NUM_MEMS];
    bit          soft_not_run [NUM_MEMS];
    int unsigned soft_round;

    // Memories that REPAIR SOFT leaves out of its shift and re-test
    bit          soft_excluded[NUM_MEMS];

    // Microcode writes so far, in command order, and the count at the first
    // failing job of each slot. A slot of alg 3 whose count differs has seen
    // a write since, so its code can no longer be repeated.
    int unsigned ucode_writes;
    int unsigned slot_writes[NUM_MEMS][RETEST_SLOTS];

    function new();
      foreach (image[m]) clear_entry(m, 1'b1);
      foreach (soft_excluded[m]) soft_excluded[m] = 1'b0;
      foreach (collar[m]) collar[m] = '0;
      load_failed    = 1'b0;
      loads_made     = 0;
      applied        = 0;
      skipped        = 0;
      first_free     = 0;
      program_failed = 1'b0;
      soft_round     = 0;
      ucode_writes   = 0;
      foreach (slot_writes[m, s]) slot_writes[m][s] = 0;
    endfunction

    function void clear_entry(int unsigned mem, bit with_allocation);
      if (with_allocation) begin
        image[mem].alloc           = '0;
        image[mem].chain_used      = '0;
        image[mem].chain_defective = '0;
        image[mem].repair_burned   = '0;
        image[mem].retire_burned   = '0;
      end
      image[mem].verdict  = VD_CLEAN;
      image[mem].tested   = 1'b0;
      image[mem].analysed = 1'b0;
      clear_settings(mem);
      choices[mem].delete();
    endfunction

    function void clear_settings(int unsigned mem);
      image[mem].march_c     = 1'b0;
      image[mem].march_c_bg  = '0;
      image[mem].transparent = 1'b0;
      image[mem].slot        = '0;
      image[mem].lost        = 1'b0;
    endfunction

    // Keep the setting of a failing job. Alg 1 and 3 merge into the slot of
    // the same algorithm, start and pause length, else take the lower free
    // slot, else set the lost flag.
    function void add_setting(int unsigned mem, int unsigned alg, int unsigned bg_mask,
                              int unsigned start, int unsigned pause, int unsigned writes);
      retest_slot_t setting;
      case (alg)
        ALG_MARCH_C: begin
          image[mem].march_c    = 1'b1;
          image[mem].march_c_bg |= 9'(bg_mask);
          return;
        end
        ALG_TRANSPARENT: begin
          image[mem].transparent = 1'b1;
          return;
        end
        default: ;
      endcase
      setting         = '0;
      setting.used    = 1'b1;
      setting.alg     = 2'(alg);
      setting.start   = (alg == ALG_USER) ? 5'(start) : 5'd0;
      setting.pause   = 24'(pause);
      for (int s = 0; s < RETEST_SLOTS; s++) begin
        if (image[mem].slot[s].used && image[mem].slot[s].alg == setting.alg &&
            image[mem].slot[s].start == setting.start && image[mem].slot[s].pause == setting.pause) begin
          image[mem].slot[s].bg_mask |= 9'(bg_mask);
          return;
        end
      end
      for (int s = 0; s < RETEST_SLOTS; s++) begin
        if (!image[mem].slot[s].used) begin
          setting.bg_mask       = 9'(bg_mask);
          image[mem].slot[s]    = setting;
          slot_writes[mem][s]   = writes;
          return;
        end
      end
      image[mem].lost = 1'b1;
    endfunction

    // A used slot of alg 3 is stale once the microcode was written after its
    // first fail. Later fails of its setting merge into it and leave it stale.
    function bit stale(int unsigned mem, int unsigned s);
      return image[mem].slot[s].used && image[mem].slot[s].alg == 2'(ALG_USER) &&
          slot_writes[mem][s] != ucode_writes;
    endfunction

    // Lost flag of the failing settings: a setting found no slot, or a slot
    // is stale
    function bit lost(int unsigned mem);
      if (image[mem].lost) return 1'b1;
      for (int s = 0; s < RETEST_SLOTS; s++) if (stale(mem, s)) return 1'b1;
      return 1'b0;
    endfunction

    // A slot that REPAIR SOFT re-tests
    function bit retest_slot(int unsigned mem, int unsigned s);
      return image[mem].slot[s].used && !stale(mem, s);
    endfunction

    // Algorithms and backgrounds of the failing settings, as VERDICT gives them
    function logic [3:0] failing_algs(int unsigned mem);
      logic [3:0] algs;
      algs = '0;
      algs[ALG_MARCH_C]     = image[mem].march_c;
      algs[ALG_TRANSPARENT] = image[mem].transparent;
      for (int s = 0; s < RETEST_SLOTS; s++) if (image[mem].slot[s].used) algs[image[mem].slot[s].alg] = 1'b1;
      return algs;
    endfunction

    function logic [8:0] failing_backgrounds(int unsigned mem);
      logic [8:0] mask;
      mask = image[mem].march_c ? image[mem].march_c_bg : '0;
      for (int s = 0; s < RETEST_SLOTS; s++) if (image[mem].slot[s].used) mask |= image[mem].slot[s].bg_mask;
      if (image[mem].transparent) mask = '1;
      return mask & 9'((1 << NUM_BG) - 1);
    endfunction

    // Setting of re-test pass 0 (March C), 1 (slot 0) or 2 (slot 1). Returns
    // 0 when the memory holds no such setting or the slot is stale.
    function bit retest_setting(int unsigned mem, int unsigned pass, output retest_slot_t setting);
      setting = '0;
      if (pass == 0) begin
        if (!image[mem].march_c) return 1'b0;
        setting.used    = 1'b1;
        setting.alg     = 2'(ALG_MARCH_C);
        setting.bg_mask = image[mem].march_c_bg;
        return 1'b1;
      end
      if (pass > RETEST_SLOTS || !retest_slot(mem, pass - 1)) return 1'b0;
      setting = image[mem].slot[pass-1];
      return 1'b1;
    endfunction

    // Shift one memory's allocation into its collar
    function bit shift_in(int unsigned mem);
      alloc_t previous;
      previous = collar[mem];
      collar[mem] = image[mem].alloc;
      for (int s = 0; s < NUM_SPARES; s++) if (!collar[mem].used[s]) collar[mem].line[s] = '0;
      image[mem].chain_used      = collar[mem].used;
      image[mem].chain_defective = collar[mem].defective;
      return collar[mem] != previous;
    endfunction

    // A RUN's job that passed or failed, with its distinct fail points and
    // the microcode writes made before its RUN
    function void run_job_done(int unsigned mem, point_t points[$], int unsigned alg,
                               int unsigned bg_mask, int unsigned start, int unsigned pause,
                               int unsigned writes);
      job_analysis result;
      result = analyse_job(points, collar[mem], image[mem].alloc);
      image[mem].tested   = 1'b1;
      image[mem].analysed = 1'b0;
      if (result.verdict == VD_REPAIRABLE) begin
        image[mem].alloc = result.choices[0];
        choices[mem] = result.choices;
      end
      image[mem].verdict = worse(image[mem].verdict, result.verdict);
      if (points.size() > 0) add_setting(mem, alg, bg_mask, start, pause, writes);
    endfunction

    // Take the design's choice where the analysis allowed several. Returns 0
    // when the reported allocation is not one of them.
    function bit adopt(int unsigned mem, alloc_t reported);
      if (reported == image[mem].alloc) return 1'b1;
      for (int i = 0; i < choices[mem].size(); i++) begin
        if (choices[mem][i] == reported) begin
          image[mem].alloc = reported;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function logic [63:0] verdict_record(int unsigned mem, bit repaired);
      logic [63:0] record;
      record        = '0;
      record[63:60] = REC_VERDICT;
      record[59:53] = 7'(mem);
      record[52:51] = image[mem].verdict;
      record[50]    = image[mem].tested;
      record[49]    = image[mem].analysed;
      record[48]    = repaired;
      record[47:44] = failing_algs(mem);
      record[43:35] = failing_backgrounds(mem);
      record[33]    = lost(mem);
      return record;
    endfunction

    function logic [63:0] spare_record(int unsigned mem, int unsigned spare);
      logic [63:0] record;
      record        = '0;
      record[63:60] = REC_SPARE;
      record[59:53] = 7'(mem);
      record[52]    = is_column(spare);
      record[51]    = 1'(spare_index(spare));
      record[50]    = image[mem].alloc.used[spare];
      record[49]    = image[mem].alloc.defective[spare];
      record[48]    = image[mem].chain_used[spare];
      record[47]    = image[mem].chain_defective[spare];
      record[46]    = image[mem].repair_burned[spare];
      record[45]    = image[mem].retire_burned[spare];
      record[13:0]  = image[mem].alloc.line[spare];
      return record;
    endfunction

    function bit spare_reported(int unsigned mem, int unsigned spare);
      return image[mem].alloc.used[spare] | image[mem].alloc.defective[spare];
    endfunction

    // ANALYZE: mark the memories of the selected groups
    function void analyze(logic [7:0] groups, output int unsigned counts[4]);
      foreach (counts[v]) counts[v] = 0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (groups != 8'hFF && !groups[m/COLLARS_PER_GROUP]) continue;
        image[m].analysed = 1'b1;
        counts[image[m].verdict]++;
      end
    endfunction

    // REPAIR SOFT: the members and the memories re-tested in the first round
    function void soft_begin();
      soft_members.delete();
      soft_round = 1;
      foreach (soft_retest[m]) begin
        soft_retest[m]   = 1'b0;
        soft_failed[m]   = 1'b0;
        soft_repaired[m] = 1'b0;
        soft_not_run[m]  = 1'b0;
      end
      for (int m = 0; m < NUM_MEMS; m++)
        if (image[m].analysed && image[m].verdict == VD_REPAIRABLE && !soft_excluded[m])
          soft_members.push_back(m);
      foreach (soft_members[i]) soft_enter(soft_members[i]);
    endfunction

    // Every member of a round is shifted, also one with no setting that a
    // re-test can repeat, which counts as not run
    function void soft_enter(int unsigned mem);
      void'(shift_in(mem));
      if (!image[mem].march_c && !retest_slot(mem, 0) && !retest_slot(mem, 1))
        soft_not_run[mem] = 1'b1;
      else soft_retest[mem] = 1'b1;
    endfunction

    // One re-test job of the current round
    function void soft_job_done(int unsigned mem, point_t points[$]);
      job_analysis result;
      if (points.size() == 0) return;
      result = analyse_job(points, collar[mem], image[mem].alloc);
      soft_failed[mem]   = 1'b1;
      image[mem].verdict = result.verdict;
      if (result.verdict == VD_REPAIRABLE) begin
        image[mem].alloc = result.choices[0];
        choices[mem] = result.choices;
      end
    endfunction

    // Close a round. Returns 1 when another round shifts and re-tests.
    function bit soft_round_done();
      bit again;
      again = 1'b0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (!soft_retest[m]) continue;
        soft_retest[m] = 1'b0;
        if (!soft_failed[m] && lost(m)) begin
          soft_not_run[m] = 1'b1;
        end else if (!soft_failed[m]) begin
          soft_repaired[m]    = 1'b1;
          image[m].verdict    = VD_CLEAN;
          image[m].tested     = 1'b0;
          image[m].analysed   = 1'b0;
          clear_settings(m);
        end else if (image[m].verdict == VD_REPAIRABLE && soft_round < REPAIR_ROUNDS) begin
          soft_failed[m] = 1'b0;
          soft_enter(m);
          again = again | soft_retest[m];
        end
      end
      if (again) soft_round++;
      return again;
    endfunction

    // FUSE PROGRAM: the words of the next segment, empty when nothing is to burn
    function void segment_words(output logic [15:0] words[$], output int unsigned records);
      logic [31:0] list[$];
      words.delete();
      for (int m = 0; m < NUM_MEMS; m++) begin
        for (int s = 0; s < NUM_SPARES; s++) begin
          if (image[m].chain_used[s] && !image[m].repair_burned[s])
            list.push_back(fuse_record(FR_REPAIR, s, m, int'(image[m].alloc.line[s])));
          if (image[m].alloc.defective[s] && !image[m].retire_burned[s])
            list.push_back(fuse_record(FR_RETIRE, s, m, int'(image[m].alloc.line[s])));
        end
      end
      records = list.size();
      if (records == 0) return;
      words.push_back(FUSE_HEADER_MARK | 16'(records));
      foreach (list[i]) begin
        words.push_back(list[i][31:16]);
        words.push_back(list[i][15:0]);
      end
      words.push_back(fuse_crc(words));
      words.push_back(16'h0007);
    endfunction

    function void program_done();
      for (int m = 0; m < NUM_MEMS; m++) begin
        for (int s = 0; s < NUM_SPARES; s++) begin
          if (image[m].chain_used[s]) image[m].repair_burned[s] = 1'b1;
          if (image[m].alloc.defective[s]) image[m].retire_burned[s] = 1'b1;
        end
      end
    endfunction

    // FUSE LOAD from the words as read, after the given number of loads
    // that failed their CRC
    function void load(logic [15:0] words[FUSE_WORDS], int unsigned failed_loads,
                       int unsigned max_loads);
      fuse_walk walk;
      walk = walk_segments(words);
      for (int m = 0; m < NUM_MEMS; m++) clear_entry(m, 1'b1);
      loads_made  = failed_loads + 1;
      load_failed = !walk.crc_ok || failed_loads >= max_loads;
      if (loads_made > max_loads) loads_made = max_loads;
      if (!walk.crc_ok) loads_made = max_loads;
      applied    = load_failed ? 0 : walk.applied;
      skipped    = load_failed ? 0 : walk.skipped;
      first_free = walk.first_free;
      if (!load_failed) begin
        foreach (walk.records[i]) begin
          fuse_record_t record;
          int unsigned  spare;
          int unsigned  mem;
          record = walk.records[i];
          mem    = int'(record.mem);
          spare  = record.column ? SPARE_ROWS + int'(record.spare) : int'(record.spare);
          if (mem >= NUM_MEMS || spare >= NUM_SPARES) continue;
          if (record.kind == FR_REPAIR) begin
            image[mem].alloc.used[spare] = 1'b1;
            image[mem].alloc.line[spare] = record.line;
            image[mem].repair_burned[spare] = 1'b1;
          end else if (record.kind == FR_RETIRE) begin
            image[mem].alloc.defective[spare] = 1'b1;
            image[mem].retire_burned[spare] = 1'b1;
          end
        end
      end
      for (int m = 0; m < NUM_MEMS; m++) void'(shift_in(m));
    endfunction

    // rst_n alone: the image is rebuilt from the collars
    function void rebuild();
      for (int m = 0; m < NUM_MEMS; m++) begin
        clear_entry(m, 1'b0);
        image[m].alloc = collar[m];
        image[m].chain_used = collar[m].used;
        image[m].chain_defective = collar[m].defective;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Drawn power
  // ---------------------------------------------------------------------------

  // Sums the weights of the memories in test mode every cycle
  class budget_monitor;
    int unsigned     weights    [NUM_MEMS];
    int unsigned     budget;
    longint unsigned cycles;
    longint unsigned drawn;
    int unsigned     peak;
    int unsigned     violations;
    bit              quiet;

    function new(int unsigned limit);
      budget = limit;
      for (int m = 0; m < NUM_MEMS; m++) begin
        mem_geom_t geom;
        geom       = cfg_geom(m);
        weights[m] = nmb_geom_pkg::weight_rule(word_count(geom), geom.width);
      end
      cycles     = 0;
      drawn      = 0;
      peak       = 0;
      violations = 0;
      quiet      = 1'b0;
    endfunction

    function void sample (logic [NUM_MEMS-1:0] busy);
      int unsigned sum;
      sum = 0;
      for (int m = 0; m < NUM_MEMS; m++) if (busy[m] === 1'b1) sum += weights[m];
      cycles++;
      drawn += sum;
      if (sum > peak) peak = sum;
      if (sum > budget) begin
        violations++;
        if (!quiet) $error("budget monitor: %0d units drawn against a budget of %0d", sum, budget);
      end
    endfunction

    // Mean drawn power in thousandths of the budget
    function int unsigned use_permille();
      if (cycles == 0 || budget == 0) return 0;
      return int'((drawn * 1000) / (cycles * budget));
    endfunction
  endclass

endpackage
