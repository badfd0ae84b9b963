// Memory faults and fault campaign

package nmb_fault_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry and addresses
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned rows;
    int unsigned col_bits;
    int unsigned bank_bits;
    int unsigned width;
    int unsigned latency;
  } mem_geom_t;

  typedef struct {
    int unsigned bank;
    int unsigned row;
    int unsigned col;
  } addr_fields_t;

  function automatic mem_geom_t mem_geom(int unsigned rows, int unsigned col_bits,
                                         int unsigned bank_bits, int unsigned width,
                                         int unsigned latency);
    mem_geom_t geom;
    geom.rows      = rows;
    geom.col_bits  = col_bits;
    geom.bank_bits = bank_bits;
    geom.width     = width;
    geom.latency   = latency;
    return geom;
  endfunction

  // Take a memory of the build
  function automatic mem_geom_t cfg_geom(int unsigned mem);
    nmb_geom_pkg::geom_t entry;
    entry = GEOM[mem];
    return mem_geom(
        int'(entry.rows),
        int'(entry.col_bits),
        int'(entry.bank_bits),
        int'(entry.width),
        int'(entry.latency)
    );
  endfunction

  function automatic int unsigned row_bits(mem_geom_t geom);
    return (geom.rows > 1) ? $clog2(geom.rows) : 0;
  endfunction

  function automatic int unsigned word_count(mem_geom_t geom);
    return geom.rows << (geom.col_bits + geom.bank_bits);
  endfunction

  function automatic int unsigned address_span(mem_geom_t geom);
    return 1 << (geom.bank_bits + row_bits(geom) + geom.col_bits);
  endfunction

  function automatic word_t width_mask(int unsigned width);
    word_t mask;
    mask = '0;
    for (int unsigned i = 0; i < width && i < MAX_WIDTH; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned pack_address(mem_geom_t geom, addr_fields_t fields);
    return (fields.bank << (row_bits(geom) + geom.col_bits)) | (fields.row << geom.col_bits) |
        fields.col;
  endfunction

  function automatic addr_fields_t split_address(mem_geom_t geom, int unsigned address);
    addr_fields_t fields;
    fields.col  = address & ((1 << geom.col_bits) - 1);
    fields.row  = (address >> geom.col_bits) & ((1 << row_bits(geom)) - 1);
    fields.bank = address >> (geom.col_bits + row_bits(geom));
    return fields;
  endfunction

  // Check that an address names a word that exists
  function automatic bit address_valid(mem_geom_t geom, int unsigned address);
    addr_fields_t fields;
    fields = split_address(geom, address);
    return address < address_span(geom) && fields.row < geom.rows;
  endfunction

  // Convert to and from the fixed-field address of the tags and records
  function automatic maddr_t to_maddr(mem_geom_t geom, int unsigned address);
    addr_fields_t fields;
    maddr_t       result;
    fields      = split_address(geom, address);
    result.bank = BANK_W'(fields.bank);
    result.row  = ROW_W'(fields.row);
    result.col  = COL_W'(fields.col);
    return result;
  endfunction

  function automatic int unsigned from_maddr(mem_geom_t geom, maddr_t address);
    addr_fields_t fields;
    fields.bank = int'(address.bank);
    fields.row  = int'(address.row);
    fields.col  = int'(address.col);
    return pack_address(geom, fields);
  endfunction

  function automatic string address_text(mem_geom_t geom, int unsigned address);
    addr_fields_t fields;
    fields = split_address(geom, address);
    return $sformatf("{bank %0d, row %0d, col %0d}", fields.bank, fields.row, fields.col);
  endfunction

  // ---------------------------------------------------------------------------
  // Repeatable random numbers
  // ---------------------------------------------------------------------------

  // Draw from our own generator, not the simulator's, so that every simulator
  // places the same faults and the same initial contents for a seed.
  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  class prng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = mix64(seed);
    endfunction

    function longint unsigned next();
      state = state + 64'h9E37_79B9_7F4A_7C15;
      return mix64(state);
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) return 0;
      value = next();
      return int'(value % longint'(limit));
    endfunction

    function bit coin();
      longint unsigned value;
      value = next();
      return value[32];
    endfunction
  endclass

  // Initial word of a memory cell group, the same in every model
  function automatic word_t init_word(longint unsigned seed, int unsigned index, int unsigned salt);
    logic [191:0]    bits;
    longint unsigned base;
    base = mix64(seed ^ (longint'(salt) << 40) ^ longint'(index));
    bits = {mix64(base + 1), mix64(base + 2), mix64(base + 3)};
    return bits[MAX_WIDTH-1:0];
  endfunction

  // Scramble of the read port of a memory without compare data. Writes do
  // not apply it, so a read returns the stored word XOR this word.
  localparam longint unsigned SCRAMBLE_SEED = 64'h5CA3_B1E5_0DD5_EED5;

  function automatic word_t read_scramble(int unsigned address);
    return init_word(SCRAMBLE_SEED, address, 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault descriptors
  // ---------------------------------------------------------------------------

  typedef enum int {
    FAULT_STUCK_AT,
    FAULT_TRANSITION,
    FAULT_COUPLING_INVERT,
    FAULT_COUPLING_IDEMPOTENT,
    FAULT_COUPLING_STATE,
    FAULT_DECODER_REMAP,
    FAULT_DECODER_NONE,
    FAULT_DECODER_MULTI,
    FAULT_SPARE_ROW_STUCK,
    FAULT_SPARE_COL_STUCK,
    FAULT_RETENTION,
    FAULT_SPARE_ROW_DEAD,
    FAULT_SPARE_COL_DEAD
  } fault_kind_e;

  typedef enum int {
    CLASS_STUCK_AT,
    CLASS_TRANSITION,
    CLASS_COUPLING_IN_WORD,
    CLASS_COUPLING_BETWEEN_WORDS,
    CLASS_DECODER,
    CLASS_SPARE,
    CLASS_RETENTION
  } fault_class_e;

  localparam int unsigned NUM_CLASSES = 7;
  localparam int unsigned CAMPAIGN_CLASSES = 5;

  // Fields are used as the kind needs them:
  //   address, bit_index  the cell, the victim, or decoder address A
  //   aggressor_*         the aggressor cell, or decoder address B
  //   rising              coupling: the aggressor transition is 0 to 1
  //                       transition fault: the cell cannot rise (else cannot fall)
  //   value               stuck value, forced victim value, decoder read value
  //   aggressor_value     state coupling: aggressor value that forces the victim
  //   spare               spare index, with address as the column of a spare row
  //   hold                retention: cycles after a write at which the cell
  //                       decays to value
  typedef struct {
    fault_kind_e kind;
    int unsigned address;
    int unsigned bit_index;
    int unsigned aggressor_address;
    int unsigned aggressor_bit;
    bit          rising;
    bit          value;
    bit          aggressor_value;
    int unsigned spare;
    int unsigned hold;
  } fault_t;

  function automatic fault_t blank_fault(fault_kind_e kind);
    fault_t fault;
    fault.kind              = kind;
    fault.address           = 0;
    fault.bit_index         = 0;
    fault.aggressor_address = 0;
    fault.aggressor_bit     = 0;
    fault.rising            = 1'b0;
    fault.value             = 1'b0;
    fault.aggressor_value   = 1'b0;
    fault.spare             = 0;
    fault.hold              = 0;
    return fault;
  endfunction

  function automatic fault_t stuck_at(int unsigned address, int unsigned bit_index, bit value);
    fault_t fault;
    fault           = blank_fault(FAULT_STUCK_AT);
    fault.address   = address;
    fault.bit_index = bit_index;
    fault.value     = value;
    return fault;
  endfunction

  function automatic fault_t transition_fault(int unsigned address, int unsigned bit_index,
                                              bit rising);
    fault_t fault;
    fault           = blank_fault(FAULT_TRANSITION);
    fault.address   = address;
    fault.bit_index = bit_index;
    fault.rising    = rising;
    return fault;
  endfunction

  function automatic fault_t coupling(fault_kind_e kind, int unsigned aggressor_address,
                                      int unsigned aggressor_bit, int unsigned victim_address,
                                      int unsigned victim_bit);
    fault_t fault;
    fault                   = blank_fault(kind);
    fault.address           = victim_address;
    fault.bit_index         = victim_bit;
    fault.aggressor_address = aggressor_address;
    fault.aggressor_bit     = aggressor_bit;
    return fault;
  endfunction

  function automatic fault_t coupling_invert(int unsigned aggressor_address,
                                             int unsigned aggressor_bit, bit rising,
                                             int unsigned victim_address, int unsigned victim_bit);
    fault_t fault;
    fault = coupling(FAULT_COUPLING_INVERT, aggressor_address, aggressor_bit, victim_address,
                     victim_bit);
    fault.rising = rising;
    return fault;
  endfunction

  function automatic fault_t coupling_idempotent(
      int unsigned aggressor_address, int unsigned aggressor_bit, bit rising,
      int unsigned victim_address, int unsigned victim_bit, bit value);
    fault_t fault;
    fault = coupling(FAULT_COUPLING_IDEMPOTENT, aggressor_address, aggressor_bit, victim_address,
                     victim_bit);
    fault.rising = rising;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t coupling_state(
      int unsigned aggressor_address, int unsigned aggressor_bit, bit aggressor_value,
      int unsigned victim_address, int unsigned victim_bit, bit value);
    fault_t fault;
    fault = coupling(FAULT_COUPLING_STATE, aggressor_address, aggressor_bit, victim_address,
                     victim_bit);
    fault.aggressor_value = aggressor_value;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t decoder_remap(int unsigned address, int unsigned target);
    fault_t fault;
    fault                   = blank_fault(FAULT_DECODER_REMAP);
    fault.address           = address;
    fault.aggressor_address = target;
    return fault;
  endfunction

  function automatic fault_t decoder_none(int unsigned address, bit value);
    fault_t fault;
    fault         = blank_fault(FAULT_DECODER_NONE);
    fault.address = address;
    fault.value   = value;
    return fault;
  endfunction

  function automatic fault_t decoder_multi(int unsigned address, int unsigned other);
    fault_t fault;
    fault                   = blank_fault(FAULT_DECODER_MULTI);
    fault.address           = address;
    fault.aggressor_address = other;
    return fault;
  endfunction

  function automatic fault_t spare_row_stuck(int unsigned spare, int unsigned col,
                                             int unsigned bit_index, bit value);
    fault_t fault;
    fault           = blank_fault(FAULT_SPARE_ROW_STUCK);
    fault.spare     = spare;
    fault.address   = col;
    fault.bit_index = bit_index;
    fault.value     = value;
    return fault;
  endfunction

  function automatic fault_t spare_col_stuck(int unsigned spare, int unsigned address, bit value);
    fault_t fault;
    fault         = blank_fault(FAULT_SPARE_COL_STUCK);
    fault.spare   = spare;
    fault.address = address;
    fault.value   = value;
    return fault;
  endfunction

  function automatic fault_t retention(int unsigned address, int unsigned bit_index, bit value,
                                       int unsigned hold);
    fault_t fault;
    fault           = blank_fault(FAULT_RETENTION);
    fault.address   = address;
    fault.bit_index = bit_index;
    fault.value     = value;
    fault.hold      = hold;
    return fault;
  endfunction

  // Every cell of one spare row or spare column stuck at one value
  function automatic fault_t spare_row_dead(int unsigned spare, bit value);
    fault_t fault;
    fault       = blank_fault(FAULT_SPARE_ROW_DEAD);
    fault.spare = spare;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t spare_col_dead(int unsigned spare, bit value);
    fault_t fault;
    fault       = blank_fault(FAULT_SPARE_COL_DEAD);
    fault.spare = spare;
    fault.value = value;
    return fault;
  endfunction

  function automatic bit is_coupling(fault_kind_e kind);
    return kind inside {FAULT_COUPLING_INVERT, FAULT_COUPLING_IDEMPOTENT, FAULT_COUPLING_STATE};
  endfunction

  function automatic bit is_decoder(fault_kind_e kind);
    return kind inside {FAULT_DECODER_REMAP, FAULT_DECODER_NONE, FAULT_DECODER_MULTI};
  endfunction

  function automatic fault_class_e fault_class(fault_t fault);
    case (fault.kind)
      FAULT_STUCK_AT: return CLASS_STUCK_AT;
      FAULT_TRANSITION: return CLASS_TRANSITION;
      FAULT_COUPLING_INVERT, FAULT_COUPLING_IDEMPOTENT, FAULT_COUPLING_STATE:
      return (fault.address == fault.aggressor_address) ? CLASS_COUPLING_IN_WORD :
          CLASS_COUPLING_BETWEEN_WORDS;
      FAULT_DECODER_REMAP, FAULT_DECODER_NONE, FAULT_DECODER_MULTI: return CLASS_DECODER;
      FAULT_RETENTION: return CLASS_RETENTION;
      default: return CLASS_SPARE;
    endcase
  endfunction

  function automatic string class_name(fault_class_e chosen);
    case (chosen)
      CLASS_STUCK_AT:               return "stuck-at";
      CLASS_TRANSITION:             return "transition";
      CLASS_COUPLING_IN_WORD:       return "coupling in word";
      CLASS_COUPLING_BETWEEN_WORDS: return "coupling between words";
      CLASS_DECODER:                return "address decoder";
      CLASS_RETENTION:              return "retention";
      default:                      return "defective spare";
    endcase
  endfunction

  function automatic string fault_text(mem_geom_t geom, fault_t fault);
    string victim;
    string aggressor;
    string direction;
    victim = $sformatf("%s bit %0d", address_text(geom, fault.address), fault.bit_index);
    aggressor =
        $sformatf("%s bit %0d", address_text(geom, fault.aggressor_address), fault.aggressor_bit);
    direction = fault.rising ? "rise" : "fall";
    case (fault.kind)
      FAULT_STUCK_AT: return $sformatf("stuck-at-%0d %s", fault.value, victim);
      FAULT_TRANSITION: return $sformatf("transition fault (cannot %s) %s", direction, victim);
      FAULT_COUPLING_INVERT:
      return $sformatf(
          "inversion coupling, aggressor %s on %s, victim %s", aggressor, direction, victim
      );
      FAULT_COUPLING_IDEMPOTENT:
      return $sformatf(
          "idempotent coupling, aggressor %s on %s, victim %s to %0d",
          aggressor,
          direction,
          victim,
          fault.value
      );
      FAULT_COUPLING_STATE:
      return $sformatf(
          "state coupling, aggressor %s at %0d, victim %s to %0d",
          aggressor,
          fault.aggressor_value,
          victim,
          fault.value
      );
      FAULT_DECODER_REMAP:
      return $sformatf(
          "decoder: %s reaches %s",
          address_text(
              geom, fault.address
          ),
          address_text(
              geom, fault.aggressor_address
          )
      );
      FAULT_DECODER_NONE:
      return $sformatf(
          "decoder: %s reaches no word, reads %0d", address_text(geom, fault.address), fault.value
      );
      FAULT_DECODER_MULTI:
      return $sformatf(
          "decoder: %s also reaches %s",
          address_text(
              geom, fault.address
          ),
          address_text(
              geom, fault.aggressor_address
          )
      );
      FAULT_RETENTION:
      return $sformatf("retention fault %s, decays to %0d after %0d cycles", victim, fault.value,
                       fault.hold);
      FAULT_SPARE_ROW_DEAD:
      return $sformatf("spare row %0d stuck-at-%0d in every cell", fault.spare, fault.value);
      FAULT_SPARE_COL_DEAD:
      return $sformatf("spare column %0d stuck-at-%0d in every cell", fault.spare, fault.value);
      FAULT_SPARE_ROW_STUCK:
      return $sformatf(
          "spare row %0d col %0d bit %0d stuck-at-%0d",
          fault.spare,
          fault.address,
          fault.bit_index,
          fault.value
      );
      default:
      return $sformatf(
          "spare column %0d at %s stuck-at-%0d",
          fault.spare,
          address_text(
              geom, fault.address
          ),
          fault.value
      );
    endcase
  endfunction

  // Return an empty string for a fault that fits the geometry, else the reason
  function automatic string fault_problem(mem_geom_t geom, fault_t fault);
    int unsigned mux;
    mux = 1 << geom.col_bits;
    case (fault.kind)
      FAULT_SPARE_ROW_STUCK: begin
        if (fault.spare >= SPARE_ROWS) return "no such spare row";
        if (fault.address >= mux) return "spare row column out of range";
        if (fault.bit_index >= geom.width) return "bit outside the width";
        return "";
      end
      FAULT_SPARE_COL_STUCK: begin
        if (fault.spare >= SPARE_COLS) return "no such spare column";
        if (!address_valid(geom, fault.address)) return "address has no word";
        return "";
      end
      FAULT_SPARE_ROW_DEAD: return (fault.spare >= SPARE_ROWS) ? "no such spare row" : "";
      FAULT_SPARE_COL_DEAD: return (fault.spare >= SPARE_COLS) ? "no such spare column" : "";
      default: ;
    endcase
    if (!address_valid(geom, fault.address)) return "address has no word";
    if (is_decoder(fault.kind)) begin
      if (fault.kind != FAULT_DECODER_NONE) begin
        if (!address_valid(geom, fault.aggressor_address)) return "second address has no word";
        if (fault.aggressor_address == fault.address) return "decoder fault on one address";
      end
      return "";
    end
    if (fault.bit_index >= geom.width) return "bit outside the width";
    if (is_coupling(fault.kind)) begin
      if (!address_valid(geom, fault.aggressor_address)) return "aggressor has no word";
      if (fault.aggressor_bit >= geom.width) return "aggressor bit outside the width";
      if (fault.aggressor_address == fault.address && fault.aggressor_bit == fault.bit_index)
        return "aggressor and victim are one cell";
    end
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Repair port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SPARE_ROWS-1:0]              row_en;
    logic [SPARE_ROWS-1:0][RADDR_W-1:0] row_addr;
    logic [SPARE_COLS-1:0]              col_en;
    logic [SPARE_COLS-1:0][BIT_W-1:0]   col_bit;
  } repair_port_t;

  function automatic repair_port_t no_repair();
    return '0;
  endfunction

  // Drive the port from a collar's repair state, leaving defective spares off
  function automatic repair_port_t port_from_repair(repair_t state);
    repair_port_t port;
    port = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      port.row_en[s]   = state.rows[s].used & ~state.rows[s].defective;
      port.row_addr[s] = state.rows[s].row;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      port.col_en[s]  = state.cols[s].used & ~state.cols[s].defective;
      port.col_bit[s] = state.cols[s].bit_index;
    end
    return port;
  endfunction

  function automatic logic [RADDR_W-1:0] spare_row_address(int unsigned bank, int unsigned row);
    return {BANK_W'(bank), ROW_W'(row)};
  endfunction

  // ---------------------------------------------------------------------------
  // SRAM storage behind the memory model
  // ---------------------------------------------------------------------------

  typedef class sram_store;

  // Every memory model registers its storage here under its identifier
  sram_store sram_registry[int];

  class sram_store;
    string                     name;
    mem_geom_t                 geom;
    word_t                     mask;
    repair_port_t              repair;
    bit                        quiet;
    int unsigned               errors;
    int unsigned               unknown_enables;
    int unsigned               reads;
    int unsigned               writes;
    longint unsigned           now;

    protected word_t           cells           [];
    protected word_t           spare_row_cells [];
    protected bit              spare_col_cells [];
    protected fault_t          faults          [$ ];
    protected int unsigned     span;
    protected int unsigned     mux;
    protected longint unsigned noise;
    protected longint unsigned written_at[int unsigned];
    protected int unsigned     retention_faults;

    function new(string label, mem_geom_t shape, int id = -1);
      name            = label;
      geom            = shape;
      mask            = width_mask(geom.width);
      span            = address_span(geom);
      mux             = 1 << geom.col_bits;
      cells           = new[span];
      spare_row_cells = new[SPARE_ROWS * mux];
      spare_col_cells = new[SPARE_COLS * (span + SPARE_ROWS * mux)];
      repair          = '0;
      now             = 0;
      retention_faults = 0;
      noise           = mix64(longint'(id) + 1) | 1;
      foreach (cells[i]) cells[i] = '0;
      foreach (spare_row_cells[i]) spare_row_cells[i] = '0;
      foreach (spare_col_cells[i]) spare_col_cells[i] = 1'b0;
      if (id >= 0) begin
        if (sram_registry.exists(id)) $error("memory model %0d registered twice", id);
        sram_registry[id] = this;
      end
    endfunction

    function void flag(string text);
      errors++;
      if (!quiet) $error("%s: %s", name, text);
    endfunction

    // Fill every cell, spares included, from a seed
    function void fill(longint unsigned seed);
      foreach (cells[i]) cells[i] = init_word(seed, i, 0) & mask;
      foreach (spare_row_cells[i]) spare_row_cells[i] = init_word(seed, i, 1) & mask;
      foreach (spare_col_cells[i]) begin
        word_t random_bits;
        random_bits = init_word(seed, i, 2);
        spare_col_cells[i] = random_bits[0];
      end
      settle();
    endfunction

    function void inject(fault_t fault);
      string problem;
      problem = fault_problem(geom, fault);
      if (problem != "") begin
        flag($sformatf("fault refused (%s): %s", problem, fault_text(geom, fault)));
        return;
      end
      faults.push_back(fault);
      if (fault.kind == FAULT_RETENTION) retention_faults++;
      settle();
    endfunction

    function void clear_faults();
      faults.delete();
      retention_faults = 0;
    endfunction

    function int unsigned fault_count();
      return faults.size();
    endfunction

    // Port accesses
    function word_t read(int unsigned address);
      reads++;
      return peek(address);
    endfunction

    function void write(int unsigned address, word_t data);
      writes++;
      poke(address, data);
    endfunction

    // Access a word as the port would, without timing
    function word_t peek(int unsigned address);
      int    spare_row;
      word_t column_mask;
      word_t value;
      if (!access_allowed(address)) return '0;
      decay(address);
      route(address, spare_row, column_mask);
      if (spare_row >= 0) value = spare_row_cells[spare_row*mux+(address&(mux-1))];
      else value = decoded_read(address);
      for (int s = SPARE_COLS - 1; s >= 0; s--) begin
        if (repair.col_en[s] && repair.col_bit[s] < geom.width)
          value[repair.col_bit[s]] = spare_col_cells[column_cell(s, address, spare_row)];
      end
      return value & mask;
    endfunction

    // Peek through a repair port that the model may not have sampled yet
    function word_t peek_through(repair_port_t port, int unsigned address);
      repair_port_t sampled = repair;
      word_t        value;
      repair = port;
      value  = peek(address);
      repair = sampled;
      return value;
    endfunction

    function void poke(int unsigned address, word_t data);
      int    spare_row;
      word_t column_mask;
      word_t keep;
      if (!access_allowed(address)) return;
      route(address, spare_row, column_mask);
      data = data & mask;
      for (int s = SPARE_COLS - 1; s >= 0; s--) begin
        if (repair.col_en[s] && repair.col_bit[s] < geom.width)
          spare_col_cells[column_cell(s, address, spare_row)] = data[repair.col_bit[s]];
      end
      keep = mask & ~column_mask;
      if (spare_row >= 0) begin
        int unsigned index;
        index = spare_row * mux + (address & (mux - 1));
        spare_row_cells[index] = (spare_row_cells[index] & ~keep) | (data & keep);
      end else begin
        decoded_write(address, data, keep);
      end
      settle();
    endfunction

    // A spare column has its own cells on the spare rows, so a word that a
    // spare row replaces takes the column's bit from the spare row's line
    protected function int unsigned column_cell(int unsigned spare, int unsigned address,
                                                int spare_row);
      int unsigned base;
      base = spare * (span + SPARE_ROWS * mux);
      if (spare_row < 0) return base + address;
      return base + span + spare_row * mux + (address & (mux - 1));
    endfunction

    // Raw main array, no repair and no faults
    function word_t raw_read(int unsigned address);
      return cells[address];
    endfunction

    function void raw_write(int unsigned address, word_t data);
      cells[address] = data & mask;
    endfunction

    // Read data outside the valid cycle
    function word_t noise_word();
      logic [191:0] bits;
      noise = noise ^ (noise << 13);
      noise = noise ^ (noise >> 7);
      noise = noise ^ (noise << 17);
      bits  = {noise, ~noise, {noise[31:0], noise[63:32]}};
      return bits[MAX_WIDTH-1:0];
    endfunction

    protected function bit access_allowed(int unsigned address);
      addr_fields_t fields;
      if (address >= span) begin
        flag($sformatf("address 0x%0h outside the memory", address));
        return 1'b0;
      end
      fields = split_address(geom, address);
      if (fields.row >= geom.rows) begin
        flag($sformatf("access to unused address %s", address_text(geom, address)));
        return 1'b0;
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (repair.col_en[s] && repair.col_bit[s] >= geom.width)
          flag($sformatf(
               "spare column %0d enabled on bit %0d outside the width", s, repair.col_bit[s]));
        for (int t = s + 1; t < SPARE_COLS; t++) begin
          if (repair.col_en[s] && repair.col_en[t] && repair.col_bit[s] == repair.col_bit[t])
            flag($sformatf("spare columns %0d and %0d both replace bit %0d", s, t, repair.col_bit[s]
                 ));
        end
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        for (int t = s + 1; t < SPARE_ROWS; t++) begin
          if (repair.row_en[s] && repair.row_en[t] && repair.row_addr[s] == repair.row_addr[t] &&
              repair.row_addr[s] == spare_row_address(
                  fields.bank, fields.row
              ))
            flag($sformatf(
                 "spare rows %0d and %0d both replace %s", s, t, address_text(geom, address)));
        end
      end
      return 1'b1;
    endfunction

    // Pick the spare row of the access and the bits taken by spare columns
    protected function void route(int unsigned address, output int spare_row,
                                  output word_t column_mask);
      addr_fields_t fields;
      fields      = split_address(geom, address);
      spare_row   = -1;
      column_mask = '0;
      for (int s = SPARE_ROWS - 1; s >= 0; s--) begin
        if (repair.row_en[s] && repair.row_addr[s] == spare_row_address(fields.bank, fields.row))
          spare_row = s;
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (repair.col_en[s] && repair.col_bit[s] < geom.width)
          column_mask[repair.col_bit[s]] = 1'b1;
      end
    endfunction

    protected function bit find_decoder(int unsigned address, output fault_t decoder);
      foreach (faults[i]) begin
        if (is_decoder(faults[i].kind) && faults[i].address == address) begin
          decoder = faults[i];
          return 1'b1;
        end
      end
      decoder = blank_fault(FAULT_STUCK_AT);
      return 1'b0;
    endfunction

    protected function word_t decoded_read(int unsigned address);
      fault_t decoder;
      if (!find_decoder(address, decoder)) return cells[address];
      case (decoder.kind)
        FAULT_DECODER_NONE:  return {MAX_WIDTH{decoder.value}};
        FAULT_DECODER_REMAP: return cells[decoder.aggressor_address];
        default:             return cells[address] & cells[decoder.aggressor_address];
      endcase
    endfunction

    protected function void decoded_write(int unsigned address, word_t data, word_t keep);
      fault_t decoder;
      if (!find_decoder(address, decoder)) begin
        write_cells(address, data, keep);
        return;
      end
      case (decoder.kind)
        FAULT_DECODER_NONE:  ;
        FAULT_DECODER_REMAP: write_cells(decoder.aggressor_address, data, keep);
        default: begin
          write_cells(address, data, keep);
          write_cells(decoder.aggressor_address, data, keep);
        end
      endcase
    endfunction

    // Let retention cells that were held too long lose their value
    protected function void decay(int unsigned word);
      if (retention_faults == 0) return;
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_RETENTION && faults[i].address == word) begin
          longint unsigned written;
          written = written_at.exists(word) ? written_at[word] : 0;
          if (now - written >= longint'(faults[i].hold))
            cells[word][faults[i].bit_index] = faults[i].value;
        end
      end
    endfunction

    // Write one physical word and apply the dynamic faults of its cells
    protected function void write_cells(int unsigned word, word_t data, word_t keep);
      word_t previous;
      word_t next;
      if (retention_faults > 0) written_at[word] = now;
      previous = cells[word];
      next     = (previous & ~keep) | (data & keep);

      // Block transitions
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_TRANSITION && faults[i].address == word) begin
          if (faults[i].rising && !previous[faults[i].bit_index]) next[faults[i].bit_index] = 1'b0;
          if (!faults[i].rising && previous[faults[i].bit_index]) next[faults[i].bit_index] = 1'b1;
        end
      end

      // Hold stuck cells
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_STUCK_AT && faults[i].address == word)
          next[faults[i].bit_index] = faults[i].value;
      end
      cells[word] = next;

      // Fire couplings on aggressor transitions
      foreach (faults[i]) begin
        if (faults[i].kind inside {FAULT_COUPLING_INVERT, FAULT_COUPLING_IDEMPOTENT} &&
            faults[i].aggressor_address == word &&
            previous[faults[i].aggressor_bit] != next[faults[i].aggressor_bit] &&
            next[faults[i].aggressor_bit] == faults[i].rising) begin
          if (faults[i].kind == FAULT_COUPLING_INVERT)
            cells[faults[i].address][faults[i].bit_index] =
                ~cells[faults[i].address][faults[i].bit_index];
          else cells[faults[i].address][faults[i].bit_index] = faults[i].value;
        end
      end
    endfunction

    // Apply the static faults after every change, state couplings in the
    // order they were injected, each after the stuck cells are restored
    protected function void settle();
      force_stuck();
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_COUPLING_STATE &&
            cells[faults[i].aggressor_address][faults[i].aggressor_bit] ==
            faults[i].aggressor_value) begin
          cells[faults[i].address][faults[i].bit_index] = faults[i].value;
          force_stuck();
        end
      end
    endfunction

    protected function void force_stuck();
      foreach (faults[i]) begin
        case (faults[i].kind)
          FAULT_STUCK_AT: cells[faults[i].address][faults[i].bit_index] = faults[i].value;
          FAULT_SPARE_ROW_STUCK:
          spare_row_cells[faults[i].spare*mux+faults[i].address][faults[i].bit_index] =
              faults[i].value;
          FAULT_SPARE_COL_STUCK:
          spare_col_cells[column_cell(faults[i].spare, faults[i].address, -1)] = faults[i].value;
          FAULT_SPARE_ROW_DEAD:
          for (int unsigned c = 0; c < mux; c++)
            spare_row_cells[faults[i].spare*mux+c] = faults[i].value ? mask : '0;
          FAULT_SPARE_COL_DEAD:
          for (int unsigned a = 0; a < span + SPARE_ROWS * mux; a++)
            spare_col_cells[faults[i].spare*(span+SPARE_ROWS*mux)+a] = faults[i].value;
          default: ;
        endcase
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // eFuse array storage
  // ---------------------------------------------------------------------------

  // A weak bit senses the wrong value on some reads. It acts only in the
  // states it names. wrong_senses > 0 makes exactly the first wrong_senses
  // reads in those states wrong, else each read is wrong with the given
  // percentage.
  typedef struct {
    int unsigned address;
    int unsigned bit_index;
    bit          when_blank;
    bit          when_programmed;
    int unsigned percent;
    int unsigned wrong_senses;
  } weak_bit_t;

  function automatic weak_bit_t weak_bit(int unsigned address, int unsigned bit_index,
                                         bit when_blank, bit when_programmed,
                                         int unsigned percent, int unsigned wrong_senses = 0);
    weak_bit_t spec;
    spec.address         = address;
    spec.bit_index       = bit_index;
    spec.when_blank      = when_blank;
    spec.when_programmed = when_programmed;
    spec.percent         = percent;
    spec.wrong_senses    = wrong_senses;
    return spec;
  endfunction

  class efuse_store;
    string                    name;
    logic      [FUSE_DW-1:0]  cells        [FUSE_WORDS];
    int unsigned              prog_cycles;
    int unsigned              sense_cycles;
    weak_bit_t                weak_bits         [$];
    bit                       armed;
    bit                       allowed;
    bit                       quiet;
    int unsigned              errors;
    int unsigned              pulses;
    int unsigned              senses;

    // Program pulses in the order they ended
    int unsigned              pulse_address[$];
    int unsigned              pulse_bit    [$];

    protected prng            random;

    function new(string label, longint unsigned seed);
      name         = label;
      prog_cycles  = DEFAULT_FUSE_PROG;
      sense_cycles = DEFAULT_FUSE_SENSE;
      armed        = 1'b0;
      allowed      = 1'b0;
      quiet        = 1'b0;
      errors       = 0;
      pulses       = 0;
      senses       = 0;
      random       = new(seed ^ 64'h6566_7573_6520_6172);
      foreach (cells[a]) cells[a] = '0;
    endfunction

    function void flag(string text);
      errors++;
      if (!quiet) $error("%s: %s", name, text);
    endfunction

    // A full pulse sets the bit for good
    function void program_bit(int unsigned address, int unsigned bit_index);
      cells[address][bit_index] = 1'b1;
      pulses++;
      pulse_address.push_back(address);
      pulse_bit.push_back(bit_index);
    endfunction

    // Read a word as the sense amplifiers see it
    function logic [FUSE_DW-1:0] sense(int unsigned address);
      logic [FUSE_DW-1:0] word;
      word = cells[address];
      senses++;
      foreach (weak_bits[i]) begin
        bit programmed;
        if (weak_bits[i].address != address) continue;
        programmed = cells[address][weak_bits[i].bit_index];
        if (!(programmed ? weak_bits[i].when_programmed : weak_bits[i].when_blank)) continue;
        if (weak_bits[i].wrong_senses > 0) begin
          weak_bits[i].wrong_senses--;
          word[weak_bits[i].bit_index] = ~programmed;
        end else if (random.below(100) < weak_bits[i].percent) begin
          word[weak_bits[i].bit_index] = ~programmed;
        end
      end
      return word;
    endfunction

    // Word as a read that no random weak bit disturbs would return
    function logic [FUSE_DW-1:0] steady(int unsigned address);
      logic [FUSE_DW-1:0] word;
      word = cells[address];
      foreach (weak_bits[i]) begin
        bit programmed;
        if (weak_bits[i].address != address || weak_bits[i].percent < 100) continue;
        programmed = cells[address][weak_bits[i].bit_index];
        if (programmed ? weak_bits[i].when_programmed : weak_bits[i].when_blank)
          word[weak_bits[i].bit_index] = ~programmed;
      end
      return word;
    endfunction

    function void add_weak(weak_bit_t bit_spec);
      weak_bits.push_back(bit_spec);
    endfunction

    function void clear_weak();
      weak_bits.delete();
    endfunction

    // Pulses that ended since a mark
    function int unsigned pulses_on(int unsigned address, int unsigned bit_index,
                                    int unsigned from = 0);
      int unsigned count;
      count = 0;
      for (int i = from; i < pulse_address.size(); i++)
        if (pulse_address[i] == address && pulse_bit[i] == bit_index) count++;
      return count;
    endfunction
  endclass

  // The array model registers its storage here
  efuse_store efuse_registry;

  // ---------------------------------------------------------------------------
  // Fault campaign
  // ---------------------------------------------------------------------------

  // Draws one fault per memory and run. Each draw has its own generator seeded
  // from the campaign seed, the memory and the run, so the fault of one memory
  // never depends on which other memories take part.
  class fault_generator;
    longint unsigned seed;
    int unsigned     corner_percent;

    function new(longint unsigned campaign_seed, int unsigned corners = 10);
      seed           = campaign_seed;
      corner_percent = corners;
    endfunction

    function fault_t draw(mem_geom_t geom, int unsigned mem, int unsigned run);
      prng          random;
      fault_class_e chosen;
      random = new(seed ^ (longint'(mem) << 32) ^ longint'(run) ^ 64'h6E6D_6266_6175_6C74);
      chosen = fault_class_e'(random.below(CAMPAIGN_CLASSES));
      if (chosen == CLASS_COUPLING_IN_WORD && geom.width < 2) chosen = CLASS_COUPLING_BETWEEN_WORDS;
      return draw_class(geom, chosen, random);
    endfunction

    function fault_t draw_class(mem_geom_t geom, fault_class_e chosen, prng random);
      int unsigned victim;
      int unsigned aggressor;
      int unsigned victim_bit;
      int unsigned aggressor_bit;
      int unsigned kind;
      victim     = pick_address(geom, random);
      victim_bit = random.below(geom.width);
      case (chosen)
        CLASS_STUCK_AT:   return stuck_at(victim, victim_bit, random.coin());
        CLASS_TRANSITION: return transition_fault(victim, victim_bit, random.coin());
        CLASS_DECODER: begin
          kind = random.below(3);
          if (kind == 1) return decoder_none(victim, random.coin());
          aggressor = other_address(geom, victim, random);
          if (kind == 0) return decoder_remap(victim, aggressor);
          return decoder_multi(victim, aggressor);
        end
        default: begin
          if (chosen == CLASS_COUPLING_IN_WORD) begin
            aggressor     = victim;
            aggressor_bit = (victim_bit + 1 + random.below(geom.width - 1)) % geom.width;
          end else begin
            aggressor     = other_address(geom, victim, random);
            aggressor_bit = random.below(geom.width);
          end
          kind = random.below(3);
          if (kind == 0)
            return coupling_invert(aggressor, aggressor_bit, random.coin(), victim, victim_bit);
          if (kind == 1)
            return coupling_idempotent(
                aggressor, aggressor_bit, random.coin(), victim, victim_bit, random.coin()
            );
          return coupling_state(
              aggressor, aggressor_bit, random.coin(), victim, victim_bit, random.coin()
          );
        end
      endcase
    endfunction

    // Favour the first and last address, where the direction turns
    function int unsigned pick_address(mem_geom_t geom, prng random);
      addr_fields_t fields;
      if (random.below(100) < corner_percent) begin
        if (random.coin()) return 0;
        fields.bank = (1 << geom.bank_bits) - 1;
        fields.row  = geom.rows - 1;
        fields.col  = (1 << geom.col_bits) - 1;
        return pack_address(geom, fields);
      end
      fields.bank = random.below(1 << geom.bank_bits);
      fields.row  = random.below(geom.rows);
      fields.col  = random.below(1 << geom.col_bits);
      return pack_address(geom, fields);
    endfunction

    function int unsigned other_address(mem_geom_t geom, int unsigned address, prng random);
      int unsigned result;
      do begin
        addr_fields_t fields;
        fields.bank = random.below(1 << geom.bank_bits);
        fields.row  = random.below(geom.rows);
        fields.col  = random.below(1 << geom.col_bits);
        result      = pack_address(geom, fields);
      end while (result == address);
      return result;
    endfunction
  endclass

  // One entry of a fail log as read back through DIAG
  typedef struct {
    int unsigned address;
    word_t       map;
  } diag_point_t;

  // Decides whether a fault was located and keeps the tally per class
  class fault_scorer;
    int unsigned  drawn       [NUM_CLASSES];
    int unsigned  found       [NUM_CLASSES];
    string        misses      [          $];
    fault_class_e miss_classes[          $];

    function new();
      foreach (drawn[i]) drawn[i] = 0;
      foreach (found[i]) found[i] = 0;
    endfunction

    // A fault is located when the log holds the address, and the bit where
    // the fault has one, of the cell that a read sees failing
    function bit located(mem_geom_t geom, fault_t fault, diag_point_t points[$]);
      foreach (points[i]) begin
        case (fault.kind)
          FAULT_DECODER_NONE:
          if (points[i].address == fault.address && points[i].map != 0) return 1'b1;
          FAULT_DECODER_REMAP, FAULT_DECODER_MULTI:
          if ((points[i].address == fault.address ||
               points[i].address == fault.aggressor_address) && points[i].map != 0)
            return 1'b1;
          FAULT_SPARE_ROW_STUCK, FAULT_SPARE_COL_STUCK: ;
          default:
          if (points[i].address == fault.address && points[i].map[fault.bit_index] == 1'b1)
            return 1'b1;
        endcase
      end
      return 1'b0;
    endfunction

    function bit score(string label, mem_geom_t geom, fault_t fault, diag_point_t points[$]);
      fault_class_e chosen;
      bit           hit;
      chosen = fault_class(fault);
      hit    = located(geom, fault, points);
      drawn[chosen]++;
      if (hit) begin
        found[chosen]++;
      end else begin
        misses.push_back(
            $sformatf("%s: %s (%0d log entries)", label, fault_text(geom, fault), points.size()));
        miss_classes.push_back(chosen);
      end
      return hit;
    endfunction

    function int unsigned total_drawn();
      int unsigned sum;
      sum = 0;
      foreach (drawn[i]) sum += drawn[i];
      return sum;
    endfunction

    function int unsigned total_found();
      int unsigned sum;
      sum = 0;
      foreach (found[i]) sum += found[i];
      return sum;
    endfunction

    // Print the tally and every miss, grouped by class
    function void report();
      int unsigned hundredths;
      hundredths = percent_hundredths();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (drawn[c] == 0) continue;
        $display("campaign: %s, %0d drawn, %0d located", class_name(fault_class_e'(c)), drawn[c],
                 found[c]);
      end
      $display("campaign: total %0d drawn, %0d located (%0d.%02d%%)", total_drawn(), total_found(),
               hundredths / 100, hundredths % 100);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        foreach (misses[i]) begin
          if (miss_classes[i] == fault_class_e'(c))
            $display("campaign: miss, %s, %s", class_name(fault_class_e'(c)), misses[i]);
        end
      end
    endfunction

    function int unsigned percent_hundredths();
      if (total_drawn() == 0) return 0;
      return (total_found() * 10000) / total_drawn();
    endfunction
  endclass

endpackage
