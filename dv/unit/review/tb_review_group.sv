// Group datapath review testbench

module tb_review_group;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import nmb_ref_pkg::*;

  localparam int unsigned COLLARS = COLLARS_PER_GROUP;
  localparam int unsigned GROUPS = NUM_GROUPS;
  localparam int unsigned MEMS = NUM_MEMS;
  localparam longint unsigned SEED = 64'h7265_7669_6577;
  localparam int unsigned ANSWER_BOUND = 2000;

  typedef struct {
    longint cycle;
    bit     write;
    int     address;
    word_t  data;
  } access_t;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    por_n;
  longint                                  cycle;

  // Node side of every group
  logic        [GROUPS-1:0]                job_valid;
  job_t                                    job           [GROUPS];
  logic        [GROUPS-1:0]                job_ready;
  logic        [GROUPS-1:0]                res_valid;
  jres_t                                   res           [GROUPS];
  logic        [GROUPS-1:0]                res_ready;
  logic        [GROUPS-1:0]                dreq_valid;
  diag_req_t                               dreq          [GROUPS];
  logic        [GROUPS-1:0]                dreq_ready;
  logic        [GROUPS-1:0]                drsp_valid;
  diag_rsp_t                               drsp          [GROUPS];
  logic        [GROUPS-1:0]                drsp_ready;
  logic        [GROUPS-1:0]                ucode_valid;
  ucode_wr_t                               ucode         [GROUPS];
  logic        [GROUPS-1:0]                stop;
  logic        [GROUPS-1:0]                idle;
  logic        [GROUPS-1:0]                chain_capture;
  logic        [GROUPS-1:0]                chain_shift;
  logic        [GROUPS-1:0]                chain_update;
  logic        [GROUPS-1:0]                chain_in;
  logic        [GROUPS-1:0]                chain_out;
  logic        [GROUPS-1:0]                enter_on_bus;
  logic        [      23:0]                watchdog;
  fault_e                                  fault_line    [GROUPS];
  int unsigned                             faults_seen   [GROUPS] [1<<FAULT_W];

  // Memory side of every collar
  logic        [  MEMS-1:0]                func_req;
  logic        [  MEMS-1:0]                func_we;
  logic        [  MEMS-1:0][   ADDR_W-1:0] func_addr;
  logic        [  MEMS-1:0][MAX_WIDTH-1:0] func_wdata;
  logic        [  MEMS-1:0][MAX_WIDTH-1:0] func_rdata;
  logic        [  MEMS-1:0]                func_busy;
  logic        [  MEMS-1:0]                mem_ce;
  logic        [  MEMS-1:0]                mem_we;
  logic        [  MEMS-1:0][   ADDR_W-1:0] mem_addr;
  logic        [  MEMS-1:0][MAX_WIDTH-1:0] mem_wdata;
  logic        [  MEMS-1:0][MAX_WIDTH-1:0] mem_rdata;

  // Records of the monitors
  access_t                                 accesses      [  MEMS] [          $];
  longint                                  served        [  MEMS] [          $];

  // Reference state
  ref_memory                               memories      [  MEMS];
  fail_log                                 expected_log  [GROUPS];
  instr_t                                  ucode_image   [GROUPS] [UCODE_DEPTH];
  bit                                      ucode_written [GROUPS] [UCODE_DEPTH];
  repair_t                                 repair_image  [  MEMS];
  repair_t                                 repair_held   [  MEMS];

  // Functional masters: request in the listed cycles, held while busy
  longint                                  func_plan     [  MEMS] [          $];
  bit                                      monitors_on;
  int unsigned                             errors;
  int unsigned                             checks;
  string                                   scenario;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Groups, collars and memories
  // ---------------------------------------------------------------------------

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    nmb_job_if job_if ();
    nmb_tbus_if tbus ();
    nmb_rbus_if rbus[COLLARS] ();
    logic [COLLARS:0] chain;

    assign job_if.job_valid   = job_valid[g];
    assign job_if.job         = job[g];
    assign job_if.res_ready   = res_ready[g];
    assign job_if.dreq_valid  = dreq_valid[g];
    assign job_if.dreq        = dreq[g];
    assign job_if.drsp_ready  = drsp_ready[g];
    assign job_if.ucode_valid = ucode_valid[g];
    assign job_if.ucode       = ucode[g];
    assign job_if.stop        = stop[g];

    // No in-field mode here
    assign job_if.infield_valid = 1'b0;
    assign job_if.infield       = '0;
    assign job_if.evt_ready     = 1'b1;

    // No signature traffic here
    assign job_if.sig_valid  = 1'b0;
    assign job_if.sig        = '0;
    assign job_if.sreq_valid = 1'b0;
    assign job_if.sreq       = '0;
    assign job_if.srsp_ready = 1'b0;
    assign job_ready[g]       = job_if.job_ready;
    assign res_valid[g]       = job_if.res_valid;
    assign res[g]             = job_if.res;
    assign dreq_ready[g]      = job_if.dreq_ready;
    assign drsp_valid[g]      = job_if.drsp_valid;
    assign drsp[g]            = job_if.drsp;
    assign idle[g]            = job_if.idle;
    assign chain[0]           = chain_in[g];
    assign chain_out[g]       = chain[COLLARS];
    assign enter_on_bus[g]    = (tbus.valid === 1'b1) && (tbus.op == TOP_ENTER);

    logic [GROUPS-1:0][FAULT_W-1:0] fault_out;

    assign fault_line[g] = fault_e'(fault_out[g]);

    nmb_group #(
        .GROUP(g)
    ) u_group (
        .clk      (clk),
        .rst_n    (rst_n),
        .march_rst_n(rst_n),
        .march_shadow_rst_n(rst_n),
        .job      (job_if.group),
        .tbus     (tbus.group),
        .rbus     (rbus),
        .watchdog (watchdog),
        .fault_in ('0),
        .link_error(1'b0),
        .fault_out(fault_out)
    );

    // Count the faults that the group reports
    always @(posedge clk) begin
      if (rst_n === 1'b1 && fault_line[g] != FAULT_NONE) faults_seen[g][fault_line[g]]++;
    end

    for (genvar c = 0; c < COLLARS; c++) begin : g_mem
      localparam int unsigned M = g * COLLARS + c;
      logic [SPARE_ROWS-1:0] rep_row_en;
      logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr;
      logic [SPARE_COLS-1:0] rep_col_en;
      logic [SPARE_COLS-1:0][BIT_W-1:0] rep_col_bit;

      nmb_collar #(
          .MEM(M)
      ) u_collar (
          .clk          (clk),
          .rst_n        (rst_n),
          .por_n        (por_n),
          .tbus         (tbus.collar),
          .rbus         (rbus[c].collar),
          .func_req     (func_req[M]),
          .func_we      (func_we[M]),
          .func_addr    (func_addr[M]),
          .func_wdata   (func_wdata[M]),
          .func_rdata   (func_rdata[M]),
          .func_busy    (func_busy[M]),
          .mem_ce       (mem_ce[M]),
          .mem_we       (mem_we[M]),
          .mem_addr     (mem_addr[M]),
          .mem_wdata    (mem_wdata[M]),
          .mem_rdata    (mem_rdata[M]),
          .rep_row_en   (rep_row_en),
          .rep_row_addr (rep_row_addr),
          .rep_col_en   (rep_col_en),
          .rep_col_bit  (rep_col_bit),
          .chain_capture(chain_capture[g]),
          .chain_shift  (chain_shift[g]),
          .chain_update (chain_update[g]),
          .chain_in     (chain[c]),
          .chain_out    (chain[c+1])
      );

      nmb_sram_model #(
          .MEM(M)
      ) u_sram (
          .clk         (clk),
          .mem_ce      (mem_ce[M]),
          .mem_we      (mem_we[M]),
          .mem_addr    (mem_addr[M]),
          .mem_wdata   (mem_wdata[M]),
          .mem_rdata   (mem_rdata[M]),
          .rep_row_en  (rep_row_en),
          .rep_row_addr(rep_row_addr),
          .rep_col_en  (rep_col_en),
          .rep_col_bit (rep_col_bit)
      );

      // Record test accesses at the memory port and served functional requests
      always @(posedge clk) begin
        if (func_busy[M] === 1'b1 && mem_ce[M] === 1'b1) begin
          access_t access;
          access.cycle   = cycle;
          access.write   = mem_we[M];
          access.address = int'(mem_addr[M]);
          access.data    = mem_wdata[M];
          accesses[M].push_back(access);
        end
        if (func_req[M] === 1'b1 && func_busy[M] === 1'b0) served[M].push_back(cycle);
      end

      // Drive the functional master from its plan, holding a request while busy
      always @(posedge clk) begin
        logic want;
        want = 1'b0;
        while (func_plan[M].size() > 0 && func_plan[M][0] < cycle + 1)
        void'(func_plan[M].pop_front());
        if (func_plan[M].size() > 0 && func_plan[M][0] == cycle + 1) want = 1'b1;
        if (func_req[M] === 1'b1 && func_busy[M] === 1'b1) want = 1'b1;
        func_req[M] <= want;
      end
    end
  end

  assign func_we    = '0;
  assign func_addr  = '0;
  assign func_wdata = '0;

  // ---------------------------------------------------------------------------
  // Invariants seen at the ports
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (monitors_on && rst_n === 1'b1 && por_n === 1'b1) begin
      for (int g = 0; g < GROUPS; g++) begin
        int busy_count;
        busy_count = 0;
        for (int c = 0; c < COLLARS; c++) if (func_busy[g*COLLARS+c] === 1'b1) busy_count++;
        if (busy_count > 1)
          error($sformatf("group %0d holds %0d collars in test mode", g, busy_count));
        if (idle[g] === 1'b1 && busy_count != 0)
          error($sformatf("group %0d reports idle with a collar in test mode", g));
        if (res_valid[g] === 1'b1 && busy_count != 0)
          error($sformatf("group %0d offers a result with a collar in test mode", g));
      end
    end
  end

  initial begin
    int unsigned limit;
    limit = 6_000_000;
    void'($value$plusargs("timeout=%d", limit));
    repeat (limit) @(posedge clk);
    $display("FAIL tb_review_group %s: time-out after %0d cycles", scenario, limit);
    $fatal(1, "FAIL tb_review_group: time-out");
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Memories and faults
  // ---------------------------------------------------------------------------

  function automatic int unsigned faults_reported(int unsigned g);
    int unsigned total = 0;
    foreach (faults_seen[g][code]) total += faults_seen[g][code];
    return total;
  endfunction

  function automatic void clear_faults();
    foreach (faults_seen[g, code]) faults_seen[g][code] = 0;
  endfunction

  function automatic int unsigned mem_of(int unsigned group, int unsigned collar);
    return group * COLLARS + collar;
  endfunction

  function automatic mem_geom_t geom_of(int unsigned mem);
    return cfg_geom(mem);
  endfunction

  function automatic int unsigned last_address(mem_geom_t geom);
    addr_fields_t fields;
    fields.bank = (1 << geom.bank_bits) - 1;
    fields.row  = geom.rows - 1;
    fields.col  = (1 << geom.col_bits) - 1;
    return pack_address(geom, fields);
  endfunction

  function automatic void inject(int unsigned mem, fault_t fault);
    if (memories[mem].inject(fault)) begin
      sram_registry[mem].inject(fault);
      $display("[%0d]   memory %0d: %s", cycle, mem, fault_text(geom_of(mem), fault));
    end
  endfunction

  function automatic void reset_memory(int unsigned mem, longint unsigned seed);
    memories[mem].clear_faults();
    sram_registry[mem].clear_faults();
    memories[mem].fill(seed);
    sram_registry[mem].fill(seed);
  endfunction

  // Stuck cells at the first and last word, which a direction turn reads twice
  function automatic void inject_corners(int unsigned mem, prng random);
    mem_geom_t geom = geom_of(mem);
    inject(mem, stuck_at(0, random.below(geom.width), 1'b1));
    inject(mem, stuck_at(last_address(geom), geom.width - 1, 1'b0));
  endfunction

  // ---------------------------------------------------------------------------
  // Node side
  // ---------------------------------------------------------------------------

  function automatic job_t make_job(int unsigned collar, alg_e alg, int unsigned start,
                                    logic [NUM_BG-1:0] bg_mask, int unsigned pause, bit clear_log);
    job_t j;
    j           = '0;
    j.collar    = COLLAR_W'(collar);
    j.alg       = alg;
    j.start     = UCODE_AW'(start);
    j.bg_mask   = bg_mask;
    j.pause     = PAUSE_W'(pause);
    j.clear_log = clear_log;
    return j;
  endfunction

  // Offer a job and return the cycle in which it was taken
  task automatic send_job(int unsigned g, job_t j, output longint taken);
    job_valid[g] <= 1'b1;
    job[g]       <= j;
    do @(posedge clk); while (!(job_ready[g] === 1'b1));
    taken = cycle;
    job_valid[g] <= 1'b0;
  endtask

  // Wait for the result, failing instead of hanging when none comes
  task automatic take_result(int unsigned g, output jres_t r, output bit arrived,
                             input int unsigned bound = 0);
    longint start;
    start   = cycle;
    arrived = 1'b0;
    res_ready[g] <= 1'b1;
    forever begin
      @(posedge clk);
      if (res_valid[g] === 1'b1) begin
        r = res[g];
        arrived = 1'b1;
        break;
      end
      if (bound != 0 && cycle - start > bound) break;
    end
    res_ready[g] <= 1'b0;
  endtask

  task automatic diag_read(int unsigned g, int unsigned collar, int unsigned from,
                           output diag_rsp_t rsp, output bit answered);
    longint start;
    dreq_valid[g]  <= 1'b1;
    dreq[g].collar <= COLLAR_W'(collar);
    dreq[g].from   <= LOG_AW'(from);
    do @(posedge clk); while (!(dreq_ready[g] === 1'b1));
    dreq_valid[g] <= 1'b0;
    drsp_ready[g] <= 1'b1;
    start = cycle;
    answered = 1'b0;
    forever begin
      @(posedge clk);
      if (drsp_valid[g] === 1'b1) begin
        rsp = drsp[g];
        answered = 1'b1;
        break;
      end
      if (cycle - start > ANSWER_BOUND) break;
    end
    drsp_ready[g] <= 1'b0;
  endtask

  task automatic write_ucode(int unsigned g, int unsigned entry, instr_t instr);
    ucode_valid[g] <= 1'b1;
    ucode[g].entry <= UCODE_AW'(entry);
    ucode[g].instr <= instr;
    @(posedge clk);
    ucode_valid[g] <= 1'b0;
    ucode_image[g][entry]   = instr;
    ucode_written[g][entry] = 1'b1;
  endtask

  // Raise stop in one cycle, counted as the monitors count
  task automatic stop_in_cycle(int unsigned g, longint target);
    if (cycle + 1 > target) error($sformatf("stop for cycle %0d scheduled late", target));
    while (cycle + 1 < target) @(posedge clk);
    stop[g] <= 1'b1;
    @(posedge clk);
    stop[g] <= 1'b0;
  endtask

  // Load the repair registers of one group through its chain, reading the
  // registers they replace back from its end
  task automatic load_repairs(int unsigned g);
    chain_capture[g] <= 1'b1;
    @(posedge clk);
    chain_capture[g] <= 1'b0;
    for (int c = COLLARS - 1; c >= 0; c--) begin
      logic [REPAIR_W-1:0] bits;
      logic [REPAIR_W-1:0] held;
      bits = repair_image[mem_of(g, c)];
      held = repair_held[mem_of(g, c)];
      for (int b = 0; b < REPAIR_W; b++) begin
        chain_in[g]    <= bits[b];
        chain_shift[g] <= 1'b1;
        @(posedge clk);
        checks++;
        if (chain_out[g] !== held[b])
          error($sformatf(
                "chain of group %0d: bit %0d of collar %0d read back as %b", g, b, c, chain_out[g]
                ));
      end
    end
    chain_shift[g]  <= 1'b0;
    chain_update[g] <= 1'b1;
    @(posedge clk);
    chain_update[g] <= 1'b0;
    @(posedge clk);
    for (int c = 0; c < COLLARS; c++) begin
      int unsigned m = mem_of(g, c);
      memories[m].set_repair(port_from_repair(repair_image[m]));
      repair_held[m] = repair_image[m];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks against the reference
  // ---------------------------------------------------------------------------

  // Walk one memory's log entries and compare them with the reference log
  task automatic check_log(int unsigned g, int unsigned collar, string label);
    int unsigned indices[$];
    diag_rsp_t rsp;
    bit answered;
    int unsigned from;
    mem_geom_t geom = geom_of(mem_of(g, collar));
    expected_log[g].indices_of(collar, indices);
    from = 0;
    foreach (indices[i]) begin
      ref_entry_t entry = expected_log[g].entries[indices[i]];
      diag_read(g, collar, from, rsp, answered);
      checks++;
      if (!answered) begin
        error($sformatf("%s: no log answer", label));
        return;
      end
      if (!rsp.found || rsp.index != LOG_AW'(indices[i]) || int'(rsp.entry.collar) != collar ||
          rsp.entry.addr != to_maddr(
              geom, entry.address
          ) || rsp.entry.map != entry.map || int'(rsp.entry.count) != entry.count ||
              int'(rsp.entry.element) != entry.element || int'(rsp.entry.bg) != entry.bg) begin
        error($sformatf(
              "%s: log index %0d gave found %0d index %0d addr %s map %0h count %0d element %0d bg %0d, expected addr %s map %0h count %0d element %0d bg %0d",
              label,
              indices[i],
              rsp.found,
              rsp.index,
              address_text(
                  geom, from_maddr(geom, rsp.entry.addr)
              ),
              rsp.entry.map,
              rsp.entry.count,
              rsp.entry.element,
              rsp.entry.bg,
              address_text(
                  geom, entry.address
              ),
              entry.map,
              entry.count,
              entry.element,
              entry.bg
              ));
        return;
      end
      from = indices[i] + 1;
    end
    if (from < LOG_DEPTH) begin
      diag_read(g, collar, from, rsp, answered);
      checks++;
      if (!answered) error($sformatf("%s: no log answer", label));
      else if (rsp.found)
        error($sformatf(
              "%s: extra log entry at index %0d count %0d", label, rsp.index, rsp.entry.count));
    end
  endtask

  // Compare the memory port with the reference stream. Pause gaps are checked
  // when asked: every pause element leaves max(pause, 2) idle cycles.
  function automatic void check_accesses(int unsigned mem, job_stream stream, string label,
                                         bit check_gaps = 1'b0);
    ref_op_t op;
    mem_geom_t geom = geom_of(mem);
    word_t mask = width_mask(geom.width);
    int unsigned position = 0;
    int unsigned pauses_before = 0;
    longint previous = -1;
    int unsigned pause_gap;
    pause_gap = (stream.pause < 2) ? 2 : stream.pause;
    stream.restart();
    while (stream.next(
        op
    )) begin
      access_t access;
      if (op.kind == REF_PAUSE) begin
        pauses_before++;
        continue;
      end
      if (position >= accesses[mem].size()) begin
        error($sformatf("%s: memory port saw %0d accesses, reference has more", label, position));
        return;
      end
      access = accesses[mem][position];
      checks++;
      if (access.write != (op.kind == REF_WRITE) || access.address != int'(op.address) ||
          (op.kind == REF_WRITE && (access.data & mask) != op.data)) begin
        error($sformatf(
              "%s: access %0d is %s %s data %0h, reference %s %s data %0h",
              label,
              position,
              access.write ? "write" : "read",
              address_text(
                  geom, access.address
              ),
              access.data,
              (op.kind == REF_WRITE) ? "write" : "read",
              address_text(
                  geom, op.address
              ),
              op.data
              ));
        return;
      end

      // Full rate inside the algorithm, and the stated idle time at each pause
      if (previous >= 0) begin
        longint expected_gap = longint'(pauses_before) * pause_gap;
        if (check_gaps || pauses_before == 0) begin
          checks++;
          if (access.cycle - previous - 1 != expected_gap) begin
            error($sformatf(
                  "%s: %0d idle cycles before access %0d (element %0d, %0d pause elements of length %0d), expected %0d",
                  label,
                  access.cycle - previous - 1,
                  position,
                  op.element,
                  pauses_before,
                  stream.pause,
                  expected_gap
                  ));
          end
        end
      end
      previous = access.cycle;
      pauses_before = 0;
      position++;
    end
    if (position != accesses[mem].size())
      error($sformatf(
            "%s: memory port saw %0d accesses, reference %0d", label, accesses[mem].size(), position
            ));
  endfunction

  function automatic algorithm_t algorithm_of(int unsigned g, alg_e alg, int unsigned start);
    return (alg == ALG_USER) ? user_algorithm(ucode_image[g], ucode_written[g], start) :
        rom_algorithm(alg);
  endfunction

  // A passing job keeps the repair it read and is clean. A failing job has a
  // verdict, and keeps every spare that was in use on its line.
  function automatic bit repair_follows(jres_t r, repair_t loaded, bit pass);
    if (pass) return (r.repair == loaded) && (r.verdict == VD_CLEAN);
    if (r.verdict == VD_CLEAN) return 1'b0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (loaded.rows[s].used && (!r.repair.rows[s].used || r.repair.rows[s].row != loaded.rows[s].row))
        return 1'b0;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (loaded.cols[s].used &&
          (!r.repair.cols[s].used || r.repair.cols[s].bit_index != loaded.cols[s].bit_index))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run one job on the group and on the reference, then compare everything
  task automatic run_and_check(int unsigned g, int unsigned collar, alg_e alg, int unsigned start,
                               logic [NUM_BG-1:0] bg_mask, int unsigned pause, bit clear_log,
                               string label, bit check_gaps = 1'b0);
    job_stream stream;
    job_result expected;
    jres_t r;
    bit arrived;
    longint taken;
    int unsigned m = mem_of(g, collar);
    mem_geom_t geom = geom_of(m);
    stream = new(geom, algorithm_of(g, alg, start), int'(bg_mask), pause);
    if (clear_log) expected_log[g].clear();
    expected = run_job(memories[m], stream, collar, expected_log[g]);
    accesses[m].delete();
    $display("[%0d] %s: memory %0d, %0d words, %0d bits, latency %0d", cycle, label, m, word_count(
             geom), geom.width, geom.latency);
    send_job(g, make_job(collar, alg, start, bg_mask, pause, clear_log), taken);
    take_result(g, r, arrived, 0);
    checks++;
    if (r.code != (expected.pass ? JR_PASS : JR_FAIL) || int'(r.collar) != collar ||
        int'(r.fails) != expected.fails || r.overflow != expected.overflow ||
        !repair_follows(
            r, repair_image[m], expected.pass
        )) begin
      error($sformatf(
            "%s: result code %s fails %0d overflow %0d repair %0h, expected %s fails %0d overflow %0d repair %0h",
            label,
            r.code.name(),
            r.fails,
            r.overflow,
            r.repair,
            expected.pass ? "JR_PASS" : "JR_FAIL",
            expected.fails,
            expected.overflow,
            repair_image[m]
            ));
    end
    check_accesses(m, stream, label, check_gaps);
    check_log(g, collar, label);
  endtask

  // Every log of a group is empty
  task automatic check_log_empty(int unsigned g, string label);
    diag_rsp_t rsp;
    bit answered;
    for (int c = 0; c < COLLARS; c++) begin
      diag_read(g, c, 0, rsp, answered);
      checks++;
      if (!answered || rsp.found)
        error($sformatf("%s: collar %0d log not empty (answered %0d)", label, c, answered));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: every geometry of group 1, with repairs loaded
  // ---------------------------------------------------------------------------

  function automatic repair_t random_repair(int unsigned mem, prng random);
    mem_geom_t geom = geom_of(mem);
    repair_t   state;
    state = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      state.rows[s].used = 1'b1;
      state.rows[s].row =
          spare_row_address(random.below(1 << geom.bank_bits), random.below(geom.rows));
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      state.cols[s].used      = 1'b1;
      state.cols[s].bit_index = BIT_W'(random.below(geom.width));
    end
    return state;
  endfunction

  task automatic user_algorithms(int unsigned g);
    instr_t element;

    // Column stripe, column-fast and complement on a down element with four operations
    write_ucode(g, 10, march_element(ORD_EITHER, "w0", PAT_COL, 1'b1, 1'b1));
    write_ucode(g, 11, march_element(ORD_UP, "r0w1", PAT_COL, 1'b1, 1'b1));
    write_ucode(g, 12, march_element(ORD_DOWN, "r1w0r0w1", PAT_COL, 1'b1, 1'b1));
    write_ucode(g, 13, march_element(ORD_DOWN, "r1w0", PAT_COL, 1'b0, 1'b1));
    element = march_element(ORD_UP, "r0r0", PAT_COL, 1'b1, 1'b0);
    element.last = 1'b1;
    write_ucode(g, 14, element);

    // Checkerboard up to the last entry of the store
    write_ucode(g, 27, march_element(ORD_DOWN, "w1", PAT_CHECKER, 1'b0, 1'b1));
    write_ucode(g, 28, march_element(ORD_UP, "r1w0", PAT_CHECKER, 1'b1, 1'b0));
    write_ucode(g, 29, march_element(ORD_DOWN, "r0w1", PAT_CHECKER, 1'b1, 1'b1));
    write_ucode(g, 30, march_element(ORD_UP, "r1", PAT_CHECKER, 1'b0, 1'b1));
    element = march_element(ORD_DOWN, "r1w0r0", PAT_CHECKER, 1'b0, 1'b0);
    element.last = 1'b1;
    write_ucode(g, 31, element);
  endtask

  task automatic scenario_geometry();
    prng random = new(SEED ^ 64'h67);

    // Repairs in the chain of group 1, loaded twice so that the second load reads
    // the first back, then checked through STATUS and at the memory
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < COLLARS; c++)
      repair_image[mem_of(1, c)] = random_repair(mem_of(1, c), random);
      load_repairs(1);
    end
    user_algorithms(0);
    user_algorithms(1);

    for (int c = 0; c < COLLARS; c++) begin
      int unsigned m = mem_of(1, c);
      reset_memory(m, SEED + m);
      inject_corners(m, random);
      run_and_check(1, c, ALG_MARCH_C, 0, '1, 16, 1'b1, "March C, every background");
    end

    // Complement and column-fast orders on every memory of both groups at once
    fork
      for (int c = 0; c < COLLARS; c++) begin
        int unsigned m = mem_of(0, c);
        reset_memory(m, SEED + 100 + m);
        inject_corners(m, random);
        run_and_check(0, c, ALG_USER, 10, NUM_BG'(8'b1000_0011), 16, 1'b1, "user, column stripe");
        run_and_check(0, c, ALG_USER, 27, NUM_BG'(8'b0100_0100), 16, 1'b1, "user, checkerboard");
      end
      for (int c = 0; c < COLLARS; c++) begin
        int unsigned m = mem_of(1, c);
        reset_memory(m, SEED + 200 + m);
        inject_corners(m, random);
        run_and_check(1, c, ALG_USER, 10, NUM_BG'(8'b1000_0011), 16, 1'b1, "user, column stripe");
        run_and_check(1, c, ALG_USER, 27, NUM_BG'(8'b0100_0100), 16, 1'b1, "user, checkerboard");
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: pause lengths
  // ---------------------------------------------------------------------------

  task automatic scenario_pause();
    int unsigned lengths[$] = '{0, 1, 2, 3, 7};
    instr_t element;
    write_ucode(0, 0, march_element(ORD_UP, "w0"));
    write_ucode(0, 1, pause_element());
    write_ucode(0, 2, pause_element());
    write_ucode(0, 3, march_element(ORD_DOWN, "r0w1"));
    write_ucode(0, 4, pause_element());
    element = march_element(ORD_UP, "r1");
    element.last = 1'b1;
    write_ucode(0, 5, element);
    foreach (lengths[i]) begin
      reset_memory(5, SEED + 300 + i);
      inject(5, stuck_at(17, 3, 1'b1));
      run_and_check(0, 5, ALG_MARCH_9N, 0, NUM_BG'(3), lengths[i], 1'b1, $sformatf(
                    "9N March, pause %0d", lengths[i]), 1'b1);
      run_and_check(0, 5, ALG_USER, 0, NUM_BG'(2), lengths[i], 1'b1, $sformatf(
                    "pauses back to back, pause %0d", lengths[i]), 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: stop at every cycle of the start and the end of a job
  // ---------------------------------------------------------------------------

  // Run a job and stop it in cycle taken + 1 + offset, or leave it alone when offset < 0
  task automatic stopped_job(int unsigned g, int unsigned collar, int offset, int unsigned hold,
                             output jres_t r, output bit arrived, output bit ready_at_stop,
                             output longint length);
    longint taken;
    longint stop_cycle;
    int unsigned m = mem_of(g, collar);
    mem_geom_t geom = geom_of(m);

    reset_memory(m, SEED + 400 + offset);
    inject(m, stuck_at(0, 0, 1'b1));
    inject(m, stuck_at(last_address(geom), geom.width - 1, 1'b0));
    accesses[m].delete();

    // Functional requests through the first cycles of the enter wait
    if (hold != 0) for (int k = 0; k < int'(hold) + 4; k++) func_plan[m].push_back(cycle + 1 + k);

    send_job(g, make_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);
    stop_cycle = taken + 1 + offset;
    if (offset >= 0) begin
      fork
        stop_in_cycle(g, stop_cycle);
      join_none
    end
    take_result(g, r, arrived, ANSWER_BOUND * 8);

    // The result is taken in its first valid cycle, so it was ready at the stop
    // when that cycle is not later than the stop cycle
    ready_at_stop = arrived && (cycle <= stop_cycle);
    disable fork;
    stop[g] <= 1'b0;
    length = cycle - taken;
    func_plan[m].delete();
    if (!arrived) return;

    // No test access from an operation issued at or after the stop edge
    if (offset >= 0) begin
      for (int i = 0; i < accesses[m].size(); i++) begin
        checks++;
        if (accesses[m][i].cycle > stop_cycle + 2) begin
          error($sformatf(
                "group %0d collar %0d, stop at offset %0d in cycle %0d: %s at the memory port in cycle %0d",
                g,
                collar,
                offset,
                stop_cycle,
                accesses[m][i].write ? "write" : "read",
                accesses[m][i].cycle
                ));
          break;
        end
      end
    end
    for (int c = 0; c < COLLARS; c++) begin
      checks++;
      if (func_busy[mem_of(g, c)] !== 1'b0)
        error($sformatf("group %0d collar %0d still in test mode after the result", g, c));
    end
  endtask

  task automatic stop_sweep(int unsigned g, int unsigned collar, int unsigned hold);
    jres_t base;
    jres_t r;
    bit arrived;
    bit ready;
    longint length;
    longint full;
    int unsigned m = mem_of(g, collar);
    stopped_job(g, collar, -1, hold, base, arrived, ready, full);
    expect_true(arrived, $sformatf("group %0d collar %0d: no result without a stop", g, collar));
    $display("[%0d] group %0d collar %0d, hold %0d: a job takes %0d cycles, result %s", cycle, g,
             collar, hold, full, base.code.name());
    for (int offset = 0; offset < int'(full) + 4; offset++) begin
      if (offset == 60 && full > 120) offset = int'(full) - 50;
      stopped_job(g, collar, offset, hold, r, arrived, ready, length);
      checks++;
      if (!arrived) begin
        error($sformatf("group %0d collar %0d, stop at offset %0d: no result", g, collar, offset));
      end else if (!ready && r.code != JR_ABORTED) begin
        error($sformatf(
              "group %0d collar %0d hold %0d, stop at offset %0d: result %s, expected JR_ABORTED",
              g,
              collar,
              hold,
              offset,
              r.code.name()
              ));
      end else if (ready && (r.code != base.code || r.fails != base.fails)) begin
        error($sformatf(
              "group %0d collar %0d hold %0d, stop at offset %0d after the result: %s fails %0d, expected %s fails %0d",
              g,
              collar,
              hold,
              offset,
              r.code.name(),
              r.fails,
              base.code.name(),
              base.fails
              ));
      end

      // Every few stops, a clean job on the same memory
      if (offset % 8 == 7) begin
        reset_memory(m, SEED + 500 + offset);
        inject(m, stuck_at(1, 0, 1'b0));
        run_and_check(g, collar, ALG_MARCH_C, 0, NUM_BG'(2), 16, 1'b1, $sformatf(
                      "clean job after a stop at offset %0d", offset));
      end
    end
    $display("[%0d] group %0d collar %0d, hold %0d: stops swept", cycle, g, collar, hold);
  endtask

  task automatic scenario_stop();
    fork
      begin
        stop_sweep(0, 5, 0);
        stop_sweep(0, 5, 9);
        stop_sweep(0, 5, 20);
      end
      begin
        stop_sweep(1, 6, 0);
        stop_sweep(1, 6, 12);
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: rst_n at every cycle of the start and the end of a job
  // ---------------------------------------------------------------------------

  // A reset also empties every microcode store and log
  task automatic pulse_reset(int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      expected_log[g].clear();
      for (int e = 0; e < UCODE_DEPTH; e++) ucode_written[g][e] = 1'b0;
    end
  endtask

  task automatic reset_job(int unsigned g, int unsigned collar, int offset, output longint length);
    jres_t r;
    bit arrived;
    longint taken;
    int unsigned m = mem_of(g, collar);
    mem_geom_t geom = geom_of(m);
    reset_memory(m, SEED + 600 + offset);
    inject(m, stuck_at(0, 0, 1'b1));
    accesses[m].delete();
    write_ucode(g, 0, march_element(ORD_UP, "w0"));
    begin
      instr_t element = march_element(ORD_UP, "r0");
      element.last = 1'b1;
      write_ucode(g, 1, element);
    end
    send_job(g, make_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);
    if (offset < 0) begin
      take_result(g, r, arrived, ANSWER_BOUND * 8);
      length = cycle - taken;
      return;
    end
    while (cycle < taken + offset) @(posedge clk);
    pulse_reset(2);
    length = 0;

    // Every collar is functional in the first cycle after reset
    for (int c = 0; c < COLLARS; c++) begin
      checks++;
      if (func_busy[mem_of(g, c)] !== 1'b0)
        error($sformatf(
              "rst_n at offset %0d: collar %0d of group %0d busy after reset", offset, c, g));
    end
    for (int i = 0; i < accesses[m].size(); i++) begin
      checks++;
      if (accesses[m][i].cycle > taken + offset + 1) begin
        error($sformatf(
              "rst_n at offset %0d: test access in cycle %0d after the reset",
              offset,
              accesses[m][i].cycle
              ));
        break;
      end
    end

    // The microcode is gone, so a user algorithm is invalid, and the log is empty
    send_job(g, make_job(collar, ALG_USER, 0, NUM_BG'(1), 16, 1'b0), taken);
    take_result(g, r, arrived, ANSWER_BOUND);
    checks++;
    if (!arrived || r.code != JR_INVALID)
      error($sformatf(
            "rst_n at offset %0d: user job after reset gave %s (arrived %0d)",
            offset,
            r.code.name(),
            arrived
            ));
    check_log_empty(g, $sformatf("rst_n at offset %0d", offset));
  endtask

  task automatic scenario_reset();
    longint full;
    longint length;
    int unsigned g = 1;
    int unsigned collar = 6;
    reset_job(g, collar, -1, full);
    $display("[%0d] reset sweep: a job takes %0d cycles", cycle, full);
    for (int offset = 0; offset < int'(full) + 4; offset++) begin
      if (offset == 60 && full > 120) offset = int'(full) - 50;
      reset_job(g, collar, offset, length);
      if (offset % 6 == 5) begin
        reset_memory(mem_of(g, collar), SEED + 700 + offset);
        inject(mem_of(g, collar), stuck_at(2, 1, 1'b0));
        run_and_check(g, collar, ALG_MARCH_C, 0, NUM_BG'(4), 16, 1'b1, $sformatf(
                      "clean job after rst_n at offset %0d", offset));
      end
    end

    // A job offered in the first cycle after reset
    pulse_reset(2);
    reset_memory(mem_of(0, 3), SEED + 790);
    inject(mem_of(0, 3), stuck_at(5, 2, 1'b1));
    run_and_check(0, 3, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "job in the first cycle after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: functional requests around the enter handshake and the exit
  // ---------------------------------------------------------------------------

  // The functional side requests from before the job until cycle hold after the
  // bus cycle of TOP_ENTER, except in cycle gap, and once more late cycles
  // after the grant, which it must hold until func_busy falls.
  task automatic enter_case(int unsigned g, int unsigned collar, int unsigned hold, int gap,
                            int unsigned late);
    jres_t r;
    bit arrived;
    longint taken;
    longint enter_cycle;
    longint grant_cycle;
    longint rise_cycle;
    longint fall_cycle;
    longint late_cycle;
    longint begun;
    int unsigned m = mem_of(g, collar);
    bit refused;
    bit previous;

    reset_memory(m, SEED + 800 + hold);
    served[m].delete();
    begun = cycle;
    if (hold != 0) for (int k = 1; k < 120; k++) func_plan[m].push_back(begun + k);
    send_job(g, make_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);

    // Find TOP_ENTER in mid-cycle, then end the requests behind it before the next edge
    enter_cycle = -1;
    while (enter_cycle < 0 && cycle < taken + 50) begin
      @(negedge clk);
      if (enter_on_bus[g] === 1'b1) enter_cycle = cycle;
    end
    checks++;
    if (enter_cycle < 0) begin
      error("no TOP_ENTER on the forward bus");
      return;
    end
    begin
      longint kept[$];
      for (int i = 0; i < func_plan[m].size(); i++)
      if (func_plan[m][i] <= enter_cycle + hold && func_plan[m][i] != enter_cycle + gap)
        kept.push_back(func_plan[m][i]);
      func_plan[m] = kept;
    end

    // The collar looks at cycles 1 to 16 after the bus cycle and grants in the first without a request
    grant_cycle = -1;
    for (int k = 1; k <= int'(ENTER_WAIT); k++) begin
      if (k > int'(hold) || k == gap) begin
        grant_cycle = enter_cycle + k;
        break;
      end
    end
    refused = (grant_cycle < 0);
    late_cycle = -1;
    if (!refused) begin
      late_cycle = grant_cycle + 1 + late;
      func_plan[m].push_back(late_cycle);
    end

    // Follow func_busy until the result
    rise_cycle = -1;
    fall_cycle = -1;
    previous   = 1'b0;
    @(posedge clk);
    res_ready[g] <= 1'b1;
    arrived = 1'b0;
    while (!arrived && cycle < taken + 8 * ANSWER_BOUND) begin
      @(posedge clk);
      if (func_busy[m] === 1'b1 && !previous && rise_cycle < 0) rise_cycle = cycle;
      if (func_busy[m] === 1'b0 && previous && fall_cycle < 0) fall_cycle = cycle;
      previous = (func_busy[m] === 1'b1);
      if (res_valid[g] === 1'b1) begin
        r = res[g];
        arrived = 1'b1;
      end
    end
    res_ready[g] <= 1'b0;
    repeat (4) @(posedge clk);

    checks++;
    if (!arrived) begin
      error($sformatf("hold %0d gap %0d: no result", hold, gap));
      return;
    end
    if (refused) begin
      expect_true(r.code == JR_REFUSED, $sformatf(
                  "hold %0d: result %s, expected JR_REFUSED", hold, r.code.name()));
      expect_true(rise_cycle < 0, $sformatf("hold %0d: func_busy rose on a refusal", hold));
    end else begin
      expect_true(r.code == JR_PASS, $sformatf(
                  "hold %0d gap %0d: result %s", hold, gap, r.code.name()));
      expect_true(rise_cycle == grant_cycle + 1, $sformatf(
                  "hold %0d gap %0d: func_busy rose in cycle %0d, expected %0d",
                  hold,
                  gap,
                  rise_cycle,
                  grant_cycle + 1
                  ));
      begin
        bit found = 1'b0;
        for (int i = 0; i < served[m].size(); i++) if (served[m][i] == fall_cycle) found = 1'b1;
        expect_true(found, $sformatf(
                    "hold %0d gap %0d: request held from cycle %0d not served when func_busy fell in cycle %0d",
                    hold,
                    gap,
                    late_cycle,
                    fall_cycle
                    ));
      end
    end

    // Every request up to the decision was served in its own cycle
    for (longint k = begun + 2; hold != 0 && k <= enter_cycle + hold; k++) begin
      bit found = 1'b0;
      if (k == enter_cycle + gap || (grant_cycle >= 0 && k > grant_cycle) ||
          k > enter_cycle + ENTER_WAIT)
        continue;
      for (int i = 0; i < served[m].size(); i++) if (served[m][i] == k) found = 1'b1;
      expect_true(found, $sformatf("hold %0d gap %0d: request in cycle %0d not served", hold, gap, k
                  ));
    end
    func_plan[m].delete();
    repeat (3) @(posedge clk);
    $display("[%0d] enter: group %0d hold %0d gap %0d, %s in cycle %0d after TOP_ENTER", cycle, g,
             hold, gap, refused ? "refused" : "granted", refused ? 16 : grant_cycle - enter_cycle);
  endtask

  task automatic scenario_enter();
    fork
      for (int hold = 0; hold <= int'(ENTER_WAIT) + 2; hold++) enter_case(0, 5, hold, -1, hold % 5);
      for (int gap = 1; gap <= int'(ENTER_WAIT); gap++)
      enter_case(1, 6, ENTER_WAIT + 4, gap, gap % 3);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: jobs back to back, every outcome, many epochs
  // ---------------------------------------------------------------------------

  task automatic scenario_jobs();
    prng random = new(SEED ^ 64'h6A);
    instr_t element;
    element = march_element(ORD_UP, "w1r1");
    write_ucode(0, 7, element);
    for (int round = 0; round < 40; round++) begin
      int unsigned kind = random.below(6);
      int unsigned collar = random.below(COLLARS);
      int unsigned m = mem_of(0, collar);
      mem_geom_t geom = geom_of(m);
      jres_t r;
      bit arrived;
      longint taken;
      job_stream stream;
      job_result expected;
      if (word_count(geom) > 600) collar = 5;
      m = mem_of(0, collar);
      geom = geom_of(m);
      reset_memory(m, SEED + 900 + round);
      if (random.coin()) inject(m, stuck_at(random.below(word_count(geom)), 0, 1'b1));
      case (kind)

        // Pass or fail, compared in full
        0, 1: begin
          run_and_check(0, collar, ALG_MARCH_C, 0, NUM_BG'(1 << random.below(NUM_BG)), 16, 1'b1,
                        $sformatf("job %0d", round));
          continue;
        end

        // Empty background mask, with a ROM and a user algorithm
        2: begin
          send_job(0, make_job(
                   collar,
                   (round % 2 == 0) ? ALG_MARCH_C : ALG_USER,
                   (round % 2 == 0) ? 0 : 7,
                   '0,
                   16,
                   1'b0
                   ), taken);
          take_result(0, r, arrived, ANSWER_BOUND);
          expect_true(arrived && r.code == JR_INVALID, $sformatf(
                      "job %0d: invalid job gave %s", round, r.code.name()));
        end

        // Refused: the functional side never pauses
        3: begin
          for (int k = 0; k < 60; k++) func_plan[m].push_back(cycle + 1 + k);
          send_job(0, make_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b0), taken);
          take_result(0, r, arrived, ANSWER_BOUND);
          expect_true(arrived && r.code == JR_REFUSED, $sformatf(
                      "job %0d: refusal gave %s", round, r.code.name()));
          func_plan[m].delete();
          repeat (4) @(posedge clk);
        end

        // Stopped at a random point, reads still in flight
        default: begin
          longint stop_at;
          send_job(0, make_job(collar, ALG_MARCH_C, 0, NUM_BG'(3), 16, 1'b0), taken);
          stop_at = taken + 1 + random.below(200);
          fork
            stop_in_cycle(0, stop_at);
          join_none
          take_result(0, r, arrived, ANSWER_BOUND * 4);
          disable fork;
          stop[0] <= 1'b0;
          expect_true(arrived && r.code == JR_ABORTED, $sformatf(
                      "job %0d: stop gave %s", round, r.code.name()));
        end
      endcase
      $display("[%0d] job %0d on collar %0d: %s", cycle, round, collar, r.code.name());
    end

    // A clean job that must see no answer of the jobs before it
    reset_memory(mem_of(0, 2), SEED + 990);
    inject(mem_of(0, 2), stuck_at(9, 9, 1'b0));
    run_and_check(0, 2, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "job after 40 mixed jobs");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: redundancy analysis of hand-worked fail patterns on memory 5
  // (16 rows, column mux 4, 8 bits), one spare row and one spare column
  // ---------------------------------------------------------------------------

  // Stick one bit of every word, or of every word of one row
  function automatic void stick_bit(int unsigned mem, int unsigned bit_index, int row = -1);
    mem_geom_t geom = geom_of(mem);
    addr_fields_t fields;
    for (int unsigned bank = 0; bank < (1 << geom.bank_bits); bank++) begin
      for (int unsigned r = 0; r < geom.rows; r++) begin
        if (row >= 0 && r != row) continue;
        for (int unsigned c = 0; c < (1 << geom.col_bits); c++) begin
          fields.bank = bank;
          fields.row  = r;
          fields.col  = c;
          inject(mem, stuck_at(pack_address(geom, fields), bit_index, 1'b1));
        end
      end
    end
  endfunction

  function automatic repair_t spare_col(repair_t state, int unsigned bit_index);
    state.cols[0].used      = 1'b1;
    state.cols[0].bit_index = BIT_W'(bit_index);
    return state;
  endfunction

  function automatic repair_t spare_row(repair_t state, int unsigned row);
    state.rows[0].used = 1'b1;
    state.rows[0].row  = spare_row_address(0, row);
    return state;
  endfunction

  // Run March C on background 0 and compare the verdict and the allocation
  task automatic analyse(int unsigned collar, repair_t kept, verdict_e verdict, repair_t repair,
                         string label);
    job_t j;
    jres_t r;
    bit arrived;
    longint taken;
    j = make_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1);
    j.kept = kept;
    send_job(0, j, taken);
    take_result(0, r, arrived, ANSWER_BOUND * 4);
    checks++;
    if (!arrived || r.code != JR_FAIL || r.verdict != verdict || r.repair != repair) begin
      error($sformatf(
            "%s: arrived %0d, result %s, verdict %s, repair %0h, expected JR_FAIL, %s, %0h",
            label,
            arrived,
            r.code.name(),
            r.verdict.name(),
            r.repair,
            verdict.name(),
            repair
            ));
    end else begin
      $display("[%0d] %s: %s, repair %0h", cycle, label, r.verdict.name(), r.repair);
    end
  endtask

  task automatic scenario_analysis();
    int unsigned m = mem_of(0, 5);
    repair_t none = '0;

    // A stuck I/O takes the spare column alone
    reset_memory(m, SEED + 1100);
    stick_bit(m, 3);
    analyse(5, none, VD_REPAIRABLE, spare_col(none, 3), "stuck I/O");

    // A stuck I/O and a cell in another row take both spares
    reset_memory(m, SEED + 1101);
    stick_bit(m, 3);
    inject(m, stuck_at(pack_address(geom_of(m), '{bank: 0, row: 9, col: 2}), 6, 1'b1));
    analyse(5, none, VD_REPAIRABLE, spare_row(spare_col(none, 3), 9), "stuck I/O and a cell");

    // A stuck I/O kept from an earlier run is covered, and the memory is not clean
    reset_memory(m, SEED + 1102);
    stick_bit(m, 3);
    analyse(5, spare_col(none, 3), VD_REPAIRABLE, spare_col(none, 3), "stuck I/O on a kept column");

    // A stuck I/O with the spare column already loaded on another bit
    repair_image[m] = spare_col(none, 5);
    load_repairs(0);
    reset_memory(m, SEED + 1103);
    stick_bit(m, 3);
    analyse(5, none, VD_EXHAUSTED, spare_col(none, 5), "stuck I/O with the column in use");

    // A failing row across the loaded column takes the spare row, and the
    // good spare column is not condemned
    reset_memory(m, SEED + 1104);
    for (int b = 0; b < 8; b++) stick_bit(m, b, 7);
    analyse(5, none, VD_REPAIRABLE, spare_row(spare_col(none, 5), 7),
            "failing row across a loaded column");

    repair_image[m] = '0;
    load_repairs(0);
    reset_memory(m, SEED + 1105);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: a full log, its overflow, and read-outs meeting the clear
  // ---------------------------------------------------------------------------

  task automatic scenario_log();
    ref_entry_t earlier[$];
    mem_geom_t geom4 = geom_of(mem_of(0, 4));

    // Fill the log past its depth from one memory, then overflow a second one
    reset_memory(mem_of(0, 4), SEED + 1000);
    for (int a = 0; a < 75; a++)
      inject(mem_of(0, 4), stuck_at((a * 5) % word_count(geom4), a % geom4.width, 1'b1));
    run_and_check(0, 4, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "log filled past its depth");
    reset_memory(mem_of(0, 5), SEED + 1001);
    inject(mem_of(0, 5), stuck_at(3, 3, 1'b1));
    run_and_check(0, 5, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b0, "second memory on a full log");

    // Two reads of one word in consecutive cycles, where the log fills
    write_ucode(0, 16, march_element(ORD_UP, "w0"));
    begin
      instr_t element = march_element(ORD_UP, "r0r0");
      element.last = 1'b1;
      write_ucode(0, 17, element);
    end
    run_and_check(0, 4, ALG_USER, 16, NUM_BG'(1), 16, 1'b1, "repeated reads filling the log");

    // Read-outs in every cycle around the clear of the next job
    for (int offset = -4; offset < 12; offset++) begin
      diag_rsp_t rsp;
      bit answered;
      longint taken;
      jres_t r;
      bit arrived;
      int unsigned index = 5 + (offset + 4) % 7;
      ref_entry_t entry;
      earlier = expected_log[0].entries;
      entry   = earlier[index];
      reset_memory(mem_of(0, 3), SEED + 1100 + offset);
      fork
        begin
          repeat (offset + 4) @(posedge clk);
          send_job(0, make_job(3, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);
          take_result(0, r, arrived, 0);
          expect_true(r.code == JR_PASS, $sformatf("job during read-outs gave %s", r.code.name()));
        end
        diag_read(0, 4, index, rsp, answered);
      join
      checks++;
      if (!answered) error($sformatf("read-out at offset %0d: no answer", offset));
      else if (rsp.found && (rsp.index != LOG_AW'(index) || rsp.entry.map != entry.map ||
                             int'(rsp.entry.count) != entry.count ||
                             rsp.entry.addr != to_maddr(
              geom4, entry.address
          )))
        error($sformatf(
              "read-out at offset %0d: entry %0d count %0d, before the clear count %0d",
              offset,
              rsp.index,
              rsp.entry.count,
              entry.count
              ));
      $display("[%0d] read-out at offset %0d around the clear: found %0d", cycle, offset,
               rsp.found);

      // Refill the log for the next offset
      expected_log[0].clear();
      reset_memory(mem_of(0, 4), SEED + 1000);
      for (int a = 0; a < 75; a++)
      inject(mem_of(0, 4), stuck_at((a * 5) % word_count(geom4), a % geom4.width, 1'b1));
      run_and_check(0, 4, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "log refilled");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario: ports in reset
  // ---------------------------------------------------------------------------

  // A transfer offered while rst_n is low must not be taken
  task automatic scenario_reset_ports();
    bit job_taken;
    bit dreq_taken;
    jres_t r;
    bit arrived;
    job_taken  = 1'b0;
    dreq_taken = 1'b0;
    rst_n <= 1'b0;
    job_valid[0] <= 1'b1;
    job[0] <= make_job(5, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1);
    dreq_valid[1] <= 1'b1;
    dreq[1] <= '0;
    repeat (2) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      @(posedge clk);
      if (job_ready[0] === 1'b1) job_taken = 1'b1;
      if (dreq_ready[1] === 1'b1) dreq_taken = 1'b1;
    end
    job_valid[0] <= 1'b0;
    dreq_valid[1] <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    expect_true(!job_taken, "group 0 took a job while rst_n was low");
    expect_true(!dreq_taken, "group 1 took a log read-out while rst_n was low");

    // Whatever was taken must still be answered
    if (job_taken) begin
      take_result(0, r, arrived, ANSWER_BOUND);
      expect_true(arrived, "a job taken in reset never produced a result");
    end
  endtask

  // Power-up order of the specification: rst_n rises first, por_n later. A job
  // offered in between gets no enter answer, so the watchdog must raise its
  // fault and the engine must end the job as aborted by itself.
  task automatic scenario_por_startup();
    localparam int unsigned LIMIT = 200;
    jres_t r;
    bit arrived;
    longint taken;
    longint raised;
    watchdog <= 24'(LIMIT);
    por_n <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      send_job(0, make_job(5, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);
      begin
        repeat (20) @(posedge clk);
        por_n <= 1'b1;
        raised = cycle + 1;
      end
    join
    $display("[%0d] group 0 took a job in cycle %0d, por_n rose in cycle %0d", cycle, taken,
             raised);
    take_result(0, r, arrived, 3 * LIMIT);
    expect_true(arrived, $sformatf(
                "group 0: job taken while por_n held the collars in reset has no result within %0d cycles",
                3 * LIMIT));
    expect_true(faults_seen[0][FAULT_WATCHDOG] != 0,
                "group 0: the engine waited past the watchdog limit but no WATCHDOG fault was reported");
    expect_true(faults_reported(1) == 0, "group 1 reported a fault");
    if (!arrived) return;
    $display("[%0d] group 0 result %s, %0d WATCHDOG faults reported", cycle, r.code.name(),
             faults_seen[0][FAULT_WATCHDOG]);
    expect_true(r.code == JR_ABORTED, $sformatf("group 0: result %s, expected aborted", r.code.name()));
    watchdog <= 24'd65535;
    clear_faults();
    reset_memory(5, SEED + 1190);
    inject(5, stuck_at(7, 1, 1'b0));
    run_and_check(0, 5, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "job after power-up");
    expect_true(faults_reported(0) == 0, "group 0 reported a fault in the job after power-up");
  endtask

  // por_n alone during the first element of a job on a faulty memory. The job
  // may be lost to the reset or end as aborted, but it must not claim a test.
  task automatic scenario_por_midjob();
    jres_t r;
    bit arrived;
    longint taken;
    int unsigned m = mem_of(1, 6);
    mem_geom_t geom = geom_of(m);
    job_stream stream;
    job_result expected;
    reset_memory(m, SEED + 1200);
    inject(m, stuck_at(40, 2, 1'b1));
    stream   = new(geom, rom_algorithm(ALG_MARCH_C), 1, 16);
    expected = run_job(memories[m], stream, 6, null);
    accesses[m].delete();
    send_job(1, make_job(6, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1), taken);
    while (accesses[m].size() < 10 && cycle < taken + 200) @(posedge clk);
    por_n <= 1'b0;
    repeat (2) @(posedge clk);
    por_n <= 1'b1;
    $display("[%0d] por_n pulsed alone after %0d test writes", cycle, accesses[m].size());
    take_result(1, r, arrived, 4 * ANSWER_BOUND);
    if (arrived) begin
      $display("[%0d] group 1 result %s, %0d fails, %0d of %0d operations reached the memory",
               cycle, r.code.name(), r.fails, accesses[m].size(), expected.reads + expected.writes);
      expect_true(r.code != JR_PASS && r.code != JR_FAIL, $sformatf(
                  "group 1: result %s with %0d fails after por_n alone, but only %0d of %0d operations reached memory %0d (reference fails %0d)",
                  r.code.name(),
                  r.fails,
                  accesses[m].size(),
                  expected.reads + expected.writes,
                  m,
                  expected.fails
                  ));
    end else begin
      $display("[%0d] group 1: the job was lost to the reset", cycle);
    end

    // The group works again
    reset_memory(m, SEED + 1201);
    inject(m, stuck_at(41, 3, 1'b0));
    run_and_check(1, 6, ALG_MARCH_C, 0, NUM_BG'(1), 16, 1'b1, "job after por_n alone");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors = 0;
    checks = 0;
    monitors_on = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    for (int g = 0; g < GROUPS; g++) begin
      expected_log[g] = new();
      for (int e = 0; e < UCODE_DEPTH; e++) ucode_written[g][e] = 1'b0;
    end
    for (int m = 0; m < MEMS; m++) begin
      memories[m] = new(geom_of(m));
      repair_image[m] = '0;
      repair_held[m] = '0;
    end

    // The memories see random enables until the first reset edge
    foreach (sram_registry[m]) sram_registry[m].quiet = 1'b1;
    rst_n = 1'b0;
    por_n = 1'b0;
    watchdog = 24'd65535;
    clear_faults();
    job_valid = '0;
    res_ready = '0;
    dreq_valid = '0;
    drsp_ready = '0;
    ucode_valid = '0;
    stop = '0;
    chain_capture = '0;
    chain_shift = '0;
    chain_update = '0;
    chain_in = '0;
    for (int g = 0; g < GROUPS; g++) begin
      job[g]   = '0;
      dreq[g]  = '0;
      ucode[g] = '0;
    end
    repeat (4) @(posedge clk);
    if (scenario != "por_startup") begin
      por_n <= 1'b1;
      rst_n <= 1'b1;
    end
    @(posedge clk);
    foreach (sram_registry[m]) begin
      sram_registry[m].quiet  = 1'b0;
      sram_registry[m].errors = 0;
    end
    monitors_on = 1'b1;
    $display("[%0d] reset released, scenario %s", cycle, scenario);

    // Run the listed scenarios in order
    begin
      string names[$];
      int first;
      first = 0;
      for (int i = 0; i <= scenario.len(); i++) begin
        if (i == scenario.len() || scenario[i] == ",") begin
          names.push_back(scenario.substr(first, i - 1));
          first = i + 1;
        end
      end
      foreach (names[i]) begin
        $display("[%0d] scenario %s", cycle, names[i]);
        case (names[i])
          "geometry":    scenario_geometry();
          "pause":       scenario_pause();
          "stop":        scenario_stop();
          "reset":       scenario_reset();
          "enter":       scenario_enter();
          "jobs":        scenario_jobs();
          "log":         scenario_log();
          "analysis":    scenario_analysis();
          "reset_ports": scenario_reset_ports();
          "por_startup": scenario_por_startup();
          "por_midjob":  scenario_por_midjob();
          default:       error($sformatf("unknown scenario '%s'", names[i]));
        endcase
      end
    end

    foreach (sram_registry[m]) begin
      if (sram_registry[m].errors != 0) error($sformatf("memory model %0d flagged errors", m));
    end
    if (scenario != "por_startup" && scenario != "por_midjob") begin
      for (int g = 0; g < GROUPS; g++) begin
        if (faults_reported(g) != 0)
          error($sformatf("group %0d reported %0d safety faults", g, faults_reported(g)));
      end
    end
    $display("[%0d] %0d checks", cycle, checks);
    if (checks == 0) error("no check ran");
    if (errors != 0) begin
      $display("FAIL tb_review_group %s: %0d errors", scenario, errors);
      $fatal(1, "FAIL tb_review_group: %0d errors", errors);
    end
    $display("PASS tb_review_group %s", scenario);
    $finish;
  end

endmodule
