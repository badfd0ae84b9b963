// Group end-to-end testbench

module tb_group;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import nmb_ref_pkg::*;

  localparam int unsigned GROUP = 0;
  localparam int unsigned COLLARS = COLLARS_PER_GROUP;
  localparam int unsigned FIRST_MEM = GROUP * COLLARS_PER_GROUP;
  localparam longint unsigned SEED = 64'h6772_6F75_7030;

  typedef struct {
    longint cycle;
    bit     write;
    int     address;
    word_t  data;
  } access_t;

  logic clk;
  logic rst_n;
  logic por_n;
  longint cycle;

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
  instr_t ucode[UCODE_DEPTH];
  bit ucode_written[UCODE_DEPTH];
  access_t accesses[COLLARS][$];

  int unsigned errors;
  bit job_finished;
  bit reader_busy;
  int unsigned jobs_run;
  int unsigned entries_checked;
  int worst_over;
  string worst_text;

  // Signature jobs
  bit signature_cost;
  int signature_over;
  string signature_text;
  int unsigned signature_jobs;
  bit fault_allowed;
  int unsigned check_faults;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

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

    // Record every test access at the memory port
    always @(posedge clk) begin
      if (func_busy[c] && mem_ce[c] === 1'b1) begin
        access_t access;
        access.cycle = cycle;
        access.write = mem_we[c];
        access.address = int'(mem_addr[c]);
        access.data = mem_wdata[c];
        accesses[c].push_back(access);
      end
    end
  end

  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "FAIL tb_group: time-out");
  end

  // A working group never reports a safety fault, except the comparator
  // check fault of the forced signature compare
  always @(posedge clk) begin
    if (rst_n === 1'b1 && fault_out !== '0) begin
      if (fault_allowed && fault_out[GROUP] == FAULT_W'(FAULT_CHECK_MISSED)) check_faults++;
      else error($sformatf("group reports fault lines %h", fault_out));
    end
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic mem_geom_t geom_of(int unsigned collar);
    return cfg_geom(FIRST_MEM + collar);
  endfunction

  // ---------------------------------------------------------------------------
  // Job interface driver
  // ---------------------------------------------------------------------------

  task automatic send_job(int unsigned collar, alg_e alg, int unsigned start,
                          logic [NUM_BG-1:0] bg_mask, bit clear_log, bit signature = 1'b0);
    job_if.job_valid <= 1'b1;
    job_if.job.collar <= COLLAR_W'(collar);
    job_if.job.alg <= alg;
    job_if.job.start <= UCODE_AW'(start);
    job_if.job.bg_mask <= bg_mask;
    job_if.job.pause <= PAUSE_W'(16);
    job_if.job.clear_log <= clear_log;
    job_if.job.signature <= signature;
    job_if.job.kept <= '0;
    do @(posedge clk); while (!job_if.job_ready);
    job_if.job_valid <= 1'b0;
  endtask

  task automatic take_result(output jres_t res);
    job_if.res_ready <= 1'b1;
    do @(posedge clk); while (!job_if.res_valid);
    res = job_if.res;
    job_if.res_ready <= 1'b0;
  endtask

  task automatic diag_read(int unsigned collar, int unsigned from, output diag_rsp_t rsp);
    job_if.dreq_valid  <= 1'b1;
    job_if.dreq.collar <= COLLAR_W'(collar);
    job_if.dreq.from   <= LOG_AW'(from);
    do @(posedge clk); while (!job_if.dreq_ready);
    job_if.dreq_valid <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    job_if.drsp_ready <= 1'b1;
    do @(posedge clk); while (!job_if.drsp_valid);
    rsp = job_if.drsp;
    job_if.drsp_ready <= 1'b0;
  endtask

  task automatic write_ucode(int unsigned entry, instr_t instr);
    job_if.ucode_valid <= 1'b1;
    job_if.ucode.entry <= UCODE_AW'(entry);
    job_if.ucode.instr <= instr;
    @(posedge clk);
    job_if.ucode_valid <= 1'b0;
    ucode[entry] = instr;
    ucode_written[entry] = 1'b1;
  endtask

  // One SIGNATURE chunk, held until the group takes it
  task automatic write_signature(int unsigned collar, int unsigned chunk, logic [47:0] data);
    job_if.sig_valid      <= 1'b1;
    job_if.sig.collar     <= COLLAR_W'(collar);
    job_if.sig.chunk      <= SIG_CHUNK_IDX_W'(chunk);
    job_if.sig.data       <= data;
    do @(posedge clk); while (!job_if.sig_ready);

    // Leave a cycle between writes, so that the valid of the next one never
    // meets this clear in one time step
    job_if.sig_valid <= 1'b0;
    @(posedge clk);
  endtask

  // One chunk of a memory's last signature
  task automatic fetch_signature(int unsigned collar, int unsigned chunk, output sig_rsp_t rsp);
    job_if.sreq_valid  <= 1'b1;
    job_if.sreq.collar <= COLLAR_W'(collar);
    job_if.sreq.chunk  <= SIG_CHUNK_IDX_W'(chunk);
    do @(posedge clk); while (!job_if.sreq_ready);
    job_if.sreq_valid <= 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    job_if.srsp_ready <= 1'b1;
    do @(posedge clk); while (!job_if.srsp_valid);
    rsp = job_if.srsp;
    job_if.srsp_ready <= 1'b0;
  endtask

  task automatic pulse_stop();
    job_if.stop <= 1'b1;
    @(posedge clk);
    job_if.stop <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Walk the log of one collar and compare it with the reference log
  task automatic check_log(int unsigned collar, string label);
    int unsigned indices[$];
    diag_rsp_t rsp;
    int unsigned from;
    mem_geom_t geom = geom_of(collar);
    expected_log.indices_of(collar, indices);
    from = 0;
    foreach (indices[i]) begin
      ref_entry_t entry = expected_log.entries[indices[i]];
      diag_read(collar, from, rsp);
      if (!rsp.found || rsp.index != LOG_AW'(indices[i]) ||
          int'(rsp.entry.collar) != collar ||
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
      entries_checked++;
      from = indices[i] + 1;
    end
    if (from < LOG_DEPTH) begin
      diag_read(collar, from, rsp);
      if (rsp.found) begin
        error($sformatf(
              "%s: extra log entry at index %0d, addr %s count %0d",
              label,
              rsp.index,
              address_text(
                  geom, from_maddr(geom, rsp.entry.addr)
              ),
              rsp.entry.count
              ));
      end
    end
    $display("[%0d] %s: %0d log entries match the reference", cycle, label, indices.size());
  endtask

  // Compare the memory port accesses with the reference operation stream and measure elements
  function automatic void check_accesses(int unsigned collar, job_stream stream, string label);
    ref_op_t op;
    mem_geom_t geom = geom_of(collar);
    word_t mask = width_mask(geom.width);
    int unsigned position = 0;
    longint element_start = -1;
    int unsigned element_index = 0;
    int unsigned element_bg = 0;
    int unsigned ops_of_element = 0;
    longint last_cycle = 0;
    longint paused = 0;
    bit started = 0;
    stream.restart();
    while (stream.next(
        op
    )) begin
      access_t access;

      // A pause element runs between the two elements around it
      if (op.kind == REF_PAUSE) begin
        paused += op.cycles;
        continue;
      end
      if (position >= accesses[collar].size()) begin
        error($sformatf("%s: memory port saw %0d accesses, reference has more", label, position));
        return;
      end
      access = accesses[collar][position];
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

      // Close the previous element at the first access of the next one
      if (!started || op.element != element_index || op.bg != element_bg) begin
        if (started)
          measure(collar, element_index, element_bg, ops_of_element,
                  access.cycle - element_start - paused);
        paused = 0;
        started = 1;
        element_start = access.cycle;
        element_index = op.element;
        element_bg = op.bg;
        ops_of_element = element_ops_of(stream, op.element);
      end
      last_cycle = access.cycle;
      position++;
    end
    if (started)
      measure(collar, element_index, element_bg, ops_of_element, last_cycle + 1 - element_start);
    if (position != accesses[collar].size()) begin
      error($sformatf(
            "%s: memory port saw %0d accesses, reference %0d",
            label,
            accesses[collar].size(),
            position
            ));
    end
  endfunction

  function automatic int unsigned element_ops_of(job_stream stream, int unsigned element);
    return nmb_ref_pkg::element_ops(stream.algorithm[element]);
  endfunction

  // Measure an element from its first access to the first access of the next one
  function automatic void measure(int unsigned collar, int unsigned element, int unsigned bg,
                                  int unsigned ops, longint cycles);
    longint ideal = longint'(word_count(geom_of(collar))) * ops;
    if (signature_cost && cycles - ideal > signature_over) begin
      signature_over = int'(cycles - ideal);
      signature_text = $sformatf(
          "memory %0d, background %0d, element %0d: %0d cycles for N x k = %0d",
          FIRST_MEM + collar,
          bg,
          element,
          cycles,
          ideal
      );
    end
    if (cycles - ideal > worst_over) begin
      worst_over = int'(cycles - ideal);
      worst_text = $sformatf(
          "memory %0d, background %0d, element %0d: %0d cycles for N x k = %0d",
          FIRST_MEM + collar,
          bg,
          element,
          cycles,
          ideal
      );
    end
    if (cycles > ideal + 8) begin
      error($sformatf(
            "memory %0d background %0d element %0d took %0d cycles, limit %0d",
            FIRST_MEM + collar,
            bg,
            element,
            cycles,
            ideal + 8
            ));
    end
  endfunction

  // Run one job on the group and on the reference, then compare everything
  task automatic run_and_check(int unsigned collar, alg_e alg, int unsigned start,
                               logic [NUM_BG-1:0] bg_mask, bit clear_log, string label);
    algorithm_t algorithm;
    job_stream stream;
    job_result expected;
    jres_t res;
    mem_geom_t geom = geom_of(collar);
    algorithm = (alg == ALG_USER) ? user_algorithm(ucode, ucode_written, start) :
        rom_algorithm(alg);
    stream = new(geom, algorithm, int'(bg_mask), 16);
    if (clear_log) expected_log.clear();
    expected = run_job(memories[collar], stream, collar, expected_log);
    accesses[collar].delete();
    $display("[%0d] %s: memory %0d, %0d words, %0d bits, latency %0d", cycle, label,
             FIRST_MEM + collar, word_count(geom), geom.width, geom.latency);
    send_job(collar, alg, start, bg_mask, clear_log);
    take_result(res);
    job_finished = 1'b1;
    wait (!reader_busy);
    jobs_run++;
    if (res.code != (expected.pass ? JR_PASS : JR_FAIL) || int'(res.collar) != collar ||
        int'(res.fails) != expected.fails || res.overflow != expected.overflow) begin
      error($sformatf(
            "%s: result code %s fails %0d overflow %0d, expected %s fails %0d overflow %0d",
            label,
            res.code.name(),
            res.fails,
            res.overflow,
            expected.pass ? "JR_PASS" : "JR_FAIL",
            expected.fails,
            expected.overflow
            ));
    end
    check_accesses(collar, stream, label);
    check_log(collar, label);
  endtask

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------

  function automatic int unsigned last_address(mem_geom_t geom);
    addr_fields_t fields;
    fields.bank = (1 << geom.bank_bits) - 1;
    fields.row  = geom.rows - 1;
    fields.col  = (1 << geom.col_bits) - 1;
    return pack_address(geom, fields);
  endfunction

  function automatic void inject(int unsigned collar, fault_t fault);
    if (memories[collar].inject(fault)) begin
      sram_registry[FIRST_MEM+collar].inject(fault);
      $display("[%0d]   memory %0d: %s", cycle, FIRST_MEM + collar, fault_text(geom_of(collar),
                                                                               fault));
    end
  endfunction

  // Inject corner faults and one fault of every class from the shared generator
  function automatic void inject_set(int unsigned collar);
    mem_geom_t geom = geom_of(collar);
    fault_generator generator = new(SEED + collar, 0);
    prng random = new(SEED ^ (64'(collar) << 8));
    int unsigned last = last_address(geom);
    inject(collar, stuck_at(0, random.below(geom.width), 1'b1));
    inject(collar, stuck_at(last, random.below(geom.width), 1'b0));
    inject(collar, transition_fault(last, random.below(geom.width), 1'b1));
    for (int k = 0; k < CAMPAIGN_CLASSES; k++) begin
      fault_class_e chosen = fault_class_e'(k);
      if (chosen == CLASS_COUPLING_IN_WORD && geom.width < 2) continue;
      inject(collar, generator.draw_class(geom, chosen, random));
    end
  endfunction

  function automatic void reset_memory(int unsigned collar, longint unsigned seed);
    memories[collar].clear_faults();
    sram_registry[FIRST_MEM+collar].clear_faults();
    memories[collar].fill(seed);
    sram_registry[FIRST_MEM+collar].fill(seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic scenario_march_c();
    for (int c = 0; c < COLLARS; c++) begin
      reset_memory(c, SEED + 16 + c);
      inject_set(c);
      run_and_check(c, ALG_MARCH_C, 0, '1, 1'b1, "March C, every background");
    end
  endtask

  // Two memories in one log without a clear between them
  task automatic scenario_shared_log();
    reset_memory(5, SEED + 40);
    inject(5, stuck_at(3, 2, 1'b1));
    reset_memory(3, SEED + 41);
    inject(3, coupling_invert(7, 0, 1'b1, 8, 5));
    run_and_check(5, ALG_MARCH_C, 0, NUM_BG'(3), 1'b1, "shared log, first memory");
    run_and_check(3, ALG_MARCH_C, 0, NUM_BG'(2), 1'b0, "shared log, second memory");
    check_log(5, "shared log, first memory again");
  endtask

  // More failing words than log entries
  task automatic scenario_overflow();
    mem_geom_t geom = geom_of(4);
    reset_memory(4, SEED + 50);
    for (int a = 0; a < 80; a++)
      inject(4, stuck_at(a * 5 % word_count(geom), a % geom.width, 1'b1));
    run_and_check(4, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, "log overflow");
  endtask

  // A user algorithm from the microcode RAM, every operation count and address mode
  task automatic scenario_user();
    write_ucode(3, march_element(ORD_UP, "w0", PAT_CHECKER));
    write_ucode(4, march_element(ORD_UP, "r0r0", PAT_CHECKER));
    write_ucode(5, march_element(ORD_DOWN, "r0w1r1", PAT_CHECKER, 1'b1));
    write_ucode(6, march_element(ORD_EITHER, "r1w0r0w1", PAT_CHECKER, 1'b0, 1'b1));
    write_ucode(7, march_element(ORD_DOWN, "r1", PAT_CHECKER, 1'b1, 1'b1));
    begin
      instr_t last = march_element(ORD_UP, "w0r0", PAT_ROW);
      last.last = 1'b1;
      write_ucode(8, last);
    end
    for (int c = 0; c < COLLARS; c++) begin
      reset_memory(c, SEED + 60 + c);
      inject(c, stuck_at(0, 0, 1'b1));
      inject(c, stuck_at(last_address(geom_of(c)), geom_of(c).width - 1, 1'b1));
      run_and_check(c, ALG_USER, 3, NUM_BG'(5), 1'b1, "user algorithm");
    end
  endtask

  // Functional request held high through the enter wait
  task automatic scenario_refusal();
    jres_t res;
    int unsigned collar = 6;
    accesses[collar].delete();
    func_req[collar] <= 1'b1;
    send_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1);
    take_result(res);
    func_req[collar] <= 1'b0;
    if (res.code != JR_REFUSED) error($sformatf("refusal: result %s", res.code.name()));
    if (accesses[collar].size() != 0) error("refusal: memory accessed in test mode");
    $display("[%0d] refusal: result %s", cycle, res.code.name());

    // A request that drops within the wait is granted
    reset_memory(collar, SEED + 70);
    inject(collar, stuck_at(1, 1, 1'b0));
    func_req[collar] <= 1'b1;
    fork
      run_and_check(collar, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, "late grant");
      begin
        repeat (8) @(posedge clk);
        func_req[collar] <= 1'b0;
      end
    join
  endtask

  // Stop in mid-job, then a clean job on the same memory
  task automatic scenario_stop();
    jres_t res;
    int unsigned collar = 2;
    for (int round = 0; round < 3; round++) begin
      reset_memory(collar, SEED + 80 + round);
      inject(collar, stuck_at(round * 7, round, 1'b1));
      send_job(collar, ALG_MARCH_C, 0, '1, 1'b1);
      repeat (200 + round * 1013 + $urandom_range(7)) @(posedge clk);
      pulse_stop();
      take_result(res);
      if (res.code != JR_ABORTED) error($sformatf("stop: result %s", res.code.name()));
      repeat (4) @(posedge clk);
      if (func_busy != '0) error("stop: a collar is still in test mode");
      $display("[%0d] stop %0d: result %s", cycle, round, res.code.name());
      reset_memory(collar, SEED + 90 + round);
      inject(collar, stuck_at(0, 1, 1'b1));
      run_and_check(collar, ALG_MARCH_C, 0, NUM_BG'(1 << round), 1'b1, "job after stop");
    end
  endtask

  // Stop with a read-out inside the log, and with an answer held for the node
  task automatic scenario_stop_readout();
    for (int held = 0; held < 2; held++) begin
      job_if.dreq_valid  <= 1'b1;
      job_if.dreq.collar <= COLLAR_W'(2);
      job_if.dreq.from   <= '0;
      do @(posedge clk); while (!job_if.dreq_ready);
      job_if.dreq_valid <= 1'b0;
      if (held) begin
        do @(posedge clk); while (!job_if.drsp_valid);
      end
      pulse_stop();
      job_if.drsp_ready <= 1'b1;
      repeat (10) begin
        @(posedge clk);
        if (job_if.drsp_valid) error("stop: a dropped log answer reached the node");
      end
      job_if.drsp_ready <= 1'b0;
      check_log(2,
                held ? "log after a stop with an answer held" :
                "log after a stop with a read-out in flight");
    end
  endtask

  // Reset in mid-job, then a job in the first cycle after it, logged without a clear
  task automatic scenario_reset();
    diag_rsp_t   rsp;
    int unsigned collar = 1;
    reset_memory(collar, SEED + 110);
    inject(collar, stuck_at(0, 4, 1'b0));
    send_job(collar, ALG_MARCH_C, 0, '1, 1'b1);
    repeat (700 + $urandom_range(5)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    reset_memory(collar, SEED + 111);
    inject(collar, stuck_at(last_address(geom_of(collar)), 3, 1'b1));
    expected_log.clear();
    rst_n <= 1'b1;
    run_and_check(collar, ALG_MARCH_C, 0, NUM_BG'(2), 1'b0, "job in the first cycle after reset");
    diag_read(0, 0, rsp);
    if (rsp.found) error("reset left an entry of another memory in the log");
  endtask

  // Log read-outs while a job fails at full rate
  task automatic scenario_readout_during_job();
    diag_rsp_t   rsp;
    int unsigned collar = 5;
    reset_memory(collar, SEED + 100);
    for (int a = 0; a < 40; a++) inject(collar, stuck_at(a, a % 8, 1'b1));
    job_finished = 1'b0;
    reader_busy  = 1'b1;
    fork
      run_and_check(collar, ALG_MARCH_C, 0, NUM_BG'(3), 1'b1, "read-out during a job");
      begin
        int unsigned reads = 0;
        repeat (60) @(posedge clk);
        while (!job_finished) begin
          diag_read(collar, reads % 48, rsp);
          if (rsp.found && (int'(rsp.entry.collar) != collar || rsp.index < LOG_AW'(reads % 48)))
          begin
            error($sformatf(
                  "read-out during a job: request from %0d gave index %0d collar %0d",
                  reads % 48,
                  rsp.index,
                  rsp.entry.collar
                  ));
          end
          reads++;
        end
        reader_busy = 1'b0;
        $display("[%0d] %0d read-outs during the job", cycle, reads);
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Signature mode
  // ---------------------------------------------------------------------------

  typedef logic [MISR_W-1:0] signature_t;

  // Fold the read words of a job as the memory returns them, applying its
  // writes, so that a fault-free copy gives the expected signature
  function automatic signature_t fold_job(ref_memory memory, job_stream stream);
    signature_t signature = '0;
    ref_op_t op;
    stream.restart();
    while (stream.next(
        op
    )) begin
      if (op.kind == REF_WRITE) memory.write(op.address, op.data);
      else if (op.kind == REF_READ) signature = misr_fold(signature, memory.read(op.address));
    end
    return signature;
  endfunction

  function automatic job_stream stream_of(int unsigned collar, alg_e alg, int unsigned start,
                                          logic [NUM_BG-1:0] bg_mask);
    algorithm_t algorithm;
    job_stream stream;
    algorithm = (alg == ALG_USER) ? user_algorithm(ucode, ucode_written, start) :
        rom_algorithm(alg);
    stream = new(geom_of(collar), algorithm, int'(bg_mask), 16);
    return stream;
  endfunction

  // Signature of a job on a fault-free memory filled from a seed
  function automatic signature_t clean_signature(int unsigned collar, longint unsigned seed,
                                                 alg_e alg, int unsigned start,
                                                 logic [NUM_BG-1:0] bg_mask);
    ref_memory clean = new(geom_of(collar));
    clean.fill(seed);
    return fold_job(clean, stream_of(collar, alg, start, bg_mask));
  endfunction

  function automatic logic [47:0] key_chunk(alg_e alg, int unsigned start,
                                            logic [NUM_BG-1:0] bg_mask);
    logic [47:0] data = '0;
    data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W] = CF_KEY_ALG_W'(alg);
    data[CF_KEY_START_LSB+:CF_KEY_START_W] = CF_KEY_START_W'(start);
    data[CF_KEY_BG_LSB+:NUM_BG] = bg_mask;
    return data;
  endfunction

  // Write an expected signature chunk by chunk, then its key, leaving out
  // one chunk when skip_chunk names it
  task automatic write_expected(int unsigned collar, signature_t signature, alg_e alg,
                                int unsigned start, logic [NUM_BG-1:0] bg_mask,
                                int skip_chunk = -1);
    logic [SIG_CHUNKS*SIG_CHUNK_W-1:0] padded;
    padded = (SIG_CHUNKS * SIG_CHUNK_W)'(signature);
    for (int c = 0; c < SIG_CHUNKS; c++) begin
      if (c != skip_chunk) write_signature(collar, c, padded[c*SIG_CHUNK_W+:SIG_CHUNK_W]);
    end
    write_signature(collar, SIG_KEY_CHUNK, key_chunk(alg, (alg == ALG_USER) ? start : 0, bg_mask));
  endtask

  // Fetch every chunk of the last signature and compare it
  task automatic check_last_signature(int unsigned collar, bit valid, bit matched,
                                      signature_t signature, string label);
    logic [SIG_CHUNKS*SIG_CHUNK_W-1:0] padded;
    sig_rsp_t rsp;
    padded = (SIG_CHUNKS * SIG_CHUNK_W)'(signature);
    for (int c = 0; c < SIG_CHUNKS; c++) begin
      fetch_signature(collar, c, rsp);
      if (rsp.valid != valid || int'(rsp.chunk) != c || (valid && rsp.matched != matched) ||
          rsp.data != (valid ? padded[c*SIG_CHUNK_W+:SIG_CHUNK_W] : '0)) begin
        error($sformatf(
              "%s: last signature chunk %0d gave valid %0d matched %0d chunk %0d data %h, expected valid %0d matched %0d data %h",
              label,
              c,
              rsp.valid,
              rsp.matched,
              rsp.chunk,
              rsp.data,
              valid,
              matched,
              valid ? padded[c*SIG_CHUNK_W+:SIG_CHUNK_W] : '0
              ));
        return;
      end
    end
  endtask

  // Run one signature job and check its outcome, its memory accesses, the
  // log and the memory's last signature. The signature that the memory
  // gives comes from the reference memory with its faults.
  task automatic run_signature(int unsigned collar, alg_e alg, int unsigned start,
                               logic [NUM_BG-1:0] bg_mask, jres_code_e code, string label);
    job_stream stream;
    signature_t signature;
    jres_t res;
    mem_geom_t geom = geom_of(collar);
    stream = stream_of(collar, alg, start, bg_mask);
    signature = fold_job(memories[collar], stream);
    expected_log.clear();
    accesses[collar].delete();
    $display("[%0d] %s: signature job on memory %0d, %0d words, %0d bits, latency %0d", cycle,
             label, FIRST_MEM + collar, word_count(geom), geom.width, geom.latency);
    send_job(collar, alg, start, bg_mask, 1'b1, 1'b1);
    signature_cost = 1'b1;
    take_result(res);
    jobs_run++;
    signature_jobs++;
    if (res.code != code || int'(res.collar) != collar || !res.signature || res.fails != 0 ||
        res.overflow || res.verdict != VD_CLEAN) begin
      error($sformatf(
            "%s: result code %s signature %0d fails %0d overflow %0d verdict %s, expected %s",
            label,
            res.code.name(),
            res.signature,
            res.fails,
            res.overflow,
            res.verdict.name(),
            code.name()
            ));
    end
    check_accesses(collar, stream, label);
    signature_cost = 1'b0;
    check_log(collar, label);
    check_last_signature(collar, 1'b1, code == JR_PASS, signature, label);
  endtask

  // Pass at read latencies 1, 2 and 3, on the memory without compare data
  // and with every background
  task automatic scenario_signature_pass();
    int unsigned collars[4] = '{3, 4, 6, 5};
    foreach (collars[i]) begin
      int unsigned c = collars[i];
      logic [NUM_BG-1:0] mask = (c == 5) ? '1 : NUM_BG'(8'b1000_0011);
      reset_memory(c, SEED + 300 + c);
      write_expected(c, clean_signature(c, SEED + 300 + c, ALG_MARCH_C, 0, mask), ALG_MARCH_C, 0,
                     mask);
      run_signature(c, ALG_MARCH_C, 0, mask, JR_PASS, "signature pass");
    end

    // The 9N March, whose signature is another
    reset_memory(2, SEED + 310);
    write_expected(2, clean_signature(2, SEED + 310, ALG_MARCH_9N, 0, NUM_BG'(2)), ALG_MARCH_9N, 0,
                   NUM_BG'(2));
    run_signature(2, ALG_MARCH_9N, 0, NUM_BG'(2), JR_PASS, "signature pass, 9N March");
  endtask

  // One stuck bit in every latency, the log and the fail count stay empty
  task automatic scenario_signature_fail();
    int unsigned collars[3] = '{3, 1, 6};
    foreach (collars[i]) begin
      int unsigned c = collars[i];
      mem_geom_t geom = geom_of(c);
      reset_memory(c, SEED + 320 + c);
      inject(c, stuck_at(word_count(geom) / 3, geom.width - 1 - i, i % 2));
      write_expected(c, clean_signature(c, SEED + 320 + c, ALG_MARCH_C, 0, NUM_BG'(1)),
                     ALG_MARCH_C, 0, NUM_BG'(1));
      run_signature(c, ALG_MARCH_C, 0, NUM_BG'(1), JR_FAIL, "signature fail, one stuck bit");
    end
  endtask

  // No expected signature: a chunk missing, a key of another setting, and an
  // algorithm 3 key cleared by a microcode write. A key written after the
  // microcode write is kept, and a key of another algorithm survives it.
  task automatic scenario_signature_missing();
    instr_t last;
    signature_t clean;
    reset_memory(7, SEED + 330);
    clean = clean_signature(7, SEED + 330, ALG_MARCH_C, 0, NUM_BG'(4));
    write_expected(7, clean, ALG_MARCH_C, 0, NUM_BG'(4), SIG_CHUNKS - 1);
    run_signature(7, ALG_MARCH_C, 0, NUM_BG'(4), JR_NO_SIGNATURE, "no signature, chunk missing");

    reset_memory(4, SEED + 331);
    write_expected(4, clean_signature(4, SEED + 331, ALG_MARCH_C, 0, NUM_BG'(1)), ALG_MARCH_C, 0,
                   NUM_BG'(1));
    run_signature(4, ALG_MARCH_9N, 0, NUM_BG'(1), JR_NO_SIGNATURE,
                  "no signature, key of another algorithm");
    reset_memory(4, SEED + 331);
    run_signature(4, ALG_MARCH_C, 0, NUM_BG'(3), JR_NO_SIGNATURE,
                  "no signature, key of another background mask");

    write_ucode(12, march_element(ORD_UP, "w0", PAT_CHECKER));
    last = march_element(ORD_DOWN, "r0w1r1", PAT_ROW);
    last.last = 1'b1;
    write_ucode(13, last);
    reset_memory(3, SEED + 332);
    write_expected(3, clean_signature(3, SEED + 332, ALG_USER, 12, NUM_BG'(2)), ALG_USER, 12,
                   NUM_BG'(2));
    reset_memory(0, SEED + 333);
    write_expected(0, clean_signature(0, SEED + 333, ALG_MARCH_C, 0, NUM_BG'(1)), ALG_MARCH_C, 0,
                   NUM_BG'(1));
    write_ucode(20, march_element(ORD_UP, "r0", PAT_SOLID));
    run_signature(3, ALG_USER, 12, NUM_BG'(2), JR_NO_SIGNATURE,
                  "no signature, algorithm 3 key cleared by a microcode write");
    reset_memory(3, SEED + 332);
    write_signature(3, SIG_KEY_CHUNK, key_chunk(ALG_USER, 12, NUM_BG'(2)));
    run_signature(3, ALG_USER, 12, NUM_BG'(2), JR_PASS, "signature pass, key written again");
    run_signature(0, ALG_MARCH_C, 0, NUM_BG'(1), JR_PASS,
                  "signature pass, algorithm 0 key kept over a microcode write");
  endtask

  // Stops while the job folds, in every cycle of the check, compare and
  // store, and while the result waits: the memory keeps no last signature.
  // A stop before the result is offered ends the job as aborted.
  task automatic scenario_signature_abort();
    int unsigned collar = 3;
    signature_t clean;
    clean = clean_signature(collar, SEED + 340, ALG_MARCH_C, 0, NUM_BG'(1));
    reset_memory(collar, SEED + 340);
    write_expected(collar, clean, ALG_MARCH_C, 0, NUM_BG'(1));
    for (int offset = -2; offset <= 14; offset++) begin
      jres_t res;
      bit offered;
      reset_memory(collar, SEED + 340);
      accesses[collar].delete();
      send_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, 1'b1);
      if (offset == -2) begin
        repeat (5) @(posedge clk);
      end else if (offset == -1) begin
        repeat (300 + $urandom_range(700)) @(posedge clk);
      end else begin
        do @(posedge clk); while (u_group.sig_bus.finish !== 1'b1);
        repeat (offset) @(posedge clk);
      end
      // The result is offered or not in the cycle of the stop
      job_if.stop <= 1'b1;
      @(posedge clk);
      offered = job_if.res_valid;
      job_if.stop <= 1'b0;
      take_result(res);
      if (res.code != (offered ? JR_PASS : JR_ABORTED) || !res.signature) begin
        error($sformatf("signature stop at %0d: result %s", offset, res.code.name()));
      end
      repeat (4) @(posedge clk);
      if (func_busy != '0) error("signature stop: a collar is still in test mode");
      check_last_signature(collar, 1'b0, 1'b0, '0, $sformatf("signature stop at %0d", offset));
      $display("[%0d] signature stop %0d cycles %s: result %s, no last signature", cycle, offset,
               (offset < 0) ? "into the job" : "after the finish", res.code.name());
    end

    // The stopped jobs leave the expected signature and the next job passes
    reset_memory(collar, SEED + 340);
    run_signature(collar, ALG_MARCH_C, 0, NUM_BG'(1), JR_PASS, "signature pass after stops");
  endtask

  // A signature compare whose difference is stuck at zero misses the forced
  // mismatch: CHECK_MISSED, the job ends as a check error and the memory
  // keeps no last signature
  task automatic scenario_signature_check();
    jres_t res;
    int unsigned collar = 5;
    reset_memory(collar, SEED + 350);
    write_expected(collar, clean_signature(collar, SEED + 350, ALG_MARCH_C, 0, NUM_BG'(1)),
                   ALG_MARCH_C, 0, NUM_BG'(1));
    fault_allowed = 1'b1;
    check_faults = 0;
    $assertoff(0, u_group.u_misr.u_misr_chk.a_check_diff);
    force u_group.sig_bus.check_diff = '0;
    send_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, 1'b1);
    take_result(res);
    release u_group.sig_bus.check_diff;
    repeat (8) @(posedge clk);
    $asserton(0, u_group.u_misr.u_misr_chk.a_check_diff);
    fault_allowed = 1'b0;
    if (res.code != JR_CHECK_ERROR || !res.signature) begin
      error($sformatf("signature compare check: result %s", res.code.name()));
    end
    if (check_faults == 0) error("signature compare check: no CHECK_MISSED fault");
    check_last_signature(collar, 1'b0, 1'b0, '0, "signature compare check");
    $display("[%0d] signature compare check: result %s, %0d cycles of CHECK_MISSED", cycle,
             res.code.name(), check_faults);
    reset_memory(collar, SEED + 350);
    run_signature(collar, ALG_MARCH_C, 0, NUM_BG'(1), JR_PASS, "signature pass after the check");
  endtask

  // A chunk write to another memory while a signature job runs is taken at
  // once, and a compare job after it is not disturbed
  task automatic scenario_signature_beside();
    signature_t clean;
    clean = clean_signature(6, SEED + 360, ALG_MARCH_C, 0, NUM_BG'(1));
    reset_memory(6, SEED + 360);
    reset_memory(7, SEED + 361);
    fork
      run_signature(6, ALG_MARCH_C, 0, NUM_BG'(16), JR_NO_SIGNATURE, "signature job beside writes");
      begin
        repeat (200) @(posedge clk);
        write_expected(7, clean_signature(7, SEED + 361, ALG_MARCH_C, 0, NUM_BG'(2)), ALG_MARCH_C,
                       0, NUM_BG'(2));
      end
    join
    run_signature(7, ALG_MARCH_C, 0, NUM_BG'(2), JR_PASS, "signature pass, written during a job");
    reset_memory(6, SEED + 362);
    inject(6, stuck_at(5, 3, 1'b1));
    run_and_check(6, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, "compare job after signature jobs");
  endtask

  // A chunk write of the job's memory that arrives in the check, compare or
  // store of its job is held until the unit takes it. The job in flight sees
  // the old or the new expected signature whole, and the next job of the
  // same setting sees the new one.
  task automatic scenario_signature_compare_write();
    int unsigned collar = 4;
    longint unsigned seed = SEED + 370;
    logic [SIG_CHUNKS*SIG_CHUNK_W-1:0] padded;
    signature_t clean;
    clean  = clean_signature(collar, seed, ALG_MARCH_C, 0, NUM_BG'(1));
    padded = (SIG_CHUNKS * SIG_CHUNK_W)'(clean);
    for (int offset = -1; offset <= int'(3 * SIG_CHUNKS + 4); offset++) begin
      int unsigned chunk = (offset + 1) % int'(SIG_CHUNKS + 1);
      bit key = (chunk == SIG_CHUNKS);
      string label = (offset < 0) ? "chunk write during the fold" : $sformatf(
          "chunk write %0d cycles after the finish", offset
      );
      jres_code_e old_code = key ? JR_NO_SIGNATURE : JR_FAIL;
      logic [47:0] right;
      logic [47:0] wrong;
      jres_t res;
      longint written;

      // Write the expected signature with one chunk or the key wrong
      right = key ? key_chunk(ALG_MARCH_C, 0, NUM_BG'(1)) : padded[chunk*SIG_CHUNK_W+:SIG_CHUNK_W];
      wrong = key ? key_chunk(ALG_MARCH_C, 0, NUM_BG'(2)) : right ^ 48'h1;
      reset_memory(collar, seed);
      write_expected(collar, clean, ALG_MARCH_C, 0, NUM_BG'(1));
      write_signature(collar, key ? SIG_KEY_CHUNK : chunk, wrong);

      // Put the right chunk back while the job ends
      send_job(collar, ALG_MARCH_C, 0, NUM_BG'(1), 1'b1, 1'b1);
      fork
        take_result(res);
        begin
          if (offset < 0) begin
            repeat (20) @(posedge clk);
          end else begin
            do @(posedge clk); while (u_group.sig_bus.finish !== 1'b1);
            repeat (offset) @(posedge clk);
          end
          write_signature(collar, key ? SIG_KEY_CHUNK : chunk, right);
          written = cycle;
        end
      join
      jobs_run++;
      signature_jobs++;

      // The job in flight saw one expected signature whole
      if ((res.code != JR_PASS && res.code != old_code) || !res.signature ||
          int'(res.collar) != collar) begin
        error($sformatf(
              "%s: result %s, expected JR_PASS or %s", label, res.code.name(), old_code.name()));
      end
      check_last_signature(collar, 1'b1, res.code == JR_PASS, clean, label);

      // The next job passes on the chunk written back
      reset_memory(collar, seed);
      run_signature(collar, ALG_MARCH_C, 0, NUM_BG'(1), JR_PASS, label);
      $display("[%0d] %s, %s: job in flight %s, write done at cycle %0d", cycle, label,
               key ? "key" : $sformatf("chunk %0d", chunk), res.code.name(), written);
    end
  endtask

  initial begin
    errors = 0;
    job_finished = 1'b0;
    reader_busy = 1'b0;
    jobs_run = 0;
    entries_checked = 0;
    worst_over = -1000;
    worst_text = "none";
    expected_log = new();
    for (int c = 0; c < COLLARS; c++) memories[c] = new(geom_of(c));
    foreach (ucode_written[e]) ucode_written[e] = 1'b0;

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
    job_if.evt_ready = 1'b1;
    job_if.sig_valid = 1'b0;
    job_if.sig = '0;
    job_if.sreq_valid = 1'b0;
    job_if.sreq = '0;
    job_if.srsp_ready = 1'b0;
    job_if.stop = 1'b0;
    signature_cost = 1'b0;
    signature_over = -1000;
    signature_text = "none";
    signature_jobs = 0;
    fault_allowed = 1'b0;
    check_faults = 0;
    repeat (4) @(posedge clk);
    por_n <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (sram_registry[m]) begin
      sram_registry[m].quiet  = 1'b0;
      sram_registry[m].errors = 0;
    end
    $display("[%0d] reset released", cycle);

    scenario_march_c();
    scenario_shared_log();
    scenario_overflow();
    scenario_user();
    scenario_refusal();
    scenario_stop();
    scenario_stop_readout();
    scenario_readout_during_job();
    begin
      sig_rsp_t rsp;
      fetch_signature(1, 0, rsp);
      if (rsp.valid) error("a memory without a signature job has a last signature");
    end
    scenario_signature_pass();
    scenario_signature_fail();
    scenario_signature_missing();
    scenario_signature_abort();
    scenario_signature_check();
    scenario_signature_beside();
    scenario_signature_compare_write();
    scenario_reset();

    foreach (sram_registry[m]) begin
      if (sram_registry[m].errors != 0) error($sformatf("memory model %0d flagged errors", m));
    end
    $display("[%0d] %0d jobs, %0d log entries compared", cycle, jobs_run, entries_checked);
    $display("element cost worst case: %0d cycles over N x k (%s)", worst_over, worst_text);
    $display("%0d signature jobs, worst element %s", signature_jobs, signature_text);
    $display("TARGET element_cost_signature: N x k + %0d (limit N x k + 8) %s", signature_over,
             (signature_over <= 8 && signature_jobs != 0) ? "PASS" : "FAIL");
    if (signature_over > 8 || signature_jobs == 0) error("element cost in signature mode");
    if (errors != 0) $fatal(1, "FAIL tb_group: %0d errors", errors);
    $display("PASS tb_group");
    $finish;
  end

endmodule
