// Memory and reference model self-test

module tb_models;

  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import nmb_ref_pkg::*;

  // Port-level memories: 5 rows, mux 4, 2 banks, 12 bits
  localparam int PortRows = 5;
  localparam int PortColBits = 2;
  localparam int PortBankBits = 1;
  localparam int PortWidth = 12;

  // A memory of the build with 16 rows, mux 4, 1 bank, 8 bits, in group 0
  localparam int TinyMem = (NUM_MEMS == 16) ? 3 : 1;

  logic                                      clk = 1'b0;
  logic                                      ce = 1'b0;
  logic                                      we = 1'b0;
  logic        [    ADDR_W-1:0]              addr = '0;
  logic        [ MAX_WIDTH-1:0]              wdata = '0;
  logic        [ MAX_WIDTH-1:0]              rdata          [1:3];
  logic        [SPARE_ROWS-1:0]              row_en = '0;
  logic        [SPARE_ROWS-1:0][RADDR_W-1:0] row_addr = '0;
  logic        [SPARE_COLS-1:0]              col_en = '0;
  logic        [SPARE_COLS-1:0][  BIT_W-1:0] col_bit = '0;

  int unsigned                               edge_count = 0;
  word_t                                     seen           [1:3] [int unsigned];
  int unsigned                               failures = 0;
  int unsigned                               checks = 0;

  always #5 clk = ~clk;

  // Three latencies on one port
  for (genvar latency = 1; latency <= 3; latency++) begin : g_port
    nmb_sram_model #(
        .ID       (100 + latency),
        .ROWS     (PortRows),
        .COL_BITS (PortColBits),
        .BANK_BITS(PortBankBits),
        .WIDTH    (PortWidth),
        .LATENCY  (latency)
    ) u_sram (
        .clk         (clk),
        .mem_ce      (ce),
        .mem_we      (we),
        .mem_addr    (addr),
        .mem_wdata   (wdata),
        .mem_rdata   (rdata[latency]),
        .rep_row_en  (row_en),
        .rep_row_addr(row_addr),
        .rep_col_en  (col_en),
        .rep_col_bit (col_bit)
    );
  end

  // Record read data as a collar flop would see it at each edge
  always @(posedge clk) begin
    for (int latency = 1; latency <= 3; latency++) seen[latency][edge_count] = rdata[latency];
    edge_count <= edge_count + 1;
  end

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $error("check failed: %s", text);
    end
  endfunction

  function automatic void check_word(word_t actual, word_t expected, string text);
    check(actual === expected, $sformatf("%s: got 0x%0h, expected 0x%0h", text, actual, expected));
  endfunction

  function automatic void check_text(string actual, string expected, string text);
    check(actual == expected, $sformatf("%s:\n  got      %s\n  expected %s", text, actual, expected
          ));
  endfunction

  // Read data outside its cycle must not look like data
  function automatic bit idle_value(word_t value, word_t data);
`ifdef VERILATOR
    return value !== data;
`else
    return $isunknown(value);
`endif
  endfunction

  // ---------------------------------------------------------------------------
  // Port driving
  // ---------------------------------------------------------------------------

  task automatic drive(bit enable, bit write, int unsigned address, word_t data,
                       output int unsigned sampled_at);
    @(negedge clk);
    ce         = enable;
    we         = write;
    addr       = ADDR_W'(address);
    wdata      = data;
    sampled_at = edge_count;
  endtask

  // Change the repair port only once the previous access is sampled
  task automatic after_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int unsigned cycles);
    int unsigned unused;
    repeat (cycles) drive(1'b0, 1'b0, 0, '0, unused);
  endtask

  function automatic int unsigned port_address(int unsigned bank, int unsigned row,
                                               int unsigned col);
    return (bank << 5) | (row << 2) | col;
  endfunction

  // ---------------------------------------------------------------------------
  // SRAM model at its port
  // ---------------------------------------------------------------------------

  task automatic test_port_timing();
    int unsigned edges  [8];
    int unsigned unused;
    word_t       words  [8];
    sram_store   store;
    $display("models: SRAM port timing, latency 1 to 3");
    for (int latency = 1; latency <= 3; latency++) sram_registry[100+latency].fill(64'd11);
    idle(2);

    // Write, then read alone
    drive(1'b1, 1'b1, port_address(1, 3, 2), 72'h0_1234_5A5, edges[0]);
    idle(4);
    drive(1'b1, 1'b0, port_address(1, 3, 2), '0, edges[1]);
    idle(6);
    for (int latency = 1; latency <= 3; latency++) begin
      check_word(seen[latency][edges[1]+latency], 72'h5A5, $sformatf(
                 "latency %0d read data at its edge", latency));
      check(idle_value(seen[latency][edges[1]+latency-1], 72'h5A5), $sformatf(
            "latency %0d read data one edge early", latency));
      check(idle_value(seen[latency][edges[1]+latency+1], 72'h5A5), $sformatf(
            "latency %0d read data one edge late", latency));
    end
    store = sram_registry[101];
    check_word(store.raw_read(46), 72'h5A5, "write lands at {bank 1, row 3, col 2} = 46");
    check(pack_address(store.geom, '{bank: 1, row: 3, col: 2}) == 46, "address packing");

    // Write then read the same address on the next edge, then back-to-back reads
    words[0] = 72'h0A1;
    words[1] = 72'h0B2;
    words[2] = 72'h0C3;
    drive(1'b1, 1'b1, port_address(0, 0, 0), words[0], unused);
    drive(1'b1, 1'b1, port_address(0, 4, 3), words[1], unused);
    drive(1'b1, 1'b1, port_address(1, 0, 1), words[2], unused);
    drive(1'b1, 1'b0, port_address(1, 0, 1), '0, edges[2]);
    drive(1'b1, 1'b0, port_address(0, 0, 0), '0, edges[3]);
    drive(1'b1, 1'b0, port_address(0, 4, 3), '0, edges[4]);
    drive(1'b1, 1'b1, port_address(0, 4, 3), 72'h0D4, unused);
    drive(1'b1, 1'b0, port_address(0, 4, 3), '0, edges[5]);
    idle(6);
    for (int latency = 1; latency <= 3; latency++) begin
      check_word(seen[latency][edges[2]+latency], words[2], "read right after its write");
      check_word(seen[latency][edges[3]+latency], words[0], "back-to-back read 2");
      check_word(seen[latency][edges[4]+latency], words[1], "back-to-back read 3");
      check_word(seen[latency][edges[5]+latency], 72'h0D4, "read after write, same address");
      check(idle_value(seen[latency][edges[5]+latency-1], 72'h0D4),
            "no data in the write cycle between reads");
    end

    // Bits at and above the width
    drive(1'b1, 1'b1, port_address(1, 4, 0), '1, unused);
    drive(1'b1, 1'b0, port_address(1, 4, 0), '0, edges[6]);
    idle(4);
    check_word(seen[1][edges[6]+1], 72'hFFF, "bits above the width read zero");

    // Unused rows are flagged
    for (int latency = 1; latency <= 3; latency++) sram_registry[100+latency].quiet = 1'b1;
    drive(1'b1, 1'b0, port_address(0, 6, 1), '0, unused);
    drive(1'b1, 1'b1, port_address(1, 5, 0), '0, unused);
    idle(4);
    for (int latency = 1; latency <= 3; latency++) begin
      check(sram_registry[100+latency].errors == 2, "accesses to rows 5 and 6 flagged");
      sram_registry[100+latency].quiet  = 1'b0;
      sram_registry[100+latency].errors = 0;
    end
  endtask

  task automatic test_port_faults_and_repair();
    int unsigned edges      [4];
    int unsigned unused;
    word_t       spare_word;
    $display("models: SRAM faults and spares through the port");
    for (int latency = 1; latency <= 3; latency++) begin
      sram_registry[100+latency].fill(64'd12);
      sram_registry[100+latency].inject(stuck_at(port_address(0, 2, 1), 4, 1'b1));
    end

    // Stuck bit seen at the port
    drive(1'b1, 1'b1, port_address(0, 2, 1), 72'h000, unused);
    drive(1'b1, 1'b0, port_address(0, 2, 1), '0, edges[0]);

    // Spare row on {bank 0, row 2} hides it, and has its own cells
    after_edge();
    row_en[0]   = 1'b1;
    row_addr[0] = spare_row_address(0, 2);
    drive(1'b1, 1'b1, port_address(0, 2, 1), 72'h000, unused);
    drive(1'b1, 1'b0, port_address(0, 2, 1), '0, edges[1]);
    after_edge();
    row_en[0] = 1'b0;
    drive(1'b1, 1'b0, port_address(0, 2, 1), '0, edges[2]);

    // Spare column on bit 4 hides it too
    after_edge();
    col_en[0]  = 1'b1;
    col_bit[0] = BIT_W'(4);
    drive(1'b1, 1'b1, port_address(0, 2, 1), 72'h000, unused);
    drive(1'b1, 1'b0, port_address(0, 2, 1), '0, edges[3]);
    after_edge();
    col_en[0] = 1'b0;
    idle(5);
    for (int latency = 1; latency <= 3; latency++) begin
      check_word(seen[latency][edges[0]+latency], 72'h010, "stuck-at-1 bit 4 at the port");
      check_word(seen[latency][edges[1]+latency], 72'h000, "spare row replaces the row");
      check_word(seen[latency][edges[2]+latency], 72'h010, "spare row off, fault back");
      check_word(seen[latency][edges[3]+latency], 72'h000, "spare column replaces the bit");
      spare_word = sram_registry[100+latency].raw_read(port_address(0, 2, 1));
      check(spare_word[4] == 1'b1, "main cell untouched under the spares");
      sram_registry[100+latency].clear_faults();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fault rules, hand-computed
  // ---------------------------------------------------------------------------

  function automatic void test_fault_rules();
    sram_store store;
    mem_geom_t geom;
    word_t     value;
    geom  = mem_geom(4, 2, 0, 8, 1);
    store = new("rules", geom);
    $display("models: fault rules on a 16-word, 8-bit memory");
    for (int a = 0; a < 16; a++) store.raw_write(a, '0);

    // Stuck-at
    store.inject(stuck_at(3, 2, 1'b1));
    store.inject(stuck_at(3, 7, 1'b0));
    check_word(store.read(3), 8'h04, "stuck-at-1 shows after injection");
    store.write(3, 8'hFF);
    check_word(store.read(3), 8'h7F, "stuck-at-0 bit 7 keeps 0");
    store.write(3, 8'h00);
    check_word(store.read(3), 8'h04, "stuck-at-1 bit 2 keeps 1");
    store.clear_faults();

    // Transition faults
    store.inject(transition_fault(5, 0, 1'b1));
    store.inject(transition_fault(5, 1, 1'b0));
    store.write(5, 8'h03);
    check_word(store.read(5), 8'h02, "bit 0 cannot rise, bit 1 rises");
    store.write(5, 8'h00);
    check_word(store.read(5), 8'h02, "bit 1 cannot fall");
    store.clear_faults();
    store.raw_write(5, 8'h01);
    store.inject(transition_fault(5, 0, 1'b1));
    store.write(5, 8'h00);
    store.write(5, 8'h01);
    check_word(store.read(5), 8'h00, "falls once, then cannot rise");
    store.clear_faults();

    // Inversion coupling between words
    store.inject(coupling_invert(1, 0, 1'b1, 2, 3));
    store.write(2, 8'h00);
    store.write(1, 8'h01);
    check_word(store.read(2), 8'h08, "victim inverts on the aggressor's rise");
    store.write(1, 8'h00);
    check_word(store.read(2), 8'h08, "aggressor's fall does nothing");
    store.write(1, 8'h00);
    store.write(1, 8'h01);
    check_word(store.read(2), 8'h00, "second rise inverts back");
    store.clear_faults();

    // Idempotent coupling within a word
    store.inject(coupling_idempotent(4, 1, 1'b0, 4, 6, 1'b1));
    store.write(4, 8'h02);
    check_word(store.read(4), 8'h02, "aggressor rises, no effect");
    store.write(4, 8'h00);
    check_word(store.read(4), 8'h40, "aggressor falls, victim written 0 forced to 1");
    store.write(4, 8'h00);
    check_word(store.read(4), 8'h00, "no transition, victim takes its write");
    store.clear_faults();

    // State coupling between words
    store.inject(coupling_state(6, 5, 1'b1, 7, 0, 1'b0));
    store.write(7, 8'hFF);
    check_word(store.read(7), 8'hFF, "aggressor at 0, victim free");
    store.write(6, 8'h20);
    check_word(store.read(7), 8'hFE, "aggressor at 1 forces the victim to 0");
    store.write(7, 8'hFF);
    check_word(store.read(7), 8'hFE, "victim write overridden while aggressor is 1");
    store.write(6, 8'h00);
    store.write(7, 8'hFF);
    check_word(store.read(7), 8'hFF, "aggressor back at 0, victim free");
    store.clear_faults();

    // Decoder: remap, no word, two words
    store.inject(decoder_remap(8, 9));
    store.raw_write(8, 8'h5C);
    store.write(9, 8'h11);
    check_word(store.read(8), 8'h11, "remapped address reads the other word");
    store.write(8, 8'h22);
    check_word(store.read(9), 8'h22, "remapped address writes the other word");
    check_word(store.raw_read(8), 8'h5C, "own word of the remapped address untouched");
    store.inject(decoder_none(10, 1'b1));
    store.raw_write(10, 8'h33);
    store.write(10, 8'h00);
    check_word(store.read(10), 8'hFF, "address with no word reads the fixed value");
    check_word(store.raw_read(10), 8'h33, "write to an address with no word is lost");
    store.inject(decoder_multi(11, 12));
    store.write(12, 8'hF0);
    store.write(11, 8'h3C);
    check_word(store.raw_read(12), 8'h3C, "write reaches both words");
    store.write(12, 8'h0F);
    check_word(store.read(11), 8'h0C, "read returns the AND of both words");
    store.clear_faults();

    // Spares and their defects
    store.repair             = '0;
    store.repair.row_en[0]   = 1'b1;
    store.repair.row_addr[0] = spare_row_address(0, 1);
    store.raw_write(5, 8'h77);
    store.write(5, 8'hAA);
    check_word(store.read(5), 8'hAA, "spare row holds the word");
    check_word(store.raw_read(5), 8'h77, "main row untouched");
    store.inject(spare_row_stuck(0, 1, 0, 1'b1));
    store.write(5, 8'h00);
    check_word(store.read(5), 8'h01, "defective spare row cell");
    store.write(4, 8'h00);
    check_word(store.read(4), 8'h00, "other column of the spare row is good");
    store.clear_faults();
    store.repair.row_en[0] = 1'b0;
    check_word(store.read(5), 8'h77, "spare row off, main word back");
    store.repair.col_en[0]  = 1'b1;
    store.repair.col_bit[0] = BIT_W'(7);
    store.inject(stuck_at(2, 7, 1'b0));
    store.write(2, 8'hFF);
    check_word(store.read(2), 8'hFF, "spare column hides a stuck bit");
    store.inject(spare_col_stuck(0, 2, 1'b0));
    store.write(2, 8'hFF);
    check_word(store.read(2), 8'h7F, "defective spare column cell");
    store.clear_faults();
    store.repair = '0;

    // A spare column wins over a spare row for its bit
    store.repair.row_en[0] = 1'b1;
    store.repair.row_addr[0] = spare_row_address(0, 0);
    store.repair.col_en[0] = 1'b1;
    store.repair.col_bit[0] = BIT_W'(0);
    store.inject(spare_row_stuck(0, 0, 0, 1'b1));
    store.write(0, 8'h00);
    check_word(store.read(0), 8'h00, "spare column bit over a defective spare row cell");
    store.clear_faults();
    store.repair = '0;

    // Two spares on one line are a repair port error
    if (SPARE_COLS > 1) begin
      store.quiet = 1'b1;
      store.repair.col_en = '1;
      for (int s = 0; s < SPARE_COLS; s++) store.repair.col_bit[s] = BIT_W'(3);
      value = store.read(0);
      check(store.errors == 1, "two spare columns on one bit flagged");
      store.repair = '0;
      store.errors = 0;
      store.quiet  = 1'b0;
    end
    if (SPARE_ROWS > 1) begin
      store.quiet = 1'b1;
      store.repair.row_en = '1;
      for (int s = 0; s < SPARE_ROWS; s++) store.repair.row_addr[s] = spare_row_address(0, 2);
      value = store.read(8);
      check(store.errors == 1, "two spare rows on one row flagged");
      value = store.read(4);
      check(store.errors == 1, "other rows not flagged");
      store.repair = '0;
      store.errors = 0;
      store.quiet  = 1'b0;
    end

    // Faults that do not fit are refused
    store.quiet = 1'b1;
    store.inject(stuck_at(16, 0, 1'b0));
    store.inject(stuck_at(0, 8, 1'b0));
    store.inject(coupling_invert(3, 1, 1'b1, 3, 1));
    check(store.errors == 3 && store.fault_count() == 0, "misplaced faults refused");
    store.errors = 0;
    store.quiet  = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // SRAM storage against the reference memory on random traffic
  // ---------------------------------------------------------------------------

  function automatic repair_port_t random_repair(mem_geom_t geom, prng random);
    repair_port_t port;
    port = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      port.row_en[s] = random.below(3) == 0;
      port.row_addr[s] =
          spare_row_address(random.below(1 << geom.bank_bits), random.below(geom.rows));
      for (int t = 0; t < s; t++) if (port.row_addr[t] == port.row_addr[s]) port.row_en[s] = 1'b0;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      port.col_en[s]  = random.below(3) == 0;
      port.col_bit[s] = BIT_W'(random.below(geom.width));
      for (int t = 0; t < s; t++) if (port.col_bit[t] == port.col_bit[s]) port.col_en[s] = 1'b0;
    end
    return port;
  endfunction

  function automatic fault_t random_fault(mem_geom_t geom, prng random, fault_generator generator);
    int unsigned choice;
    choice = random.below(8);
    if (choice == 6)
      return spare_row_stuck(
          random.below(
              SPARE_ROWS
          ),
          random.below(
              1 << geom.col_bits
          ),
          random.below(
              geom.width
          ),
          random.coin()
      );
    if (choice == 7)
      return spare_col_stuck(
          random.below(SPARE_COLS), generator.pick_address(geom, random), random.coin()
      );
    return generator.draw_class(geom, fault_class_e'(random.below(CAMPAIGN_CLASSES)), random);
  endfunction

  function automatic void test_cross_check(longint unsigned seed);
    prng            random;
    fault_generator generator;
    int unsigned    mismatches;
    int unsigned    reads;
    random     = new(seed);
    generator  = new(seed, 20);
    mismatches = 0;
    reads      = 0;
    $display("models: SRAM storage against the reference memory, seed %0d", seed);
    for (int trial = 0; trial < 150; trial++) begin
      mem_geom_t    geom;
      sram_store    store;
      ref_memory    reference;
      repair_port_t port;
      int unsigned  fault_total;
      geom = mem_geom(
          2 + random.below(
              6
          ),
          random.below(
              3
          ),
          random.below(
              2
          ),
          (MAX_WIDTH < 20) ? MAX_WIDTH : 2 + random.below(
              18
          ),
          1
      );
      store = new($sformatf("trial %0d", trial), geom);
      reference = new(geom);
      store.fill(seed + trial);
      reference.fill(seed + trial);
      fault_total = random.below(4);
      for (int f = 0; f < fault_total; f++) begin
        fault_t fault;
        fault = random_fault(geom, random, generator);
        store.inject(fault);
        void'(reference.inject(fault));
      end
      port = random_repair(geom, random);
      store.repair = port;
      reference.set_repair(port);
      for (int op = 0; op < 400; op++) begin
        int unsigned  address;
        addr_fields_t at;
        word_t        data;
        at.bank = random.below(1 << geom.bank_bits);
        at.row  = random.below(geom.rows);
        at.col  = random.below(1 << geom.col_bits);
        address = pack_address(geom, at);
        if (random.below(16) == 0) begin
          port = random_repair(geom, random);
          store.repair = port;
          reference.set_repair(port);
        end
        if (random.coin()) begin
          data = init_word(seed, trial * 1000 + op, 7);
          store.write(address, data);
          reference.write(address, data);
        end else begin
          word_t left;
          word_t right;
          left  = store.read(address);
          right = reference.read(address);
          reads++;
          if (left !== right) begin
            mismatches++;
            if (mismatches <= 5)
              $display(
                  "models: trial %0d op %0d %s: SRAM 0x%0h, reference 0x%0h",
                  trial,
                  op,
                  address_text(
                      geom, address
                  ),
                  left,
                  right
              );
          end
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d of %0d reads differ", mismatches, reads));
  endfunction

  // ---------------------------------------------------------------------------
  // Address orders, data, algorithms
  // ---------------------------------------------------------------------------

  function automatic string order_text(mem_geom_t geom, instr_t element);
    string text;
    text = "";
    for (int step = 0; step < word_count(geom); step++) begin
      addr_fields_t at;
      at   = element_address(geom, element, step);
      text = {text, (step == 0) ? "" : " ", $sformatf("%0d%0d%0d", at.bank, at.row, at.col)};
    end
    return text;
  endfunction

  function automatic void test_orders_and_data();
    mem_geom_t geom;
    instr_t    element;
    $display("models: address orders and data words");
    geom = mem_geom(3, 1, 1, 8, 1);
    check_text(order_text(geom, march_element(ORD_UP, "r0")),
               "000 010 020 001 011 021 100 110 120 101 111 121", "row-fast up");
    check_text(order_text(geom, march_element(ORD_EITHER, "r0")),
               "000 010 020 001 011 021 100 110 120 101 111 121", "either runs as up");
    check_text(order_text(geom, march_element(ORD_DOWN, "r0")),
               "121 111 101 120 110 100 021 011 001 020 010 000", "row-fast down");
    check_text(order_text(geom, march_element(ORD_UP, "r0", PAT_SOLID, 1'b1)),
               "000 001 010 011 020 021 100 101 110 111 120 121", "column-fast up");
    check_text(order_text(geom, march_element(ORD_DOWN, "r0", PAT_SOLID, 1'b1)),
               "121 120 111 110 101 100 021 020 011 010 001 000", "column-fast down");
    check_text(order_text(geom, march_element(ORD_UP, "r0", PAT_SOLID, 1'b0, 1'b1)),
               "000 121 010 111 020 101 001 120 011 110 021 100", "row-fast complement up");
    check_text(order_text(geom, march_element(ORD_DOWN, "r0", PAT_SOLID, 1'b0, 1'b1)),
               "100 021 110 011 120 001 101 020 111 010 121 000", "row-fast complement down");
    check_text(order_text(geom, march_element(ORD_UP, "r0", PAT_SOLID, 1'b1, 1'b1)),
               "000 121 001 120 010 111 011 110 020 101 021 100", "column-fast complement up");

    // Backgrounds
    check_word(background_word(0, 8), 8'h00, "background 0");
    check_word(background_word(1, 8), 8'hAA, "background 1, 8 bits");
    check_word(background_word(2, 8), 8'hCC, "background 2, 8 bits");
    check_word(background_word(3, 8), 8'hF0, "background 3, 8 bits");
    check_word(background_word(4, 8), 8'h00, "background 4, 8 bits");
    check_word(background_word(4, 12), 12'hF00, "background 4, 12 bits");
    check_word(background_word(1, 12), 12'hAAA, "background 1, 12 bits");
    if (MAX_WIDTH >= 72)
      check_word(background_word(7, 72), 72'hFF_0000_0000_0000_0000, "background 7, 72 bits");

    // Patterns and polarity
    geom = mem_geom(4, 2, 0, 8, 1);
    check_word(data_word(geom, 1, PAT_CHECKER, 1'b0, '{bank: 0, row: 1, col: 0}), 8'h55,
               "checkerboard inverts at row 1, column 0");
    check_word(data_word(geom, 1, PAT_CHECKER, 1'b0, '{bank: 0, row: 1, col: 1}), 8'hAA,
               "checkerboard keeps at row 1, column 1");
    check_word(data_word(geom, 1, PAT_CHECKER, 1'b1, '{bank: 0, row: 1, col: 0}), 8'hAA,
               "polarity inverts again");
    check_word(data_word(geom, 2, PAT_ROW, 1'b0, '{bank: 0, row: 3, col: 0}), 8'h33,
               "row stripe on an odd row");
    check_word(data_word(geom, 2, PAT_COL, 1'b0, '{bank: 0, row: 3, col: 2}), 8'hCC,
               "column stripe on an even column");

    // Microcode layout against the UCODE register fields
    element = march_element(ORD_DOWN, "r0w1");
    check(instr_to_bits(element) == 32'h0000_410C, "down(r0,w1) encodes as 0x410C");
    check(instr_t'(18'h0410C) == element, "instruction record packs as the UCODE entry");
    element.last = 1'b1;
    check(instr_from_bits(32'h0002_410C) == element, "last flag in bit 17");
    element = march_element(ORD_UP, "w1r0r1w0", PAT_COL, 1'b1, 1'b1);
    check(instr_to_bits(element) == 32'h0000_3F93, "column-fast complement column stripe");
    check(instr_to_bits(pause_element()) == 32'h0001_0000, "pause element");
  endfunction

  function automatic string stream_text(job_stream stream, output string backgrounds);
    ref_op_t op;
    string   text;
    int      last_bg;
    text        = "";
    backgrounds = "";
    last_bg     = -1;
    while (stream.next(
        op
    )) begin
      if (int'(op.bg) != last_bg) begin
        backgrounds = {backgrounds, $sformatf("%0d@%0d ", op.bg, text.len())};
        last_bg     = op.bg;
      end
      if (text != "") text = {text, " "};
      case (op.kind)
        REF_PAUSE: text = {text, $sformatf("%0d:P%0d", op.element, op.cycles)};
        REF_READ:  text = {text, $sformatf("%0d:R%0d=%0h", op.element, op.address, op.data)};
        default:   text = {text, $sformatf("%0d:W%0d=%0h", op.element, op.address, op.data)};
      endcase
    end
    return text;
  endfunction

  function automatic void test_algorithms();
    mem_geom_t  geom;
    algorithm_t algorithm;
    job_stream  stream;
    string      text;
    string      backgrounds;
    string      expected;
    instr_t     ucode       [UCODE_DEPTH];
    bit         written     [UCODE_DEPTH];
    $display("models: algorithm tables and operation streams");

    // ROM shape
    algorithm = rom_algorithm(ALG_MARCH_C);
    check(algorithm.size() == 6 && algorithm[5].last && !algorithm[4].last,
          "March C has six elements");
    algorithm = rom_algorithm(ALG_MARCH_9N);
    check(algorithm.size() == 9 && algorithm[5].pause && algorithm[7].pause && algorithm[8].last,
          "9N March has nine elements with pauses at 5 and 7");
    algorithm = rom_algorithm(ALG_TRANSPARENT);
    check(algorithm.size() == 5 && !algorithm[0].ops[0].write,
          "transparent March C starts with a read");

    // Costs: March C 10N, 9N March 12N plus two pauses, transparent 9N
    geom = mem_geom(2, 1, 0, 4, 1);
    check(algorithm_cycles(geom, rom_algorithm(ALG_MARCH_C), 1, 100) == 40, "March C costs 10N");
    check(algorithm_cycles(geom, rom_algorithm(ALG_MARCH_9N), 2, 100) == 2 * 248,
          "9N March costs 12N and two pauses per background");
    check(algorithm_cycles(geom, rom_algorithm(ALG_TRANSPARENT), 1, 100) == 36,
          "transparent March C costs 9N");
    check(element_limit(mem_geom(100, 3, 2, 8, 1), march_element(ORD_UP, "r0w1"), 0) == 6408,
          "element limit N x k + 8");

    // March C, background 1, on rows 2 x mux 2 (up visits 0 2 1 3)
    stream = new(geom, rom_algorithm(ALG_MARCH_C), 32'b10, 100);
    text = stream_text(stream, backgrounds);
    expected = {
      "0:W0=a 0:W2=a 0:W1=a 0:W3=a ",
      "1:R0=a 1:W0=5 1:R2=a 1:W2=5 1:R1=a 1:W1=5 1:R3=a 1:W3=5 ",
      "2:R0=5 2:W0=a 2:R2=5 2:W2=a 2:R1=5 2:W1=a 2:R3=5 2:W3=a ",
      "3:R3=a 3:W3=5 3:R1=a 3:W1=5 3:R2=a 3:W2=5 3:R0=a 3:W0=5 ",
      "4:R3=5 4:W3=a 4:R1=5 4:W1=a 4:R2=5 4:W2=a 4:R0=5 4:W0=a ",
      "5:R0=a 5:R2=a 5:R1=a 5:R3=a"
    };
    check_text(text, expected, "March C stream");
    check_text(backgrounds, "1@0 ", "March C background");

    // User algorithm from the microcode: checkerboard, pause, complement
    foreach (written[e]) begin
      written[e] = 1'b0;
      ucode[e]   = '0;
    end
    ucode[4]      = march_element(ORD_DOWN, "w1", PAT_CHECKER, 1'b1);
    ucode[5]      = pause_element();
    ucode[6]      = march_element(ORD_UP, "r1w0r0", PAT_COL, 1'b0, 1'b1);
    ucode[6].last = 1'b1;
    written[4]    = 1'b1;
    written[5]    = 1'b1;
    written[6]    = 1'b1;
    algorithm     = user_algorithm(ucode, written, 4);
    check(algorithm.size() == 3, "user algorithm from entry 4 to its last flag");
    stream = new(geom, algorithm, 32'b101, 7);
    text = stream_text(stream, backgrounds);
    expected = {
      "0:W3=f 0:W2=0 0:W1=0 0:W0=f 1:P7 ",
      "2:R0=f 2:W0=0 2:R0=0 2:R3=0 2:W3=f 2:R3=f 2:R2=f 2:W2=0 2:R2=0 2:R1=0 2:W1=f 2:R1=f ",
      "0:W3=3 0:W2=c 0:W1=c 0:W0=3 1:P7 ",
      "2:R0=3 2:W0=c 2:R0=c 2:R3=c 2:W3=3 2:R3=3 2:R2=3 2:W2=c 2:R2=c 2:R1=c 2:W1=3 2:R1=3"
    };
    check_text(text, expected, "user algorithm stream, backgrounds 0 and 2");
    check_text(backgrounds, "0@0 2@116 ", "user algorithm backgrounds");

    // Undefined user algorithms
    algorithm = user_algorithm(ucode, written, 3);
    check(algorithm.size() == 0, "start at an unwritten entry");
    written[6] = 1'b0;
    algorithm  = user_algorithm(ucode, written, 4);
    check(algorithm.size() == 0, "unwritten entry before the last flag");
    written[6]    = 1'b1;
    ucode[6].last = 1'b0;
    algorithm     = user_algorithm(ucode, written, 4);
    check(algorithm.size() == 0, "no last flag");
  endfunction

  // ---------------------------------------------------------------------------
  // Job prediction and the fail log
  // ---------------------------------------------------------------------------

  function automatic void test_prediction();
    mem_geom_t  geom;
    ref_memory  memory;
    job_stream  stream;
    job_result  result;
    fail_log    log;
    algorithm_t algorithm;
    ref_fail_t  fail;
    string      text;
    $display("models: job prediction and fail log");
    log = new();

    // Stuck-at-1 at address 2 bit 1, March C, backgrounds 0 and 1
    geom = mem_geom(2, 1, 0, 4, 1);
    memory = new(geom);
    void'(memory.inject(stuck_at(2, 1, 1'b1)));
    stream = new(geom, rom_algorithm(ALG_MARCH_C), 32'b11, 0);
    result = run_job(memory, stream, 3, log);
    text   = "";
    foreach (result.failures[i]) begin
      text = {
        text,
        $sformatf(
            "%0d/%0d/%0d/%0h ",
            result.failures[i].address,
            result.failures[i].element,
            result.failures[i].bg,
            result.failures[i].map
        )
      };
    end
    check_text(text, "2/1/0/2 2/3/0/2 2/5/0/2 2/2/1/2 2/4/1/2 ", "failing reads");
    check(!result.pass && result.fails == 5 && result.reads == 40 && result.writes == 40,
          "job result FAIL with 5 fails");
    check(
        log.entries.size() == 1 && log.entries[0].collar == 3 && log.entries[0].address == 2 &&
          log.entries[0].map == 4'h2 && log.entries[0].count == 5 &&
          log.entries[0].element == 1 && log.entries[0].bg == 0,
        "one merged log entry");
    check(log.fail_count(3) == 5 && !log.overflow(3), "memory fail count");

    // Two reads of one element at address 0 merge
    log.clear();
    memory = new(geom);
    void'(memory.inject(stuck_at(0, 0, 1'b1)));
    algorithm.delete();
    algorithm.push_back(march_element(ORD_UP, "w0"));
    algorithm.push_back(march_element(ORD_UP, "r0r0"));
    algorithm[1].last = 1'b1;
    stream = new(geom, algorithm, 32'b1, 0);
    result = run_job(memory, stream, 0, log);
    check(log.entries.size() == 1 && log.entries[0].count == 2 && result.fails == 2,
          "up(r0,r0) fails merge into one entry");

    // Count saturates at 255, the fail count goes on
    log.clear();
    memory = new(geom);
    void'(memory.inject(stuck_at(1, 0, 1'b1)));
    algorithm.delete();
    algorithm.push_back(march_element(ORD_UP, "w0"));
    for (int e = 0; e < 8; e++) algorithm.push_back(march_element(ORD_UP, "r0r0r0r0"));
    algorithm[8].last = 1'b1;
    stream = new(geom, algorithm, 32'hFF, 0);
    result = run_job(memory, stream, 1, log, 1'b0);
    check(log.entries[0].count == 255 && result.fails == 256 && log.fail_count(1) == 256,
          "count saturates at 255");
    check(result.failures.size() == 0, "failing reads not kept on request");
    fail.collar  = 1;
    fail.address = 1;
    fail.map     = 1;
    fail.element = 0;
    fail.bg      = 0;
    for (int i = 0; i < 70000; i++) log.add(fail);
    check(log.fail_count(1) == 65535, "memory fail count saturates at 65535");

    // Log overflow: 70 failing addresses, columns 0 and 1 first
    log.clear();
    geom   = mem_geom(32, 2, 0, 8, 1);
    memory = new(geom);
    for (int row = 0; row < 32; row++) begin
      void'(memory.inject(stuck_at(row * 4 + 0, 0, 1'b1)));
      void'(memory.inject(stuck_at(row * 4 + 1, 0, 1'b1)));
      if (row < 6) void'(memory.inject(stuck_at(row * 4 + 2, 0, 1'b1)));
    end
    stream = new(geom, rom_algorithm(ALG_MARCH_C), 32'b1, 0);
    result = run_job(memory, stream, 2, log, 1'b0);
    check(log.entries.size() == 64 && result.overflow && result.fails == 210,
          "64 entries, overflow, 210 fails");
    check(
        log.entries[0].address == 0 && log.entries[31].address == 124 &&
          log.entries[32].address == 1 && log.entries[63].address == 125 &&
          log.entries[63].count == 3,
        "entries in order of first fail");

    // Another memory's fails after the log is full
    memory = new(mem_geom(2, 1, 0, 4, 1));
    void'(memory.inject(stuck_at(3, 3, 1'b0)));
    stream = new(memory.geom, rom_algorithm(ALG_MARCH_C), 32'b1, 0);
    result = run_job(memory, stream, 5, log);
    check(result.overflow && log.overflow(5) && log.fail_count(5) == 2 && !log.overflow(4),
          "overflow of the second memory");
  endfunction

  // ---------------------------------------------------------------------------
  // Command level
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] completion(int unsigned opcode, int unsigned code,
                                             logic [51:0] payload);
    return (64'h1 << 60) | (64'(opcode) << 56) | (64'(code) << 52) | 64'(payload);
  endfunction

  function automatic void expect_records(ref_block block, logic [63:0] records[$], string text);
    check(block.expected.size() == records.size(), $sformatf(
          "%s: %0d records, expected %0d", text, block.expected.size(), records.size()));
    foreach (records[i]) begin
      if (i >= block.expected.size()) break;
      check(block.expected[i] == records[i], $sformatf(
            "%s: record %0d is 0x%016h, expected 0x%016h", text, i, block.expected[i], records[i]));
    end
    block.expected.delete();
    block.expected_mask.delete();
  endfunction

  function automatic void test_commands();
    ref_block    block;
    logic [63:0] records[$];
    logic [63:0] word;
    $display("models: command level");
    block = new();
    check(RC_INVALID == 2 && RC_NOT_AVAILABLE == 7 && RC_OVER_BUDGET == 4, "result codes");

    // Field positions against the command word table
    word = run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h01, 24, 0);
    check(word == 64'h1008_0004_6000_0000, "RUN groups=0x01 alg=0 bg=ALL budget=24");
    check(
        CF_OP_LSB == 60 && CF_BY_MEM == 59 && CF_ALG_LSB == 57 && CF_START_LSB == 52 &&
          CF_BG_ALL == 51 && CF_BG_LSB == 42 && CF_GROUPS_LSB == 34 && CF_MEM_LSB == 34 &&
          CF_BUDGET_LSB == 26 && CF_PAUSE_LSB == 2 && CF_REG_LSB == 48,
        "command field constants");

    // Invalid commands
    block.execute(64'h0);
    block.execute(64'hC000_0000_0000_0000);
    block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 0, 0, 0));
    block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b0, 0, 1, 0, 0));
    block.execute(run_command(1'b0, ALG_MARCH_C, 3, 1'b1, 0, 1, 0, 0));
    block.execute(run_command(1'b0, ALG_USER, 4, 1'b1, 0, 1, 0, 0));
    block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 1, 0, 0) | 64'h1);
    block.execute(diag_command(0) | (64'h1 << 41));
    block.execute(config_command('h200, 0));
    block.execute(config_command('h100, 32'h1111_1101));
    records.delete();
    records.push_back(completion(0, 2, 0));
    records.push_back(completion(12, 2, 0));
    for (int i = 0; i < 5; i++) records.push_back(completion(1, 2, 0));
    records.push_back(completion(2, 2, 0));
    records.push_back(completion(10, 2, 0));
    records.push_back(completion(10, 2, 0));
    expect_records(block, records, "invalid commands");
    if (NUM_MEMS < 128) begin
      block.execute(diag_command(NUM_MEMS));
      block.execute(run_command(1'b1, ALG_MARCH_C, 0, 1'b1, 0, NUM_MEMS, 0, 0));
      records.delete();
      records.push_back(completion(2, 2, 0));
      records.push_back(completion(1, 2, 0));
      expect_records(block, records, "memory number out of range");
    end
    if (NUM_GROUPS < 8) begin
      block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 1 << NUM_GROUPS, 0, 0));
      records.delete();
      records.push_back(completion(1, 2, 0));
      expect_records(block, records, "group out of range");
    end
    if (NUM_BG < 9) begin
      block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b0, 1 << NUM_BG, 1, 0, 0));
      records.delete();
      records.push_back(completion(1, 2, 0));
      expect_records(block, records, "background out of range");
    end

    // Units not built, configuration
    block.execute(run_command(1'b0, ALG_TRANSPARENT, 0, 1'b1, 0, 1, 0, 0));
    block.execute(analyze_command(1));
    block.execute(plain_command(OP_REPAIR_SOFT));
    block.execute(config_command('h024, 32'd30));
    block.execute(config_command('h400 + 4 * 9, 32'h0002_410C));
    block.execute(plain_command(OP_ABORT));
    records.delete();
    records.push_back(completion(1, 7, 0));
    records.push_back(completion(3, 7, 0));
    records.push_back(completion(4, 7, 0));
    records.push_back(completion(10, 0, 0));
    records.push_back(completion(10, 0, 0));
    records.push_back(completion(9, 0, 0));
    expect_records(block, records, "not built, CONFIG, ABORT");
    check(
        block.budget == 30 && block.ucode_written[9] && block.ucode[9].last &&
          block.ucode[9].order == ORD_DOWN,
        "CONFIG reached the registers");

    // RUN on group 0 with one stuck bit in the tiny memory
    void'(block.memory(TinyMem).inject(stuck_at((3 << 2) | 2, 4, 1'b0)));
    block.execute(run_command(1'b0, ALG_MARCH_C, 0, 1'b0, 1, 1, 0, 0));
    records.delete();
    records.push_back(completion(1, 5, (52'(COLLARS_PER_GROUP - 1) << 44) | (52'd1 << 36) |
                                       (52'd1 << 28)));
    expect_records(block, records, "RUN group 0, its memory without compare data not tested");
    check(block.result_register(TinyMem) == 32'h0002_0002, "RESULT of the failing memory");
    check(block.result_register(0) == 32'h0000_0001, "RESULT of a passing memory");

    // DIAG of the failing memory: one entry at {0, 3, 2}, element 2, count 2
    block.execute(diag_command(TinyMem));
    records.delete();
    records.push_back(
        (64'h2 << 60) | (64'(TinyMem) << 53) | (64'd3 << 39) | (64'd2 << 35) |
                      (64'd2 << 30) | (64'd2 << 18));
    records.push_back((64'h3 << 60) | (64'(TinyMem) << 53) | 64'h10);
    for (int chunk = 1; chunk < MAP_CHUNKS; chunk++) begin
      records.push_back((64'h3 << 60) | (64'(TinyMem) << 53) | (64'(chunk) << 51));
    end
    records.push_back(completion(2, 0, (52'd1 << 44) | (52'd2 << 27) | (52'd2 << 23)));
    expect_records(block, records, "DIAG of the failing memory");

    // Over budget, through the memory number and the budget field
    block.execute(run_command(1'b1, ALG_MARCH_C, 0, 1'b1, 0, 0, 1, 0));
    records.delete();
    records.push_back(completion(1, 4, 52'd1 << 28));
    expect_records(block, records, "RUN over budget");
    check(block.result_register(0) == 32'h0000_0004, "RESULT over budget");

    // STATUS: only the record header is predicted
    block.execute(plain_command(OP_STATUS));
    check(block.expected_mask[0] == 64'hFFF0_0000_000F_FFFF, "STATUS payload not compared");
    block.expected.delete();
    block.expected_mask.delete();

    // Weight registers
    block.reset();
    check(block.weight_register(0
          ) == {4'(block.weights[7]), 4'(block.weights[6]), 4'(block.weights[5]),
                4'(block.weights[4]), 4'(block.weights[3]), 4'(block.weights[2]),
                4'(block.weights[1]), 4'(block.weights[0])},
          "weight register packing");
    check(block.weights[0] == ((NUM_MEMS == 16) ? 2 : 10), "default weight of memory 0");
  endfunction

  // ---------------------------------------------------------------------------
  // Command checks
  // ---------------------------------------------------------------------------

  // Execute one word and expect one completion with no payload
  function automatic void expect_code(ref_block block, logic [63:0] word, int unsigned code,
                                      string text);
    block.expected.delete();
    block.expected_mask.delete();
    block.execute(word);
    check(block.expected.size() == 1 && block.expected[0] == completion(word[63:60], code, 0),
          $sformatf("%s: 0x%016h completes with code %0d", text, word, code));
    block.expected.delete();
    block.expected_mask.delete();
  endfunction

  function automatic void expect_invalid(ref_block block, logic [63:0] word, string text);
    expect_code(block, word, 2, text);
  endfunction

  // Apply the checks alone, without running the word
  function automatic void expect_accepted(ref_block block, logic [63:0] word, string text);
    check(block.command_valid(word), $sformatf("%s: 0x%016h passes the checks", text, word));
  endfunction

  function automatic logic [31:0] entry_bits(order_e order, string ops, bit last);
    instr_t element;
    element      = march_element(order, ops);
    element.last = last;
    return instr_to_bits(element);
  endfunction

  // Microcode for the user algorithm checks. Entries 0, 5 and 7 stay unwritten, and entry 31
  // has no last flag.
  function automatic void load_check_entries(ref_block block);
    logic [31:0] pause_bits;
    pause_bits = instr_to_bits(pause_element());
    expect_code(block, config_command('h400 + 4 * 2, entry_bits(ORD_UP, "r0w1", 0)), 0, "entry 2");
    expect_code(block, config_command('h400 + 4 * 3, entry_bits(ORD_UP, "r1w0", 0)), 0, "entry 3");
    expect_code(block, config_command('h400 + 4 * 4, entry_bits(ORD_DOWN, "r0", 1)), 0, "entry 4");
    expect_code(block, config_command('h400 + 4 * 6, entry_bits(ORD_UP, "r0w1", 0)), 0, "entry 6");
    expect_code(block, config_command('h400 + 4 * 8, entry_bits(ORD_UP, "r0", 1)), 0, "entry 8");
    expect_code(block, config_command('h400 + 4 * 10, entry_bits(ORD_UP, "w0r0", 1)), 0,
                "entry 10");
    expect_code(block, config_command('h400 + 4 * 12, entry_bits(ORD_UP, "r0w1", 0)), 0,
                "entry 12");
    expect_code(block, config_command('h400 + 4 * 13, pause_bits), 0, "entry 13");
    expect_code(block, config_command('h400 + 4 * 14, entry_bits(ORD_UP, "r1w0", 1)), 0,
                "entry 14");
    expect_code(block, config_command('h400 + 4 * 16, entry_bits(ORD_UP, "r0w1", 1)), 0,
                "entry 16");
    expect_code(block, config_command('h400 + 4 * 18, entry_bits(ORD_UP, "r0w1r1w0", 1)), 0,
                "entry 18");
    expect_code(block, config_command('h400 + 4 * 31, entry_bits(ORD_UP, "r0", 0)), 0, "entry 31");
  endfunction

  function automatic void test_command_checks();
    ref_block           block;
    bit                 small_build;
    int unsigned        shift;
    int unsigned        last_mem;
    int unsigned        bounds       [3] [2];
    int unsigned        refused      [$];
    logic        [63:0] run_base;
    logic        [63:0] infield_base;
    $display("models: command checks");
    block        = new();
    small_build  = (NUM_MEMS == 16);
    shift        = small_build ? 1 : 3;
    last_mem     = small_build ? 15 : 127;
    run_base     = run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h01, 0, 0);
    infield_base = infield_command(ALG_TRANSPARENT, 0, 64, 8'hFF, 50000);
    load_check_entries(block);

    // Opcodes outside the table
    for (int op = 0; op < 16; op++) begin
      if (op == 0 || op > 11) expect_invalid(block, 64'(op) << 60, $sformatf("opcode 0x%0h", op));
    end
    expect_accepted(block, 64'hB000_0000_0000_0000, "SIGNATURE of chunk 0 of memory 0");

    // Bits outside the fields
    expect_accepted(block, run_base, "RUN groups=0x01 bg=ALL");
    expect_accepted(block, run_base | 64'h2, "RUN with the misr bit");
    expect_invalid(block, run_base | 64'h1, "RUN bit 0");
    expect_invalid(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b1, 0, 8'h01, 0, 0) | 64'h2,
                   "RUN alg=2 with the misr bit");

    // SIGNATURE chunks and keys
    expect_invalid(block, 64'hB000_0000_0000_0000 | (64'h1 << 57), "SIGNATURE bit 57");
    if (NUM_MEMS < 128)
      expect_invalid(block, 64'hB000_0000_0000_0000 | (64'(NUM_MEMS) << 48),
                     "SIGNATURE of a memory at the count");
    if (SIG_CHUNKS < 3)
      expect_invalid(block, 64'hB000_0000_0000_0000 | (64'(SIG_CHUNKS) << 55) | 64'h1,
                     "SIGNATURE chunk at SIG_CHUNKS");
    if (MAX_WIDTH < 48 * SIG_CHUNKS)
      expect_invalid(block, 64'hB000_0000_0000_0000 | (64'(SIG_CHUNKS - 1) << 55) |
                     (64'h1 << (MAX_WIDTH - 48 * (SIG_CHUNKS - 1))), "SIGNATURE bit at MAX_WIDTH");
    expect_accepted(block, 64'hB000_0000_0000_0000 | (64'(SIG_CHUNKS - 1) << 55) |
                    (64'h1 << (MAX_WIDTH - 1 - 48 * (SIG_CHUNKS - 1))), "SIGNATURE bit below MAX_WIDTH");
    expect_invalid(block, 64'hB180_0000_0000_8001, "SIGNATURE key of alg 2");
    expect_invalid(block, 64'hB180_0000_0000_0201, "SIGNATURE key of alg 0 with a start");
    expect_invalid(block, 64'hB180_0000_0000_4000, "SIGNATURE key with no background");
    expect_invalid(block, 64'hB180_0000_0001_0001, "SIGNATURE key with bit 16");
    expect_accepted(block, 64'hB180_0000_0000_FE01, "SIGNATURE key of alg 3 from entry 31");
    expect_code(block, 64'hB180_0000_0000_4001, 7, "SIGNATURE, which the block does not model");
    expect_invalid(block, run_command(1'b1, ALG_MARCH_C, 0, 1'b1, 0, 0, 0, 0) | (64'h1 << 41),
                   "RUN by memory with bit 41");
    expect_invalid(block, diag_command(0) | 64'h1, "DIAG bit 0");
    expect_invalid(block, diag_command(0) | (64'h1 << 59), "DIAG bit 59");
    expect_accepted(block, analyze_command(8'h01), "ANALYZE groups=0x01");
    expect_invalid(block, analyze_command(8'h01) | (64'h1 << 33), "ANALYZE bit 33");
    expect_invalid(block, plain_command(OP_REPAIR_SOFT) | 64'h1, "REPAIR SOFT bit 0");
    expect_invalid(block, plain_command(OP_FUSE_PROGRAM) | (64'h1 << 59), "FUSE PROGRAM bit 59");
    expect_invalid(block, plain_command(OP_FUSE_LOAD) | (64'h1 << 31), "FUSE LOAD bit 31");
    expect_invalid(block, plain_command(OP_STATUS) | 64'h1, "STATUS bit 0");
    expect_invalid(block, plain_command(OP_ABORT) | (64'h1 << 40), "ABORT bit 40");
    expect_accepted(block, infield_base, "INFIELD period=50000 window=64 alg=2");
    expect_invalid(block, infield_base | (64'h1 << 59), "INFIELD bit 59");
    expect_invalid(block, infield_base | (64'h1 << 26), "INFIELD bit 26");
    expect_invalid(block, infield_base | (64'h1 << 33), "INFIELD bit 33");
    expect_invalid(block, infield_base | 64'h1, "INFIELD bit 0");
    expect_invalid(block, config_command('h024, 24) | (64'h1 << 32), "CONFIG bit 32");
    expect_invalid(block, config_command('h024, 24) | (64'h1 << 47), "CONFIG bit 47");

    // Group selection
    expect_invalid(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 0, 0, 0), "RUN groups=0");
    expect_invalid(block, analyze_command(0), "ANALYZE groups=0");
    expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, 64, 0, 50000), "INFIELD groups=0");
    expect_accepted(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'hFF, 0, 0),
                    "RUN groups=0xFF");
    expect_accepted(block, analyze_command(8'hFF), "ANALYZE groups=0xFF");
    if (small_build) begin
      expect_accepted(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h03, 0, 0),
                      "RUN groups=0x03");
      expect_invalid(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h04, 0, 0),
                     "RUN groups=0x04");
      expect_invalid(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'hFE, 0, 0),
                     "RUN groups=0xFE");
      expect_invalid(block, analyze_command(8'h05), "ANALYZE groups=0x05");
      expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, 64, 8'h80, 50000),
                     "INFIELD groups=0x80");
      expect_accepted(block, infield_command(ALG_TRANSPARENT, 0, 64, 8'h02, 50000),
                      "INFIELD groups=0x02");
    end else begin
      expect_accepted(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h80, 0, 0),
                      "RUN groups=0x80");
      expect_accepted(block, analyze_command(8'h7F), "ANALYZE groups=0x7F");
      expect_accepted(block, infield_command(ALG_TRANSPARENT, 0, 64, 8'hFE, 50000),
                      "INFIELD groups=0xFE");
    end

    // Memory number
    expect_accepted(block, diag_command(last_mem), "DIAG of the last memory");
    expect_accepted(block, run_command(1'b1, ALG_MARCH_C, 0, 1'b1, 0, last_mem, 0, 0),
                    "RUN of the last memory");
    if (small_build) begin
      expect_invalid(block, diag_command(16), "DIAG mem=16");
      expect_invalid(block, run_command(1'b1, ALG_MARCH_C, 0, 1'b1, 0, 16, 0, 0), "RUN mem=16");
    end

    // Backgrounds of algorithms 0, 1 and 3
    for (int i = 0; i < 3; i++) begin
      alg_e        alg;
      int unsigned start;
      alg   = (i == 0) ? ALG_MARCH_C : ((i == 1) ? ALG_MARCH_9N : ALG_USER);
      start = (alg == ALG_USER) ? 2 : 0;
      expect_invalid(block, run_command(1'b0, alg, start, 1'b0, 0, 1, 0, 0), $sformatf(
                     "RUN alg=%0d with no background", alg));
      expect_accepted(block, run_command(1'b0, alg, start, 1'b0, 9'h001, 1, 0, 0), $sformatf(
                      "RUN alg=%0d bg=0x001", alg));
      expect_accepted(block, run_command(1'b0, alg, start, 1'b1, 0, 1, 0, 0), $sformatf(
                      "RUN alg=%0d bg=ALL", alg));
      if (small_build) begin
        expect_accepted(block, run_command(1'b0, alg, start, 1'b0, 9'h080, 1, 0, 0), $sformatf(
                        "RUN alg=%0d bg=0x080", alg));
        expect_invalid(block, run_command(1'b0, alg, start, 1'b0, 9'h100, 1, 0, 0), $sformatf(
                       "RUN alg=%0d bg=0x100", alg));
        expect_invalid(block, run_command(1'b0, alg, start, 1'b1, 9'h100, 1, 0, 0), $sformatf(
                       "RUN alg=%0d bg=ALL with mask bit 8", alg));
      end else begin
        expect_accepted(block, run_command(1'b0, alg, start, 1'b0, 9'h1FF, 1, 0, 0), $sformatf(
                        "RUN alg=%0d bg=0x1FF", alg));
      end
    end

    // Algorithm 2 needs bg_all and ignores the mask
    expect_invalid(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b0, 0, 1, 0, 0),
                   "RUN alg=2 with no background");
    expect_invalid(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b0, 9'h001, 1, 0, 0),
                   "RUN alg=2 bg=0x001 without bg_all");
    expect_accepted(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b1, 0, 1, 0, 0),
                    "RUN alg=2 bg=ALL");
    expect_accepted(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b1, 9'h1FF, 1, 0, 0),
                    "RUN alg=2 bg=ALL with every mask bit");
    expect_accepted(block, run_command(1'b1, ALG_TRANSPARENT, 0, 1'b1, 9'h100, 0, 0, 0),
                    "RUN mem=0 alg=2 bg=ALL with mask bit 8");

    // A start entry needs algorithm 3
    expect_invalid(block, run_command(1'b0, ALG_MARCH_C, 2, 1'b1, 0, 1, 0, 0), "RUN alg=0 start=2");
    expect_invalid(block, run_command(1'b0, ALG_MARCH_9N, 2, 1'b1, 0, 1, 0, 0),
                   "RUN alg=1 start=2");
    expect_invalid(block, run_command(1'b0, ALG_TRANSPARENT, 2, 1'b1, 0, 1, 0, 0),
                   "RUN alg=2 start=2");
    expect_invalid(block, infield_command(ALG_TRANSPARENT, 2, 64, 8'hFF, 50000),
                   "INFIELD alg=2 start=2");

    // User algorithms, defined from start to the first last flag
    for (int unsigned start = 2; start <= 4; start++) begin
      expect_accepted(block, run_command(1'b0, ALG_USER, start, 1'b1, 0, 1, 0, 0), $sformatf(
                      "RUN alg=3 start=%0d", start));
    end
    expect_invalid(block, run_command(1'b0, ALG_USER, 0, 1'b1, 0, 1, 0, 0),
                   "RUN alg=3 start=0, never written");
    expect_invalid(block, run_command(1'b0, ALG_USER, 5, 1'b1, 0, 1, 0, 0),
                   "RUN alg=3 start=5, never written");
    expect_invalid(block, run_command(1'b0, ALG_USER, 6, 1'b1, 0, 1, 0, 0),
                   "RUN alg=3 start=6, entry 7 never written");
    expect_invalid(block, run_command(1'b0, ALG_USER, 31, 1'b1, 0, 1, 0, 0),
                   "RUN alg=3 start=31, no last flag");
    expect_invalid(block, infield_command(ALG_USER, 5, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=5, never written");
    expect_invalid(block, infield_command(ALG_USER, 6, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=6, entry 7 never written");
    expect_invalid(block, infield_command(ALG_USER, 31, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=31, no last flag");

    // Transparent user algorithms
    expect_accepted(block, run_command(1'b0, ALG_USER, 10, 1'b1, 0, 1, 0, 0), "RUN alg=3 start=10");
    expect_accepted(block, run_command(1'b0, ALG_USER, 12, 1'b1, 0, 1, 0, 0), "RUN alg=3 start=12");
    expect_accepted(block, run_command(1'b0, ALG_USER, 16, 1'b1, 0, 1, 0, 0), "RUN alg=3 start=16");
    expect_accepted(block, infield_command(ALG_USER, 2, 64, 8'hFF, 50000),
                    "INFIELD alg=3 start=2, last write w0");
    expect_invalid(block, infield_command(ALG_USER, 10, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=10, first operation a write");
    expect_invalid(block, infield_command(ALG_USER, 12, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=12, pause element");
    expect_invalid(block, infield_command(ALG_USER, 16, 64, 8'hFF, 50000),
                   "INFIELD alg=3 start=16, last write w1");

    // INFIELD algorithm and window
    expect_invalid(block, infield_command(ALG_MARCH_C, 0, 64, 8'hFF, 50000), "INFIELD alg=0");
    expect_invalid(block, infield_command(ALG_MARCH_9N, 0, 64, 8'hFF, 50000), "INFIELD alg=1");
    expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, 0, 8'hFF, 50000), "INFIELD window=0");
    expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, 8, 8'hFF, 50000), "INFIELD window=8");
    expect_accepted(block, infield_command(ALG_TRANSPARENT, 0, 9, 8'hFF, 50000),
                    "INFIELD window=9");
    expect_invalid(block, infield_command(ALG_USER, 18, 3, 8'hFF, 50000),
                   "INFIELD alg=3 start=18 window=3, 4 operations a word");
    expect_accepted(block, infield_command(ALG_USER, 18, 4, 8'hFF, 50000),
                    "INFIELD alg=3 start=18 window=4");
    expect_invalid(block, infield_command(ALG_USER, 2, 4, 8'hFF, 50000),
                   "INFIELD alg=3 start=2 window=4, 5 operations a word");
    expect_accepted(block, infield_command(ALG_USER, 2, 5, 8'hFF, 50000),
                    "INFIELD alg=3 start=2 window=5");

    // Window bound W + ((W >> 1) << 3) + 64 against P >> log2(groups)
    bounds = '{'{9, 105}, '{64, 384}, '{1023, 5175}};
    foreach (bounds[i]) begin
      int unsigned window;
      int unsigned least;
      window = bounds[i][0];
      least  = bounds[i][1] << shift;
      expect_accepted(block, infield_command(ALG_TRANSPARENT, 0, window, 8'hFF, least), $sformatf(
                      "INFIELD window=%0d period=%0d", window, least));
      expect_accepted(block, infield_command(ALG_TRANSPARENT, 0, window, 8'hFF, least + 1),
                      $sformatf("INFIELD window=%0d period=%0d", window, least + 1));
      expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, window, 8'hFF, least - 1),
                     $sformatf("INFIELD window=%0d period=%0d", window, least - 1));
    end
    expect_invalid(block, infield_command(ALG_TRANSPARENT, 0, 9, 8'hFF, 0), "INFIELD period=0");
    check(!block.infield, "no in-field mode after refused INFIELD words");

    // Registers that CONFIG writes
    check(
        block.budget == 24 && block.pause == 2000000 && block.watchdog == 65535 &&
          block.fuse_program == 2665 && block.fuse_sense == 54 && block.fuse_retry == 'h33,
        "register reset values");
    expect_code(block, config_command('h024, 32'hFFFF_FFFF), 0, "CONFIG BUDGET");
    expect_code(block, config_command('h028, 32'hFFFF_FFFF), 0, "CONFIG PAUSE");
    expect_code(block, config_command('h02C, 32'hFFFF_FFFF), 0, "CONFIG WATCHDOG");
    expect_code(block, config_command('h030, 32'hFFFF_FFFF), 0, "CONFIG FUSE_PROG");
    expect_code(block, config_command('h034, 32'hFFFF_FFFF), 0, "CONFIG FUSE_SENSE");
    expect_code(block, config_command('h038, 32'hFFFF_FFFF), 0, "CONFIG FUSE_RETRY");
    check(
        block.budget == 255 && block.pause == 24'hFF_FFFF && block.watchdog == 24'hFF_FFFF &&
          block.fuse_program == 16'hFFFF && block.fuse_sense == 16'hFFFF &&
          block.fuse_retry == 8'hFF,
        "CONFIG keeps each register's own bits");
    expect_code(block, config_command('h03C, 32'h1), 0, "CONFIG FAULT clear");
    expect_code(block, config_command('h03C, 32'h0), 0, "CONFIG FAULT with bit 0 clear");
    expect_code(block, config_command('h100, 32'hFFFF_FFFF), 0, "CONFIG WEIGHT[0]");
    expect_code(block, config_command(small_build ? 'h104 : 'h13C, 32'h1111_1111), 0,
                "CONFIG last WEIGHT word");
    expect_code(block, config_command('h400, 32'h0002_0000), 0, "CONFIG UCODE[0]");
    expect_code(block, config_command('h47C, 32'h0002_0000), 0, "CONFIG UCODE[31]");
    check(block.weights[0] == 15 && block.weights[7] == 15 && block.weights[last_mem] == 1,
          "CONFIG reached the weights");

    // Addresses that CONFIG cannot write
    refused = '{
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h040,
        'h044,
        'h0FC,
        'h1FC,
        'h200,
        'h3FC,
        'h480,
        'hFFC,
        'h025,
        'h026,
        'h027,
        'h402
    };
    refused.push_back(small_build ? 'h108 : 'h140);
    refused.push_back(small_build ? 'h23C : 'h3FC);
    foreach (refused[i]) begin
      expect_invalid(block, config_command(refused[i], 32'h1111_1111), $sformatf(
                     "CONFIG address 0x%03h", refused[i]));
    end

    // Weights of zero
    expect_invalid(block, config_command('h100, 32'h1111_1110),
                   "CONFIG WEIGHT[0] with weight 0 in bits 3:0");
    expect_invalid(block, config_command('h100, 32'h0111_1111),
                   "CONFIG WEIGHT[0] with weight 0 in bits 31:28");
    expect_invalid(block, config_command('h100, 32'h0), "CONFIG WEIGHT[0] with zero weights");
    check(block.weights[0] == 15 && block.weights[7] == 15, "weights kept after refused writes");

    // WATCHDOG minimum of 64 in bits 23:0
    expect_invalid(block, config_command('h02C, 63), "CONFIG WATCHDOG=63");
    expect_invalid(block, config_command('h02C, 0), "CONFIG WATCHDOG=0");
    expect_invalid(block, config_command('h02C, 32'hFF00_003F), "CONFIG WATCHDOG=0xFF00003F");
    check(block.watchdog == 24'hFF_FFFF, "WATCHDOG kept after refused writes");
    expect_code(block, config_command('h02C, 64), 0, "CONFIG WATCHDOG=64");
    check(block.watchdog == 64, "WATCHDOG takes 64");
    expect_code(block, config_command('h02C, 32'h0100_0041), 0, "CONFIG WATCHDOG=0x01000041");
    check(block.watchdog == 65, "WATCHDOG ignores bits 31:24");
  endfunction

  // Commands that meet a running INFIELD
  function automatic void test_in_field_busy();
    ref_block    block;
    logic [63:0] infield_word;
    logic [31:0] first_entry;
    $display("models: commands during INFIELD");
    block        = new();
    infield_word = infield_command(ALG_TRANSPARENT, 0, 64, 8'hFF, 50000);
    first_entry  = entry_bits(ORD_UP, "r0w1r1w0", 1);
    expect_code(block, config_command('h400, first_entry), 0, "UCODE[0] before the mode");
    expect_code(block, infield_word, 0, "INFIELD starts the mode");
    check(block.infield, "in-field mode on");

    // Refused with BUSY
    expect_code(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 8'h01, 0, 0), 3, "RUN alg=0");
    expect_code(block, run_command(1'b1, ALG_TRANSPARENT, 0, 1'b1, 0, 0, 0, 0), 3, "RUN alg=2");
    expect_code(block, run_command(1'b0, ALG_USER, 0, 1'b0, 9'h001, 8'hFF, 0, 0), 3, "RUN alg=3");
    expect_code(block, analyze_command(8'hFF), 3, "ANALYZE");
    expect_code(block, plain_command(OP_REPAIR_SOFT), 3, "REPAIR SOFT");
    expect_code(block, plain_command(OP_FUSE_PROGRAM), 3, "FUSE PROGRAM");
    expect_code(block, plain_command(OP_FUSE_LOAD), 3, "FUSE LOAD");
    expect_code(block, infield_word, 3, "second INFIELD");
    expect_code(block, infield_command(ALG_USER, 0, 4, 8'h01, 50000), 3, "INFIELD alg=3");
    expect_code(block, config_command('h400, entry_bits(ORD_DOWN, "r0", 1)), 3, "CONFIG UCODE[0]");
    expect_code(block, config_command('h47C, first_entry), 3, "CONFIG UCODE[31]");
    check(instr_to_bits(block.ucode[0]) == first_entry && !block.ucode_written[31],
          "refused microcode writes leave the entries");

    // Checked first, so INVALID
    expect_invalid(block, run_command(1'b0, ALG_MARCH_C, 0, 1'b1, 0, 0, 0, 0), "RUN groups=0");
    expect_invalid(block, run_command(1'b0, ALG_TRANSPARENT, 0, 1'b0, 9'h001, 1, 0, 0),
                   "RUN alg=2 without bg_all");
    expect_invalid(block, analyze_command(8'h01) | 64'h1, "ANALYZE bit 0");
    expect_invalid(block, plain_command(OP_FUSE_LOAD) | 64'h1, "FUSE LOAD bit 0");
    expect_invalid(block, infield_command(ALG_MARCH_C, 0, 64, 8'hFF, 50000), "INFIELD alg=0");
    expect_invalid(block, config_command('h402, first_entry), "CONFIG UCODE address 0x402");
    expect_invalid(block, config_command('h02C, 63), "CONFIG WATCHDOG=63");

    // Served as usual
    expect_code(block, plain_command(OP_STATUS), 0, "STATUS");
    expect_code(block, diag_command(0), 0, "DIAG of an empty log");
    expect_code(block, config_command('h024, 30), 0, "CONFIG BUDGET");
    expect_code(block, config_command('h02C, 64), 0, "CONFIG WATCHDOG");
    expect_code(block, config_command('h100, 32'h2222_2222), 0, "CONFIG WEIGHT[0]");
    expect_code(block, config_command('h03C, 1), 0, "CONFIG FAULT clear");
    check(block.budget == 30 && block.watchdog == 64 && block.weights[0] == 2,
          "CONFIG writes during the mode reached the registers");

    // ABORT ends the mode
    expect_code(block, plain_command(OP_ABORT), 0, "ABORT");
    check(!block.infield, "in-field mode off after ABORT");
    block.expected.delete();
    block.expected_mask.delete();
    block.execute(run_command(1'b1, ALG_MARCH_C, 0, 1'b0, 9'h001, TinyMem, 0, 0));
    check(block.expected.size() == 1 && block.expected[0] == completion(1, 0, 52'd1 << 44),
          "RUN after ABORT tests its memory and passes");
    block.expected.delete();
    block.expected_mask.delete();
    expect_code(block, config_command('h47C, first_entry), 0, "CONFIG UCODE[31] after ABORT");
    check(block.ucode_written[31], "UCODE[31] written after ABORT");

    // rst_n ends the mode
    expect_code(block, infield_word, 0, "INFIELD again");
    block.reset();
    check(!block.infield, "in-field mode off after rst_n");
    expect_code(block, config_command('h400, first_entry), 0, "CONFIG UCODE[0] after rst_n");
  endfunction

  function automatic void test_budget_monitor();
    budget_monitor monitor;
    logic [NUM_MEMS-1:0] busy;
    $display("models: budget monitor");
    monitor = new(3);
    foreach (monitor.weights[m]) monitor.weights[m] = 1;
    monitor.quiet = 1'b1;
    busy = '0;
    busy[1:0] = 2'b11;
    monitor.sample(busy);
    busy[3:0] = 4'b1111;
    monitor.sample(busy);
    check(monitor.violations == 1 && monitor.peak == 4, "one sample above the budget");
    check(monitor.use_permille() == 1000, "mean use 6 units over 2 cycles of 3");
    monitor.sample('0);
    check(monitor.use_permille() == 666, "mean use after an idle cycle");
  endfunction

  // ---------------------------------------------------------------------------
  // Campaign pieces
  // ---------------------------------------------------------------------------

  function automatic void test_generator_and_scorer();
    fault_generator generator;
    fault_scorer    scorer;
    diag_point_t    points    [               $];
    diag_point_t    point;
    mem_geom_t      geom;
    int unsigned    per_class [CAMPAIGN_CLASSES];
    int unsigned    corners;
    string          first;
    $display("models: fault generator and scorer");
    generator = new(64'd2026);
    geom      = cfg_geom(TinyMem);
    first     = fault_text(geom, generator.draw(geom, 3, 7));
    check(first == fault_text(geom, generator.draw(geom, 3, 7)), "draws repeat for a seed");
    check(first != fault_text(geom, generator.draw(geom, 4, 7)) || first != fault_text(
          geom, generator.draw(geom, 3, 8)), "draws differ per memory and run");

    // Every draw fits, every class is drawn, corners are favoured
    foreach (per_class[c]) per_class[c] = 0;
    corners = 0;
    for (int run = 0; run < 2000; run++) begin
      fault_t fault;
      int     mem;
      mem   = run % NUM_MEMS;
      geom  = cfg_geom(mem);
      fault = generator.draw(geom, mem, run);
      check(fault_problem(geom, fault) == "", fault_text(geom, fault));
      per_class[fault_class(fault)]++;
      if (fault.address == 0 || fault.address == pack_address(
              geom,
              '{
                  bank: (1 << geom.bank_bits) - 1,
                  row: geom.rows - 1,
                  col: (1 << geom.col_bits) - 1
              }
          ))
        corners++;
    end
    foreach (per_class[c]) begin
      check(per_class[c] > 250, $sformatf(
            "class %s drawn %0d times", class_name(fault_class_e'(c)), per_class[c]));
    end
    check(corners > 100 && corners < 400, $sformatf(
          "%0d faults at the first or last address", corners));

    // Located means the cell that fails, or an address of a decoder fault
    scorer        = new();
    geom          = mem_geom(4, 2, 0, 8, 1);
    point.address = 5;
    point.map     = 8'h08;
    points.push_back(point);
    check(scorer.score("a", geom, stuck_at(5, 3, 1'b1), points), "stuck cell located");
    check(!scorer.score("b", geom, stuck_at(5, 2, 1'b1), points), "other bit not located");
    check(!scorer.score("c", geom, transition_fault(6, 3, 1'b1), points),
          "other address not located");
    check(scorer.score("d", geom, coupling_invert(1, 0, 1'b1, 5, 3), points), "victim located");
    check(!scorer.score("e", geom, coupling_invert(5, 3, 1'b1, 1, 0), points),
          "aggressor alone not located");
    check(scorer.score("f", geom, decoder_remap(9, 5), points), "decoder fault by its target");
    check(!scorer.score("g", geom, decoder_none(9, 1'b0), points), "decoder fault elsewhere");
    check(scorer.total_drawn() == 7 && scorer.total_found() == 3 && scorer.misses.size() == 4,
          "tally");
    scorer.report();
  endfunction

  // Locate faults with the reference model alone, as the campaign will with the design
  function automatic void test_model_campaign(longint unsigned seed);
    fault_generator generator;
    fault_scorer    scorer;
    $display("models: campaign on the reference model alone, seed %0d", seed);
    generator = new(seed);
    scorer    = new();
    for (int run = 0; run < 400; run++) begin
      mem_geom_t   geom;
      ref_memory   memory;
      job_stream   stream;
      job_result   result;
      fail_log     log;
      fault_t      fault;
      diag_point_t points [$];
      geom = mem_geom(
          16 + run % 7,
          2 + run % 2,
          run % 3 == 0,
          (run % 5 == 0) ? 1 : ((MAX_WIDTH < 40) ? MAX_WIDTH : 8 + run % 33),
          1
      );
      fault = generator.draw(geom, run % 16, run);
      memory = new(geom);
      memory.fill(seed + run);
      void'(memory.inject(fault));
      log    = new();
      stream = new(geom, rom_algorithm(ALG_MARCH_C), (1 << NUM_BG) - 1, 0);
      result = run_job(memory, stream, 0, log, 1'b0);
      log.points_of(0, points);
      void'(scorer.score($sformatf("run %0d", run), geom, fault, points));
    end
    scorer.report();
    check(scorer.total_drawn() == 400, "every fault scored");
    check(scorer.percent_hundredths() >= 9800, "model locates at least 98% of the faults");
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint unsigned seed;
    seed = longint'($urandom());
    $display("models: seed %0d", seed);
    test_port_timing();
    test_port_faults_and_repair();
    test_fault_rules();
    test_cross_check(seed);
    test_orders_and_data();
    test_algorithms();
    test_prediction();
    test_commands();
    test_command_checks();
    test_in_field_busy();
    test_budget_monitor();
    test_generator_and_scorer();
    test_model_campaign(seed);
    $display("models: %0d checks, %0d failed", checks, failures);
    if (failures == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "models self-test failed");
    end
  end

endmodule
