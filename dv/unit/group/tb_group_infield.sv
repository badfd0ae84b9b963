// Group in-field window testbench

module tb_group_infield;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import nmb_ref_pkg::*;

  localparam int unsigned GROUP = 0;
  localparam int unsigned COLLARS = COLLARS_PER_GROUP;
  localparam int unsigned FIRST_MEM = GROUP * COLLARS_PER_GROUP;
  localparam int unsigned STOP_LIMIT = 64;
  localparam longint unsigned SEED = 64'h696E_6669_656C_6430;

  typedef struct {
    longint cycle;
    bit     write;
    int     address;
    word_t  data;
  } access_t;

  // Functional traffic around a window time
  typedef enum int {
    TRAFFIC_NONE,
    TRAFFIC_BURST,
    TRAFFIC_REFUSE
  } traffic_e;

  logic clk;
  logic rst_n;
  logic por_n;
  longint cycle;
  longint now;

  logic [COLLARS-1:0] func_req;
  logic [COLLARS-1:0] func_we;
  logic [COLLARS-1:0][ADDR_W-1:0] func_addr;
  logic [COLLARS-1:0][MAX_WIDTH-1:0] func_wdata;
  logic [COLLARS-1:0][MAX_WIDTH-1:0] func_rdata;
  logic [COLLARS-1:0] func_busy;

  logic [COLLARS-1:0] mem_ce;
  logic [COLLARS-1:0] mem_we;
  logic [COLLARS-1:0][ADDR_W-1:0] mem_addr;
  logic [COLLARS-1:0][MAX_WIDTH-1:0] mem_wdata;
  logic [COLLARS-1:0][MAX_WIDTH-1:0] mem_rdata;

  nmb_job_if job_if ();
  nmb_tbus_if tbus ();
  nmb_rbus_if rbus[COLLARS] ();

  // Reference state
  ref_memory memories[COLLARS];
  fail_log expected_log;
  ref_fail_t fails[COLLARS][$];
  int unsigned progress[COLLARS];
  access_t accesses[COLLARS][$];
  longint issue_times[COLLARS][$];
  event_t events[COLLARS][$];
  int unsigned event_order[$];
  longint busy_rise[COLLARS][$];
  longint busy_fall[COLLARS][$];

  int unsigned errors;
  int unsigned windows_checked;
  int unsigned words_checked;
  int unsigned refusals;
  int unsigned memory_faults;
  int unsigned fail_total;
  int worst_margin;
  longint worst_length[string];
  int unsigned ready_percent;
  bit in_field;

  // Operations of one word of the running algorithm
  alg_e word_alg;
  int unsigned word_start;
  bit word_write[$];
  bit word_polarity[$];
  int unsigned word_element[$];
  int unsigned timed_windows;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Time base of the specification: zero in the first cycle after rst_n
  always @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  // Place the group under test
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_out;

  nmb_group #(
      .GROUP(GROUP)
  ) u_group (
      .clk      (clk),
      .rst_n    (rst_n),
      .march_rst_n(rst_n),
      .march_shadow_rst_n(rst_n),
      .job      (job_if.group),
      .tbus     (tbus.group),
      .rbus     (rbus),
      .watchdog (24'd65535),
      .fault_in ('0),
      .link_error(1'b0),
      .fault_out(fault_out)
  );

  // Place a collar and a memory model at every memory of the group
  for (genvar c = 0; c < COLLARS; c++) begin : g_mem
    logic [SPARE_ROWS-1:0] rep_row_en;
    logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr;
    logic [SPARE_COLS-1:0] rep_col_en;
    logic [SPARE_COLS-1:0][BIT_W-1:0] rep_col_bit;
    logic chain_out;
    logic busy_before;

    nmb_collar #(
        .MEM(FIRST_MEM + c)
    ) u_collar (
        .clk          (clk),
        .rst_n        (rst_n),
        .por_n        (por_n),
        .tbus         (tbus.collar),
        .rbus         (rbus[c].collar),
        .func_req     (func_req[c]),
        .func_we      (func_we[c]),
        .func_addr    (func_addr[c]),
        .func_wdata   (func_wdata[c]),
        .func_rdata   (func_rdata[c]),
        .func_busy    (func_busy[c]),
        .mem_ce       (mem_ce[c]),
        .mem_we       (mem_we[c]),
        .mem_addr     (mem_addr[c]),
        .mem_wdata    (mem_wdata[c]),
        .mem_rdata    (mem_rdata[c]),
        .rep_row_en   (rep_row_en),
        .rep_row_addr (rep_row_addr),
        .rep_col_en   (rep_col_en),
        .rep_col_bit  (rep_col_bit),
        .chain_capture(1'b0),
        .chain_shift  (1'b0),
        .chain_update (1'b0),
        .chain_in     (1'b0),
        .chain_out    (chain_out)
    );

    nmb_sram_model #(
        .MEM(FIRST_MEM + c)
    ) u_sram (
        .clk         (clk),
        .mem_ce      (mem_ce[c]),
        .mem_we      (mem_we[c]),
        .mem_addr    (mem_addr[c]),
        .mem_wdata   (mem_wdata[c]),
        .mem_rdata   (mem_rdata[c]),
        .rep_row_en  (rep_row_en),
        .rep_row_addr(rep_row_addr),
        .rep_col_en  (rep_col_en),
        .rep_col_bit (rep_col_bit)
    );

    // Record test accesses and the edges of func_busy, stamped with the time base
    always @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        busy_before <= 1'b0;
      end else begin
        busy_before <= func_busy[c];
        if (func_busy[c] && !busy_before) busy_rise[c].push_back(now);
        if (!func_busy[c] && busy_before) busy_fall[c].push_back(now);
        if (func_busy[c] && mem_ce[c] === 1'b1) begin
          access_t access;
          access.cycle = now;
          access.write = mem_we[c];
          access.address = int'(mem_addr[c]);
          access.data = mem_wdata[c];
          accesses[c].push_back(access);
        end
      end
    end
  end

  // Stamp every memory operation with the cycle in which the engine issued
  // it, which is the cycle before it is on the forward bus
  always @(posedge clk) begin
    if (rst_n === 1'b1 && tbus.valid && (tbus.op inside {TOP_READ, TOP_WRITE, TOP_SAVE}) &&
        int'(tbus.target) < COLLARS)
      issue_times[tbus.target].push_back(now - 1);
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "FAIL tb_group_infield: time-out");
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d (time base %0d): %s", cycle, now, text);
  endfunction

  function automatic mem_geom_t geom_of(int unsigned collar);
    return cfg_geom(FIRST_MEM + collar);
  endfunction

  function automatic void forget(int unsigned collar);
    busy_rise[collar].delete();
    busy_fall[collar].delete();
    accesses[collar].delete();
    issue_times[collar].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Fault lines: MEMORY for in-field fails only, nothing else
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (g == GROUP && fault_out[g] == FAULT_MEMORY) memory_faults++;
        else if (fault_out[g] !== FAULT_NONE)
          error($sformatf("group %0d reports fault code %0h", g, fault_out[g]));
      end
    end
  end

  // Event frames, taken with a random ready
  always @(posedge clk) begin
    if (rst_n === 1'b1 && job_if.evt_valid && job_if.evt_ready) begin
      if (int'(job_if.evt.collar) >= COLLARS) error("event for a collar outside the group");
      else begin
        events[job_if.evt.collar].push_back(job_if.evt);
        event_order.push_back(job_if.evt.collar);
      end
    end
  end

  always @(posedge clk) begin
    job_if.evt_ready <= ($urandom_range(99) < ready_percent);
  end

  // Windows never enter a memory without compare data
  function automatic bit compare_of(int unsigned collar);
    return GEOM[FIRST_MEM+collar].compare;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && tbus.valid === 1'b1 && tbus.op == TOP_ENTER && int'(tbus.target) < COLLARS)
    begin
      if (!compare_of(tbus.target)) begin
        error($sformatf("window entered memory %0d, which has no compare data",
                        FIRST_MEM + tbus.target));
      end
    end
  end

  // No analysis and no job result during in-field mode
  always @(posedge clk) begin
    if (rst_n === 1'b1 && in_field) begin
      if (u_group.bira_bus.start) error("redundancy analysis started in a window");
      if (job_if.res_valid) error("job result offered in a window");
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic wait_time(longint t);
    while (now < t) @(posedge clk);
  endtask

  // Send the in-field frame, and return the time base of the cycle in which it is valid
  task automatic send_infield(int unsigned window, int unsigned period, longint first_offset,
                              output longint arrival, output longint first);
    arrival = now + 1;
    first = arrival + first_offset;
    job_if.infield_valid <= 1'b1;
    job_if.infield.alg <= word_alg;
    job_if.infield.start <= UCODE_AW'(word_start);
    job_if.infield.window <= WINDOW_W'(window);
    job_if.infield.word_ops <= WORD_OPS_W'(word_write.size());
    job_if.infield.period <= PERIOD_W'(period);
    job_if.infield.first <= TIME_W'(first);
    @(posedge clk);
    job_if.infield_valid <= 1'b0;
    in_field = 1'b1;
  endtask

  task automatic pulse_stop();
    job_if.stop <= 1'b1;
    @(posedge clk);
    job_if.stop <= 1'b0;
    in_field = 1'b0;
  endtask

  // Functional reads held on one memory from shortly before a window time
  task automatic functional_request(int unsigned collar, longint start, int unsigned length);
    wait_time(start);
    func_req[collar] <= 1'b1;
    func_we[collar] <= 1'b0;
    func_addr[collar] <= ADDR_W'(word_address(geom_of(collar),
                                              $urandom_range(word_count(geom_of(collar)) - 1)));
    repeat (length) @(posedge clk);
    func_req[collar] <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  function automatic int unsigned bound_of(int unsigned window);
    return window + ((window >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD;
  endfunction

  // First window time of a frame taken in cycle arrival
  function automatic longint first_window(longint first, int unsigned period, longint arrival);
    longint k;
    k = 0;
    while (first + k * period <= arrival + 3 * k + 6) k++;
    return first + k * period;
  endfunction

  function automatic int unsigned word_address(mem_geom_t geom, int unsigned index);
    return pack_address(geom, element_address(geom, march_element(ORD_UP, "r0"), index));
  endfunction

  // Take the word's operations from an algorithm, as a transparent pass applies them
  function automatic void use_algorithm(alg_e alg, int unsigned start, algorithm_t elements);
    string text;
    word_alg = alg;
    word_start = start;
    word_write.delete();
    word_polarity.delete();
    word_element.delete();
    foreach (elements[e]) begin
      for (int op = 0; op <= int'(elements[e].op_count); op++) begin
        word_write.push_back(elements[e].ops[op].write);
        word_polarity.push_back(elements[e].ops[op].polarity);
        word_element.push_back(e);
      end
    end
    text = "";
    foreach (word_write[op]) text = {text, $sformatf(" %s%0d", word_write[op] ? "w" : "r",
                                                   word_polarity[op])};
    $display("[%0d] algorithm %0d from entry %0d, words of%s", cycle, alg, start, text);
  endfunction

  // Predict one transparent word and compare it with the port
  function automatic bit check_word(int unsigned collar, int unsigned index, ref int unsigned position,
                                    string label);
    mem_geom_t geom = geom_of(collar);
    word_t mask = width_mask(geom.width);
    int unsigned address = word_address(geom, index);
    word_t saved;
    for (int op = 0; op < word_write.size(); op++) begin
      bit writes = word_write[op];
      word_t value = word_polarity[op] ? saved ^ mask : saved;
      access_t access;
      if (position >= accesses[collar].size()) begin
        error($sformatf("%s: memory %0d word %0d operation %0d missing at the port", label,
                        FIRST_MEM + collar, index, op));
        return 0;
      end
      access = accesses[collar][position];
      position++;
      if (errors < 3 && (access.write != writes || access.address != int'(address)))
        for (int i = 0; i < 12 && i < accesses[collar].size(); i++)
          $display("  access %0d: %s %0d", i, accesses[collar][i].write ? "write" : "read",
                   accesses[collar][i].address);
      if (access.write != writes || access.address != int'(address) ||
          (writes && (access.data & mask) != value)) begin
        error($sformatf("%s: memory %0d word %0d operation %0d is %s %s data %0h, expected %s %s data %0h",
                        label, FIRST_MEM + collar, index, op, access.write ? "write" : "read",
                        address_text(geom, access.address), access.data,
                        writes ? "write" : "read", address_text(geom, address), value));
        return 0;
      end
      if (op == 0) begin
        saved = memories[collar].read(address);
      end else if (writes) begin
        memories[collar].write(address, value);
      end else begin
        word_t read_word = memories[collar].read(address);
        if (read_word != value) begin
          ref_fail_t fail;
          fail.collar = collar;
          fail.address = address;
          fail.map = (read_word ^ value) & mask;
          fail.element = word_element[op];
          fail.bg = 0;
          fails[collar].push_back(fail);
          expected_log.add(fail);
          fail_total++;
        end
      end
    end
    words_checked++;
    return 1;
  endfunction

  // Words that a granted window tests by the rule of the specification. The
  // first word always starts. Each later one needs the operations left after
  // the words before to cover it, a word left in the memory, and at most
  // B - 2 x word_ops - 40 cycles since the window time when the word before
  // issued its last operation. That cycle is taken from the forward bus, so a
  // word that the engine left out still finds the stamp of the word before.
  function automatic int unsigned window_words(int unsigned collar, longint window_time,
                                               int unsigned window, output bit timed);
    int unsigned ops = word_write.size();
    int unsigned left = word_count(geom_of(collar)) - progress[collar];
    longint limit = longint'(bound_of(window)) - 2 * ops - 40;
    int unsigned words = 1;
    timed = 0;
    while (words < left && window - words * ops >= ops) begin
      int unsigned last = words * ops - 1;
      if (last >= issue_times[collar].size()) break;
      if (issue_times[collar][last] - window_time > limit) begin
        timed = 1;
        break;
      end
      words++;
    end
    return words;
  endfunction

  // Check one window on the port and advance the model. Returns the words tested.
  function automatic int unsigned check_window(int unsigned collar, longint window_time,
                                               int unsigned window, bit refused, string label);
    mem_geom_t geom = geom_of(collar);
    int unsigned bound = bound_of(window);
    int unsigned words;
    int unsigned position;
    bit timed;

    // Only this memory may have left functional mode
    for (int c = 0; c < COLLARS; c++) begin
      if (c == int'(collar)) continue;
      if (busy_rise[c].size() != 0 || accesses[c].size() != 0)
        error($sformatf("%s: memory %0d entered test mode in the window of memory %0d", label,
                        FIRST_MEM + c, FIRST_MEM + collar));
      forget(c);
    end
    if (refused) begin
      refusals++;
      if (busy_rise[collar].size() != 0 || accesses[collar].size() != 0)
        error($sformatf("%s: memory %0d entered test mode although refused", label,
                        FIRST_MEM + collar));
      forget(collar);
      return 0;
    end

    // One stay in test mode, inside the bound
    if (busy_rise[collar].size() != 1 || busy_fall[collar].size() != 1) begin
      error($sformatf("%s: memory %0d entered test mode %0d times and left %0d times", label,
                      FIRST_MEM + collar, busy_rise[collar].size(), busy_fall[collar].size()));
    end else begin
      longint length = busy_fall[collar][0] - window_time;
      string key = $sformatf("W %0d, %0d-operation words, bound %0d", window, word_write.size(),
                             bound);
      if (busy_rise[collar][0] <= window_time)
        error($sformatf("%s: func_busy rose at %0d, window time %0d", label, busy_rise[collar][0],
                        window_time));
      if (length > bound)
        error($sformatf("%s: window of %0d cycles, bound %0d", label, length, bound));
      if (int'(bound - length) < worst_margin) worst_margin = int'(bound - length);
      if (!worst_length.exists(key) || length > worst_length[key]) worst_length[key] = length;
    end

    // Whole words from the progress, as many as the rule allows
    words = window_words(collar, window_time, window, timed);
    if (timed) timed_windows++;
    position = 0;
    for (int w = 0; w < words; w++) begin
      if (!check_word(collar, progress[collar] + w, position, label)) break;
    end
    if (position != accesses[collar].size())
      error($sformatf("%s: memory %0d saw %0d operations, expected %0d words of %0d", label,
                      FIRST_MEM + collar, accesses[collar].size(), words, word_write.size()));
    if (issue_times[collar].size() != accesses[collar].size())
      error($sformatf("%s: memory %0d issued %0d operations and saw %0d", label,
                      FIRST_MEM + collar, issue_times[collar].size(), accesses[collar].size()));
    progress[collar] += words;
    if (progress[collar] == word_count(geom)) progress[collar] = 0;
    windows_checked++;
    forget(collar);
    return words;
  endfunction

  // Every event must start at the next unreported fail and cover its count
  function automatic void check_events(string label);
    for (int c = 0; c < COLLARS; c++) begin
      mem_geom_t geom = geom_of(c);
      int unsigned position = 0;
      bit saturated = 0;
      for (int i = 0; i < events[c].size(); i++) begin
        event_t seen = events[c][i];
        if (saturated) begin
          while (position < fails[c].size() &&
                 (to_maddr(geom, fails[c][position].address) != seen.addr ||
                  fails[c][position].element != int'(seen.element)))
            position++;
        end
        if (position >= fails[c].size()) begin
          error($sformatf("%s: memory %0d event %0d has no fail left to report", label,
                          FIRST_MEM + c, i));
          break;
        end
        if (seen.addr != to_maddr(geom, fails[c][position].address) ||
            int'(seen.element) != fails[c][position].element || seen.bg != '0 || seen.count == '0) begin
          error($sformatf("%s: memory %0d event %0d at %s element %0d bg %0d count %0d, expected %s element %0d",
                          label, FIRST_MEM + c, i, address_text(geom, from_maddr(geom, seen.addr)),
                          seen.element, seen.bg, seen.count,
                          address_text(geom, fails[c][position].address),
                          fails[c][position].element));
          break;
        end
        saturated = (seen.count == '1);
        position += int'(seen.count);
      end
      if (!saturated && position != fails[c].size())
        error($sformatf("%s: memory %0d events cover %0d of %0d fails", label, FIRST_MEM + c,
                        position, fails[c].size()));
      if (saturated && position > fails[c].size())
        error($sformatf("%s: memory %0d events cover more than its %0d fails", label,
                        FIRST_MEM + c, fails[c].size()));
      fails[c].delete();
      events[c].delete();
    end
    event_order.delete();
    if (memory_faults != fail_total)
      error($sformatf("%s: %0d MEMORY fault cycles for %0d in-field fails", label, memory_faults,
                      fail_total));
    memory_faults = 0;
    fail_total = 0;
  endfunction

  // Read one log entry through the read-out port
  task automatic diag_read(int unsigned collar, int unsigned from, output diag_rsp_t rsp);
    job_if.dreq_valid  <= 1'b1;
    job_if.dreq.collar <= COLLAR_W'(collar);
    job_if.dreq.from   <= LOG_AW'(from);
    do @(posedge clk); while (!job_if.dreq_ready);
    job_if.dreq_valid <= 1'b0;
    job_if.drsp_ready <= 1'b1;
    do @(posedge clk); while (!job_if.drsp_valid);
    rsp = job_if.drsp;
    job_if.drsp_ready <= 1'b0;
  endtask

  // The log keeps every in-field fail, merged by address
  task automatic check_log(int unsigned collar);
    int unsigned indices[$];
    diag_rsp_t rsp;
    int unsigned from = 0;
    mem_geom_t geom = geom_of(collar);
    expected_log.indices_of(collar, indices);
    foreach (indices[i]) begin
      ref_entry_t entry = expected_log.entries[indices[i]];
      diag_read(collar, from, rsp);
      if (!rsp.found || rsp.index != LOG_AW'(indices[i]) ||
          rsp.entry.addr != to_maddr(geom, entry.address) || rsp.entry.map != entry.map ||
          int'(rsp.entry.count) != entry.count || int'(rsp.entry.element) != entry.element) begin
        error($sformatf("log of memory %0d, index %0d: found %0d index %0d count %0d, expected count %0d",
                        FIRST_MEM + collar, indices[i], rsp.found, rsp.index, rsp.entry.count,
                        entry.count));
        return;
      end
      from = indices[i] + 1;
    end
    if (int'(rsp.overflow) != int'(expected_log.overflow(collar)) && indices.size() != 0)
      error($sformatf("log of memory %0d: overflow %0d", FIRST_MEM + collar, rsp.overflow));
    $display("[%0d] log of memory %0d: %0d entries match", cycle, FIRST_MEM + collar,
             indices.size());
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  function automatic void reset_memory(int unsigned collar, longint unsigned seed);
    memories[collar].clear_faults();
    sram_registry[FIRST_MEM+collar].clear_faults();
    memories[collar].fill(seed);
    sram_registry[FIRST_MEM+collar].fill(seed);
  endfunction

  function automatic void inject(int unsigned collar, fault_t fault);
    if (memories[collar].inject(fault)) sram_registry[FIRST_MEM+collar].inject(fault);
  endfunction

  // Run windows from one frame and check each against the model
  task automatic run_windows(string label, int unsigned window, int unsigned period,
                             longint first_offset, int unsigned count, traffic_e plan[$]);
    longint arrival;
    longint first;
    longint window_time;
    int unsigned pointer = 0;
    int unsigned bound = bound_of(window);
    string counts = "";
    foreach (progress[c]) progress[c] = 0;
    send_infield(window, period, first_offset, arrival, first);
    window_time = first_window(first, period, arrival);
    $display("[%0d] %s: frame at %0d, first %0d, first window at %0d, W %0d, period %0d", cycle,
             label, arrival, first, window_time, window, period);
    for (int unsigned k = 0; k < count; k++) begin
      traffic_e traffic = (k < plan.size()) ? plan[k] : TRAFFIC_NONE;
      while (!compare_of(pointer)) pointer = (pointer + 1) % COLLARS;
      case (traffic)
        TRAFFIC_BURST: begin
          automatic int unsigned collar = pointer;
          automatic longint start = window_time - 3;
          automatic int unsigned length = 2 + $urandom_range(16);
          fork
            functional_request(collar, start, length);
          join_none
        end
        TRAFFIC_REFUSE: begin
          automatic int unsigned collar = pointer;
          automatic longint start = window_time - 3;
          fork
            functional_request(collar, start, ENTER_WAIT + 60);
          join_none
        end
        default: ;
      endcase
      wait_time(window_time + bound + 4);
      counts = {counts, $sformatf(" %0d", check_window(pointer, window_time, window,
                                                       traffic == TRAFFIC_REFUSE,
                                                       $sformatf("%s, window %0d", label, k)))};
      pointer = (pointer + 1) % COLLARS;
      window_time += period;
    end
    $display("[%0d] %s: words per window%s", cycle, label, counts);

    // End the mode between two windows and check that none follows
    pulse_stop();
    wait_time(window_time + bound + 4);
    for (int c = 0; c < COLLARS; c++) begin
      if (busy_rise[c].size() != 0) error($sformatf("%s: window after the stop", label));
      forget(c);
    end
  endtask

  // Several rounds over every memory with stuck bits, refusals and late grants
  task automatic scenario_rounds();
    traffic_e plan[$];
    for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + c);
    inject(1, stuck_at(word_address(geom_of(1), 3), 5, 1'b1));
    inject(1, stuck_at(word_address(geom_of(1), 40), 0, 1'b0));
    inject(3, stuck_at(word_address(geom_of(3), 0), 2, 1'b0));
    inject(3, stuck_at(word_address(geom_of(3), 255), 7, 1'b1));
    inject(3, stuck_at(word_address(geom_of(3), 30), 1, 1'b1));
    for (int k = 0; k < 30; k++) begin
      if (k == 3 || k == 17) plan.push_back(TRAFFIC_REFUSE);
      else if (k == 9 || k == 12 || $urandom_range(4) == 0) plan.push_back(TRAFFIC_BURST);
      else plan.push_back(TRAFFIC_NONE);
    end
    ready_percent = 50;
    run_windows("rounds", 260, 3000, INFIELD_START_DELAY, 72, plan);
    ready_percent = 100;
    repeat (20) @(posedge clk);
    check_events("rounds");
  endtask

  // A frame late by several periods, windows of one word
  task automatic scenario_late();
    traffic_e plan[$];
    for (int k = 0; k < 20; k++) plan.push_back((k % 3 == 1) ? TRAFFIC_BURST : TRAFFIC_NONE);
    ready_percent = 30;
    run_windows("late frame", 9, 240, -1000, 20, plan);
    run_windows("frame just in time", 9, 240, 7, 4, plan);
    run_windows("frame one cycle too late", 9, 240, 6, 4, plan);
    ready_percent = 100;
    repeat (20) @(posedge clk);
    check_events("late frame");
  endtask

  // Stop at points across a window, then check the contents and that no window follows
  task automatic scenario_stop();
    int unsigned offsets[$] = '{3, 9, 30, 31 + $urandom_range(40), 100 + $urandom_range(100),
                                200 + $urandom_range(300), 400 + $urandom_range(150)};
    mem_geom_t geom = geom_of(0);
    word_t snapshot[];
    snapshot = new[address_span(geom)];
    foreach (offsets[i]) begin
      longint arrival;
      longint first;
      longint window_time;
      longint stop_time;
      reset_memory(0, SEED + 100 + i);
      foreach (snapshot[a]) snapshot[a] = sram_registry[FIRST_MEM].peek(a);
      send_infield(260, 3000, 100, arrival, first);
      window_time = first_window(first, 3000, arrival);
      wait_time(window_time + offsets[i]);
      stop_time = now;
      pulse_stop();
      wait_time(stop_time + STOP_LIMIT);
      if (func_busy != '0) error($sformatf("stop %0d: still in test mode after %0d cycles", i,
                                           STOP_LIMIT));
      wait_time(window_time + 3000 + bound_of(260) + 4);
      for (int c = 0; c < COLLARS; c++) begin
        if (c != 0 && busy_rise[c].size() != 0) error($sformatf("stop %0d: window after the stop", i));
        forget(c);
      end
      foreach (snapshot[a]) begin
        if (address_valid(geom, a) && sram_registry[FIRST_MEM].peek(a) != snapshot[a]) begin
          error($sformatf("stop %0d at window cycle %0d: word %s changed", i, offsets[i],
                          address_text(geom, a)));
          break;
        end
      end
      $display("[%0d] stop %0d, %0d cycles into the window: contents kept", cycle, i, offsets[i]);
    end
  endtask

  // rst_n at points across a window: the collar restores the word and no window follows
  task automatic scenario_reset();
    mem_geom_t geom = geom_of(3);
    word_t snapshot[];
    snapshot = new[address_span(geom)];
    for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + 400 + c);
    for (int i = 0; i < 8; i++) begin
      longint arrival;
      longint first;
      longint window_time;
      int unsigned offset;
      reset_memory(3, SEED + 410 + i);
      foreach (snapshot[a]) snapshot[a] = sram_registry[FIRST_MEM+3].peek(a);
      send_infield(260, 3000, 100, arrival, first);
      window_time = first_window(first, 3000, arrival);

      // Let the first three windows pass, then reset inside the fourth
      wait_time(window_time + 3 * 3000 - 10);
      offset = 20 + i * 9 + $urandom_range(8);
      wait_time(window_time + 3 * 3000 + offset);
      rst_n <= 1'b0;
      repeat (2 + $urandom_range(1)) @(posedge clk);
      rst_n <= 1'b1;
      in_field = 1'b0;
      expected_log.clear();
      repeat (4) @(posedge clk);
      if (func_busy != '0) error($sformatf("reset %0d: still in test mode after the reset", i));
      for (int c = 0; c < COLLARS; c++) begin
        forget(c);
      end
      repeat (3000 + bound_of(260)) @(posedge clk);
      for (int c = 0; c < COLLARS; c++) begin
        if (busy_rise[c].size() != 0) error($sformatf("reset %0d: window after the reset", i));
        forget(c);
      end
      foreach (snapshot[a]) begin
        if (address_valid(geom, a) && sram_registry[FIRST_MEM+3].peek(a) != snapshot[a]) begin
          error($sformatf("reset %0d at window cycle %0d: word %s changed", i, offset,
                          address_text(geom, a)));
          break;
        end
      end
      $display("[%0d] reset %0d, %0d cycles into a window of memory %0d: contents kept", cycle, i,
               offset, FIRST_MEM + 3);
    end
  endtask

  // Many fails on one memory while the node takes no event, so the count saturates
  task automatic scenario_saturate();
    traffic_e plan[$];
    mem_geom_t geom = geom_of(0);
    for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + 200 + c);
    for (int w = 0; w < 132; w++) inject(0, stuck_at(word_address(geom, w), w % geom.width, w % 2));
    ready_percent = 0;
    run_windows("saturation", 600, 3200, 200, 9, plan);
    if (events[0].size() != 0) error("saturation: an event left while ready was low");
    ready_percent = 100;
    repeat (20) @(posedge clk);
    if (events[0].size() != 2 || events[0][0].count != 8'd1 || events[0][1].count != 8'd255)
      error($sformatf("saturation: %0d events on memory 0", events[0].size()));
    check_events("saturation");
  endtask

  // Pending events on memories 4, 6 and 1 while the node takes none. Memory 4
  // fails first, so its event is offered, and memory 1 fails only in its second
  // window, after memory 6. Round robin after memory 4 must send memory 6 before
  // memory 1, which needs the search to wrap past the top.
  task automatic scenario_order();
    traffic_e plan[$];
    int first_seen[COLLARS];
    string order;
    for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + 600 + c);
    inject(4, stuck_at(word_address(geom_of(4), 0), 3, 1'b1));
    inject(4, stuck_at(word_address(geom_of(4), 1), 9, 1'b0));
    inject(6, stuck_at(word_address(geom_of(6), 0), 20, 1'b1));
    inject(1, stuck_at(word_address(geom_of(1), 40), 50, 1'b0));
    ready_percent = 0;
    run_windows("event order", 260, 3000, 200, 9, plan);
    foreach (events[c])
      if (events[c].size() != 0) error("event order: an event left while ready was low");
    if (fails[4].size() < 2 || fails[6].size() == 0 || fails[1].size() == 0)
      error($sformatf("event order: %0d, %0d and %0d fails on memories 4, 6 and 1",
                      fails[4].size(), fails[6].size(), fails[1].size()));

    // Take every event, then compare the order of first events
    ready_percent = 100;
    repeat (40) @(posedge clk);
    foreach (first_seen[c]) first_seen[c] = -1;
    order = "";
    foreach (event_order[i]) begin
      order = {order, $sformatf(" %0d", FIRST_MEM + event_order[i])};
      if (first_seen[event_order[i]] < 0) first_seen[event_order[i]] = i;
    end
    $display("[%0d] event order: memories%s", cycle, order);
    if (event_order.size() == 0 || event_order[0] != 4 || first_seen[6] < 0 || first_seen[1] < 0 ||
        first_seen[6] > first_seen[1])
      error($sformatf("event order: memories%s, expected 4 first and 6 before 1", order));
    check_events("event order");
  endtask

  // User algorithms from the microcode store: one that the operation count
  // ends, and one of short words that the cycle rule ends
  task automatic write_ucode(int unsigned entry, instr_t instr);
    job_if.ucode_valid <= 1'b1;
    job_if.ucode.entry <= UCODE_AW'(entry);
    job_if.ucode.instr <= instr;
    @(posedge clk);
    job_if.ucode_valid <= 1'b0;
  endtask

  task automatic scenario_user();
    traffic_e plan[$];
    algorithm_t three;
    algorithm_t short_word;
    instr_t element;
    element = march_element(ORD_UP, "r0w1");
    three.push_back(element);
    write_ucode(4, element);
    element = march_element(ORD_DOWN, "r1");
    three.push_back(element);
    write_ucode(5, element);
    element = march_element(ORD_UP, "w0r0");
    element.last = 1'b1;
    three.push_back(element);
    write_ucode(6, element);
    element = march_element(ORD_UP, "r0w0");
    element.last = 1'b1;
    short_word.push_back(element);
    write_ucode(12, element);
    for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + 300 + c);
    inject(2, stuck_at(word_address(geom_of(2), 7), 3, 1'b1));
    inject(6, stuck_at(word_address(geom_of(6), 2), 38, 1'b0));
    ready_percent = 60;
    use_algorithm(ALG_USER, 4, three);
    run_windows("user algorithm", 50, 700, 300, 12, plan);
    use_algorithm(ALG_USER, 12, short_word);
    run_windows("short words", 200, 1200, 300, 10, plan);
    use_algorithm(ALG_TRANSPARENT, 0, rom_algorithm(ALG_TRANSPARENT));
    ready_percent = 100;
    repeat (20) @(posedge clk);
    check_events("user algorithms");
  endtask

  // Transparent words of one to four operations, with and without writes and
  // with elements of one operation
  localparam int unsigned WORD_SHAPES = 7;

  function automatic void word_shape(int unsigned shape, ref string elements[$]);
    case (shape)
      0: elements = '{"r0"};
      1: elements = '{"r0w0"};
      2: elements = '{"r0", "r0"};
      3: elements = '{"r0w1w0"};
      4: elements = '{"r0w1", "w0"};
      5: elements = '{"r0w1", "r1w0"};
      default: elements = '{"r0", "w1r1", "w0"};
    endcase
  endfunction

  // Write a user algorithm from an entry on, one entry a cycle, and take its
  // words. The write enable falls once after the last entry, because with
  // back-to-back single writes the second entry was lost in Verilator.
  task automatic load_user(int unsigned entry, string elements[$]);
    algorithm_t algorithm;
    instr_t element;
    foreach (elements[e]) begin
      element = march_element((e % 2) ? ORD_DOWN : ORD_UP, elements[e]);
      element.last = (e + 1 == elements.size());
      algorithm.push_back(element);
      job_if.ucode_valid <= 1'b1;
      job_if.ucode.entry <= UCODE_AW'(entry + e);
      job_if.ucode.instr <= element;
      @(posedge clk);
    end
    job_if.ucode_valid <= 1'b0;
    use_algorithm(ALG_USER, entry, algorithm);
  endtask

  // Every word shape in windows of one word, of several words and of the
  // largest W, with periods just long enough for the bound
  task automatic scenario_word_sizes();
    int unsigned largest = (1 << WINDOW_W) - 1;
    for (int unsigned shape = 0; shape < WORD_SHAPES; shape++) begin
      string elements[$];
      traffic_e plan[$];
      int unsigned ops;
      int unsigned several;
      string name;
      word_shape(shape, elements);
      load_user(16 + shape, elements);
      ops = word_write.size();
      name = $sformatf("%0d-operation words", ops);
      foreach (elements[e]) name = {name, " ", elements[e]};
      several = ops * (3 + $urandom_range(5)) + $urandom_range(ops - 1);
      for (int c = 0; c < COLLARS; c++) reset_memory(c, SEED + 500 + 8 * shape + c);
      inject(0, stuck_at(word_address(geom_of(0), 2), 6, 1'b1));
      inject(1, stuck_at(word_address(geom_of(1), 9), 0, 1'b0));
      for (int k = 0; k < 6; k++) plan.push_back(($urandom_range(2) == 0) ? TRAFFIC_BURST : TRAFFIC_NONE);
      ready_percent = 70;
      run_windows({name, ", one word"}, ops, 2 * bound_of(ops) + 64, 300, 4, plan);
      run_windows({name, ", several words"}, several, 2 * bound_of(several) + 64, 300, 6, plan);
      run_windows({name, ", largest window"}, largest, 2 * bound_of(largest) + 64, 300, 5, plan);
      ready_percent = 100;
      repeat (20) @(posedge clk);
      check_events(name);
    end
    use_algorithm(ALG_TRANSPARENT, 0, rom_algorithm(ALG_TRANSPARENT));
  endtask

  initial begin
    errors = 0;
    timed_windows = 0;
    windows_checked = 0;
    words_checked = 0;
    refusals = 0;
    memory_faults = 0;
    fail_total = 0;
    worst_margin = 1 << 30;
    ready_percent = 100;
    in_field = 1'b0;
    expected_log = new();
    for (int c = 0; c < COLLARS; c++) memories[c] = new(geom_of(c));
    use_algorithm(ALG_TRANSPARENT, 0, rom_algorithm(ALG_TRANSPARENT));

    // The memories see random enables until the first reset edge
    foreach (sram_registry[m]) sram_registry[m].quiet = 1'b1;
    rst_n = 1'b0;
    por_n = 1'b0;
    func_req = '0;
    func_we = '0;
    func_addr = '0;
    func_wdata = '0;
    job_if.job_valid = 1'b0;
    job_if.job = '0;
    job_if.res_ready = 1'b0;
    job_if.dreq_valid = 1'b0;
    job_if.dreq = '0;
    job_if.drsp_ready = 1'b0;
    job_if.ucode_valid = 1'b0;
    job_if.ucode = '0;
    job_if.infield_valid = 1'b0;
    job_if.infield = '0;
    job_if.sig_valid = 1'b0;
    job_if.sig = '0;
    job_if.sreq_valid = 1'b0;
    job_if.sreq = '0;
    job_if.srsp_ready = 1'b0;
    job_if.stop = 1'b0;
    repeat (4) @(posedge clk);
    por_n <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (sram_registry[m]) begin
      sram_registry[m].quiet  = 1'b0;
      sram_registry[m].errors = 0;
    end
    $display("[%0d] reset released", cycle);

    scenario_rounds();
    scenario_late();
    scenario_stop();
    scenario_reset();
    scenario_saturate();
    scenario_user();
    scenario_word_sizes();
    scenario_order();
    for (int c = 0; c < COLLARS; c++) check_log(c);

    foreach (sram_registry[m]) begin
      if (sram_registry[m].errors != 0) error($sformatf("memory model %0d flagged errors", m));
    end
    $display("[%0d] %0d windows, %0d refused, %0d ended by the cycle rule, %0d words checked",
             cycle, windows_checked, refusals, timed_windows, words_checked);
    $display("window bound: smallest margin %0d cycles", worst_margin);
    foreach (worst_length[key])
      $display("window bound: %s, longest window %0d cycles", key, worst_length[key]);
    if (errors != 0) $fatal(1, "FAIL tb_group_infield: %0d errors", errors);
    $display("PASS tb_group_infield");
    $finish;
  end

endmodule
