// Collar testbench

module tb_collar;
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  // Memories under test: one per read latency, then the narrowest other one
  localparam int unsigned NUM_DUT = 4;
  localparam int unsigned SRAM_WORDS = 1 << ADDR_W;
  localparam int unsigned MAX_LATENCY = 3;
  localparam longint TIMEOUT_CYCLES = 2_000_000;

  function automatic int unsigned first_with_latency(int unsigned latency);
    for (int unsigned m = 0; m < COLLARS_PER_GROUP; m++) begin
      if (int'(GEOM[m].latency) == latency) return m;
    end
    return NUM_MEMS;
  endfunction

  function automatic int unsigned narrowest_other();
    int unsigned best;
    logic taken;
    best = NUM_MEMS;
    for (int unsigned m = 0; m < COLLARS_PER_GROUP; m++) begin
      taken = 1'b0;
      for (int unsigned latency = 1; latency <= MAX_LATENCY; latency++) begin
        taken |= (m == first_with_latency(latency));
      end
      if (!taken && ((best == NUM_MEMS) || (GEOM[m].width < GEOM[best].width))) best = m;
    end
    return best;
  endfunction

  localparam int unsigned DUT_MEM[NUM_DUT] = '{
      first_with_latency(1),
      first_with_latency(2),
      first_with_latency(3),
      narrowest_other()
  };

  // Collar index that no memory under test uses
  function automatic int unsigned free_index();
    for (int unsigned i = 0; i < COLLARS_PER_GROUP; i++) begin
      logic used;
      used = 1'b0;
      for (int unsigned d = 0; d < NUM_DUT; d++) used |= ((DUT_MEM[d] % COLLARS_PER_GROUP) == i);
      if (!used) return i;
    end
    return 0;
  endfunction

  localparam int unsigned FOREIGN_INDEX = free_index();

  typedef enum int {
    FUNC_OFF,
    FUNC_RANDOM,
    FUNC_CONTINUOUS
  } func_mode_e;

  typedef struct {
    longint due;
    rkind_e kind;
    logic   fail;
    word_t  map;
    tag_t   tag;
  } expect_t;

  typedef struct {
    longint            due;
    logic [ADDR_W-1:0] addr;
    word_t             data;
  } func_read_t;

  typedef struct {
    longint      at;
    int unsigned target;
    top_e        op;
    maddr_t      addr;
    desc_t       desc;
    int          dut;
    logic        returns;
    expect_t     item;
  } bus_op_t;

  // Clock, resets and cycle count
  logic   clk = 1'b0;
  logic   rst_n;
  logic   por_n;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Group bus and collar ports
  nmb_tbus_if tbus ();
  nmb_rbus_if rbus[NUM_DUT] ();

  logic [NUM_DUT-1:0] func_req;
  logic [NUM_DUT-1:0] func_we;
  logic [NUM_DUT-1:0][ADDR_W-1:0] func_addr;
  logic [NUM_DUT-1:0][MAX_WIDTH-1:0] func_wdata;
  logic [NUM_DUT-1:0][MAX_WIDTH-1:0] func_rdata;
  logic [NUM_DUT-1:0] func_busy;
  logic [NUM_DUT-1:0] mem_ce;
  logic [NUM_DUT-1:0] mem_we;
  logic [NUM_DUT-1:0][ADDR_W-1:0] mem_addr;
  logic [NUM_DUT-1:0][MAX_WIDTH-1:0] mem_wdata;
  logic [NUM_DUT-1:0][MAX_WIDTH-1:0] mem_rdata;
  logic [NUM_DUT-1:0][SPARE_ROWS-1:0] rep_row_en;
  logic [NUM_DUT-1:0][SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr;
  logic [NUM_DUT-1:0][SPARE_COLS-1:0] rep_col_en;
  logic [NUM_DUT-1:0][SPARE_COLS-1:0][BIT_W-1:0] rep_col_bit;
  logic chain_capture;
  logic chain_shift;
  logic chain_update;
  logic chain_head;
  logic [NUM_DUT:0] chain;

  assign chain[0] = chain_head;

  logic [NUM_DUT-1:0] ret_valid;
  logic [NUM_DUT-1:0][COLLAR_W-1:0] ret_source;
  rkind_e ret_kind[NUM_DUT];
  logic [NUM_DUT-1:0] ret_fail;
  logic [NUM_DUT-1:0][MAX_WIDTH-1:0] ret_map;
  tag_t ret_tag[NUM_DUT];

  for (genvar d = 0; d < NUM_DUT; d++) begin : g_dut
    nmb_collar #(
        .MEM(DUT_MEM[d])
    ) u_collar (
        .clk          (clk),
        .rst_n        (rst_n),
        .por_n        (por_n),
        .tbus         (tbus),
        .rbus         (rbus[d]),
        .func_req     (func_req[d]),
        .func_we      (func_we[d]),
        .func_addr    (func_addr[d]),
        .func_wdata   (func_wdata[d]),
        .func_rdata   (func_rdata[d]),
        .func_busy    (func_busy[d]),
        .mem_ce       (mem_ce[d]),
        .mem_we       (mem_we[d]),
        .mem_addr     (mem_addr[d]),
        .mem_wdata    (mem_wdata[d]),
        .mem_rdata    (mem_rdata[d]),
        .rep_row_en   (rep_row_en[d]),
        .rep_row_addr (rep_row_addr[d]),
        .rep_col_en   (rep_col_en[d]),
        .rep_col_bit  (rep_col_bit[d]),
        .chain_capture(chain_capture),
        .chain_shift  (chain_shift),
        .chain_update (chain_update),
        .chain_in     (chain[d]),
        .chain_out    (chain[d+1])
    );

    assign ret_valid[d]  = rbus[d].valid;
    assign ret_source[d] = rbus[d].source;
    assign ret_kind[d]   = rbus[d].kind;
    assign ret_fail[d]   = rbus[d].fail;
    assign ret_map[d]    = rbus[d].map;
    assign ret_tag[d]    = rbus[d].tag;
  end

  // Testbench state
  int errors = 0;
  word_t model_mem[NUM_DUT][SRAM_WORDS];
  word_t model_save[NUM_DUT];
  logic [ADDR_W-1:0] model_save_addr[NUM_DUT];
  logic model_dirty[NUM_DUT];
  logic model_test[NUM_DUT];
  repair_t model_repair[NUM_DUT];
  expect_t expect_q[NUM_DUT][$];
  bus_op_t bus_q[$];
  longint bus_pushed = 0;
  longint bus_sent = 0;
  longint sent_cycle = 0;

  word_t sram[NUM_DUT][SRAM_WORDS];
  int sram_load_request = 0;
  int sram_load_done = 0;
  logic corrupt_on[NUM_DUT];
  logic [ADDR_W-1:0] corrupt_addr[NUM_DUT];
  word_t corrupt_mask[NUM_DUT];

  func_mode_e func_mode[NUM_DUT];
  int unsigned func_rate[NUM_DUT];
  longint func_gap[NUM_DUT];
  logic func_avoid_on[NUM_DUT];
  logic [ADDR_W-1:0] func_avoid[NUM_DUT];
  longint func_issued[NUM_DUT];
  longint func_served[NUM_DUT];
  func_read_t func_read_q[NUM_DUT][$];

  // Report a failed check
  task automatic fail(string message);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, message);
    $error("%s", message);
  endtask

  // Geometry helpers
  function automatic geom_t geometry(int d);
    return GEOM[DUT_MEM[d]];
  endfunction

  function automatic int unsigned latency(int d);
    return int'(GEOM[DUT_MEM[d]].latency);
  endfunction

  function automatic word_t width_mask(int d);
    return {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - int'(GEOM[DUT_MEM[d]].width));
  endfunction

  function automatic logic [ADDR_W-1:0] linear_address(int d, maddr_t address);
    geom_t g;
    int unsigned row_bits;
    g = geometry(d);
    row_bits = geom_row_bits(g);
    return ADDR_W'((int'(address.bank) << (row_bits + int'(g.col_bits))) |
                   (int'(address.row) << int'(g.col_bits)) | int'(address.col));
  endfunction

  function automatic maddr_t random_address(int d);
    geom_t  g;
    maddr_t address;
    g = geometry(d);
    address.bank = BANK_W'($urandom_range((1 << g.bank_bits) - 1));
    address.row = ROW_W'($urandom_range(int'(g.rows) - 1));
    address.col = COL_W'($urandom_range((1 << g.col_bits) - 1));
    return address;
  endfunction

  function automatic maddr_t last_address(int d);
    geom_t  g;
    maddr_t address;
    g = geometry(d);
    address.bank = BANK_W'((1 << g.bank_bits) - 1);
    address.row = ROW_W'(int'(g.rows) - 1);
    address.col = COL_W'((1 << g.col_bits) - 1);
    return address;
  endfunction

  function automatic logic valid_address(int d, logic [ADDR_W-1:0] address);
    geom_t g;
    int unsigned row_bits;
    int unsigned row;
    g = geometry(d);
    row_bits = geom_row_bits(g);
    row = (int'(address) >> g.col_bits) & ((1 << row_bits) - 1);
    return ((int'(address) >> (row_bits + g.col_bits + g.bank_bits)) == 0) && (row < int'(g.rows));
  endfunction

  function automatic word_t random_word();
    word_t word;
    word = '0;
    for (int i = 0; i < MAX_WIDTH; i += 32) word = (word << 32) | word_t'($urandom);
    return word;
  endfunction

  function automatic tag_t random_tag();
    return tag_t'({$urandom, $urandom});
  endfunction

  function automatic desc_t random_desc();
    desc_t desc;
    desc.pattern     = pattern_e'($urandom_range(3));
    desc.bg          = BG_W'($urandom_range(NUM_BG - 1));
    desc.polarity    = 1'($urandom_range(1));
    desc.transparent = 1'b0;
    desc.signature   = ($urandom_range(3) == 0);
    return desc;
  endfunction

  function automatic desc_t make_desc(pattern_e pattern, int unsigned bg, logic polarity,
                                      logic transparent);
    desc_t desc;
    desc.pattern     = pattern;
    desc.bg          = BG_W'(bg);
    desc.polarity    = polarity;
    desc.transparent = transparent;
    desc.signature   = 1'b0;
    return desc;
  endfunction

  // Expected word, written from the data rules
  function automatic word_t model_word(int d, desc_t desc, maddr_t address);
    word_t word;
    logic  flip;
    logic  bit_value;
    unique case (desc.pattern)
      PAT_CHECKER: flip = address.row[0] ^ address.col[0];
      PAT_ROW:     flip = address.row[0];
      PAT_COL:     flip = address.col[0];
      default:     flip = 1'b0;
    endcase
    word = '0;
    for (int i = 0; i < int'(geometry(d).width); i++) begin
      if (desc.transparent) begin
        word[i] = model_save[d][i] ^ desc.polarity;
      end else begin
        bit_value = (desc.bg == 0) ? 1'b0 : 1'(i >> (int'(desc.bg) - 1));
        word[i]   = bit_value ^ flip ^ desc.polarity;
      end
    end
    return word;
  endfunction

  function automatic logic avoided(int d, maddr_t address);
    return func_avoid_on[d] && (linear_address(d, address) == func_avoid[d]);
  endfunction

  function automatic int unsigned random_up_to(int unsigned limit);
    return $urandom_range(limit);
  endfunction

  function automatic word_t corruption(int d, logic [ADDR_W-1:0] address);
    return (corrupt_on[d] && (address == corrupt_addr[d])) ? corrupt_mask[d] : '0;
  endfunction

  // Memory models, one array per collar
  logic [NUM_DUT-1:0][MAX_LATENCY:1] pipe_valid;
  word_t pipe_data[NUM_DUT][MAX_LATENCY:1];
  word_t junk[NUM_DUT];

  always @(posedge clk) begin
    if (sram_load_request != sram_load_done) begin
      for (int d = 0; d < NUM_DUT; d++) begin
        for (int a = 0; a < SRAM_WORDS; a++) sram[d][a] <= model_mem[d][a];
      end
      sram_load_done <= sram_load_request;
    end
    for (int d = 0; d < NUM_DUT; d++) begin
      if (mem_ce[d]) begin
        if (por_n && !valid_address(d, mem_addr[d]))
          fail($sformatf("memory %0d accessed at unused address 0x%0h", DUT_MEM[d], mem_addr[d]));
        if (mem_we[d]) sram[d][mem_addr[d]] <= mem_wdata[d];
      end
      for (int k = MAX_LATENCY; k > 1; k--) begin
        pipe_valid[d][k] <= pipe_valid[d][k-1];
        pipe_data[d][k]  <= pipe_data[d][k-1];
      end
      pipe_valid[d][1] <= mem_ce[d] && !mem_we[d];
      pipe_data[d][1]  <= sram[d][mem_addr[d]] ^ corruption(d, mem_addr[d]);
      junk[d]          <= random_word();
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DUT; d++) begin
      mem_rdata[d] = pipe_valid[d][latency(d)] ? pipe_data[d][latency(d)] : junk[d];
    end
  end

  // Functional masters: hold a request while busy, check every read
  always @(posedge clk) begin
    for (int d = 0; d < NUM_DUT; d++) begin
      logic   want;
      maddr_t address;

      while ((func_read_q[d].size() != 0) && (func_read_q[d][0].due <= cycle)) begin
        func_read_t read;
        read = func_read_q[d].pop_front();
        if (read.due != cycle) begin
          fail($sformatf("memory %0d: functional read check missed", DUT_MEM[d]));
        end else if (func_rdata[d] !== read.data) begin
          fail($sformatf(
               "memory %0d: functional read at 0x%0h gave %h, expected %h",
               DUT_MEM[d],
               read.addr,
               func_rdata[d],
               read.data
               ));
        end
      end

      if (func_req[d] && !func_busy[d]) begin
        func_served[d]++;
        if (func_we[d]) begin
          model_mem[d][func_addr[d]] = func_wdata[d] & width_mask(d);
        end else begin
          func_read_q[d].push_back('{cycle + latency(d), func_addr[d],
                                   model_mem[d][func_addr[d]] ^ corruption(d, func_addr[d])});
        end
      end

      if (!func_req[d] || !func_busy[d]) begin
        unique case (func_mode[d])
          FUNC_RANDOM:     want = $urandom_range(99) < func_rate[d];
          FUNC_CONTINUOUS: want = cycle != func_gap[d];
          default:         want = 1'b0;
        endcase
        address = random_address(d);
        while (avoided(d, address)) address = random_address(d);
        func_req[d]   <= want;
        func_we[d]    <= 1'($urandom_range(1));
        func_addr[d]  <= want ? linear_address(d, address) : ADDR_W'($urandom);
        func_wdata[d] <= random_word();
        if (want) func_issued[d]++;
      end
    end
  end

  // Result monitor: every result in its exact cycle, nothing else
  always @(posedge clk) begin
    for (int d = 0; d < NUM_DUT; d++) begin
      expect_t item;
      if (!rst_n || !por_n) begin
        // Drop the results that a reset cancels
        expect_q[d].delete();
      end else if (ret_valid[d]) begin
        if (expect_q[d].size() == 0) begin
          fail($sformatf("memory %0d: unexpected result kind %s", DUT_MEM[d], ret_kind[d].name()));
        end else begin
          item = expect_q[d].pop_front();
          if (item.due != cycle) begin
            fail($sformatf(
                 "memory %0d: result due at cycle %0d came at %0d", DUT_MEM[d], item.due, cycle));
          end
          if (ret_kind[d] != item.kind) begin
            fail($sformatf(
                 "memory %0d: result kind %s, expected %s",
                 DUT_MEM[d],
                 ret_kind[d].name(),
                 item.kind.name()
                 ));
          end
          if ((ret_fail[d] !== item.fail) || (ret_map[d] !== item.map)) begin
            fail($sformatf(
                 "memory %0d: %s fail %0b map %h, expected fail %0b map %h",
                 DUT_MEM[d],
                 item.kind.name(),
                 ret_fail[d],
                 ret_map[d],
                 item.fail,
                 item.map
                 ));
          end
          if (ret_tag[d] !== item.tag) begin
            fail($sformatf(
                 "memory %0d: result tag %h, expected %h", DUT_MEM[d], ret_tag[d], item.tag));
          end
          if (ret_source[d] != COLLAR_W'(DUT_MEM[d] % COLLARS_PER_GROUP)) begin
            fail($sformatf("memory %0d: result source %0d", DUT_MEM[d], ret_source[d]));
          end
        end
      end else begin
        if ((ret_source[d] != '0) || (ret_kind[d] != rkind_e'(0)) || ret_fail[d] ||
            (ret_map[d] != '0) ||
            (ret_tag[d] != '0)) begin
          fail($sformatf("memory %0d: return bus not zero while idle", DUT_MEM[d]));
        end
        if ((expect_q[d].size() != 0) && (expect_q[d][0].due <= cycle)) begin
          item = expect_q[d].pop_front();
          fail($sformatf(
               "memory %0d: %s result due at cycle %0d missing",
               DUT_MEM[d],
               item.kind.name(),
               item.due
               ));
        end
      end
    end
  end

  // Repair port must not change while the chain shifts
  logic [NUM_DUT-1:0][SPARE_ROWS-1:0] last_row_en;
  logic [NUM_DUT-1:0][SPARE_ROWS-1:0][RADDR_W-1:0] last_row_addr;
  logic [NUM_DUT-1:0][SPARE_COLS-1:0] last_col_en;
  logic [NUM_DUT-1:0][SPARE_COLS-1:0][BIT_W-1:0] last_col_bit;
  logic last_update;
  logic last_por_n;

  always @(posedge clk) begin
    if ((cycle > 2) && !last_update && last_por_n &&
        ((rep_row_en != last_row_en) || (rep_row_addr != last_row_addr) ||
         (rep_col_en != last_col_en) || (rep_col_bit != last_col_bit))) begin
      fail("repair port changed without an update");
    end
    last_row_en   <= rep_row_en;
    last_row_addr <= rep_row_addr;
    last_col_en   <= rep_col_en;
    last_col_bit  <= rep_col_bit;
    last_update   <= chain_update;
    last_por_n    <= por_n;
  end

  // Group bus driver, one operation per cycle in queue order. Every bus
  // signal gets exactly one assignment per edge, because Verilator drops
  // one of two such assignments made in one time step by a looping task.
  always @(posedge clk) begin
    if ((bus_q.size() != 0) && (cycle >= bus_q[0].at)) begin
      bus_op_t next;
      next = bus_q.pop_front();
      tbus.valid  <= 1'b1;
      tbus.target <= COLLAR_W'(next.target);
      tbus.op     <= next.op;
      tbus.addr   <= next.addr;
      tbus.desc   <= next.desc;
      tbus.tag    <= next.item.tag;
      if (next.returns) begin
        next.item.due = cycle + 5 + latency(next.dut);
        expect_q[next.dut].push_back(next.item);
      end
      sent_cycle = cycle;
      bus_sent++;
    end else begin
      tbus.valid  <= 1'b0;
      tbus.target <= COLLAR_W'($urandom);
      tbus.op     <= top_e'($urandom_range(7));
      tbus.addr   <= maddr_t'($urandom);
      tbus.desc   <= desc_t'($urandom);
      tbus.tag    <= random_tag();
    end
  end

  task automatic push(int unsigned target, top_e op, maddr_t address, desc_t desc, int d,
                      logic returns, expect_t item, longint at = 0);
    bus_op_t next;
    next.at      = at;
    next.target  = target;
    next.op      = op;
    next.addr    = address;
    next.desc    = desc;
    next.dut     = d;
    next.returns = returns;
    next.item    = item;
    bus_q.push_back(next);
    bus_pushed++;
  endtask

  // Wait until the driver has put the last pushed operation on the bus
  task automatic wait_sent(output longint driven);
    longint target;
    target = bus_pushed;
    while (bus_sent < target) @(posedge clk);
    driven = sent_cycle;
  endtask

  task automatic wait_cycle(longint target);
    while (cycle < target) @(posedge clk);
  endtask

  // Issue one operation and predict its effect and result
  task automatic send(int d, top_e op, maddr_t address, desc_t desc);
    expect_t item;
    logic [ADDR_W-1:0] location;
    word_t content;
    location  = linear_address(d, address);
    item.due  = 0;
    item.tag  = random_tag();
    item.fail = 1'b0;
    item.map  = '0;
    item.kind = RK_READ;
    unique case (op)
      TOP_READ: begin
        if (model_test[d] && desc.signature) begin
          item.map = (model_mem[d][location] ^ corruption(d, location)) & width_mask(d);
        end else if (model_test[d]) begin
          content   = model_mem[d][location] ^ corruption(d, location);
          item.map  = (model_word(d, desc, address) ^ content) & width_mask(d);
          item.fail = item.map != '0;
        end
      end
      TOP_WRITE: begin
        if (model_test[d]) begin
          model_mem[d][location] = model_word(d, desc, address);
          if (desc.transparent && location == model_save_addr[d]) model_dirty[d] = desc.polarity;
        end
      end
      TOP_SAVE: begin
        item.kind = RK_SAVED;
        item.fail = !model_test[d] || model_dirty[d];
        if (!item.fail) begin
          model_save[d]      = (model_mem[d][location] ^ corruption(d, location)) & width_mask(d);
          model_save_addr[d] = location;
        end
      end
      TOP_CHECK: begin
        item.kind = RK_CHECK;
        item.fail = 1'b1;
        item.map  = width_mask(d);
      end
      TOP_STATUS: begin
        item.kind = RK_STATUS;
        item.map  = word_t'(model_repair[d]);
      end
      TOP_EXIT: begin
        item.kind = RK_EXITED;
        item.fail = !model_test[d];
        if (model_dirty[d]) model_mem[d][model_save_addr[d]] = model_save[d];
        model_dirty[d] = 1'b0;
        model_test[d]  = 1'b0;
      end
      default: ;
    endcase
    push(DUT_MEM[d] % COLLARS_PER_GROUP, op, address, desc, d,
         op inside {TOP_READ, TOP_SAVE, TOP_CHECK, TOP_STATUS, TOP_EXIT}, item);
  endtask

  task automatic wait_results(int d);
    longint start;
    start = cycle;
    while ((bus_q.size() != 0) || (expect_q[d].size() != 0)) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("memory %0d: results never came", DUT_MEM[d]));
        expect_q[d].delete();
      end
    end
  endtask

  // Ask for test mode, predicting the grant or refusal from func_req
  task automatic enter(int d, output logic granted, output longint decided, input longint at = 0);
    expect_t item;
    logic was_test;
    longint driven;
    wait_results(d);
    was_test  = model_test[d];
    item.due  = 0;
    item.kind = RK_GRANT;
    item.tag  = random_tag();
    item.fail = 1'b0;
    item.map  = '0;
    granted   = 1'b0;
    push(DUT_MEM[d] % COLLARS_PER_GROUP, TOP_ENTER, random_address(d), random_desc(), d, 1'b0, item,
         at);
    wait_sent(driven);
    decided = driven + ENTER_WAIT;
    for (int w = 0; w < ENTER_WAIT; w++) begin
      wait_cycle(driven + 2 + w);
      if (func_busy[d] !== was_test)
        fail($sformatf("memory %0d: func_busy changed while entering", DUT_MEM[d]));
      if (!func_req[d] || was_test) begin
        granted = 1'b1;
        decided = cycle - 1;
        break;
      end
    end
    item.kind = granted ? RK_GRANT : RK_REFUSE;
    item.due  = decided + 4 + latency(d);
    expect_q[d].push_back(item);
    wait_cycle(decided + 2);
    if (func_busy[d] !== (granted || was_test)) begin
      fail($sformatf(
           "memory %0d: func_busy %0b in the cycle after the %s",
           DUT_MEM[d],
           func_busy[d],
           granted ? "grant" : "refusal"
           ));
    end
    model_test[d] = granted || was_test;
    wait_results(d);
  endtask

  task automatic enter_expect(int d, logic expect_grant, longint at = 0);
    logic   granted;
    longint decided;
    enter(d, granted, decided, at);
    if (granted !== expect_grant) begin
      fail($sformatf("memory %0d: enter %s", DUT_MEM[d], granted ? "granted" : "refused"));
    end
  endtask

  // Leave test mode, checking the write-back and busy timing
  task automatic leave(int d);
    logic dirty;
    logic was_test;
    logic [ADDR_W-1:0] save_addr;
    word_t save_word;
    longint driven;
    wait_results(d);
    dirty     = model_dirty[d];
    was_test  = model_test[d];
    save_addr = model_save_addr[d];
    save_word = model_save[d];
    send(d, TOP_EXIT, random_address(d), random_desc());
    wait_sent(driven);
    wait_cycle(driven + 2);
    if (func_busy[d] !== was_test)
      fail($sformatf("memory %0d: func_busy wrong while exit decodes", DUT_MEM[d]));
    wait_cycle(driven + 3);
    if (func_busy[d] !== (was_test && dirty))
      fail($sformatf("memory %0d: func_busy wrong during write-back", DUT_MEM[d]));
    if (was_test && dirty && !(mem_ce[d] && mem_we[d] && (mem_addr[d] == save_addr) &&
                                (mem_wdata[d] == save_word))) begin
      fail($sformatf("memory %0d: no write-back of the saved word", DUT_MEM[d]));
    end
    wait_cycle(driven + 4);
    if (func_busy[d] !== 1'b0)
      fail($sformatf("memory %0d: func_busy still high after exit", DUT_MEM[d]));
    wait_results(d);
  endtask

  // Pulse rst_n, and por_n with it when asked
  task automatic pulse_reset(int unsigned length, logic power);
    bus_pushed -= bus_q.size();
    bus_q.delete();
    chain_capture <= 1'b0;
    chain_shift   <= 1'b0;
    chain_update  <= 1'b0;
    rst_n         <= 1'b0;
    if (power) por_n <= 1'b0;
    for (int d = 0; d < NUM_DUT; d++) begin
      model_test[d] = 1'b0;
      if (!power && model_dirty[d]) model_mem[d][model_save_addr[d]] = model_save[d];
      model_dirty[d] = 1'b0;
      if (power) begin
        model_save[d]      = '0;
        model_save_addr[d] = '0;
        model_repair[d]    = '0;
      end
    end
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    por_n <= 1'b1;
  endtask

  // Compare every valid word of every memory with the model
  task automatic check_memories(string label);
    int mismatches;
    mismatches = 0;
    @(posedge clk);
    for (int d = 0; d < NUM_DUT; d++) begin
      for (int a = 0; a < SRAM_WORDS; a++) begin
        if (valid_address(d, ADDR_W'(a)) && (sram[d][a] !== model_mem[d][a])) begin
          if (mismatches < 8) begin
            fail($sformatf(
                 "%s: memory %0d word 0x%0h is %h, expected %h",
                 label,
                 DUT_MEM[d],
                 a,
                 sram[d][a],
                 model_mem[d][a]
                 ));
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d words differ", label, mismatches));
  endtask

  task automatic set_traffic(func_mode_e mode, int unsigned rate);
    for (int d = 0; d < NUM_DUT; d++) begin
      func_mode[d] = mode;
      func_rate[d] = rate;
      func_gap[d]  = -1;
    end
  endtask

  task automatic quiesce();
    set_traffic(FUNC_OFF, 0);
    repeat (MAX_LATENCY + 2) @(posedge clk);
  endtask

  // Scenario: reset state
  task automatic test_reset_state();
    $display("collar tb: reset state");
    @(posedge clk);
    for (int d = 0; d < NUM_DUT; d++) begin
      if (func_busy[d] !== 1'b0) fail($sformatf("memory %0d: busy after power-on", DUT_MEM[d]));
      if ((rep_row_en[d] !== '0) || (rep_col_en[d] !== '0) || (rep_row_addr[d] !== '0) ||
          (rep_col_bit[d] !== '0)) begin
        fail($sformatf("memory %0d: repair port not clear after power-on", DUT_MEM[d]));
      end
      if (ret_valid[d] !== 1'b0) fail($sformatf("memory %0d: result after power-on", DUT_MEM[d]));
    end
    if (chain[NUM_DUT] !== 1'b0) fail("chain output not clear after power-on");
  endtask

  // Scenario: operations outside test mode
  task automatic test_functional_mode(int d);
    desc_t desc;
    $display("collar tb: memory %0d, operations outside test mode", DUT_MEM[d]);
    set_traffic(FUNC_RANDOM, 50);
    desc = random_desc();
    send(d, TOP_READ, random_address(d), desc);
    send(d, TOP_WRITE, random_address(d), desc);
    send(d, TOP_SAVE, random_address(d), desc);
    send(d, TOP_CHECK, random_address(d), desc);
    send(d, TOP_STATUS, random_address(d), desc);
    send(d, TOP_IDLE, random_address(d), desc);
    wait_results(d);
    leave(d);
    repeat (10) @(posedge clk);
  endtask

  // Scenario: every operation, pattern and background
  task automatic test_patterns(int d);
    maddr_t addresses[8];
    $display("collar tb: memory %0d (latency %0d, width %0d), patterns and backgrounds",
             DUT_MEM[d], latency(d), geometry(d).width);
    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    set_traffic(FUNC_RANDOM, 60);
    enter_expect(d, 1'b1);
    send(d, TOP_STATUS, random_address(d), random_desc());
    send(d, TOP_CHECK, random_address(d), random_desc());
    addresses[0] = '0;
    addresses[1] = last_address(d);
    for (int i = 2; i < 8; i++) addresses[i] = random_address(d);
    for (int bg = 0; bg < NUM_BG; bg++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        for (int polarity = 0; polarity < 2; polarity++) begin
          desc_t desc;
          desc = make_desc(pattern_e'(pattern), bg, 1'(polarity), 1'b0);
          foreach (addresses[i]) send(d, TOP_WRITE, addresses[i], desc);
          foreach (addresses[i]) send(d, TOP_READ, addresses[i], desc);
          send(d, TOP_READ, addresses[$urandom_range(7)], random_desc());
          send(d, TOP_CHECK, addresses[$urandom_range(7)], desc);
        end
      end
    end
    wait_results(d);
    leave(d);
    check_memories("patterns");
  endtask

  // Scenario: back-to-back reads and writes at one address
  task automatic test_back_to_back(int d);
    maddr_t address;
    maddr_t pool[3];
    desc_t first;
    desc_t second;
    $display("collar tb: memory %0d, back-to-back reads and writes", DUT_MEM[d]);
    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    set_traffic(FUNC_RANDOM, 90);
    address = random_address(d);
    first   = random_desc();
    second  = random_desc();
    send(d, TOP_WRITE, address, first);
    send(d, TOP_READ, address, first);
    send(d, TOP_WRITE, address, second);
    send(d, TOP_READ, address, second);
    send(d, TOP_READ, address, first);
    send(d, TOP_WRITE, address, first);
    send(d, TOP_WRITE, address, second);
    send(d, TOP_READ, address, second);
    send(d, TOP_READ, address, second);
    foreach (pool[i]) pool[i] = random_address(d);
    for (int i = 0; i < 400; i++) begin
      top_e op;
      int unsigned choice;
      choice = random_up_to(9);
      unique case (choice)
        0, 1, 2, 3: op = TOP_READ;
        4, 5, 6:    op = TOP_WRITE;
        7:          op = TOP_CHECK;
        8:          op = TOP_STATUS;
        default:    op = TOP_IDLE;
      endcase
      send(d, op, pool[$urandom_range(2)], random_desc());
    end
    wait_results(d);
    leave(d);
    check_memories("back to back");
  endtask

  // Scenario: injected read corruption gives the exact fail map
  task automatic test_corruption(int d);
    maddr_t address;
    desc_t  desc;
    $display("collar tb: memory %0d, injected read corruption", DUT_MEM[d]);
    quiesce();
    enter_expect(d, 1'b1);
    for (int i = 0; i < 8; i++) begin
      address         = (i == 0) ? '0 : (i == 1) ? last_address(d) : random_address(d);
      desc            = random_desc();
      corrupt_addr[d] = linear_address(d, address);
      corrupt_mask[d] = (i == 2) ? word_t'(1) : random_word();
      corrupt_on[d]   = 1'b1;
      send(d, TOP_WRITE, address, desc);
      send(d, TOP_READ, address, desc);
      send(d, TOP_READ, address, desc);
      wait_results(d);
      corrupt_on[d] = 1'b0;
    end
    leave(d);
  endtask

  // Scenario: signature reads give the read word and never fail
  task automatic test_signature(int d);
    maddr_t addresses [8];
    desc_t  desc;
    desc_t  read_desc;
    $display("collar tb: memory %0d (latency %0d, width %0d), signature reads", DUT_MEM[d],
             latency(d), geometry(d).width);

    // Outside test mode the answer is clean
    quiesce();
    read_desc = random_desc();
    read_desc.signature = 1'b1;
    send(d, TOP_READ, random_address(d), read_desc);
    wait_results(d);

    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    set_traffic(FUNC_RANDOM, 60);
    addresses[0] = '0;
    addresses[1] = last_address(d);
    for (int i = 2; i < 8; i++) addresses[i] = random_address(d);

    // Writes in signature mode write the generated word, reads return the word in every cycle
    for (int round = 0; round < 4; round++) begin
      desc = random_desc();
      desc.signature = 1'(round % 2);
      foreach (addresses[i]) send(d, TOP_WRITE, addresses[i], desc);
      read_desc = desc;
      read_desc.signature = 1'b1;
      foreach (addresses[i]) send(d, TOP_READ, addresses[i], read_desc);
      send(d, TOP_CHECK, addresses[0], read_desc);
      foreach (addresses[i]) begin
        send(d, TOP_READ, addresses[i], read_desc);
        send(d, TOP_READ, addresses[i], desc);
      end
    end

    // A corrupted word is returned as read, with no fail
    wait_results(d);
    corrupt_addr[d] = linear_address(d, addresses[2]);
    corrupt_mask[d] = random_word();
    corrupt_on[d]   = 1'b1;
    send(d, TOP_READ, addresses[2], read_desc);
    send(d, TOP_READ, addresses[2], desc);
    wait_results(d);
    corrupt_on[d] = 1'b0;

    // Signature and compare reads at random, back to back
    for (int i = 0; i < 200; i++) begin
      int unsigned choice;
      desc   = random_desc();
      choice = random_up_to(4);
      unique case (choice)
        0, 1:    send(d, TOP_READ, addresses[$urandom_range(7)], desc);
        2:       send(d, TOP_WRITE, addresses[$urandom_range(7)], desc);
        3:       send(d, TOP_CHECK, addresses[$urandom_range(7)], desc);
        default: send(d, TOP_IDLE, addresses[$urandom_range(7)], desc);
      endcase
    end
    wait_results(d);
    leave(d);
    check_memories("signature reads");
  endtask

  // Scenario: functional requests in every cycle but one around entry
  task automatic test_enter_gaps(int d);
    logic   granted;
    longint decided;
    longint start;
    longint gap;
    maddr_t address;
    $display("collar tb: memory %0d, functional requests around entry and exit", DUT_MEM[d]);
    for (int offset = 0; offset < ENTER_WAIT; offset++) begin
      set_traffic(FUNC_CONTINUOUS, 0);
      repeat (3) @(posedge clk);
      start = cycle + 2;
      gap = start + 1 + offset;
      func_gap[d] = gap;
      enter(d, granted, decided, start);
      if (!granted || (decided != gap)) begin
        fail($sformatf("memory %0d: grant at cycle %0d, expected %0d", DUT_MEM[d], decided, gap));
      end
      address = random_address(d);
      send(d, TOP_SAVE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
      wait_results(d);
      send(d, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
      send(d, TOP_READ, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
      if (offset % 2 == 1) send(d, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
      leave(d);
      repeat (6) @(posedge clk);
    end
    quiesce();
    check_memories("entry and exit");
  endtask

  // Scenario: a save read while the saved word is inverted is refused
  task automatic test_save_refused(int d);
    maddr_t first;
    maddr_t second;
    $display("collar tb: memory %0d, save read refused while the saved word is inverted",
             DUT_MEM[d]);
    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    first  = random_address(d);
    second = random_address(d);
    while (linear_address(d, second) == linear_address(d, first)) second = random_address(d);
    send(d, TOP_SAVE, first, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_WRITE, first, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));

    // Refused at a new word and at the saved word itself
    send(d, TOP_SAVE, second, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_READ, first, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_SAVE, first, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_READ, second, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    leave(d);
    quiesce();
    check_memories("save refused, then exit");

    // Restore by a polarity-0 write, then the next word saves normally
    enter_expect(d, 1'b1);
    send(d, TOP_SAVE, first, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_WRITE, first, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_SAVE, second, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_WRITE, first, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_SAVE, second, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_WRITE, second, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_READ, second, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    leave(d);
    quiesce();
    check_memories("save after the restoring write");
  endtask

  // Scenario: a transparent write to another word leaves the flag of the saved word
  task automatic test_dirty_other_word(int d);
    maddr_t saved;
    maddr_t other;
    $display("collar tb: memory %0d, transparent writes to another word keep the dirty flag",
             DUT_MEM[d]);
    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    saved = random_address(d);
    other = random_address(d);
    while (linear_address(d, other) == linear_address(d, saved)) other = random_address(d);
    send(d, TOP_SAVE, saved, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_WRITE, saved, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_WRITE, other, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_READ, saved, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    leave(d);
    quiesce();
    check_memories("dirty flag of the saved word, then exit");

    // Set the flag from another word, then clear it at the saved word
    enter_expect(d, 1'b1);
    send(d, TOP_SAVE, saved, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_WRITE, other, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_WRITE, saved, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_WRITE, saved, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_WRITE, other, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    leave(d);
    quiesce();
    check_memories("dirty flag cleared at the saved word");
  endtask

  // Scenario: refusal when the functional side never pauses
  task automatic test_refusal(int d);
    $display("collar tb: memory %0d, refusal", DUT_MEM[d]);
    set_traffic(FUNC_CONTINUOUS, 0);
    repeat (3) @(posedge clk);
    enter_expect(d, 1'b0);
    repeat (4) @(posedge clk);
    if (func_busy[d] !== 1'b0) fail($sformatf("memory %0d: busy after refusal", DUT_MEM[d]));
    quiesce();
  endtask

  // One transparent word as the in-field test runs it, dirty at the end
  task automatic transparent_word(int d, maddr_t address);
    send(d, TOP_SAVE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(d);
    send(d, TOP_READ, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_READ, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_READ, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_IDLE, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    send(d, TOP_READ, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    leave(d);
  endtask

  // Scenario: rst_n at every cycle of a transparent word
  task automatic test_reset_offsets(int d);
    maddr_t address;
    word_t original;
    logic [ADDR_W-1:0] location;
    longint release_cycle;
    int unsigned length;
    $display("collar tb: memory %0d, rst_n at every cycle of a transparent word", DUT_MEM[d]);
    for (int offset = 0; offset < 32; offset++) begin
      set_traffic(FUNC_RANDOM, 30);
      address  = random_address(d);
      location = linear_address(d, address);

      // Keep functional writes off the word, which is checked right after reset
      func_avoid[d]    = location;
      func_avoid_on[d] = 1'b1;
      enter_expect(d, 1'b1);
      original = model_mem[d][location];

      fork
        transparent_word(d, address);
      join_none
      repeat (offset) @(posedge clk);
      disable fork;
      length = 2 + $urandom_range(2);
      func_mode[d] = FUNC_CONTINUOUS;
      release_cycle = cycle + length;
      func_gap[d] = release_cycle + 2;

      // Request from both sides in the first cycle after reset
      fork
        pulse_reset(length, 1'b0);
        begin
          wait_cycle(release_cycle + 1);
          if ((func_busy[d] !== 1'b0) || (func_req[d] !== 1'b1)) begin
            fail($sformatf(
                 "memory %0d: functional request not served in the first cycle after reset",
                 DUT_MEM[d]
                 ));
          end
          if (sram[d][location] !== original) begin
            fail($sformatf(
                 "memory %0d: word at offset %0d is %h after reset, expected %h",
                 DUT_MEM[d],
                 offset,
                 sram[d][location],
                 original
                 ));
          end
        end
      join_none
      @(posedge clk);
      enter_expect(d, 1'b1, release_cycle);
      send(d, TOP_READ, address, random_desc());
      leave(d);
      func_avoid_on[d] = 1'b0;
    end
    quiesce();
    check_memories("reset offsets");
  endtask

  // Scenario: rst_n in mid-traffic on every collar
  task automatic test_reset_traffic();
    $display("collar tb: rst_n in mid-traffic");
    set_traffic(FUNC_RANDOM, 30);
    for (int d = 0; d < NUM_DUT; d++) enter_expect(d, 1'b1);
    set_traffic(FUNC_RANDOM, 80);
    for (int i = 0; i < 60; i++) begin
      int d;
      int unsigned choice;
      d = $urandom_range(NUM_DUT - 1);
      choice = random_up_to(3);
      unique case (choice)
        0: send(d, TOP_CHECK, random_address(d), random_desc());
        1: send(d, TOP_STATUS, random_address(d), random_desc());
        default: send(d, TOP_READ, random_address(d), random_desc());
      endcase
    end
    repeat (30) @(posedge clk);
    pulse_reset(2, 1'b0);
    set_traffic(FUNC_RANDOM, 0);
    enter_expect(0, 1'b1);
    for (int d = 1; d < NUM_DUT; d++) enter_expect(d, 1'b1);
    for (int d = 0; d < NUM_DUT; d++) begin
      send(d, TOP_READ, random_address(d), random_desc());
      leave(d);
    end
    quiesce();
    check_memories("reset in traffic");
  endtask

  // Scenario: every collar in test mode, operations to any target
  task automatic test_shared_bus();
    $display("collar tb: shared bus with every collar in test mode");
    set_traffic(FUNC_RANDOM, 30);
    for (int d = 0; d < NUM_DUT; d++) enter_expect(d, 1'b1);
    set_traffic(FUNC_RANDOM, 70);
    for (int i = 0; i < 2000; i++) begin
      int d;
      int unsigned choice;
      d = $urandom_range(NUM_DUT);
      if (d == NUM_DUT) begin
        expect_t none;
        none.due  = 0;
        none.kind = RK_READ;
        none.fail = 1'b0;
        none.map  = '0;
        none.tag  = random_tag();
        push(FOREIGN_INDEX, top_e'($urandom_range(7)), maddr_t'($urandom), random_desc(), 0, 1'b0,
             none);
      end else begin
        choice = random_up_to(9);
        unique case (choice)
          0, 1, 2, 3: send(d, TOP_READ, random_address(d), random_desc());
          4, 5, 6:    send(d, TOP_WRITE, random_address(d), random_desc());
          7:          send(d, TOP_CHECK, random_address(d), random_desc());
          8:          send(d, TOP_STATUS, random_address(d), random_desc());
          default:    send(d, TOP_IDLE, random_address(d), random_desc());
        endcase
      end
    end
    for (int d = 0; d < NUM_DUT; d++) wait_results(d);
    for (int d = 0; d < NUM_DUT; d++) leave(d);
    quiesce();
    check_memories("shared bus");
  endtask

  // Scenario: por_n alone in test mode, the exit answer tells that test mode was lost
  task automatic test_por_alone(int d);
    maddr_t address;
    $display("collar tb: memory %0d, por_n alone in test mode", DUT_MEM[d]);
    set_traffic(FUNC_RANDOM, 30);
    enter_expect(d, 1'b1);
    address = random_address(d);
    send(d, TOP_WRITE, address, random_desc());
    send(d, TOP_READ, address, random_desc());
    wait_results(d);

    // Drop every collar out of test mode, with the repair and save state
    bus_pushed -= bus_q.size();
    bus_q.delete();
    por_n <= 1'b0;
    repeat (2) @(posedge clk);
    por_n <= 1'b1;
    for (int i = 0; i < NUM_DUT; i++) begin
      model_test[i]      = 1'b0;
      model_dirty[i]     = 1'b0;
      model_save[i]      = '0;
      model_save_addr[i] = '0;
      model_repair[i]    = '0;
    end

    // Answer clean without touching the memory, then mark the exit
    send(d, TOP_WRITE, address, random_desc());
    send(d, TOP_READ, address, random_desc());
    send(d, TOP_SAVE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    send(d, TOP_CHECK, address, random_desc());
    leave(d);
    enter_expect(d, 1'b1);
    send(d, TOP_READ, address, random_desc());
    leave(d);
    quiesce();
    check_memories("por_n alone in test mode");
  endtask

  // Shift values through the whole chain, reading the old ones out
  task automatic shift_chain(repair_t values[NUM_DUT], output repair_t read_back[NUM_DUT]);
    logic [NUM_DUT*REPAIR_W-1:0] in_stream;
    logic [NUM_DUT*REPAIR_W-1:0] out_stream;
    for (int d = 0; d < NUM_DUT; d++) in_stream[(NUM_DUT-1-d)*REPAIR_W+:REPAIR_W] = values[d];
    for (int i = 0; i < NUM_DUT * REPAIR_W; i++) begin
      if ($urandom_range(3) == 0) begin
        chain_shift <= 1'b0;
        chain_head  <= 1'($urandom);
        @(posedge clk);
      end
      chain_shift <= 1'b1;
      chain_head  <= in_stream[i];
      @(posedge clk);
      out_stream[i] = chain[NUM_DUT];
    end
    chain_shift <= 1'b0;
    for (int d = 0; d < NUM_DUT; d++) read_back[d] = out_stream[(NUM_DUT-1-d)*REPAIR_W+:REPAIR_W];
  endtask

  task automatic chain_update_pulse();
    chain_update <= 1'b1;
    @(posedge clk);
    chain_update <= 1'b0;
  endtask

  task automatic chain_capture_pulse();
    chain_capture <= 1'b1;
    @(posedge clk);
    chain_capture <= 1'b0;
  endtask

  task automatic check_repair_port(string label);
    @(posedge clk);
    for (int d = 0; d < NUM_DUT; d++) begin
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if ((rep_row_en[d][s] !== (model_repair[d].rows[s].used &&
                                   !model_repair[d].rows[s].defective)) ||
            (rep_row_addr[d][s] !== model_repair[d].rows[s].row)) begin
          fail($sformatf("%s: memory %0d spare row %0d port wrong", label, DUT_MEM[d], s));
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if ((rep_col_en[d][s] !== (model_repair[d].cols[s].used &&
                                   !model_repair[d].cols[s].defective)) ||
            (rep_col_bit[d][s] !== model_repair[d].cols[s].bit_index)) begin
          fail($sformatf("%s: memory %0d spare column %0d port wrong", label, DUT_MEM[d], s));
        end
      end
    end
  endtask

  task automatic check_status(string label);
    for (int d = 0; d < NUM_DUT; d++) begin
      send(d, TOP_STATUS, random_address(d), random_desc());
      wait_results(d);
    end
    check_repair_port(label);
  endtask

  // Scenario: repair chain, repair port, STATUS and por_n
  task automatic test_repair();
    repair_t values[NUM_DUT];
    repair_t read_back[NUM_DUT];
    maddr_t address;
    $display("collar tb: repair chain and por_n");
    set_traffic(FUNC_RANDOM, 30);
    check_status("after power-on");

    // Load, then read back while loading new values
    for (int d = 0; d < NUM_DUT; d++) values[d] = repair_t'({$urandom, $urandom});
    shift_chain(values, read_back);
    for (int d = 0; d < NUM_DUT; d++) begin
      if (read_back[d] !== '0)
        fail($sformatf("memory %0d: chain read back %h before any update", DUT_MEM[d], read_back[d]
             ));
    end
    check_repair_port("while shifting");
    chain_update_pulse();
    for (int d = 0; d < NUM_DUT; d++) model_repair[d] = values[d];
    check_status("after update");

    chain_capture_pulse();
    for (int d = 0; d < NUM_DUT; d++) values[d] = repair_t'({$urandom, $urandom});
    shift_chain(values, read_back);
    for (int d = 0; d < NUM_DUT; d++) begin
      if (read_back[d] !== model_repair[d]) begin
        fail(
            $sformatf(
            "memory %0d: chain read back %h, expected %h", DUT_MEM[d], read_back[d], model_repair[d]
            ));
      end
    end
    chain_update_pulse();
    for (int d = 0; d < NUM_DUT; d++) model_repair[d] = values[d];
    check_status("after second update");

    // Keep the repair through rst_n, lose it on por_n
    pulse_reset(2, 1'b0);
    check_status("after rst_n");
    pulse_reset(3, 1'b1);
    check_status("after por_n with rst_n");
    for (int d = 0; d < NUM_DUT; d++) values[d] = repair_t'({$urandom, $urandom});
    shift_chain(values, read_back);
    chain_update_pulse();
    for (int d = 0; d < NUM_DUT; d++) model_repair[d] = values[d];
    check_status("before por_n alone");
    por_n <= 1'b0;
    repeat (2) @(posedge clk);
    por_n <= 1'b1;
    for (int d = 0; d < NUM_DUT; d++) model_repair[d] = '0;
    check_status("after por_n alone");

    // por_n drops a dirty word without a write-back
    quiesce();
    enter_expect(0, 1'b1);
    address = random_address(0);
    send(0, TOP_SAVE, address, make_desc(PAT_SOLID, 0, 1'b0, 1'b1));
    wait_results(0);
    send(0, TOP_WRITE, address, make_desc(PAT_SOLID, 0, 1'b1, 1'b1));
    repeat (8) @(posedge clk);
    pulse_reset(2, 1'b1);
    @(posedge clk);
    if (func_busy[0] !== 1'b0) fail("busy after por_n with a dirty word");
    check_memories("por_n");
  endtask

  // Run every scenario
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("collar tb: memories %0d %0d %0d %0d of the %0d-collar group", DUT_MEM[0], DUT_MEM[1],
             DUT_MEM[2], DUT_MEM[3], COLLARS_PER_GROUP);
    for (int d = 0; d < NUM_DUT; d++) begin
      if (DUT_MEM[d] >= COLLARS_PER_GROUP) begin
        $display("FAIL: no memory found for slot %0d", d);
        $fatal(1, "memory selection failed");
      end
    end

    // Start from power-on with random memory contents
    rst_n         = 1'b0;
    por_n         = 1'b0;
    chain_capture = 1'b0;
    chain_shift   = 1'b0;
    chain_update  = 1'b0;
    chain_head    = 1'b0;
    for (int d = 0; d < NUM_DUT; d++) begin
      func_req[d]        = 1'b0;
      func_we[d]         = 1'b0;
      func_addr[d]       = '0;
      func_wdata[d]      = '0;
      func_mode[d]       = FUNC_OFF;
      func_gap[d]        = -1;
      func_avoid_on[d]   = 1'b0;
      func_avoid[d]      = '0;
      func_issued[d]     = 0;
      func_served[d]     = 0;
      corrupt_on[d]      = 1'b0;
      corrupt_addr[d]    = '0;
      corrupt_mask[d]    = '0;
      model_dirty[d]     = 1'b0;
      model_test[d]      = 1'b0;
      model_save[d]      = '0;
      model_save_addr[d] = '0;
      model_repair[d]    = '0;
      for (int a = 0; a < SRAM_WORDS; a++) model_mem[d][a] = random_word() & width_mask(d);
    end
    repeat (2) @(posedge clk);
    sram_load_request = 1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    por_n <= 1'b1;

    test_reset_state();
    for (int d = 0; d < NUM_DUT; d++) test_functional_mode(d);
    for (int d = 0; d < NUM_DUT; d++) test_patterns(d);
    for (int d = 0; d < NUM_DUT; d++) test_back_to_back(d);
    for (int d = 0; d < NUM_DUT; d++) test_corruption(d);
    for (int d = 0; d < NUM_DUT; d++) test_signature(d);
    for (int d = 0; d < NUM_DUT; d++) test_enter_gaps(d);
    for (int d = 0; d < NUM_DUT; d++) test_refusal(d);
    for (int d = 0; d < NUM_DUT; d++) test_save_refused(d);
    for (int d = 0; d < NUM_DUT; d++) test_dirty_other_word(d);
    for (int d = 0; d < NUM_DUT; d++) test_reset_offsets(d);
    test_reset_traffic();
    for (int d = 0; d < NUM_DUT; d++) test_por_alone(d);
    test_shared_bus();
    test_repair();

    // Every functional request served
    quiesce();
    for (int d = 0; d < NUM_DUT; d++) begin
      if (func_issued[d] != func_served[d]) begin
        fail($sformatf(
             "memory %0d: %0d functional requests issued, %0d served",
             DUT_MEM[d],
             func_issued[d],
             func_served[d]
             ));
      end
      if (func_read_q[d].size() != 0)
        fail($sformatf("memory %0d: functional reads left unchecked", DUT_MEM[d]));
      $display("collar tb: memory %0d served %0d functional accesses", DUT_MEM[d], func_served[d]);
    end
    check_memories("end");

    if (errors != 0) begin
      $display("FAIL: collar tb, %0d errors", errors);
      $fatal(1, "collar tb failed");
    end
    $display("PASS: collar tb, %0d cycles", cycle);
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES) begin
      $display("FAIL: collar tb timed out");
      $fatal(1, "timeout");
    end
  end

endmodule
